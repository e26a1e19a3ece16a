# ht_bus_regs has a reset; both sides still start undefined flops at zero, because an x in the
# original matches any value of the copy
[gold]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_bus_regs {gold}
prep -top ht_bus_regs
memory_map
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_bus_regs {gate}
prep -top ht_bus_regs
memory_map
setundef -zero -init

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
