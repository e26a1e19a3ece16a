[tasks]
gate
records
reach

[options]
gate: mode prove
gate: depth 2
records: mode bmc
records: depth 16
reach: mode cover
reach: depth 20
timeout 240

[engines]
smtbmc yices

[script]
gate: read_slang -D FV_ASSUME_LEMMAS --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
records: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
reach: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
prep -top fv_order
memory_map
opt -fast

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_ram_sp.sv
$HT_ROOT/rtl/ht_search_lowest.sv
$HT_ROOT/formal/fv_clkgate.sv
$HT_ROOT/rtl/ht_search_ret.sv
$HT_ROOT/rtl/ht_regfile.sv
$HT_ROOT/rtl/ht_bus_wrm.sv
$HT_ROOT/formal/fv_order.sv
$HT_ROOT/formal/fv_wrm_env.svh
$HT_ROOT/formal/fv_wrm_ring.svh
