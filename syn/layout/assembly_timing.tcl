# Timing of the assembled two-slice core at one corner, from the routed units
# and the glue logic between them

set dir $::env(ASSEMBLY_DIR)
set corner $::env(ASSEMBLY_CORNER)
set path_count $::env(ASSEMBLY_PATHS)
set failing_limit 1000000

# Cell and macro views, and the corner's libraries
foreach lef [list $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(MACRO_LEFS)] {
  read_lef $lef
}
foreach library $::env(${corner}_LIB_FILES) {
  read_liberty $library
}

# Glue and routed units
set units {}
set unit_list [open $dir/units.txt]
foreach line [split [read $unit_list] \n] {
  if {$line eq ""} {
    continue
  }
  lassign $line unit netlist spef
  foreach file [list $netlist $spef] {
    if {![file exists $file]} {
      error "assembly: missing $file"
    }
  }
  lappend units $unit
  set unit_spef($unit) $spef
  read_verilog $netlist
}
close $unit_list
read_verilog $dir/glue_buffered.v
link_design -hier $::env(ASSEMBLY_TOP)

read_sdc $::env(ASSEMBLY_SDC)
foreach unit $units {
  read_spef -path $unit $unit_spef($unit)
}

# Every driver inside a unit that has loads must have parasitics. Drivers on
# the top level have none, and a unit's port nets are joined only inside it.
report_parasitic_annotation -report_unannotated > $dir/annotation_$corner.rpt
set bare 0
set annotation [open $dir/annotation_$corner.rpt]
set section ""
foreach line [split [read $annotation] \n] {
  if {[regexp {^Found \d+ (partially )?unannotated drivers} $line -> partial]} {
    set section [expr {$partial eq "" ? "none" : "partial"}]
    continue
  }
  set name [string trim $line]
  if {$section ne "none" || [lsearch -exact $units [lindex [split $name /] 0]] < 0} {
    continue
  }
  set net [get_nets -quiet -of_objects [get_pins $name]]
  if {$net ne "" && [llength [get_pins -quiet -of_objects $net]] > 1} {
    incr bare
  }
}
close $annotation

# Each unit's tree gets a clock of its own at its root, so that its
# insertion delay can be measured and then balanced by source latency
set period [get_property [get_clocks clk] period]
foreach unit $units {
  set roots [get_pins -quiet -of_objects [get_nets $unit/clk] -filter "direction == input"]
  if {[llength $roots] == 0} {
    error "assembly: no clock root in $unit"
  }
  create_clock -name clk_$unit -period $period $roots
}
set_propagated_clock [all_clocks]

# The insertion delay of a unit is the middle of its earliest and latest
# register arrival. The target is the largest of them, because a top-level
# tree can only add delay. Each unit's root gets the difference, and the
# glue registers and the core's ports get the target.
set target 0.0
foreach unit $units {
  report_clock_latency -clock clk_$unit > $dir/latency_${corner}_$unit.rpt
  set text [read [set latency [open $dir/latency_${corner}_$unit.rpt]]]
  close $latency
  if {![regexp -line {^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$} $text -> earliest latest]} {
    error "assembly: no latency of $unit in $dir/latency_${corner}_$unit.rpt"
  }
  set insertion($unit) [expr {($earliest + $latest) / 2.0}]
  set spread($unit) "$earliest $latest"
  set target [expr {max($target, $insertion($unit))}]
}
foreach unit $units {
  set_clock_latency -source [expr {$target - $insertion($unit)}] [get_clocks clk_$unit]
}
set_clock_latency -source $target [get_clocks clk]

# Data pins of the units: a path that passes one crosses a unit boundary
set boundary {}
foreach unit $units {
  foreach pin [get_pins -of_objects [get_cells $unit]] {
    if {[get_property $pin direction] ne "internal" && ![string match */clk [get_full_name $pin]]} {
      lappend boundary $pin
    }
  }
}

set report [open $dir/assembly_$corner.rpt w]
puts $report "units [llength $units]"
puts $report "boundary_pins [llength $boundary]"
puts $report "unit_drivers_without_parasitics $bare"
puts $report "target $corner [format %.2f $target]"
foreach unit $units {
  puts $report "insertion $corner $unit $spread($unit) [format %.2f [expr {$target - $insertion($unit)}]]"
}

# Worst slack and failing endpoints per check and set of paths, with the
# worst path of every failing endpoint, or of the worst few where none fails
foreach check {setup hold} delay {max min} {
  foreach scope {all boundary} {
    set through [expr {$scope eq "boundary" ? [list -through $boundary] : {}}]
    set paths [find_timing_paths {*}$through -path_delay $delay \
      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "assembly: no $check path in $scope"
    }
    set failing [find_timing_paths {*}$through -path_delay $delay \
      -group_path_count $failing_limit -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    puts $report "$check $corner $scope [format %.2f [get_property [lindex $paths 0] slack]] failing [llength $failing]"
    if {[llength $failing] == 0} {
      set failing [lrange $paths 0 [expr {$path_count - 1}]]
    }
    foreach end $failing {
      set start [get_full_name [get_property $end startpoint]]
      set stop [get_full_name [get_property $end endpoint]]
      puts $report "path $check $corner $scope [format %.2f [get_property $end slack]] $start $stop"
    }
    if {$scope eq "boundary"} {
      report_checks {*}$through -path_delay $delay -group_path_count 3 -sort_by_slack \
        -format full_clock_expanded > $dir/paths_${check}_$corner.rpt
    }
  }
}
close $report
