# Repair hold at the memory macro inputs once more on the global routes, 50 ps beyond the margin
# of the other ends. Routing brought 99% of the long wires into the macro pins in up to 45 ps
# faster at BC than the global route estimate, against at most 11 to 31 ps between cells. The
# extra margin is set as hold uncertainty on the macro clock pins, on top of the clock's own
# 50 ps, and taken off again before the constraints are written.
set macro_clock_pins {}
foreach inst [get_cells *] {
  if { [get_property $inst is_memory] } {
    lappend macro_clock_pins {*}[get_pins -of_objects $inst -filter "is_clock"]
  }
}

if { [llength $macro_clock_pins] > 0 } {
  set_clock_uncertainty -hold [expr {50 + 50}] $macro_clock_pins
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
  unset_clock_uncertainty -hold $macro_clock_pins

  global_route -start_incremental
  set result [catch { detailed_placement } message]
  if { $result != 0 } {
    error "detailed placement after macro hold repair failed: $message"
  }
  global_route -end_incremental
  estimate_parasitics -global_routing
}
