# Die size and pin layers of a layout unit from its port count
#
# A unit whose pins fit the die of CORE_UTILIZATION keeps it, with pins on M4
# and M5. A unit with more pins gets its pins on M4 to M7 and a coarser global
# placement grid, and a larger square die if that die is still too small.

# Pins on every second track, the place_pins default
set ::dct_pin_tracks 2
# Largest share of the slots that pins may take
set ::dct_pin_fill 0.8
# Edge kept free of pins at each corner by place_pins (um)
set ::dct_pin_corner 1.0
# Pin layers, horizontal then vertical
set ::dct_pin_layers_narrow {{M4} {M5}}
set ::dct_pin_layers_wide {{M4 M6} {M5 M7}}
# Global placement bins on a wide die. By default the placer takes bins of
# about four cells, up to 1024 x 1024, which costs seconds an iteration.
set ::dct_wide_bins 256

proc dct_signal_pins { } {
  set count 0
  foreach bterm [[ord::get_db_block] getBTerms] {
    if { [$bterm getSigType] ni {POWER GROUND} } {
      incr count
    }
  }
  return $count
}

# Slots on a die side of side_um (um) with the given layer pair
proc dct_pin_slots { side_um layers } {
  set tech [ord::get_db_tech]
  set dbu [$tech getDbUnitsPerMicron]
  set per_um 0.0
  foreach layer_name [concat {*}$layers] {
    set pitch [expr { double([[$tech findLayer $layer_name] getPitch]) / $dbu }]
    set per_um [expr { $per_um + 1.0 / ($::dct_pin_tracks * $pitch) }]
  }
  # Two edges for each direction, so four edges for the pair
  set edge [expr { $side_um - 2.0 * $::dct_pin_corner }]
  return [expr { int(2.0 * $edge * $per_um) }]
}

proc dct_needs_wide_pins { pins side_um } {
  set slots [dct_pin_slots $side_um $::dct_pin_layers_narrow]
  return [expr { $pins > $::dct_pin_fill * $slots }]
}

proc dct_size_die { } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  }
  set margin [lindex $::env(CORE_MARGIN) 0]
  set utilization $::env(CORE_UTILIZATION)
  set core_side [expr { sqrt(100.0 * $area / $utilization) }]
  set die_side [expr { $core_side + 2.0 * $margin }]
  set pins [dct_signal_pins]

  if { ![dct_needs_wide_pins $pins $die_side] } {
    puts "dct die: $pins pins fit a die of ${utilization}% utilization\
      ([format %.1f $die_side] um)"
    return
  }

  puts "dct die: $pins pins, [dct_pin_slots $die_side $::dct_pin_layers_narrow] slots on M4 and M5\
    of the [format %.1f $die_side] um die of ${utilization}% utilization"

  # Smallest side whose wide slots take the pins at the fill limit. A unit
  # with many cells may already have that room at its own utilization, and
  # then keeps its die and only moves its pins to the wide layers.
  set unit_slots [expr { [dct_pin_slots 1000.0 $::dct_pin_layers_wide] / 1000.0 }]
  set pin_side [expr { $pins / ($::dct_pin_fill * $unit_slots) + 2.0 * $::dct_pin_corner }]
  if { $pin_side <= $die_side } {
    puts "dct die: $pins pins fit the wide layers of the [format %.1f $die_side] um die"
    return
  }
  set die_side $pin_side
  set core_side [expr { $die_side - 2.0 * $margin }]
  set utilization [expr { floor(1.0e6 * $area / ($core_side * $core_side)) / 1.0e4 }]
  puts "dct die: $pins pins need a die of [format %.1f $die_side] um,\
    CORE_UTILIZATION $::env(CORE_UTILIZATION) becomes $utilization"
  set ::env(CORE_UTILIZATION) $utilization
}

proc dct_wide_die_settings { } {
  set die [[ord::get_db_block] getDieArea]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set side [expr { double(min([$die dx], [$die dy])) / $dbu }]
  set pins [dct_signal_pins]
  if { [dct_needs_wide_pins $pins $side] } {
    set ::env(IO_PLACER_H) [lindex $::dct_pin_layers_wide 0]
    set ::env(IO_PLACER_V) [lindex $::dct_pin_layers_wide 1]
    set gpl_args [expr { [info exists ::env(GLOBAL_PLACEMENT_ARGS)] ? $::env(GLOBAL_PLACEMENT_ARGS) : "" }]
    set ::env(GLOBAL_PLACEMENT_ARGS) [concat $gpl_args -bin_grid_count $::dct_wide_bins]
    puts "dct die: $pins pins on $::env(IO_PLACER_H) and $::env(IO_PLACER_V),\
      global placement with $::dct_wide_bins x $::dct_wide_bins bins"
  } else {
    puts "dct die: $pins pins on $::env(IO_PLACER_H) and $::env(IO_PLACER_V)"
  }
}

# Before the floorplan the die is still empty. Later steps only read the
# settings that apply to them.
if { [[[ord::get_db_block] getDieArea] area] == 0 } {
  dct_size_die
} else {
  dct_wide_die_settings
}
