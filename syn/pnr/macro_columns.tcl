# Columns of register-file macros, each macro with its pin edge facing the standard cells.
# The register files have their pins on one side edge, on M4, with their own M4 supply rails
# starting 0.048 um (128x64) or 0.096 um (64x64, 32x46) inside that edge. A via from M5 onto a
# pin, or onto a wire run inward from it, breaks the M4 spacing to those rails, so every pin
# column is placed halfway between two M5 tracks, clear of the M5 straps, and M5 is blocked
# over it. The pins are then reached on M4 from outside the macro.

namespace eval macro_columns {
  # distances in microns, the straps being those of the platform grid on M5
  variable edge_gap 10.0
  variable back_gap 1.0
  variable strap_start 0.24
  variable strap_span 0.312
  variable strap_pitch 5.4
  variable strap_clearance 1.0
  variable via_block_outside 0.04
  variable via_block_inside 0.13
}

proc macro_columns::microns {value} {
  return [expr {round($value * [[ord::get_db_block] getDbUnitsPerMicron])}]
}

proc macro_columns::track_grid {layer_name axis} {
  set layer [[[ord::get_db] getTech] findLayer $layer_name]
  set grid [[ord::get_db_block] findTrackGrid $layer]
  if {$axis eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

# first track at or beyond value, in the given direction, at a given offset from the track
proc macro_columns::snap {value origin pitch offset direction} {
  set steps [expr {double($value - $origin - $offset) / $pitch}]
  if {$direction < 0} {
    set steps [expr {int(floor($steps))}]
  } else {
    set steps [expr {int(ceil($steps))}]
  }
  return [expr {$origin + $offset + $steps * $pitch}]
}

# moves a pin edge in the given direction until the nearest M5 strap pair is clear of it
proc macro_columns::clear_of_straps {edge direction origin pitch low high} {
  set phase [expr {($edge - $origin) % $pitch}]
  if {$phase >= $low && $phase <= $high} {
    return $edge
  }
  if {$direction < 0} {
    if {$phase > $high} {
      return [expr {$edge - ($phase - $high)}]
    }
    return [expr {$edge - $phase - ($pitch - $high)}]
  }
  if {$phase < $low} {
    return [expr {$edge + ($low - $phase)}]
  }
  return [expr {$edge + ($pitch - $phase) + $low}]
}

# pin centre in the master, from its first signal pin
proc macro_columns::pin_centre {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
    return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
  }
}

# Places every macro of the block. Each column is a position (left, inner_left, inner_right or
# right) and a list of regular expressions, each in braces, for the instance names that it
# holds. Left and inner_right columns face right, the others face left. A macro that no column
# names stops the script.
proc macro_columns::place {columns} {
  variable edge_gap
  variable back_gap
  variable strap_start
  variable strap_span
  variable strap_pitch
  variable strap_clearance
  variable via_block_outside
  variable via_block_inside

  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set m5 [[[ord::get_db] getTech] findLayer M5]

  # macros by column, in name order
  set members [dict create]
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set name [$inst getName]
    set found 0
    foreach {position patterns} $columns {
      foreach pattern $patterns {
        if {[regexp -- $pattern $name]} {
          dict lappend members $position $name
          set found 1
          break
        }
      }
      if {$found} {
        break
      }
    }
    if {!$found} {
      error "macro_columns: no column for macro $name"
    }
  }

  lassign [track_grid M5 x] m5_origin m5_pitch
  lassign [track_grid M4 y] m4_origin m4_pitch
  set strap_origin [expr {[$core xMin] + [microns $strap_start]}]
  set straps [list $strap_origin [microns $strap_pitch] [microns [expr {$strap_span + $strap_clearance}]] \
    [microns [expr {$strap_pitch - $strap_clearance}]]]
  set middle [expr {([$core xMin] + [$core xMax]) / 2}]

  foreach {position patterns} $columns {
    if {![dict exists $members $position]} {
      error "macro_columns: no macros for column $position"
    }
    set names [lsort -dictionary [dict get $members $position]]

    # widest macro of the column, and the height of all of them
    set width 0
    set total_height 0
    foreach name $names {
      set master [[$block findInst $name] getMaster]
      set width [expr {max($width, [$master getWidth])}]
      set total_height [expr {$total_height + [$master getHeight]}]
    }
    set pin_x [lindex [pin_centre [[$block findInst [lindex $names 0]] getMaster]] 0]

    # pin edge moved towards the cells, clear of the straps, pins between two M5 tracks
    switch -- $position {
      left {
        set orientation MY
        set edge [expr {[$core xMin] + [microns $edge_gap] + $width}]
      }
      inner_left {
        set orientation R0
        set edge [expr {$middle - [microns [expr {$back_gap / 2}]] - $width}]
      }
      inner_right {
        set orientation MY
        set edge [expr {$middle + [microns [expr {$back_gap / 2}]] + $width}]
      }
      right {
        set orientation R0
        set edge [expr {[$core xMax] - [microns $edge_gap] - $width}]
      }
      default {
        error "macro_columns: unknown column position $position"
      }
    }
    if {$orientation eq "R0"} {
      set direction -1
      set edge [clear_of_straps $edge $direction {*}$straps]
      set pin_column [snap [expr {$edge + $pin_x}] $m5_origin $m5_pitch [expr {$m5_pitch / 2}] $direction]
      set pin_edge [expr {$pin_column - $pin_x}]
      set no_vias [list [expr {$pin_edge - [microns $via_block_outside]}] \
        [expr {$pin_edge + [microns $via_block_inside]}]]
    } else {
      set direction 1
      set edge [clear_of_straps $edge $direction {*}$straps]
      set pin_column [snap [expr {$edge - $pin_x}] $m5_origin $m5_pitch [expr {$m5_pitch / 2}] $direction]
      set pin_edge [expr {$pin_column + $pin_x}]
      set no_vias [list [expr {$pin_edge - [microns $via_block_inside]}] \
        [expr {$pin_edge + [microns $via_block_outside]}]]
    }

    # spread evenly over the core height, pins on M4 tracks
    set count [llength $names]
    set gap [expr {([$core yMax] - [$core yMin] - $total_height) / $count}]
    if {$gap < [microns 1.0]} {
      error "macro_columns: column $position is taller than the core"
    }
    set y [expr {[$core yMin] + $gap / 2}]
    foreach name $names {
      set inst [$block findInst $name]
      set master [$inst getMaster]
      set pin_y [lindex [pin_centre $master] 1]
      set height [$master getHeight]
      set place_y [expr {[snap [expr {$y + $pin_y}] $m4_origin $m4_pitch 0 -1] - $pin_y}]
      if {$orientation eq "R0"} {
        set place_x $pin_edge
      } else {
        set place_x [expr {$pin_edge - [$master getWidth]}]
      }
      place_macro -macro_name $name -location [list [expr {double($place_x) / $dbu}] \
        [expr {double($place_y) / $dbu}]] -orientation $orientation -exact
      $inst setPlacementStatus LOCKED
      odb::dbObstruction_create $block $m5 [lindex $no_vias 0] $place_y [lindex $no_vias 1] \
        [expr {$place_y + $height}]
      set y [expr {$y + $height + $gap}]
    }
  }
}
