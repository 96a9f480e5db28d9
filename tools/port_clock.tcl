# the port clock's source latency follows the tree's arrival at the registers
# at every step from the floorplan on, in the mode of commands, and the layout
# SDC's 250 ps stands only for synthesis
align_virtual_clocks -follow
