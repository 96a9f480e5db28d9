# the memories' pins are on the M4 pitch from their own origin, which the macro
# placer does not keep, so each memory is moved down until its pins sit on
# the M4 tracks; off-track pins leave the router with spacing faults at every pin

set block [ord::get_db_block]
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M4]] getGridY]
set offset [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $offset}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set center [expr {([$box yMin] + [$box yMax]) / 2}]
    set shift [expr {($center - $offset) % $pitch}]
    if {$shift != 0} {
      set status [$inst getPlacementStatus]
      $inst setPlacementStatus PLACED
      lassign [$inst getLocation] x y
      $inst setLocation $x [expr {$y - $shift}]
      $inst setPlacementStatus $status
    }
    break
  }
}
