source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(PNR_STAGE)] ? $::env(PNR_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc

set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics "extracted (6_final.spef)"
} else {
  set parasitics none
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] != "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr open_nets
  }
}

# logic cells, without tap, filler and decap cells
set dbu [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] || [string match {TAPCELL*} [$master getName]]
      || [string match {FILLER*} [$master getName]] || [string match {DECAP*} [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

proc worst {scene delay} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack] {
    set slack [get_property $path slack]
    if {$worst == "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc failing {scene delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1]
  return [llength $paths]
}

set out [open $::env(PNR_REPORT) w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "parasitics $parasitics"
puts $out "cells $cells"
puts $out "cell_area [format %.1f $cell_area]"
puts $out "signal_nets $nets"
puts $out "unrouted_nets $open_nets"
foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst $scene $delay]
    if {$slack == ""} {
      set slack none
    } else {
      set slack [format %.1f $slack]
    }
    puts $out "$check $scene $slack [failing $scene $delay]"
  }
}
close $out
