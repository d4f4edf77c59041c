# Timing modes of the corners

# Read the platform's wire values, as the flow does without this file
source $::env(PLATFORM_DIR)/setRC.tcl

# Give each corner a mode of its own
#
# The ports are timed against port_clock, which follows the arrival of the
# clock at the block's registers. In one mode for both corners it takes its
# early value from the fast tree and its late value from the slow one, so at
# each corner the port paths read about 150 ps worse than they are, and hold
# repair pads thousands of them. Each corner therefore gets a mode with the
# same constraints, whose port_clock follows that corner's tree alone. The
# scenes made from CORNERS stay behind in a mode without constraints, where
# nothing is timed, and the new scenes take their names.
if {[info exists ::env(CORNERS)] && [llength $::env(CORNERS)] > 1} {
  set mode_constraints [file join $::env(OBJECTS_DIR) corner_modes.sdc]
  write_sdc $mode_constraints
  set_mode unused
  foreach corner $::env(CORNERS) {
    read_sdc -mode $corner $mode_constraints
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode [lindex $::env(CORNERS) 0]
  puts "modes: one mode for each of the corners $::env(CORNERS)"
}
