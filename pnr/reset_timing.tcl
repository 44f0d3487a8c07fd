# the reset tree has been buffered at placement, so its paths are timed from here to sign-off
unset_path_exceptions -from [get_ports rst_n]

# that also took the reset out of the input-to-output budget of pnr/idl.sdc, which is set again
set period [get_property [get_clocks clk] period]
set_max_delay -ignore_clock_latency [expr {1.25 * $period}] -from [get_ports rst_n] -to [all_outputs]
set_min_delay -ignore_clock_latency 0.0 -from [get_ports rst_n] -to [all_outputs]
