# gatesyn script: one block of the full-size design, with the units named in KEPT kept and each built
# once, and those named in BOXES left as black boxes
# words: OUT TOP SDC FILE_LIST THREADS KEPT BOXES CELL_LIBS MACRO_LIBS LEFS [PARAMETERS] [CUTS]
# PARAMETERS, as NAME=VALUE words, set parameters of the top. CUTS names endpoints (pins or ports)
# whose paths are left untimed in this run only, to see which paths fail behind one that is out of reach.
lassign $argv out top sdc file_list threads units boxes cell_libs macro_libs lefs parameters cuts
file mkdir $out
set_thread_count $threads

# standard cells first, since the first library sets the time unit
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}
read_lef $lefs

# sources
set files {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $handle
set box_options {}
foreach box $boxes {
  lappend box_options -blackbox $box
}
set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $top -define IDL_RAM_MACROS {*}$box_options {*}$parameter_options {*}$files

if {[llength $units] > 0} {
  set_keep_hierarchy -ports {*}$units
}
# Arrays that the RTL keeps in registers outside the RAM wrappers are built as registers
# whatever their size, and the memory report lists them.
set_memory_limit 100000000
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
foreach cut $cuts {
  set_false_path -to $cut -comment "cut for this run only, to show the paths behind it"
}
puts "== cut endpoints"
puts "cut: [llength $cuts] [join $cuts { }]"

synthesize

# reports: the estimate times the whole design with wires, clock tree and port buffers of the
# layout; the worst paths below are those of the netlist itself, with ideal clocks and no repair
puts "== results"
report_results
puts "== cells by module"
report_cell_usage
puts "== memories"
report_memories
puts "== estimate"
report_estimate -path_count 4
puts "== worst paths"
report_checks -path_count 20
# every failing endpoint with its worst path, one line each, at the period of the constraints
puts "== failing endpoints"
report_checks -path_count 100000 -slack_max 0 -format end -as_given
write_netlist [file join $out $top.v]
