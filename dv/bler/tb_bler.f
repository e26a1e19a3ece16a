rtl/ht_pkg.sv
rtl/ht_tables_pkg.sv
dv/ref/ht_ref_pkg.sv
dv/bler/tb_bler.sv
