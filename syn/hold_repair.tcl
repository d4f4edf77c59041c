# Hold buffer budget of a block

# Let the flow's timing repairs add hold buffers up to the block's budget
#
# The flow calls repair_timing with its default cap, which stops hold repair
# once the buffers it added reach 20% of the cells. The port clock has one
# latency pair for both corners, the fast corner's earliest tree arrival and
# the slow corner's latest early one. At the fast corner an output is then
# captured about 95 ps after its register launches, and a feedthrough needs
# that much delay at either corner, so a block with thousands of such ports
# needs more buffers than the cap allows.
set hold_buffer_percent $::env(HOLD_BUFFER_PERCENT)
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
puts "hold: repairs may add hold buffers up to $hold_buffer_percent% of the cells"

# Finish the hold repair of the clock tree step
#
# This hook runs after that step's repair, which stopped at the default cap, so
# hold is repaired once more with the budget and the new cells are placed. At
# global routing the hook runs before the repair, which takes the budget above.
if {[info procs global_route_helper] eq ""} {
  repair_timing_helper -hold
  detailed_placement
  check_placement -verbose
  puts "hold: hold repaired again after the clock tree"
}
