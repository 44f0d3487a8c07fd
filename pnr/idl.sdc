# one clock at 533 MHz; times in picoseconds, the unit of the ASAP7 libraries
set clock_period 1875.0
create_clock -name clk -period $clock_period [get_ports clk]

# Each side of a border between units takes half of the period, so the output budget of one unit and
# the input budget of the next add up to one period. For hold, an input changes no sooner than 2% of
# the period after the edge and an output is held for 2% of it. After the clock tree is built the
# delays are taken from the clock pin of the flip-flop at the block's median insertion delay
# (pnr/io_timing.tcl), so the registers outside stand where a balanced chip clock puts them.
set late_delay [expr {0.50 * $clock_period}]
set early_delay [expr {0.02 * $clock_period}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $late_delay -clock clk $inputs
set_input_delay -min $early_delay -clock clk $inputs
set_output_delay -max $late_delay -clock clk [all_outputs]
set_output_delay -min [expr {-$early_delay}] -clock clk [all_outputs]

# A path from an input straight to an output has both budgets outside the block, so it is held to a
# quarter of the period inside. The whole design times it with the units on either side.
set_max_delay -ignore_clock_latency [expr {(1.0 + 0.25) * $clock_period}] -from $inputs -to [all_outputs]
set_min_delay -ignore_clock_latency 0.0 -from $inputs -to [all_outputs]

# The synchronous reset reaches every register through a buffer tree that is built at placement,
# so only data pins are timed before it. The clock tree step times the reset again.
set_false_path -from [get_ports rst_n]
