dv/unit/tb_vnu.sv
