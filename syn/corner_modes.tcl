# each corner is timed in a mode of its own, so that the port clock can follow
# that corner's own clock tree. The flow has read the slow corner's libraries
# and the constraints by now, and sources this in place of the wire values at
# every step.

set slow_corner [lindex $::env(LAYOUT_CORNERS) 0]
foreach corner [lrange $::env(LAYOUT_CORNERS) 1 end] {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty $lib
  }
}

# the same constraints in every mode; the first set_mode takes the place of
# the default mode and drops what it held, so they are read back
set constraints [file tempfile constraints_path .sdc]
close $constraints
write_sdc $constraints_path
set_mode $slow_corner
read_sdc $constraints_path
foreach corner [lrange $::env(LAYOUT_CORNERS) 1 end] {
  read_sdc -mode $corner $constraints_path
}
file delete $constraints_path

foreach corner $::env(LAYOUT_CORNERS) {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# wire values once the scenes exist, so that every scene has them
source $::env(PLATFORM_DIR)/setRC.tcl

# port clock in each mode, the slow corner's last so that it stays the mode of
# the commands that follow
foreach corner [lreverse $::env(LAYOUT_CORNERS)] {
  set_mode $corner
  source $::env(PORT_CLOCK_TCL)
}

# the flow's own reports name each corner by CORNERS, which has to stay unset
# while the flow reads the libraries, or it would put every corner in one mode
set ::env(CORNERS) $::env(LAYOUT_CORNERS)
