# Line each macro up with the routing tracks beside the edge that carries its pins. The register
# file pins are 24 nm deep with the macro's M4 supply rails 24 nm behind them, and the router left
# spacing errors at these pins in two cases: a via dropped onto the pin itself, whose M4 cover
# comes too close to the rails, and a macro mirrored in y, whose rails then sit half a pitch off
# the M4 tracks. Each macro is unmirrored in y, moved by under half a pitch so that its pins sit
# on M4 tracks, and moved sideways so that an M5 track passes just outside its pin edge.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set pin_layer [$tech findLayer M4]
set via_layer [$tech findLayer M5]
set track_y [[$block findTrackGrid $pin_layer] getGridY]
set track_y_origin [lindex $track_y 0]
set track_y_pitch [expr {[lindex $track_y 1] - $track_y_origin}]
set track_x [[$block findTrackGrid $via_layer] getGridX]
set track_x_origin [lindex $track_x 0]
set track_x_pitch [expr {[lindex $track_x 1] - $track_x_origin}]
set half_width [expr {[$via_layer getWidth] / 2}]
set unmirrored {MX R0 R180 MY}

proc snap_delta { position target_offset origin pitch } {
  set delta [expr {($origin - $target_offset - $position) % $pitch}]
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
  set delta_y [snap_delta $pin_y 0 $track_y_origin $track_y_pitch]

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
    set delta_x [snap_delta [$bbox xMin] [expr {-$half_width}] $track_x_origin $track_x_pitch]
  } elseif { $pin_max == [$bbox xMax] && $pin_min > [$bbox xMin] } {
    set delta_x [snap_delta [$bbox xMax] $half_width $track_x_origin $track_x_pitch]
  }

  if { $delta_x != 0 || $delta_y != 0 } {
    move_by $inst $delta_x $delta_y
    incr moved
  }
  $inst setPlacementStatus $status
}
puts "macros lined up with the tracks: $moved moved, $turned unmirrored in y"
