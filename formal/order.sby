[tasks]
gate
jobs
ends
chain
held
marks
lasts
port
count
done
records
reach

[options]
gate: mode prove
gate: depth 2
jobs: mode prove
jobs: depth 1
ends: mode prove
ends: depth 1
chain: mode prove
chain: depth 1
held: mode prove
held: depth 1
marks: mode prove
marks: depth 1
lasts: mode prove
lasts: depth 1
port: mode prove
port: depth 1
count: mode prove
count: depth 1
done: mode prove
done: depth 1
records: mode prove
records: depth 1
reach: mode cover
reach: depth 20
timeout 240

[engines]
gate: smtbmc yices
jobs: smtbmc bitwuzla
ends: smtbmc bitwuzla
chain: smtbmc bitwuzla
held: smtbmc bitwuzla
marks: smtbmc bitwuzla
lasts: smtbmc bitwuzla
port: smtbmc bitwuzla
count: smtbmc bitwuzla
done: smtbmc bitwuzla
records: smtbmc bitwuzla
reach: smtbmc yices

[script]
gate: read_slang -D FV_ASSUME_LEMMAS --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
jobs: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_BASE=JOB_LEMMAS --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
ends: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_BASE=END_LEMMAS --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
chain: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=FIFO_ORDER --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
held: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=FIFO_HELD --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
marks: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=FIFO_LAST --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
lasts: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=BURST_LAST --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
port: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=W_PORT --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
count: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=LASTS --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
done: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN -D FV_PROVE_LINKED=JOB_ORDER --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
records: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
reach: read_slang -D FV_ASSUME_LEMMAS -D FV_ONE_JOB_OPEN --top fv_order ht_pkg.sv ht_ram_sp.sv ht_search_lowest.sv fv_clkgate.sv ht_search_ret.sv ht_regfile.sv ht_bus_wrm.sv fv_order.sv
prep -top fv_order
memory_map
opt -fast

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_ram_sp.sv
$HT_ROOT/rtl/ht_search_lowest.sv
$HT_ROOT/formal/fv_clkgate.sv
$HT_ROOT/rtl/ht_search_ret.sv
$HT_ROOT/rtl/ht_regfile.sv
$HT_ROOT/rtl/ht_bus_wrm.sv
$HT_ROOT/formal/fv_order.sv
$HT_ROOT/formal/fv_wrm_env.svh
$HT_ROOT/formal/fv_wrm_ring.svh
