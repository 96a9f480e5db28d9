# figures of the routed unit that the layout check reads, at every corner

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# worst slack
foreach corner $::env(LAYOUT_CORNERS) {
  puts $report [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# worst transition slack and the pins over their limit; no line when no pin
# has a limit, which the layout check takes as a fault
foreach corner $::env(LAYOUT_CORNERS) {
  sta::redirect_string_begin
  report_check_types -max_slew -max_count 1 -scenes $corner
  set worst [sta::redirect_string_end]
  sta::redirect_string_begin
  report_check_types -max_slew -violators -scenes $corner
  set violators [sta::redirect_string_end]
  set slew_pattern {^\S+\s+[-0-9.]+\s+[-0-9.]+\s+([-0-9.]+)\s+\((MET|VIOLATED)\)$}
  foreach row [split $worst "\n"] {
    if {[regexp $slew_pattern [string trim $row] -> slack]} {
      puts $report [format "slew %s %.1f" $corner $slack]
      break
    }
  }
  set over 0
  foreach row [split $violators "\n"] {
    if {[regexp $slew_pattern [string trim $row]]} {
      incr over
    }
  }
  puts $report "slew_violations $corner $over"
}

# signal nets with two or more pins, and those without a wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# cells, macros, hold buffers and area, fill and taps left out
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set hold_buffers 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
  # hold repair names its buffers holdN
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "hold_buffers $hold_buffers"
puts $report [format "area %.1f" $area]
puts $report [format "core %.1f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
close $report

# every marker on the final metal, also those among cells, fill and supplies
# that the router leaves out of its own count (the flow has taken the routing
# blockages out by now)
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
