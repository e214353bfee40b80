+incdir+rtl
+incdir+dv/win
dv/win/chv_win_if.sv
dv/win/chv_win_tb_pkg.sv
-f dv/sva/chv_win_sva.f
dv/win/tb_win_top.sv
