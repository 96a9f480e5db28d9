# M5 is blocked over each memory so that every pin is reached on its own M4
# track from the side. The signal pins form one column at 0.144 um along an
# edge, and vias dropped onto them from M5 all take the same track and short,
# while their M4 enclosure reaches the power rails behind the pins.

# this runs after the power grid, whose M5 straps must still land on the
# memories' M4 rails, and the blockage leaves each strap the wide-metal
# spacing of M5 (0.072 um) on either side, so that it never overlaps supply metal

set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set clearance [expr {round(0.072 * [$block getDbUnitsPerMicron])}]
set min_width [$m5 getWidth]

# supply straps on M5
set straps {}
foreach net [$block getNets] {
  if {![$net isSpecial]} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {![$box isVia] && [[$box getTechLayer] getName] eq "M5"} {
        lappend straps [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
}

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set outline [$inst getBBox]
  set bottom [$outline yMin]
  set top [$outline yMax]

  # spans of the outline clear of the straps
  set spans [list [list [$outline xMin] [$outline xMax]]]
  foreach strap $straps {
    lassign $strap strap_left strap_bottom strap_right strap_top
    if {$strap_top <= $bottom || $strap_bottom >= $top} {
      continue
    }
    set cut_left [expr {$strap_left - $clearance}]
    set cut_right [expr {$strap_right + $clearance}]
    set kept {}
    foreach span $spans {
      lassign $span left right
      if {$cut_right <= $left || $cut_left >= $right} {
        lappend kept $span
        continue
      }
      if {$cut_left > $left} {
        lappend kept [list $left $cut_left]
      }
      if {$cut_right < $right} {
        lappend kept [list $cut_right $right]
      }
    }
    set spans $kept
  }

  foreach span $spans {
    lassign $span left right
    if {$right - $left >= $min_width} {
      odb::dbObstruction_create $block $m5 $left $bottom $right $top
    }
  }
}
