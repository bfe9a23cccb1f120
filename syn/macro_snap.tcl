# Line each macro up with the routing tracks beside the edge that carries its pins. The register
# file pins are 24 nm deep with the macro's M4 supply rails 24 nm behind them, so the M4 cover of a
# via dropped onto a pin comes too close to the rails, and the router can't clear that spacing
# error. Each macro is unmirrored in y, its pins are put on M4 tracks, and it is moved sideways to
# where the nearest M3 and M5 tracks cover the pin with vias that end within it.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set pin_layer [$tech findLayer M4]
set track_y [[$block findTrackGrid $pin_layer] getGridY]
set track_y_origin [lindex $track_y 0]
set track_y_pitch [expr {[lindex $track_y 1] - $track_y_origin}]
set pin_depth 24
set rail_gap 24
set access {}
foreach name {M3 M5} {
  set layer [$tech findLayer $name]
  set grid [[$block findTrackGrid $layer] getGridX]
  set cover 0
  foreach via [$tech getVias] {
    if { ![$via isDefault] } {
      continue
    }
    if { [$via getTopLayer] ne $pin_layer && [$via getBottomLayer] ne $pin_layer } {
      continue
    }
    if { [$via getTopLayer] ne $layer && [$via getBottomLayer] ne $layer } {
      continue
    }
    foreach box [$via getBoxes] {
      if { [$box getTechLayer] eq $pin_layer } {
        set cover [expr {max($cover, [$box xMax])}]
      }
    }
  }
  lappend access [list [lindex $grid 0] [expr {[lindex $grid 1] - [lindex $grid 0]}] $cover]
}

# on each layer a via that covers part of the pin and ends within it, and none that ends between
# the pin and the rails
proc reaches_pin { edge side access depth gap } {
  foreach layer_access $access {
    lassign $layer_access origin pitch cover
    set found 0
    for {set offset [expr {-$cover}]} {$offset < $depth + $gap} {incr offset} {
      set track [expr {$edge - $side * $offset}]
      if { ($track - $origin) % $pitch != 0 } {
        continue
      }
      set cover_end [expr {$offset + $cover}]
      if { $cover_end > 0 && $cover_end <= $depth } {
        set found 1
      } elseif { $cover_end > $depth && $cover_end < $depth + $gap } {
        return 0
      }
    }
    if { !$found } {
      return 0
    }
  }
  return 1
}

set unmirrored {MX R0 R180 MY}

proc snap_delta { position origin pitch } {
  set delta [expr {($origin - $position) % $pitch}]
  if { $delta > $pitch / 2 } {
    set delta [expr {$delta - $pitch}]
  }
  return $delta
}

proc signal_pins { inst } {
  set boxes {}
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] ni {POWER GROUND} } {
      lappend boxes [$iterm getBBox]
    }
  }
  return $boxes
}

proc move_by { inst dx dy } {
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
}

set moved 0
set turned 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] || [llength [signal_pins $inst]] == 0 } {
    continue
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED

  # mirror back in y, in place
  if { [dict exists $unmirrored [$inst getOrient]] } {
    set bbox [$inst getBBox]
    set old_x [$bbox xMin]
    set old_y [$bbox yMin]
    $inst setOrient [dict get $unmirrored [$inst getOrient]]
    set bbox [$inst getBBox]
    move_by $inst [expr {$old_x - [$bbox xMin]}] [expr {$old_y - [$bbox yMin]}]
    incr turned
  }

  # pins onto M4 tracks
  set pin_box [lindex [signal_pins $inst] 0]
  set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set delta_y [snap_delta $pin_y $track_y_origin $track_y_pitch]

  # an M5 track just outside the pin edge
  set bbox [$inst getBBox]
  set pin_min ""
  set pin_max ""
  foreach pin_box [signal_pins $inst] {
    if { $pin_min eq "" || [$pin_box xMin] < $pin_min } {
      set pin_min [$pin_box xMin]
    }
    if { $pin_max eq "" || [$pin_box xMax] > $pin_max } {
      set pin_max [$pin_box xMax]
    }
  }
  set delta_x 0
  if { $pin_min == [$bbox xMin] && $pin_max < [$bbox xMax] } {
    set edge [$bbox xMin]
    set side -1
  } elseif { $pin_max == [$bbox xMax] && $pin_min > [$bbox xMin] } {
    set edge [$bbox xMax]
    set side 1
  } else {
    set side 0
  }
  if { $side != 0 } {
    for {set step 0} {$step < 200} {incr step} {
      if { [reaches_pin [expr {$edge + $step}] $side $access $pin_depth $rail_gap] } {
        set delta_x $step
        break
      }
      if { [reaches_pin [expr {$edge - $step}] $side $access $pin_depth $rail_gap] } {
        set delta_x [expr {-$step}]
        break
      }
    }
  }

  if { $delta_x != 0 || $delta_y != 0 } {
    move_by $inst $delta_x $delta_y
    incr moved
  }
  $inst setPlacementStatus $status
}
puts "macros lined up with the tracks: $moved moved, $turned unmirrored in y, access $access"
