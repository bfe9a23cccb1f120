# Shift each macro sideways, by under half a track, so that an M5 track passes just outside the
# edge that carries its pins. The register file pins are 24 nm deep with the macro's M4 supply
# rails 24 nm behind them, so a via dropped onto the pin itself leaves its M4 cover too close to
# the rail, and the router can't clear that spacing error.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set via_layer [$tech findLayer M5]
set track_x [[$block findTrackGrid $via_layer] getGridX]
set track_origin [lindex $track_x 0]
set track_pitch [expr {[lindex $track_x 1] - $track_origin}]
set half_cut [expr {[$via_layer getWidth] / 2}]

proc snap_delta { edge_x target_offset origin pitch } {
  set delta [expr {($origin - $target_offset - $edge_x) % $pitch}]
  if { $delta > $pitch / 2 } {
    set delta [expr {$delta - $pitch}]
  }
  return $delta
}

set moved 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # pin side
  set bbox [$inst getBBox]
  set pin_min ""
  set pin_max ""
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    set pin_box [$iterm getBBox]
    if { $pin_min eq "" || [$pin_box xMin] < $pin_min } {
      set pin_min [$pin_box xMin]
    }
    if { $pin_max eq "" || [$pin_box xMax] > $pin_max } {
      set pin_max [$pin_box xMax]
    }
  }
  if { $pin_min eq "" } {
    continue
  }
  if { $pin_min == [$bbox xMin] && $pin_max < [$bbox xMax] } {
    set delta [snap_delta [$bbox xMin] [expr {-$half_cut}] $track_origin $track_pitch]
  } elseif { $pin_max == [$bbox xMax] && $pin_min > [$bbox xMin] } {
    set delta [snap_delta [$bbox xMax] $half_cut $track_origin $track_pitch]
  } else {
    continue
  }
  if { $delta == 0 } {
    continue
  }

  # shift
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $delta}] $y
  $inst setPlacementStatus $status
  incr moved
}
puts "macro pin edges put beside an M5 track: $moved macros moved"
