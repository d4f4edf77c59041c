# Reset timing after placement

# Time i_rst_n like any other input once placement has buffered its net
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
puts "reset: i_rst_n timed from clock tree synthesis on"
