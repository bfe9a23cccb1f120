# asap7 times are in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# io budget: 40% of the cycle outside the unit, at least 20 ps of hold margin
set io_inputs [all_inputs -no_clocks]
set io_outputs [all_outputs]
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $io_inputs
set_input_delay -clock clk -min 20 $io_inputs
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] $io_outputs
set_output_delay -clock clk -min 20 $io_outputs

# The reset of every unit comes from the top's reset synchronizer, which releases it on a clock
# edge, so only its assertion is asynchronous. Its release is not timed here because the net is
# not buffered before placement.
set_false_path -from [get_ports rst_n]
