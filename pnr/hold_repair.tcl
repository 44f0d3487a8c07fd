# Hold repair again with a higher buffer cap, for blocks whose inputs reach registers deep in the
# clock tree. The flow's own repair stops at 20% of the instances, which a block whose storage sits
# in macros reaches long before every input path is padded.
set hold_margin 0
if { [info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
estimate_parasitics -placement
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
