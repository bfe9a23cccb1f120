# asap7 times are in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# io budget: 40% of the cycle outside the block, at least 20 ps hold margin
set io_ports_in [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $io_ports_in
set_input_delay -clock clk -min 20 $io_ports_in
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# the reset is released through en_rst_sync, so only its assertion path is asynchronous
set_false_path -from [get_ports rst_n]
