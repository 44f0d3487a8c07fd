# After the clock tree: the port delays of pnr/idl.sdc are taken again from the clock pin of the
# flip-flop at the median insertion delay, then setup and hold are repaired, in place of the flow's
# own repair after the clock tree. Hold repair may take more buffers than the flow's cap of 20% of the
# instances, which a block whose storage sits in macros reaches first.
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

set leaves {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend leaves [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if {[llength $leaves] == 0} {
  error "io_timing: no flip-flop clock pin to take the port delays from"
}
set median [lindex [lsort -real -index 0 $leaves] [expr {[llength $leaves] / 2}]]
set reference [get_pins [lindex $median 1]]
puts "io_timing: port delays from [lindex $median 1] at [format %.1f [lindex $median 0]] ps"

set period [get_property [get_clocks clk] period]
set late_delay [expr {0.50 * $period}]
set early_delay [expr {0.02 * $period}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
unset_input_delay -clock clk $inputs
unset_output_delay -clock clk [all_outputs]
set_input_delay -max $late_delay -clock clk -reference_pin $reference $inputs
set_input_delay -min $early_delay -clock clk -reference_pin $reference $inputs
set_output_delay -max $late_delay -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$early_delay}] -clock clk -reference_pin $reference [all_outputs]

# The reference pin's latency enters only the input side of a path from an input straight to an
# output, so its limits of pnr/idl.sdc are moved by that latency.
set through_max [expr {1.25 * $period + [get_property $reference arrival_max_rise]}]
set through_min [get_property $reference arrival_min_rise]
set_max_delay -ignore_clock_latency $through_max -from $inputs -to [all_outputs]
set_min_delay -ignore_clock_latency $through_min -from $inputs -to [all_outputs]

set repair_args {}
if {[info exists ::env(SETUP_SLACK_MARGIN)] && $::env(SETUP_SLACK_MARGIN) ne ""} {
  lappend repair_args -setup_margin $::env(SETUP_SLACK_MARGIN)
}
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  lappend repair_args -hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing {*}$repair_args -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
