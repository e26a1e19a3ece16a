[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 16
reach: mode cover
reach: depth 60
timeout 240
# the gated compare table needs its clock gate, so every cycle takes two steps
multiclock on

[engines]
smtbmc yices

[script]
read_slang --top fv_retire ht_pkg.sv fv_fakeram.sv ht_ram_sp.sv ht_search_lowest.sv fv_icg.sv ht_clkgate.sv ht_search_ret.sv fv_retire.sv
prep -top fv_retire

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_ram_sp.sv
$HT_ROOT/rtl/ht_search_lowest.sv
$HT_ROOT/formal/fv_icg.sv
$HT_ROOT/rtl/ht_clkgate.sv
$HT_ROOT/rtl/ht_search_ret.sv
$HT_ROOT/formal/fv_retire.sv
$HT_ROOT/formal/fv_fakeram.sv
