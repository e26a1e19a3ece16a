source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

# activity of every net from the gate-level simulation
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

set out $::env(POWER_REPORT)
set file [open $out w]
puts $file "$::env(DESIGN_NAME), activity from $::env(POWER_VCD)"
close $file
foreach scene $::env(CORNERS) {
  set file [open $out a]
  puts $file "\ncorner $scene"
  close $file
  report_power -scene $scene >> $out
}
report_activity_annotation >> $out
