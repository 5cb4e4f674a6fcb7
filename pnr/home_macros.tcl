# Home state cache macros in two columns of back-to-back pairs

# Every signal pin of fakeregfile_128x64 is on M4 along its left edge. Each
# pair puts one macro at R0 and its neighbour at MY, so both pin edges face
# open rows. Packed by the macro placer, the home kept over a thousand
# route faults at its macros' pin edges, most of them at macros whose pins
# lay on M5 tracks, and one of those faced another macro 2.2 um away.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

proc macros_matching {pattern} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [regexp $pattern [$inst getName]]} {
      lappend names [$inst getName]
    }
  }
  return [lsort $names]
}

proc snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

proc place_column {names center_x core_bottom core_height} {
  set width 8.36
  set height 33.6
  set gap 1.44
  set pairs [expr {([llength $names] + 1) / 2}]
  set column_height [expr {$pairs * $height + ($pairs - 1) * $gap}]

  # Pins sit on M4 tracks and half an M5 pitch off the M5 tracks. With them
  # right under M5 tracks, the router's first passes left many more spacing
  # faults between the pin wires and the macro's M4 supply rails, which run
  # 0.024 um from the pins. The backs of a pair are 0.104 um apart, more
  # than the M1 to M3 spacing of the two macros' obstructions, which keeps
  # the second macro's pins off the M5 tracks as well.
  set left [expr {[snap [expr {$center_x - $width}] 0.144] + 0.024}]
  set y [snap [expr {$core_bottom + ($core_height - $column_height) / 2}] 0.048]
  foreach {first second} $names {
    place_macro -macro_name $first -location [list $left $y] -orientation R0 -exact
    if {$second ne ""} {
      place_macro -macro_name $second -location [list [expr {$left + $width + 0.104}] $y] -orientation MY -exact
    }
    set y [expr {$y + $height + $gap}]
  }
}

set first_column [concat [macros_matching {^u_state\.g_ways\\?\[0\\?\]\.}] [macros_matching {^u_state\.u_tags\.}]]
set second_column [macros_matching {^u_state\.g_ways\\?\[1\\?\]\.}]
if {[llength $first_column] != 10 || [llength $second_column] != 8} {
  error "home_macros.tcl: expected 10 and 8 state cache macros, found [llength $first_column] and [llength $second_column]"
}

place_column $first_column [expr {$core_left + $core_width / 3}] $core_bottom $core_height
place_column $second_column [expr {$core_left + 2 * $core_width / 3}] $core_bottom $core_height

# Keep them where they are when the macro placer runs
foreach name [concat $first_column $second_column] {
  [$block findInst $name] setPlacementStatus LOCKED
}
