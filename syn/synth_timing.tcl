source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset net has no buffer tree until placement, so only data paths are timed here
set_false_path -from [get_ports i_rst_n]

group_path -name inputs -from [all_inputs -no_clocks]
group_path -name outputs -to [all_outputs]

# cell, flop and area counts
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set count {cells 0 flops 0 latches 0 gates 0 macros 0}
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr count(macros)
    set macro_area [expr {$macro_area + $area}]
    continue
  }
  incr count(cells)
  set cell_area [expr {$cell_area + $area}]
  switch -glob [$master getName] {
    DFF* - SDF* - ASYNC_DFF* { incr count(flops) }
    DHL* - DLL* { incr count(latches) }
    ICG* { incr count(gates) }
  }
}

# setup at the slow corner
set wns [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set failing [sta::endpoint_violation_count max]

proc group_slack {group} {
  set ends [find_timing_paths -path_group $group -group_path_count 1 -path_delay max -scenes WC]
  if {[llength $ends] == 0} {
    return "none"
  }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

set report $::env(SYNTH_REPORT)
set period [get_property [get_clocks core_clock] period]
set out [open $report w]
puts $out "$::env(DESIGN_NAME) at [format %.0f $period] ps, netlist before placement,\
  slow corner, reset paths excluded"
puts $out ""
puts $out [format "%-30s %12d" "cells" $count(cells)]
puts $out [format "%-30s %12d" "flip-flops" $count(flops)]
puts $out [format "%-30s %12d" "latches" $count(latches)]
puts $out [format "%-30s %12d" "clock gates" $count(gates)]
puts $out [format "%-30s %12d" "macros" $count(macros)]
puts $out [format "%-30s %12.1f" "cell area (um2)" $cell_area]
puts $out [format "%-30s %12.1f" "macro area (um2)" $macro_area]
puts $out [format "%-30s %12.1f" "worst slack (ps)" $wns]
puts $out [format "%-30s %12s" "  register to register" [group_slack core_clock]]
puts $out [format "%-30s %12s" "  from inputs" [group_slack inputs]]
puts $out [format "%-30s %12s" "  to outputs" [group_slack outputs]]
puts $out [format "%-30s %12.1f" "total negative slack (ps)" [expr {min($tns, 0.0)}]]
puts $out [format "%-30s %12d" "failing endpoints" $failing]
puts $out ""
close $out
# rows for the results table of the readme
proc commas {value} {
  set text [format %.0f $value]
  while {[regsub {^(-?\d+)(\d{3})} $text {\1,\2} text]} {}
  return $text
}

set design [expr {$::env(DESIGN_NAME) == "ht_top" ? "full design" : $::env(DESIGN_NAME)}]
set sign [expr {$wns >= 0 ? "+" : ""}]
set out [open $report a]
puts $out "| cells, $design before placement | | [commas $count(cells)] | `make synth` |"
puts $out "| flip-flops | | [commas $count(flops)] | `make synth` |"
puts $out "| clock gates | | [commas $count(gates)] | `make synth` |"
puts $out "| cell area / macro area | | [commas $cell_area] µm² / [commas $macro_area] µm² | `make synth` |"
puts $out "| worst setup slack at [commas $period] ps, slow corner, before placement\
  | no negative slack | $sign[commas $wns] ps | `make synth` |"
puts $out ""
close $out

report_checks -path_delay max -scenes WC -group_path_count 10 -format end >> $report

# flops behind each clock gate, through any buffers on the gated clock
source $::env(HT_SYN_DIR)/gated_flops.tcl

set out [open $::env(SYNTH_GATES) w]
foreach inst [$block getInsts] {
  if {![string match ICG* [[$inst getMaster] getName]]} {
    continue
  }
  set flops 0
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal] && [$iterm getNet] != "NULL"} {
      set flops [gated_flops [$iterm getNet]]
    }
  }
  puts $out "[$inst getName] $flops"
}
close $out

# full paths of the worst endpoints
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout capacitance slew} \
  -digits 1 > $::env(SYNTH_PATHS)
