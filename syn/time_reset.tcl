# Reset timing after placement

# Time i_rst_n like any other input once placement has buffered its net
#
# Each corner has a mode of its own (corner_modes.tcl), and each mode holds a
# copy of the exception. The first corner's mode is left as the mode of
# commands, which the flow writes out as the constraints of the step.
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  foreach corner $::env(CORNERS) {
    set_mode $corner
    unset_path_exceptions -from $reset_ports
  }
  set_mode [lindex $::env(CORNERS) 0]
}
puts "reset: i_rst_n timed from clock tree synthesis on"
