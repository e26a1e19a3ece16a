[tasks]
queues
beats
gap
reach

[options]
queues: mode prove
queues: depth 2
beats: mode prove
beats: depth 2
gap: mode prove
gap: depth 2
reach: mode cover
reach: depth 28
queues: timeout 480
beats: timeout 240
gap: timeout 480
reach: timeout 480

[engines]
smtbmc bitwuzla

[script]
queues: read_slang -D FV_QUEUES_ONLY --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
beats: read_slang -D FV_QUEUES_PROVED --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
gap: read_slang -D FV_QUEUES_PROVED -D FV_BEATS_PROVED -D FV_GAP --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
reach: read_slang -D FV_QUEUES_ONLY --top fv_rdm_bound ht_pkg.sv ht_bus_rdm.sv fv_rdm_bound.sv
prep -top fv_rdm_bound

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_bus_rdm.sv
$HT_ROOT/formal/fv_rdm_bound.sv
