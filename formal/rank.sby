[tasks]
order
hold
reach

[options]
order: mode bmc
order: depth 3
order: timeout 600
hold: mode prove
hold: depth 2
hold: timeout 240
reach: mode cover
reach: depth 8
reach: timeout 240

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D FV_RANK_ONCE --top fv_rank ht_pkg.sv ht_sclrank.sv fv_rank.sv
hold: read_slang -D FV_RANK_HOLD --top fv_rank ht_pkg.sv ht_sclrank.sv fv_rank.sv
reach: read_slang --top fv_rank ht_pkg.sv ht_sclrank.sv fv_rank.sv
prep -top fv_rank

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_sclrank.sv
$HT_ROOT/formal/fv_rank.sv
