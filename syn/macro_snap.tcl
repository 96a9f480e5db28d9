# the memories' pins are on the M4 pitch from their own origin, which the macro
# placer does not keep, so each memory is moved down and left until its pins
# sit on the M4 tracks and an M5 track runs through them

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set rows [[$block findTrackGrid [$tech findLayer M4]] getGridY]
set columns [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set row_offset [lindex $rows 0]
set row_pitch [expr {[lindex $rows 1] - $row_offset}]
set column_offset [lindex $columns 0]
set column_pitch [expr {[lindex $columns 1] - $column_offset}]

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
}
