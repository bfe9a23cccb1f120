# asap7 times are in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are timed against a virtual copy of the clock whose source latency stands for the clock
# tree of the neighbouring unit, which launches every input and captures every output. Against the
# ideal clock the port paths would see no tree while the registers behind them see all of it, and
# hold repair would pad every input with buffers.
set io_tree_latency 150
create_clock -name io_clk -period $clk_period
set_clock_latency -source $io_tree_latency [get_clocks io_clk]
set_clock_uncertainty 50 [get_clocks io_clk]

# the same tree on the unit's own clock until the tree is built and its delays are propagated
set_clock_latency $io_tree_latency [get_clocks clk]

# io budget: 40% of the cycle outside the unit, at least 20 ps of hold margin
set io_inputs [all_inputs -no_clocks]
set io_outputs [all_outputs]
set_input_delay -clock io_clk -max [expr {0.4 * $clk_period}] $io_inputs
set_input_delay -clock io_clk -min 20 $io_inputs
set_output_delay -clock io_clk -max [expr {0.4 * $clk_period}] $io_outputs
set_output_delay -clock io_clk -min 20 $io_outputs

# The reset of every unit comes from the top's reset synchronizer, which releases it on a clock
# edge, so only its assertion is asynchronous. Its release is not timed here because the net is
# not buffered before placement.
set_false_path -from [get_ports rst_n]
