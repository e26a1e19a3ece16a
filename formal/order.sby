[tasks]
gate
records
reach

[options]
gate: mode bmc
gate: depth 20
records: mode bmc
records: depth 32
reach: mode cover
reach: depth 40
timeout 240
# the gated compare table needs its clock gate, so every cycle takes two steps
multiclock on

[engines]
smtbmc yices

[script]
gate: read_slang --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_icg.sv ht_clkgate.sv ht_search_ret.sv ht_bus_wrm.sv fv_order.sv
records: read_slang -D FV_ONE_JOB_OPEN --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_icg.sv ht_clkgate.sv ht_search_ret.sv ht_bus_wrm.sv fv_order.sv
reach: read_slang -D FV_ONE_JOB_OPEN --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_icg.sv ht_clkgate.sv ht_search_ret.sv ht_bus_wrm.sv fv_order.sv
prep -top fv_order
memory_map
opt -fast

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_ram_sp.sv
$HT_ROOT/rtl/ht_search_lowest.sv
$HT_ROOT/formal/fv_icg.sv
$HT_ROOT/rtl/ht_clkgate.sv
$HT_ROOT/rtl/ht_search_ret.sv
$HT_ROOT/rtl/ht_bus_wrm.sv
$HT_ROOT/formal/fv_order.sv
