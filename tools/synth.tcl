# Synthesis of one Greta-SC build at the ASAP7 slow corner, run from synth.mk

# Settings as key and value pairs
array set option {threads 4 dont_use {} keep {} parameters {} stages {} effort medium blackboxes {} kept_ports {}}
foreach {key value} $argv {
  set option($key) $value
}
foreach key {top files sdc out libs} {
  if {![info exists option($key)]} {
    error "synth.tcl: missing $key"
  }
}
file mkdir $option(out)

# Libraries, the standard cells first because they set the time unit
foreach lib $option(libs) {
  read_liberty $lib
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}

# Design
set_thread_count $option(threads)
set_design_rules -same_polarity
# The memory limit stays at its default of 4,096 bits, the flop limit of the
# storage rule, so an array that belongs in RAM stops the run.
if {[llength $option(keep)] > 0} {
  set_keep_hierarchy $option(keep)
}
if {[llength $option(kept_ports)] > 0} {
  set_keep_hierarchy -ports $option(kept_ports)
}
set sources {}
set list [open $option(files)]
foreach line [split [read $list] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match //* $line] || [string match #* $line]} {
    continue
  }
  lappend sources $line
}
close $list
set parameter_args {}
foreach parameter $option(parameters) {
  lappend parameter_args -parameter $parameter
}
# Black boxes are named by their parameters (box__hash), because some take
# types, which a netlist cannot pass on
foreach module $option(blackboxes) {
  lappend parameter_args -blackbox $module
}
if {[llength $option(blackboxes)] > 0} {
  lappend parameter_args -boxes_by_parameters
}
read_rtl -top $option(top) {*}$parameter_args {*}$sources
link_design $option(top)
read_sdc $option(sdc)

# The inner stages guide the equivalence check
if {$option(stages) ne ""} {
  synthesize -effort $option(effort) -stages $option(stages)
} else {
  synthesize -effort $option(effort)
}

# Results
report_results > $option(out)/results.txt
report_memories > $option(out)/memories.txt
report_cell_usage > $option(out)/cells.txt
report_design_area > $option(out)/area.txt
report_worst_slack -max > $option(out)/worst_slack.txt
report_tns > $option(out)/tns.txt
report_checks -path_count 10 -format end > $option(out)/paths_end.txt
report_checks -path_count 10 > $option(out)/paths.txt
report_checks -path_count 20000 -slack_max 0 -format end > $option(out)/failing.txt
report_estimate -path_count 4 > $option(out)/estimate.txt
write_netlist $option(out)/$option(top).v
