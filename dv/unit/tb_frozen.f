dv/unit/tb_frozen.sv
