dv/unit/tb_sclnode.sv
