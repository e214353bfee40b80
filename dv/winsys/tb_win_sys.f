+incdir+rtl
+incdir+dv/tb
+incdir+dv/win
dv/tb/chv_if.sv
dv/tb/chv_tb_pkg.sv
dv/tb/chv_restore_mon.sv
dv/sva/chv_regs_q_sva.sv
dv/sva/chv_top_sva.sv
dv/sva/chv_code_sva.sv
dv/sva/chv_cnu_sva.sv
dv/sva/chv_vnu_sva.sv
dv/sva/chv_synd_sva.sv
dv/sva/chv_bt_sva.sv
dv/sva/chv_osc_sva.sv
dv/sva/chv_ram_2p_sva.sv
dv/win/chv_win_if.sv
dv/win/chv_win_tb_pkg.sv
-f dv/sva/chv_win_sva.f
dv/winsys/chv_winsys_if.sv
dv/winsys/chv_winsys_pkg.sv
dv/winsys/tb_win_sys.sv
