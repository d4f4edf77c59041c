# Figures of the routed layout

set layout_report [file join $::env(REPORTS_DIR) 6_layout.rpt]
set report_file [open $layout_report w]

# Report the worst slack of each check at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report_file [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Count the signal nets with two pins or more, and those with wires
set block [ord::get_db_block]
set net_count 0
set routed_count 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] ne "NULL"} {
    incr routed_count
  }
}
puts $report_file "nets $net_count routed $routed_count"
puts $report_file "instances [llength [$block getInsts]]"
close $report_file
puts "layout: figures in $layout_report"

# Keep the worst paths of each check apart from the figures
set path_report [file join $::env(REPORTS_DIR) 6_layout_paths.rpt]
close [open $path_report w]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end >> $path_report
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end >> $path_report
  report_checks -path_delay max -corner $corner -group_path_count 2 >> $path_report
  report_checks -path_delay min -corner $corner -group_path_count 2 >> $path_report
}
