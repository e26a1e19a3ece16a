[gold]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_bus_regs {gold}
prep -top ht_bus_regs
memory_map

[gate]
read_slang -Wno-error=range-oob -D SYNTHESIS --top ht_bus_regs {gate}
prep -top ht_bus_regs
memory_map

[partition *]
merge *

[strategy sat]
use sat
depth 5
