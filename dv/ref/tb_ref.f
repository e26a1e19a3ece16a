rtl/ht_pkg.sv
rtl/ht_tables_pkg.sv
dv/ref/ht_ref_pkg.sv
dv/tb/ht_tb_pkg.sv
dv/ref/tb_ref.sv
