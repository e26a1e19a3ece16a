# dec_bank_r is read only while pass_busy_r is set, and both are loaded by the same pass handshake;
# the two registers are left unmatched and proved together from zero with abc pdr
[gold]
read_slang -D SYNTHESIS --top ht_search_seq_view {gold} {root}/dv/mutants/eqy/ht_search_seq_view.sv
prep -top ht_search_seq_view
flatten
memory_map
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ht_search_seq_view {gate} {root}/dv/mutants/eqy/ht_search_seq_view.sv
prep -top ht_search_seq_view
flatten
memory_map
setundef -zero -init

[match *]
gold-nomatch *dec_bank_r*
gate-nomatch *dec_bank_r*
gold-nomatch *pass_busy_r*
gate-nomatch *pass_busy_r*
gold-nomatch *_raw*
gate-nomatch *_raw*
gold-nomatch *u_seq.o_res_*
gate-nomatch *u_seq.o_res_*

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
