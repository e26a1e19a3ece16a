[tasks]
queues
beats
slots
owed
sum
gap
reach

[options]
queues: mode prove
queues: depth 2
beats: mode prove
beats: depth 1
slots: mode prove
slots: depth 1
owed: mode prove
owed: depth 1
sum: mode prove
sum: depth 1
gap: mode prove
gap: depth 2
reach: mode cover
reach: depth 28
timeout 240

[engines]
~sum: smtbmc bitwuzla
sum: smtbmc boolector

[script]
queues: read_slang -D FV_ANY_TIMING -D FV_QUEUES_ONLY --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
beats: read_slang -D FV_ANY_TIMING -D FV_QUEUES_PROVED -D FV_PROVE=STAGE_LEMMAS --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
slots: read_slang -D FV_ANY_TIMING -D FV_QUEUES_PROVED -D FV_PROVE=SLOT_LEMMAS --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
owed: read_slang -D FV_ANY_TIMING -D FV_QUEUES_PROVED -D FV_PROVE=OWED_LEMMAS --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
sum: read_slang -D FV_ANY_TIMING -D FV_QUEUES_PROVED -D FV_PROVE=SUM_LEMMAS --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
gap: read_slang -D FV_QUEUES_PROVED -D FV_LEMMAS_PROVED -D FV_GAP --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
reach: read_slang -D FV_QUEUES_PROVED -D FV_LEMMAS_PROVED --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
prep -top fv_rdm_bound

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_bus_rdm.sv
$HT_ROOT/formal/fv_rdm_bound.sv
$HT_ROOT/formal/fv_rdm_env.svh
