+incdir+rtl
+define+CHV_OSD_SMALL
rtl/chv_ram_1p.v
rtl/chv_axil_slave.v
rtl/chv_osd_regs.v
rtl/chv_osd_table_pass.v
rtl/chv_osd_table.v
rtl/chv_osd_intake.v
rtl/chv_osd_walk.v
rtl/chv_osd_select.v
rtl/chv_osd_elim.v
rtl/chv_osd_cs.v
rtl/chv_osd_out.v
rtl/chv_osd_top.v
