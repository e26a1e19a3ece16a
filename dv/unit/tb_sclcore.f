dv/unit/tb_sclcore.sv
