+incdir+dv/tb
dv/unit/tb_vnu.sv
dv/sva/chv_vnu_sva.sv
