# The register-file macros have their pins on one side edge, on M4, and their own M4 supply
# rails begin 0.048 um inside that edge. Where the router can drop a via from M5 onto a pin, or
# onto a wire that it runs inward from the pin, that M4 reaches into the macro and breaks the
# spacing to the rails and to the obstruction. Each macro is therefore placed with its pins
# halfway between two M5 tracks, and M5 is blocked over the pin column, so that every pin is
# reached by a wire on M4 from outside the macro.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# distances in microns, the straps being those of the platform grid on M5
set edge_gap 10.0
set back_gap 1.0
set strap_start 0.24
set strap_span 0.312
set strap_pitch 5.4
set strap_clearance 1.0
set via_block_outside 0.04
set via_block_inside 0.13

proc microns {value} {
  return [expr {round($value * [[ord::get_db_block] getDbUnitsPerMicron])}]
}

proc track_grid {layer_name axis} {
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
proc snap {value origin pitch offset direction} {
  set steps [expr {double($value - $origin - $offset) / $pitch}]
  if {$direction < 0} {
    set steps [expr {int(floor($steps))}]
  } else {
    set steps [expr {int(ceil($steps))}]
  }
  return [expr {$origin + $offset + $steps * $pitch}]
}

# moves a pin edge in the given direction until the nearest M5 strap pair is clear of it
proc clear_of_straps {edge direction origin pitch low high} {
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
proc pin_centre {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
    return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
  }
}

# macros by unit and buffer
set columns [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^(u_spad|u_twiddle)\..*g_buffer\\?\[(\d)\\?\]} $name -> unit buffer]} {
    error "macro_place.tcl: no column for macro $name"
  }
  dict lappend columns "$unit $buffer" $name
}

# Four columns, each with its pins facing standard cells: the twiddle tables on the left
# half, the scratchpad on the right, and the two inner columns back to back in the middle.
set m5 [[[ord::get_db] getTech] findLayer M5]
set master [[$block findInst [lindex [dict values $columns] 0 0]] getMaster]
set width [$master getWidth]
set height [$master getHeight]
lassign [pin_centre $master] pin_x pin_y
set middle [expr {([$core xMin] + [$core xMax]) / 2}]
set layout [list \
  "u_twiddle 0" MY [expr {[$core xMin] + [microns $edge_gap]}] \
  "u_twiddle 1" R0 [expr {$middle - [microns [expr {$back_gap / 2}]] - $width}] \
  "u_spad 0" MY [expr {$middle + [microns [expr {$back_gap / 2}]]}] \
  "u_spad 1" R0 [expr {[$core xMax] - [microns $edge_gap] - $width}]]

lassign [track_grid M5 x] m5_origin m5_pitch
set strap_origin [expr {[$core xMin] + [microns $strap_start]}]
set strap_low [microns [expr {$strap_span + $strap_clearance}]]
set strap_high [microns [expr {$strap_pitch - $strap_clearance}]]
set straps [list $strap_origin [microns $strap_pitch] $strap_low $strap_high]
lassign [track_grid M4 y] m4_origin m4_pitch

foreach {key orientation x} $layout {
  if {![dict exists $columns $key]} {
    error "macro_place.tcl: no macros for $key"
  }
  set names [lsort -dictionary [dict get $columns $key]]

  # pin edge moved towards the cells, clear of the straps, pins between two M5 tracks
  if {$orientation eq "R0"} {
    set direction -1
    set edge [clear_of_straps $x $direction {*}$straps]
    set centre [snap [expr {$edge + $pin_x}] $m5_origin $m5_pitch [expr {$m5_pitch / 2}] $direction]
    set x [expr {$centre - $pin_x}]
    set no_vias [list [expr {$x - [microns $via_block_outside]}] [expr {$x + [microns $via_block_inside]}]]
  } else {
    set direction 1
    set edge [clear_of_straps [expr {$x + $width}] $direction {*}$straps]
    set centre [snap [expr {$edge - $pin_x}] $m5_origin $m5_pitch [expr {$m5_pitch / 2}] $direction]
    set x [expr {$centre + $pin_x - $width}]
    set no_vias [list [expr {$x + $width - [microns $via_block_inside]}] \
      [expr {$x + $width + [microns $via_block_outside]}]]
  }

  # spread evenly over the core height, pins on M4 tracks
  set count [llength $names]
  set pitch [expr {([$core yMax] - [$core yMin]) / $count}]
  for {set index 0} {$index < $count} {incr index} {
    set y [expr {[$core yMin] + $index * $pitch + ($pitch - $height) / 2}]
    set y [expr {[snap [expr {$y + $pin_y}] $m4_origin $m4_pitch 0 -1] - $pin_y}]
    set name [lindex $names $index]
    place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation $orientation -exact
    [$block findInst $name] setPlacementStatus LOCKED

    odb::dbObstruction_create $block $m5 [lindex $no_vias 0] $y [lindex $no_vias 1] [expr {$y + $height}]
  }
}
