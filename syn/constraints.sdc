# asap7 times are in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are timed against the clock at one of the unit's own registers, which stands for the
# register at the far end in the neighbouring unit, so that every port check sees this unit's
# clock tree at each corner. A fixed virtual latency was longer than the tree at BC and shorter at WC.
set io_reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { ![get_property [get_cells -of_objects $pin] is_memory] } {
    set io_reference $pin
    break
  }
}
if { $io_reference eq {} } {
  error "constraints.sdc: no register that is not a memory macro to time the ports against"
}

# io budget: 40% of the cycle outside the unit, at least 20 ps of hold margin
set io_inputs [all_inputs -no_clocks]
set io_outputs [all_outputs]
set io_max [expr {0.4 * $clk_period}]
set_input_delay -clock clk -reference_pin $io_reference -max $io_max $io_inputs
set_input_delay -clock clk -reference_pin $io_reference -min 20 $io_inputs
set_output_delay -clock clk -reference_pin $io_reference -max $io_max $io_outputs
set_output_delay -clock clk -reference_pin $io_reference -min 20 $io_outputs

# The reset of every unit comes from the top's reset synchronizer, which releases it on a clock
# edge, so only its assertion is asynchronous. Its release is timed (recovery at WC, removal at BC)
# from the clock tree on, once placement has buffered the net: syn/reset_timing.tcl takes this
# exception away before the clock tree is built, and every later step reads the constraints that
# the clock tree step writes. Before that the unbuffered net of thousands of loads would only
# mislead synthesis and placement.
set_false_path -from [get_ports rst_n]
