# Reset timing after placement

# Time i_rst_n like any other input once placement has buffered its net
unset_path_exceptions -from [get_ports i_rst_n]
puts "reset: i_rst_n timed from clock tree synthesis on"
