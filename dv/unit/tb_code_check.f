dv/unit/tb_code_check.sv
