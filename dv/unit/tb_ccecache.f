dv/unit/tb_ccecache.sv
