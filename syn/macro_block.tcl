# a memory's signal pins are one column at 0.144 um on its edge, so vias dropped
# onto them from M5 all take the same track and short, and their M4 enclosure
# reaches the power rails behind the pins; blocking M5 over each memory has
# every pin entered on its own M4 track from the side

# the power grid is drawn first, as its M5 straps must still reach the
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
