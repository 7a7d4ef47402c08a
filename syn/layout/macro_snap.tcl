# An M6 strap of pdn.tcl that lies across the lower or upper edge of a macro overlaps
# the macro's own M5 straps too little for a via. Each macro is therefore moved up or down
# by the least number of M4 track pitches, at most half a strap pitch, that takes both
# edges clear of the M6 strap pairs, as long as it stays inside the core and no closer to
# another macro than before. A macro with no such move stays, and the power grid step
# then reports its edge.

# M6 straps of pdn.tcl: centre of the first strap from the lower core edge, pitch, width
# and spacing of a strap pair, and the room kept for the via enclosure
set strap_offset 0.513
set strap_pitch 5.4
set strap_width 0.288
set strap_spacing 0.096
set strap_margin 0.1
set track_pitch 0.048

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_y [expr {[$core yMin] / double($dbu)}]
set band_low [expr {$strap_offset - $strap_width / 2.0 - $strap_margin}]
set band_high [expr {$strap_offset + $strap_spacing + 1.5 * $strap_width + $strap_margin}]

# the flow sources this file inside a procedure, so the helpers take every value they use
proc macro_edge_clear {y core_y pitch band_low band_high} {
  set phase [expr {fmod($y - $core_y, $pitch)}]
  if {$phase < 0} {
    set phase [expr {$phase + $pitch}]
  }
  return [expr {$phase < $band_low || $phase > $band_high}]
}

proc macro_gap {box other} {
  set dx [expr {max([$other xMin] - [$box xMax], [$box xMin] - [$other xMax])}]
  set dy [expr {max([$other yMin] - [$box yMax], [$box yMin] - [$other yMax])}]
  return [expr {max($dx, $dy)}]
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

# Where a macro's obstruction on the pin layer leaves its pin edge open, the router puts
# the pin's minimum-area patch on the +x side of the via, and on the 128 x 64 register
# file that patch reaches the supply pins 0.048 um inside the edge and shorts to them.
# Such a macro with its pins on the left edge is therefore mirrored in place so that
# they face right.
proc macro_pin_edge_open {master} {
  set pin_layers {}
  set pin_right 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        lappend pin_layers [[$box getTechLayer] getName]
        set pin_right [expr {max($pin_right, [$box xMax])}]
      }
    }
  }
  if {$pin_right * 2 > [$master getWidth]} {
    return 0
  }
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if {$layer ne "NULL" && [lsearch $pin_layers [$layer getName]] >= 0
        && [$box xMin] <= 0} {
      return 0
    }
  }
  return 1
}

# The router lands each such pin from an M5 track with a via whose M4 enclosure
# reaches 0.023 um to either side of the track. Where no track lies on the pin edge, the
# enclosure overhangs the inner end of the 0.024 um pin into the gap to the supply bars
# and breaks their spacing, so every such macro, once its pins face right, is moved left
# or right by the least amount that puts its right edge on an M5 track.
proc macro_track_shift {block edge layer_name} {
  set layer [[[$block getDataBase] getTech] findLayer $layer_name]
  set shift {}
  foreach x [[$block findTrackGrid $layer] getGridX] {
    set delta [expr {$x - $edge}]
    if {$shift eq {} || abs($delta) < abs($shift)} {
      set shift $delta
    }
  }
  return $shift
}

set macros_mirrored 0
foreach inst $macros {
  set orient [$inst getOrient]
  if {![macro_pin_edge_open [$inst getMaster]] || $orient ni {R0 MX MY R180}} {
    continue
  }
  set box [$inst getBBox]
  set x [$box xMin]
  set y [$box yMin]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  if {$orient in {R0 MX}} {
    $inst setOrient [expr {$orient eq "R0" ? "MY" : "R180"}]
    $inst setLocation $x $y
    puts "macro_snap: [$inst getName] mirrored to [$inst getOrient]"
    incr macros_mirrored
  }

  set shift [macro_track_shift $block [[$inst getBBox] xMax] M5]
  if {$x + $shift >= [$core xMin] && [[$inst getBBox] xMax] + $shift <= [$core xMax]} {
    $inst setLocation [expr {$x + $shift}] $y
    puts "macro_snap: [$inst getName] moved by [expr {$shift / double($dbu)}] um onto an M5 track"
  } else {
    puts "macro_snap: [$inst getName] pin edge stays off the M5 tracks"
  }
  $inst setPlacementStatus $status
}

set moved 0
set stuck 0
foreach inst $macros {
  set box [$inst getBBox]
  set low [expr {[$box yMin] / double($dbu)}]
  set high [expr {[$box yMax] / double($dbu)}]
  if {[macro_edge_clear $low $core_y $strap_pitch $band_low $band_high]
      && [macro_edge_clear $high $core_y $strap_pitch $band_low $band_high]} {
    continue
  }

  # the nearest gap to any other macro, which the move may not narrow
  set nearest {}
  foreach other $macros {
    if {$other ne $inst} {
      set gap [macro_gap $box [$other getBBox]]
      if {$nearest eq {} || $gap < $nearest} {
        set nearest $gap
      }
    }
  }

  set steps [expr {int($strap_pitch / 2.0 / $track_pitch)}]
  set shift {}
  for {set step 1} {$step <= $steps && $shift eq {}} {incr step} {
    foreach sign {1 -1} {
      set delta [expr {$sign * $step * round($track_pitch * $dbu)}]
      set new_low [expr {([$box yMin] + $delta) / double($dbu)}]
      set new_high [expr {([$box yMax] + $delta) / double($dbu)}]
      if {![macro_edge_clear $new_low $core_y $strap_pitch $band_low $band_high]
          || ![macro_edge_clear $new_high $core_y $strap_pitch $band_low $band_high]} {
        continue
      }
      if {[$box yMin] + $delta < [$core yMin] || [$box yMax] + $delta > [$core yMax]} {
        continue
      }
      set fits 1
      foreach other $macros {
        if {$other eq $inst} {
          continue
        }
        set ob [$other getBBox]
        set dx [expr {max([$ob xMin] - [$box xMax], [$box xMin] - [$ob xMax])}]
        set dy [expr {max([$ob yMin] - [$box yMax] - $delta, [$box yMin] + $delta - [$ob yMax])}]
        if {max($dx, $dy) < $nearest} {
          set fits 0
          break
        }
      }
      if {$fits} {
        set shift $delta
        break
      }
    }
  }

  if {$shift eq {}} {
    puts "macro_snap: [$inst getName] stays, no clear move"
    incr stuck
    continue
  }
  # the macro placer locks what it places
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation $x [expr {$y + $shift}]
  $inst setPlacementStatus $status
  incr moved
}
puts "macro_snap: moved $moved of [llength $macros] macros, $stuck left"
