[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 24
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D FV_QUEUES_PROVED -D FV_LEMMAS_PROVED --top fv_rdm ht_pkg.sv ht_bus_rdm.sv fv_rdm.sv
prep -top fv_rdm

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_bus_rdm.sv
$HT_ROOT/formal/fv_rdm.sv
$HT_ROOT/formal/fv_rdm_env.svh
