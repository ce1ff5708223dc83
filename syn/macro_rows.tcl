# Macro rows for the SRAM units, sourced by the flow's macro placement step

# The macros go in name order into two rows, along the bottom and the top of the core. Their
# signal pins are on one edge, so neighbours are paired to face each other across a channel
# of MACRO_CHANNEL um (MY then R0) and the pairs stand back to back. The channels and the
# band between the rows hold the standard cells.
set channel $::env(MACRO_CHANNEL)

# A macro's M4 power pins reach the platform grid only through the M5 stripes above them.
# Those come in VDD and VSS pairs 0.612 um wide, every 5.4 um from 0.3 um into the core.
# A macro narrower than that pitch (fakeram_512x8 is 4.18 um) is moved right until a pair
# lies at least half a micron inside its power pins, or the grid misses it (PDN-0233).
set stripe_offset 0.3
set stripe_pitch 5.4
set stripe_pair 0.612
set stripe_margin 0.548

set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set core [$block getCoreArea]
set core_left [expr { [$core xMin] / $dbu }]
set core_bottom [expr { [$core yMin] / $dbu }]
set core_right [expr { [$core xMax] / $dbu }]
set core_top [expr { [$core yMax] / $dbu }]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set row_size [expr { ([llength $macros] + 1) / 2 }]

proc stripe_aligned { x width } {
  global core_left stripe_offset stripe_pitch stripe_pair stripe_margin
  set stripe [expr { ceil(($x + $stripe_margin - $core_left - $stripe_offset) / $stripe_pitch) }]
  set stripe_x [expr { $core_left + $stripe_offset + $stripe * $stripe_pitch }]
  return [expr { max($x, $stripe_x + $stripe_pair + $stripe_margin - $width) }]
}

foreach {row first} [list bottom 0 top $row_size] {
  set x $core_left
  set index 0
  foreach entry [lrange $macros $first [expr { $first + $row_size - 1 }]] {
    lassign $entry name inst
    set master [$inst getMaster]
    set width [expr { [$master getWidth] / $dbu }]
    set height [expr { [$master getHeight] / $dbu }]

    # Pins to the right on the first of a pair, to the left on the second
    set facing_right [expr { $index % 2 == 0 }]
    if { !$facing_right } {
      set x [expr { $x + $channel }]
    }
    set x [stripe_aligned $x $width]
    if { $row eq "bottom" } {
      set y $core_bottom
      set orientation [expr { $facing_right ? "MY" : "R0" }]
    } else {
      set y [expr { $core_top - $height }]
      set orientation [expr { $facing_right ? "R180" : "MX" }]
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set x [expr { $x + $width }]
    incr index
  }
  puts "macro rows: $row row [format %.1f [expr { $x - $core_left }]] um of\
    [format %.1f [expr { $core_right - $core_left }]] um"
  if { $x > $core_right } {
    error "macro rows: the $row row needs [format %.1f [expr { $x - $core_left }]] um,\
      the core is [format %.1f [expr { $core_right - $core_left }]] um wide"
  }
}
