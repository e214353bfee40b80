+incdir+rtl
+incdir+dv/tb
dv/tb/chv_if.sv
dv/tb/chv_tb_pkg.sv
dv/tb/chv_restore_mon.sv
dv/sva/chv_top_sva.sv
dv/sva/chv_axil_slave_sva.sv
dv/sva/chv_regs_q_sva.sv
dv/sva/chv_code_sva.sv
dv/sva/chv_cnu_sva.sv
dv/sva/chv_vnu_sva.sv
dv/sva/chv_synd_sva.sv
dv/sva/chv_bt_sva.sv
dv/sva/chv_osc_sva.sv
dv/sva/chv_ram_2p_sva.sv
dv/tb/tb_top.sv
