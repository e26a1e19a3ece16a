source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set period [get_property [get_clocks core_clock] period]
if {$period != $::env(POWER_PERIOD)} {
  error "clock period $period ps, the activity file was scaled to $::env(POWER_PERIOD) ps"
}

# the netlist is not placed and the libraries hold no wire-load model, so every net carries
# pin capacitance only
read_saif -scope $::env(DESIGN_NAME) $::env(POWER_ACTIVITY)

set out $::env(POWER_REPORT)
set file [open $out w]
puts $file "$::env(DESIGN_NAME) 1_synth.odb before placement, pin capacitance only,\
  activity of $::env(POWER_SOURCE)"
close $file
foreach scene $::env(CORNERS) {
  set file [open $out a]
  puts $file "\ncorner $scene"
  close $file
  report_power -scene $scene -digits 4 >> $out
}
set file [open $out a]
puts $file ""
close $file
report_activity_annotation >> $out

# gated clocks: activity of each gate output and of the clock pin of one flop behind it
proc first_flop_clock {net} {
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    switch -glob [[$inst getMaster] getName] {
      DFF* { return "[$inst getName]/[[$iterm getMTerm] getName]" }
      BUF* - HB* {
        foreach output [$inst getITerms] {
          if {[$output isOutputSignal] && [$output getNet] != "NULL"} {
            set pin [first_flop_clock [$output getNet]]
            if {$pin != ""} {
              return $pin
            }
          }
        }
      }
    }
  }
  return ""
}

set block [ord::get_db_block]
set file [open $out a]
puts $file "\nclock gate outputs, activity per cycle and origin, then one flop clock pin behind it"
set gates 0
set gate_sum 0.0
set flop_sum 0.0
foreach inst [$block getInsts] {
  if {![string match ICG* [[$inst getMaster] getName]]} {
    continue
  }
  set name [$inst getName]
  set gclk [get_pins -of_objects [get_cells $name] -filter "direction == output"]
  lassign [get_property $gclk activity] density duty origin
  set gate_activity [expr {$density * $period * 1e-12}]
  set flop_pin [first_flop_clock [[$inst findITerm GCLK] getNet]]
  set flop_activity 0.0
  set flop_origin none
  if {$flop_pin != ""} {
    lassign [get_property [get_pins $flop_pin] activity] density duty flop_origin
    set flop_activity [expr {$density * $period * 1e-12}]
  }
  puts $file [format "%-60s %6.3f %-11s %6.3f %s" $name $gate_activity $origin $flop_activity \
    $flop_origin]
  incr gates
  set gate_sum [expr {$gate_sum + $gate_activity}]
  set flop_sum [expr {$flop_sum + $flop_activity}]
}
if {$gates > 0} {
  puts $file [format "mean over %d gates: output %.3f, flop clock pin %.3f" $gates \
    [expr {$gate_sum / $gates}] [expr {$flop_sum / $gates}]]
}
close $file
