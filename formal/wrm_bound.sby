[tasks]
gap
record
reach

[options]
gap: mode prove
gap: depth 2
record: mode prove
record: depth 2
reach: mode cover
reach: depth 32
timeout 480

[engines]
smtbmc bitwuzla

[script]
gap: read_slang --top fv_wrm_bound ht_pkg.sv ht_regfile.sv ht_bus_wrm.sv fv_wrm_bound.sv
record: read_slang -D FV_RECORD -D FV_ASSUME_LEMMAS --top fv_wrm_bound ht_pkg.sv ht_regfile.sv ht_bus_wrm.sv fv_wrm_bound.sv
reach: read_slang -D FV_RECORD --top fv_wrm_bound ht_pkg.sv ht_regfile.sv ht_bus_wrm.sv fv_wrm_bound.sv
prep -top fv_wrm_bound
memory_map
opt -fast

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_regfile.sv
$HT_ROOT/rtl/ht_bus_wrm.sv
$HT_ROOT/formal/fv_wrm_bound.sv
$HT_ROOT/formal/fv_wrm_env.svh
