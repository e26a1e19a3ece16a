# count_ones returns the low POS_W bits of its sum. The copy selects the whole sum and one bit
# past its top, and the return keeps the same low POS_W bits. The registers have no reset, so both
# sides start them at zero, because an x in the original matches any value of the copy. The
# partitions are left apart at the matched registers and compares, so that each is a small check,
# because abc pdr on the merged unit takes about 15 minutes.
[gold]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_sclrank {gold}
prep -top ht_sclrank
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_sclrank {gate}
prep -top ht_sclrank
setundef -zero -init

[strategy sat]
use sat
depth 5
