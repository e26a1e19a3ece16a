[tasks]
adaptive
base
reach

[options]
adaptive: mode prove
adaptive: depth 4
base: mode prove
base: depth 4
reach: mode cover
reach: depth 16
timeout 240

[engines]
smtbmc yices

[script]
adaptive: read_slang -D FV_HANDOFF=4 -G ADAPTIVE_EN=1 --top fv_candidate ht_pkg.sv ht_search_seq.sv fv_candidate.sv
base: read_slang -D FV_HANDOFF=2 -G ADAPTIVE_EN=0 --top fv_candidate ht_pkg.sv ht_search_seq.sv fv_candidate.sv
reach: read_slang -D FV_HANDOFF=4 -D FV_REACH -G ADAPTIVE_EN=1 --top fv_candidate ht_pkg.sv ht_search_seq.sv fv_candidate.sv
prep -top fv_candidate

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_search_seq.sv
$HT_ROOT/formal/fv_candidate.sv
