+incdir+dv/tb
dv/sva/chv_osc_sva.sv
dv/unit/tb_osc.sv
