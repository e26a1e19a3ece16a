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
set cell_area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set area [expr {$area + $width * $height}]
  if {[$master isBlock]} {
    lappend macros [list $width $height]
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
  }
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

set needed [expr {int(ceil($bits * (1.0 + $spare)))}]
set out [open $::env(PIN_DIE_FILE) w]
puts $out "# written by syn/pnr/pin_die.tcl from 1_synth.odb"
puts $out [format "# %s: %d port bits, %d places needed with %.0f%% spare" \
  $design $bits $needed [expr {$spare * 100}]]

# Blocks of a parent already hold their own whitespace, so each takes its footprint widened by
# half a channel on every side, and only the parent's cells are spread at the utilization. The
# channel is at least the two halos that the macro placer keeps between neighbours.
set parent [expr {[info exists ::env(HT_BLOCK_NAMES)] && [string trim $::env(HT_BLOCK_NAMES)] ne ""}]
if {$parent} {
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  lassign $::env(MACRO_PLACE_CHANNEL) channel_x channel_y
  set space_x [expr {max($channel_x, 2.0 * $halo_x)}]
  set space_y [expr {max($channel_y, 2.0 * $halo_y)}]
  set macro_area 0.0
  set footprint 0.0
  set widest 0.0
  foreach macro $macros {
    lassign $macro width height
    set macro_area [expr {$macro_area + $width * $height}]
    set footprint [expr {$footprint + ($width + $space_x) * ($height + $space_y)}]
    set widest [expr {max($widest, $width + 2.0 * $halo_x, $height + 2.0 * $halo_y)}]
  }
  set core_side [expr {max(sqrt($footprint + $cell_area / $utilization), $widest)}]
  set size_side [expr {int(ceil($core_side + 2 * $margin))}]
  set free [expr {pow($size_side - 2 * $margin, 2) - $footprint}]
  puts $out [format "# %d macros of %.0f um2 take %.0f um2 with halo %s and channel %.1f %.1f um" \
    [llength $macros] $macro_area $footprint $::env(MACRO_PLACE_HALO) $space_x $space_y]
  puts $out [format "# die sized by blocks and cells: %d um a side, %d places, cells %.1f%% of\
    %.0f um2 left" $size_side [places $size_side] [expr {100.0 * $cell_area / $free}] $free]
} else {
  # die of initialize_floorplan -utilization, square
  set size_side [expr {sqrt($area / $utilization) + 2 * $margin}]
  puts $out [format "# die sized by utilization: %.1f um a side, %d places" \
    $size_side [places $size_side]]
}
set sized_side [expr {int(ceil($size_side))}]

if {!$parent && [places $size_side] >= $needed} {
  set summary [format "pin die: %s, %d port bits, %d places needed, utilization die %.1f um\
    with %d places, kept" $design $bits $needed $size_side [places $size_side]]
} else {
  set side $sized_side
  while {[places $side] < $needed} {
    incr side
  }
  set core_side [expr {$side - 2 * $margin}]
  set utilized [expr {100.0 * $area / ($core_side * $core_side)}]
  if {$side > $sized_side} {
    puts $out [format "# grown die: %d um a side, %d places, utilization %.1f%%" \
      $side [places $side] $utilized]
    set verdict "grown to"
  } else {
    puts $out [format "# utilization of the core with its macros %.1f%%" $utilized]
    set verdict "kept at"
  }
  puts $out "PIN_DIE_AREA = 0 0 $side $side"
  puts $out "PIN_CORE_AREA = $margin $margin [expr {$side - $margin}] [expr {$side - $margin}]"
  set summary [format "pin die: %s, %d port bits, %d places needed, %s die %.1f um\
    with %d places, %s %d um with %d places, utilization %.1f%%" \
    $design $bits $needed [expr {$parent ? "block" : "utilization"}] $size_side \
    [places $size_side] $verdict $side [places $side] $utilized]
}
close $out
puts $summary
