# Line each macro up with the routing tracks beside the edge that carries its pins. The register
# file pins are 24 nm deep with the macro's M4 supply rails 24 nm behind them, so the M4 cover of a
# via dropped onto a pin comes too close to the rails, and the router can't clear that spacing
# error. Each macro is unmirrored in y, its pins are put on M4 tracks, and it is moved sideways
# until the nearest M3 and M5 tracks run just outside its pin edge, the places where the router
# reached the pins without errors.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set pin_layer [$tech findLayer M4]
set track_y [[$block findTrackGrid $pin_layer] getGridY]
set track_y_origin [lindex $track_y 0]
set track_y_pitch [expr {[lindex $track_y 1] - $track_y_origin}]
# the M5 track half a wire width outside the pin edge, and an M3 track at most that far out
set access {}
foreach {name nearest} {M3 1 M5 0} {
  set layer [$tech findLayer $name]
  set grid [[$block findTrackGrid $layer] getGridX]
  set half_width [expr {[$layer getWidth] / 2}]
  lappend access [list [lindex $grid 0] [expr {[lindex $grid 1] - [lindex $grid 0]}] \
                    [expr {$nearest ? 1 : $half_width}] $half_width]
}

proc reaches_pin { edge side access } {
  foreach layer_access $access {
    lassign $layer_access origin pitch nearest farthest
    set found 0
    for {set offset $nearest} {$offset <= $farthest} {incr offset} {
      if { ($edge + $side * $offset - $origin) % $pitch == 0 } {
        set found 1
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

  # M3 and M5 tracks beside the pin edge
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
      if { [reaches_pin [expr {$edge + $step}] $side $access] } {
        set delta_x $step
        break
      }
      if { [reaches_pin [expr {$edge - $step}] $side $access] } {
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
