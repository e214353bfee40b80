+incdir+rtl
+incdir+dv/osd
dv/osd/chv_osd_if.sv
dv/osd/chv_osd_tb_pkg.sv
dv/osd/tb_osd_top.sv
