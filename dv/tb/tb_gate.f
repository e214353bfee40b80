+incdir+rtl
+incdir+dv/tb
+define+CHV_NETLIST
dv/tb/chv_if.sv
dv/tb/chv_tb_pkg.sv
dv/sva/chv_top_sva.sv
dv/tb/tb_top.sv
