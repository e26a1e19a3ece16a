source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(POWER_STAGE)] ? $::env(POWER_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc

set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics "extracted ($stage.spef)"
} elseif {$stage != "6_final"} {
  estimate_parasitics -placement
  set parasitics "estimated from placement"
} else {
  error "no extracted parasitics in $spef"
}

# activity of every net from the gate-level simulation
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

set out $::env(POWER_REPORT)
set file [open $out w]
puts $file "$::env(DESIGN_NAME) $stage, $parasitics parasitics, activity from $::env(POWER_VCD)"
close $file
foreach scene $::env(CORNERS) {
  set file [open $out a]
  puts $file "\ncorner $scene"
  close $file
  report_power -scene $scene >> $out
}
report_activity_annotation >> $out
