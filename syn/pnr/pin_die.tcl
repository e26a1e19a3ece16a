read_db $::env(RESULTS_DIR)/1_synth.odb
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set design $::env(DESIGN_NAME)

# the place count below assumes the default spacing and corner keep-out of place_pins
if {[string trim [expr {[info exists ::env(PLACE_PINS_ARGS)] ? $::env(PLACE_PINS_ARGS) : ""}]] ne ""} {
  puts "pin die: PLACE_PINS_ARGS is set, the place count does not model it"
  exit 1
}
if {[llength $::env(CORE_MARGIN)] != 1 || $::env(CORE_ASPECT_RATIO) != 1.0} {
  puts "pin die: needs one CORE_MARGIN and CORE_ASPECT_RATIO 1"
  exit 1
}
set margin $::env(CORE_MARGIN)
set utilization [expr {$::env(CORE_UTILIZATION_BASE) / 100.0}]
set spare [expr {$::env(PIN_SPARE) / 100.0}]

# port bits, supply pins excluded as in place_pins
set bits 0
foreach bterm [$block getBTerms] {
  if {[lsearch {POWER GROUND} [$bterm getSigType]] < 0} {
    incr bits
  }
}

# cell and macro area as initialize_floorplan sums it
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# place_pins puts a pin on every second track of each edge and keeps up to 1 um
# from each corner
set pitch_h [expr {double([[$tech findLayer $::env(IO_PLACER_H)] getPitch]) / $dbu}]
set pitch_v [expr {double([[$tech findLayer $::env(IO_PLACER_V)] getPitch]) / $dbu}]
set corner 1.0

proc places {side} {
  global pitch_h pitch_v corner
  set edge [expr {$side - 2 * $corner}]
  return [expr {2 * int(floor($edge / (2 * $pitch_h))) + 2 * int(floor($edge / (2 * $pitch_v)))}]
}

# die of initialize_floorplan -utilization, square
set util_side [expr {sqrt($area / $utilization) + 2 * $margin}]
set needed [expr {int(ceil($bits * (1.0 + $spare)))}]

set out [open $::env(PIN_DIE_FILE) w]
puts $out "# written by syn/pnr/pin_die.tcl from 1_synth.odb"
puts $out [format "# %s: %d port bits, %d places needed with %.0f%% spare" \
  $design $bits $needed [expr {$spare * 100}]]
puts $out [format "# die sized by utilization: %.1f um a side, %d places" \
  $util_side [places $util_side]]

if {[places $util_side] >= $needed} {
  set summary [format "pin die: %s, %d port bits, %d places needed, utilization die %.1f um\
    with %d places, kept" $design $bits $needed $util_side [places $util_side]]
} else {
  set side [expr {int(ceil($util_side))}]
  while {[places $side] < $needed} {
    incr side
  }
  set core_side [expr {$side - 2 * $margin}]
  set grown [expr {100.0 * $area / ($core_side * $core_side)}]
  puts $out [format "# grown die: %d um a side, %d places, utilization %.1f%%" \
    $side [places $side] $grown]
  puts $out "PIN_DIE_AREA = 0 0 $side $side"
  puts $out "PIN_CORE_AREA = $margin $margin [expr {$side - $margin}] [expr {$side - $margin}]"
  set summary [format "pin die: %s, %d port bits, %d places needed, utilization die %.1f um\
    with %d places, grown to %d um with %d places, utilization %.1f%%" \
    $design $bits $needed $util_side [places $util_side] $side [places $side] $grown]
}
close $out
puts $summary
