# d_loaded_r is read only while d_valid_r is set, and every candidate taken sets d_valid_r and
# clears d_loaded_r in the same cycle. The flag is left unmatched and proved from zero with abc pdr.
[gold]
read_slang -D SYNTHESIS --top ht_search_seq {gold}
prep -top ht_search_seq
flatten
memory_map
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ht_search_seq {gate}
prep -top ht_search_seq
flatten
memory_map
setundef -zero -init

[match *]
gold-nomatch d_loaded_r
gate-nomatch d_loaded_r

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
