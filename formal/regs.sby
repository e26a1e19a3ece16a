[options]
mode prove
depth 8
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top fv_regs ht_pkg.sv fv_fakeram.sv ht_ram_sp.sv ht_bus_regs.sv ht_bus_queue.sv fv_regs.sv
prep -top fv_regs

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_ram_sp.sv
$HT_ROOT/rtl/ht_bus_regs.sv
$HT_ROOT/rtl/ht_bus_queue.sv
$HT_ROOT/formal/fv_regs.sv
$HT_ROOT/formal/fv_fakeram.sv
