# Slack at each corner, unrouted nets and size, read by check_layout.py
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(TIMING_CORNERS) {
  puts $signoff "setup $corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $signoff "hold $corner [format %.2f [worst_slack -min -corner $corner]]"
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
set cells 0
set area 0.0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted $unrouted"

# Cells and area without fill, taps and end caps
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $signoff "cells $cells"
puts $signoff "area [format %.1f $area]"
close $signoff
