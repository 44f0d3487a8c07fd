# one clock at 533 MHz; times in picoseconds, the unit of the ASAP7 libraries
set clock_period 1875.0
create_clock -name clk -period $clock_period [get_ports clk]

# Every port but the clock has 20% of the period outside the block for setup. For hold, an input
# changes no sooner than 5% of the period after the edge and an output is held for 5% of it.
set late_delay [expr {0.20 * $clock_period}]
set early_delay [expr {0.05 * $clock_period}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $late_delay -clock clk $inputs
set_input_delay -min $early_delay -clock clk $inputs
set_output_delay -max $late_delay -clock clk [all_outputs]
set_output_delay -min [expr {-$early_delay}] -clock clk [all_outputs]

# The synchronous reset reaches every register through a buffer tree that is built at placement,
# so only data pins are timed before it. The clock tree step times the reset again.
set_false_path -from [get_ports rst_n]
