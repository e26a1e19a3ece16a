dv/unit/tb_pmsort.sv
