# M5 is blocked over each memory so that every pin is reached on its own M4
# track from the side. The signal pins form one column at 0.144 um along an
# edge, and vias dropped onto them from M5 all take the same track and short,
# while their M4 enclosure reaches the power rails behind the pins.

# this runs after the power grid, whose M5 straps must still land on the
# memories' M4 rails

set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set outline [$inst getBBox]
  odb::dbObstruction_create $block $m5 [$outline xMin] [$outline yMin] [$outline xMax] [$outline yMax]
}
