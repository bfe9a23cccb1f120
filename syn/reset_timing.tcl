# Before the clock tree: placement has buffered the reset net, so its release is timed from here on
# like any other input (recovery at WC, removal at BC). The clock tree step writes the constraints
# without the exception, and routing and the final report read them.
set reset_port [get_ports rst_n]
if { [llength $reset_port] != 1 } {
  error "reset_timing.tcl: the unit has no port rst_n"
}
unset_path_exceptions -from $reset_port
