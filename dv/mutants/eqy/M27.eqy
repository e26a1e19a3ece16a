# The copy selects a bit past the end of the pointer, which slang reads as x, so rl_cce_r is loaded
# with x for every descriptor. Undefined bits become free values in every cycle, and the original
# must have none. Registers are left unmatched, so abc pdr searches the merged partition from zero
# for a sequence that drives the two apart at a port of ht_bus_rdm_view.
[gold]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_bus_rdm_view {gold} {root}/dv/mutants/eqy/ht_bus_rdm_view.sv
prep -top ht_bus_rdm_view
flatten
memory_map
setundef -anyseq
select -assert-none t:$anyseq
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_bus_rdm_view {gate} {root}/dv/mutants/eqy/ht_bus_rdm_view.sv
prep -top ht_bus_rdm_view
flatten
memory_map
setundef -anyseq
setundef -zero -init

[match *]
gold-nomatch *_r
gate-nomatch *_r
gold-nomatch *_raw
gate-nomatch *_raw
gold-nomatch u_rdm.o_chunk_*
gate-nomatch u_rdm.o_chunk_*

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 20
