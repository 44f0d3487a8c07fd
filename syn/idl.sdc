# one clock at 533 MHz; times in picoseconds, the unit of the standard cell libraries
set clock_period 1875.0
set port_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# every port but the clock: 20% of the period outside the block on each side
set_input_delay $port_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $port_delay -clock clk [all_outputs]

# The synchronous reset is left untimed because its buffer tree is built at placement,
# which timing before placement cannot see.
set_false_path -from [get_ports rst_n]

# design rules, so that synthesis buffers wide fan-out instead of leaving it to placement
set_max_transition 250 [current_design]
set_max_fanout 24 [current_design]
