# count_ones returns the low POS_W bits of its sum. The copy selects the whole sum and one bit
# past its top, and the return keeps the same low POS_W bits. The registers have no reset, so both
# sides start them at zero, because an x in the original matches any value of the copy.
[gold]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_sclrank {gold}
prep -top ht_sclrank
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_sclrank {gate}
prep -top ht_sclrank
setundef -zero -init

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
