dv/unit/tb_ratercv.sv
