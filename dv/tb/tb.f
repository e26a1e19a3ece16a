+incdir+dv/tb
dv/tb/ht_tb_pkg.sv
dv/tb/ht_tb_gates.sv
dv/tb/ht_tb_if.sv
dv/tb/ht_tb_env_pkg.sv
dv/tb/ht_axi_mem.sv
dv/tb/ht_tb_check.sv
dv/tb/ht_tb_cover.sv
dv/tb/ht_tb.sv
