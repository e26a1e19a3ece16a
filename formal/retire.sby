[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 30
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top fv_retire ht_pkg.sv fv_fakeram.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv fv_retire.sv
prep -top fv_retire

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_ram_sp.sv
$HT_ROOT/rtl/ht_search_lowest.sv
$HT_ROOT/formal/fv_clkgate.sv
$HT_ROOT/rtl/ht_search_ret.sv
$HT_ROOT/formal/fv_retire.sv
$HT_ROOT/formal/fv_fakeram.sv
