# worst setup and hold slack at each corner, and the routing of every signal net, for the summary
set report [file join $::env(REPORTS_DIR) 6_checks.rpt]
set handle [open $report w]
close $handle

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $report a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 2 >> $report
  }
}

# a signal net with two pins or more needs a wire
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
set handle [open $report a]
puts $handle "signal nets $nets"
puts $handle "routed nets $routed"
close $handle

# clock insertion delay at each corner, against the expected delay that the ports are timed from
foreach corner $::env(CORNERS) {
  set handle [open $report a]
  puts $handle "latency $corner"
  close $handle
  report_clock_latency -clocks clk -scenes $corner -digits 2 >> $report
}
