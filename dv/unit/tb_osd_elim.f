+incdir+rtl
dv/unit/tb_osd_elim.sv
rtl/chv_osd_elim.v
dv/sva/chv_osd_elim_sva.sv
