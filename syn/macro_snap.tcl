# the memories' pins are on the M4 pitch from their own origin, which the macro
# placer does not keep, so each memory is moved down and left until its pins
# sit on the M4 tracks and an M5 track runs through them

# the strips at a memory's edges that its M4 blockage leaves open draw the
# router in, and every wire there breaks spacing to the blockage, so M4 over
# each memory is blocked but for a band along its pin edge

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set m4 [$tech findLayer M4]
set rows [[$block findTrackGrid $m4] getGridY]
set columns [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set row_offset [lindex $rows 0]
set row_pitch [expr {[lindex $rows 1] - $row_offset}]
set column_offset [lindex $columns 0]
set column_pitch [expr {[lindex $columns 1] - $column_offset}]
set pin_band [expr {round(0.06 * [$block getDbUnitsPerMicron])}]

proc first_signal_pin {inst} {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      return $iterm
    }
  }
  error "memory [$inst getName] has no signal pin"
}

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }

  # onto the tracks
  set box [[first_signal_pin $inst] getBBox]
  set shift_x [expr {(([$box xMin] + [$box xMax]) / 2 - $column_offset) % $column_pitch}]
  set shift_y [expr {(([$box yMin] + [$box yMax]) / 2 - $row_offset) % $row_pitch}]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x - $shift_x}] [expr {$y - $shift_y}]
  $inst setPlacementStatus $status

  # M4 blocked but for the pin band
  set outline [$inst getBBox]
  set pin [[first_signal_pin $inst] getBBox]
  if {[$pin xMin] - [$outline xMin] < [$outline xMax] - [$pin xMax]} {
    set left [expr {[$outline xMin] + $pin_band}]
    set right [$outline xMax]
  } else {
    set left [$outline xMin]
    set right [expr {[$outline xMax] - $pin_band}]
  }
  odb::dbObstruction_create $block $m4 $left [$outline yMin] $right [$outline yMax]
}
