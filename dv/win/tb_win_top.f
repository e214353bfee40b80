+incdir+rtl
+incdir+dv/win
dv/win/chv_win_if.sv
dv/win/chv_win_tb_pkg.sv
dv/win/tb_win_top.sv
