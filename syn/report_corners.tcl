# Slack at each corner

# Report setup and hold slack of every corner after global routing
set corner_report [file join $::env(REPORTS_DIR) 5_corners.rpt]
set report_file [open $corner_report w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set line [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
  puts $report_file $line
  puts "corners: $line"
}
close $report_file

# Keep the worst paths of both checks
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end >> $corner_report
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end >> $corner_report
}
report_checks -path_delay max -group_path_count 3 -fields {slew capacitance fanout} >> $corner_report

# Show that the reset is timed
report_checks -path_delay min_max -from [get_ports i_rst_n] -format end >> $corner_report
