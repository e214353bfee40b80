+incdir+dv/tb
dv/sva/chv_cnu_sva.sv
dv/unit/tb_cnu.sv
