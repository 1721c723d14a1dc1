# Macro columns at the left and right core edges, pin edge toward the logic

# The ASAP7 RAM macros have all their signal pins on M4 along one short edge,
# at three M4 tracks apart. When the macro placer sets two of them with those
# edges facing each other, every pin of both fights for the same channel, and
# the router leaves shorts along the pins. So we stack the macros against the
# left and right core edges instead, each turned so that its pins face the
# standard cells, and leave the rest of the core to the logic.

set block [ord::get_db_block]
set core [$block getCoreArea]

# Locations on a 2.16 um grid, a multiple of both the M4 pitch (0.048 um)
# and the row height (0.27 um), so that every pin sits on an M4 track
set grid [ord::microns_to_dbu 2.16]
proc grid_up {value grid} {
  return [expr {(($value + $grid - 1) / $grid) * $grid}]
}
proc grid_down {value grid} {
  return [expr {($value / $grid) * $grid}]
}

# Mean x of the master's signal pin centres
proc pin_centre {master} {
  set sum 0
  set count 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$mterm getBBox]
    incr sum [expr {([$box xMin] + [$box xMax]) / 2}]
    incr count
  }
  if {$count == 0} {
    return 0
  }
  return [expr {$sum / $count}]
}

# The router drops a via straight onto a pin that lies on an M5 track
# (x = 0.012 um + k * 0.048 um), and that via's M4 landing comes too close to
# the power stripe that runs 0.024 um inside the pin edge. Every pin is
# therefore set 0.032 um past an M5 track, where the router first runs out on
# M4 and stays clear of the stripe.
set m5_pitch [ord::microns_to_dbu 0.048]
set pin_phase [ord::microns_to_dbu 0.044]
proc pin_shift {pin_x pitch phase} {
  return [expr {(($phase - $pin_x) % $pitch + $pitch) % $pitch}]
}

# Largest macros first, so that the two columns come out even
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list $inst [[$inst getMaster] getHeight]]
  }
}
set macros [lsort -integer -decreasing -index 1 $macros]

# Grouped order
# With MACRO_EDGE_GROUPS=1 the macros are sorted by the indices in their
# names, innermost first, and the left side takes the first half. The RAM
# wrapper names a tile g_row[r].g_col[c], and the tiles of one column share
# their write data and read multiplexer, so a column stays on one side
# instead of alternating across the core. MACRO_EDGE_PARTS=N splits the core
# into N parts side by side, each with its own left and right columns and
# an equal share of the sorted macros, so that each part's logic lies
# between its own two columns.
proc name_key {name} {
  set key {}
  foreach {match index} [regexp -all -inline {\[([0-9]+)\\?\]} $name] {
    set key [linsert $key 0 [format %06d $index]]
  }
  return [join $key .]
}
proc env_number {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}
set parts [env_number MACRO_EDGE_PARTS 1]
set grouped [expr {[env_number MACRO_EDGE_GROUPS 0] || $parts > 1}]
if {$grouped} {
  set keyed {}
  foreach entry $macros {
    lappend keyed [list [lindex $entry 0] [lindex $entry 1] [name_key [[lindex $entry 0] getName]]]
  }
  set macros [lsort -dictionary -index 2 $keyed]
}

# A side that runs out of height starts a new column further in. Its back
# faces the pins of the column outside it across a channel that the router
# crosses above the macros, whose obstructions stop at M4. The channel is
# narrower than the two row halos, so that it holds no short row without taps.
proc place_columns {macros x_min x_max grouped} {
  global core grid m5_pitch pin_phase
  set gap $grid
  set channel [expr {3 * $grid}]
  set bottom [grid_up [$core yMin] $grid]
  set left_x [grid_up $x_min $grid]
  set left_y $bottom
  set left_width 0
  set left_columns 0
  set right_edge $x_max
  set right_y $bottom
  set right_width 0
  set right_columns 0
  set column_height [expr {[$core yMax] - $bottom}]
  set left_count [expr {([llength $macros] + 1) / 2}]
  set placed 0
  foreach entry $macros {
    set inst [lindex $entry 0]
    set master [$inst getMaster]
    set width [$master getWidth]
    set height [$master getHeight]
    set centre [pin_centre $master]
    set left_pins [expr {$centre < $width / 2}]

    # Left side when it holds less, else right
    set left_level [expr {$left_columns * $column_height + $left_y}]
    set right_level [expr {$right_columns * $column_height + $right_y}]
    set left [expr {$left_level <= $right_level}]
    if {$grouped} {
      set left [expr {$placed < $left_count}]
    }
    incr placed
    if {$left && $left_y + $height > [$core yMax]} {
      set left_x [grid_up [expr {$left_x + $left_width + $channel}] $grid]
      set left_y $bottom
      set left_width 0
      incr left_columns
    } elseif {!$left && $right_y + $height > [$core yMax]} {
      set right_edge [expr {$right_edge - $right_width - $channel}]
      set right_y $bottom
      set right_width 0
      incr right_columns
    }
    if {$left} {
      set x $left_x
      set y $left_y
      set orient [expr {$left_pins ? "MY" : "R0"}]
      set left_y [grid_up [expr {$y + $height + $gap}] $grid]
      set left_width [expr {max($left_width, $width)}]
    } else {
      set x [grid_down [expr {$right_edge - $width}] $grid]
      set y $right_y
      set orient [expr {$left_pins ? "R0" : "MY"}]
      set right_y [grid_up [expr {$y + $height + $gap}] $grid]
      set right_width [expr {max($right_width, $right_edge - $x)}]
    }
    set pin_x [expr {$orient eq "R0" ? $x + $centre : $x + $width - $centre}]
    set shift [pin_shift $pin_x $m5_pitch $pin_phase]
    if {$x + $width + $shift > ($left ? $x_max : $right_edge)} {
      set shift [expr {$shift - $m5_pitch}]
    }
    set x [expr {$x + $shift}]
    if {$y + $height > [$core yMax]} {
      error "macro [$inst getName] does not fit in its column"
    }
    if {$left_x + $left_width + $channel > $right_edge - $right_width} {
      error "macro [$inst getName]: the left and right columns meet"
    }

    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    puts [format "macro %s at %.3f %.3f %s" [$inst getName] \
      [ord::dbu_to_microns $x] [ord::dbu_to_microns $y] $orient]
  }
}

# Parts side by side, each with an equal share of the macros
set count [llength $macros]
set part_width [expr {([$core xMax] - [$core xMin]) / $parts}]
for {set part 0} {$part < $parts} {incr part} {
  set first [expr {$part * $count / $parts}]
  set last [expr {($part + 1) * $count / $parts - 1}]
  set x_min [expr {[$core xMin] + $part * $part_width}]
  set x_max [expr {$part == $parts - 1 ? [$core xMax] : $x_min + $part_width}]
  place_columns [lrange $macros $first $last] $x_min $x_max $grouped
}
