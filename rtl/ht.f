rtl/ht_pkg.sv
rtl/ht_tables_pkg.sv
rtl/ht_ram_sp.sv
rtl/ht_clkgate.sv
rtl/ht_bus.sv
rtl/ht_ccecache.sv
rtl/ht_ratercv.sv
rtl/ht_frozen.sv
rtl/ht_sclcore.sv
rtl/ht_pmsort.sv
rtl/ht_crcsel.sv
rtl/ht_search.sv
rtl/ht_top.sv
