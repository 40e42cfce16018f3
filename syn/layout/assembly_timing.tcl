# Timing of the assembled two-slice core, from the routed units and the glue
# logic between them

set dir $::env(ASSEMBLY_DIR)
set corners {WC BC}
set path_count $::env(ASSEMBLY_PATHS)
set failing_limit 1000000

# Cell and macro views, and the libraries of both corners
foreach lef [list $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(MACRO_LEFS)] {
  read_lef $lef
}
define_corners {*}$corners
foreach corner $corners {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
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

# The core constraints, with the clock propagated through each unit's own
# tree. The top-level wires have no parasitics, so the clock reaches every
# unit's clk pin and every glue register at the same time.
read_sdc $::env(ASSEMBLY_SDC)
set_propagated_clock [all_clocks]
foreach unit $units {
  read_spef -path $unit $unit_spef($unit)
}

# Every driver inside a unit that has loads must have parasitics. Drivers on
# the top level have none, and a unit's port nets are joined only inside it.
report_parasitic_annotation -report_unannotated > $dir/annotation.rpt
set bare 0
set annotation [open $dir/annotation.rpt]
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

# Data pins of the units: a path that passes one crosses a unit boundary
set boundary {}
foreach unit $units {
  foreach pin [get_pins -of_objects [get_cells $unit]] {
    if {[get_property $pin direction] ne "internal" && ![string match */clk [get_full_name $pin]]} {
      lappend boundary $pin
    }
  }
}

set report [open $dir/assembly.rpt w]
puts $report "units [llength $units]"
puts $report "boundary_pins [llength $boundary]"
puts $report "unit_drivers_without_parasitics $bare"

# Worst slack and failing endpoints per check, corner and set of paths,
# with the worst path of every failing endpoint, or of the worst few where
# none fails
foreach check {setup hold} delay {max min} {
  foreach corner $corners {
    foreach scope {all boundary} {
      set through [expr {$scope eq "boundary" ? [list -through $boundary] : {}}]
      set paths [find_timing_paths {*}$through -path_delay $delay -corner $corner \
        -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        error "assembly: no $check path in $scope at $corner"
      }
      set failing [find_timing_paths {*}$through -path_delay $delay -corner $corner \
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
        report_checks {*}$through -path_delay $delay -corner $corner -group_path_count 3 \
          -format full_clock_expanded > $dir/paths_${check}_${corner}.rpt
      }
    }
  }
}
close $report
