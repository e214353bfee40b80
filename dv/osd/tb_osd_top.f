+incdir+rtl
+incdir+dv/osd
dv/osd/chv_osd_if.sv
dv/osd/chv_osd_tb_pkg.sv
dv/sva/chv_axil_slave_sva.sv
dv/sva/chv_osd_regs_sva.sv
dv/sva/chv_osd_table_sva.sv
dv/sva/chv_osd_intake_sva.sv
dv/sva/chv_osd_walk_sva.sv
dv/sva/chv_osd_select_sva.sv
dv/sva/chv_osd_elim_sva.sv
dv/sva/chv_osd_cs_sva.sv
dv/sva/chv_osd_out_sva.sv
dv/sva/chv_osd_top_sva.sv
dv/sva/chv_osd_bind.sv
dv/osd/tb_osd_top.sv
