[options]
mode prove
depth 2
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_wrm ht_pkg.sv ht_regfile.sv ht_bus_wrm.sv fv_wrm.sv
prep -top fv_wrm
memory_map
opt -fast

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_regfile.sv
$HT_ROOT/rtl/ht_bus_wrm.sv
$HT_ROOT/formal/fv_wrm.sv
$HT_ROOT/formal/fv_wrm_env.svh
$HT_ROOT/formal/fv_wrm_ring.svh
