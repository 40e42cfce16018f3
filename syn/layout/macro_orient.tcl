# Mirror macros in y where their pins land badly on the M4 tracks
#
# The fakeregfile and fakeram7 signal pins sit between the ends of the
# macro's own M4 supply pins. In the R0 and R180 orientations the router
# leaves corner and end-of-line spacing faults at them, while MX and MY route
# clean. We swap R0 for MX and R180 for MY, which keeps the pin side and the
# footprint, and then move the macro by up to half a track so that its pins
# sit on the M4 tracks again.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set track_offset [expr {round(0.012 * $dbu)}]
set track_pitch [expr {round(0.048 * $dbu)}]

set mirrored 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set orient [$inst getOrient]
  if {$orient eq "R0"} {
    set new_orient MX
  } elseif {$orient eq "R180"} {
    set new_orient MY
  } else {
    continue
  }
  set box [$inst getBBox]
  set x_min [$box xMin]
  set y_min [$box yMin]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setOrient $new_orient

  # The origin moves with the orientation, so we put the box back in place
  set box [$inst getBBox]
  lassign [$inst getLocation] x y
  set x [expr {$x + $x_min - [$box xMin]}]
  set y [expr {$y + $y_min - [$box yMin]}]
  $inst setLocation $x $y

  # Realign the pins with the tracks
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set center [expr {([$pin yMin] + [$pin yMax]) / 2}]
    set off [expr {($center - $track_offset) % $track_pitch}]
    if {$off > $track_pitch / 2} {
      set off [expr {$off - $track_pitch}]
    }
    $inst setLocation $x [expr {$y - $off}]
    break
  }
  $inst setPlacementStatus $status
  incr mirrored
}
puts "Mirrored $mirrored macros in y"
