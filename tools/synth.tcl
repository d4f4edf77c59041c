# Synthesis of the block or one unit
#
# Run from the repository root:
#   gatesyn tools/synth.tcl TOP OUT_DIR THREADS [NAME=VALUE ...] [box:MODULE ...]
#
# A box:MODULE word leaves every instance of MODULE as a black box, named by
# its parameters, so that the layout can cut it out.

if {[llength $argv] < 3} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP OUT_DIR THREADS \[NAME=VALUE ...\] \[box:MODULE ...\]"
  exit 2
}
lassign $argv top out_dir threads
set parameters {}
set boxes {}
foreach word [lrange $argv 3 end] {
  if {[string match box:* $word]} {
    lappend boxes [string range $word 4 end]
  } else {
    lappend parameters $word
  }
}
file mkdir $out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set kept_units {jpm_port jpm_dec jpm_trk jpm_mem jpm_scrub jpm_csr}
set macros {fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64}

# Read the slow corner, cells first and macros last
#
# The first Liberty file sets the time unit, and the macro files are in ns
# where the cells are in ps.
puts "synth: $top, slow corner, $threads threads, parameters {$parameters}, boxes {$boxes}"
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Read the wires of the process
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Bar the cells that the layout does not place
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design with the RAM macros
set sources {}
set list_file [open rtl/jpm.f r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

set read_options [list -top $top -define JPM_MACROS -ignore_assertions]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
foreach box $boxes {
  lappend read_options -blackbox $box
}
if {[llength $boxes] > 0} {
  lappend read_options -boxes_by_parameters
}
# Keep what each module builds to between runs
#
# The cache gives the same netlist, byte for byte, and lets a run after a
# small edit take the unchanged units as they were.
if {[info exists ::env(SYNTH_CACHE)] && $::env(SYNTH_CACHE) ne ""} {
  set_build_cache $::env(SYNTH_CACHE)
}
read_rtl {*}$read_options {*}$sources

# Keep the units apart for the area table
if {$top eq "jpm_top" && [llength $boxes] == 0} {
  set_keep_hierarchy {*}$kept_units
}

# Set the design rules
set_thread_count $threads
set_reset_inputs i_rst_n
set_design_rules -no_loops -same_polarity
read_sdc syn/jpm_top.sdc

# Synthesize
synthesize -stages $out_dir/stages

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_results
report_cell_usage
report_memories
report_estimate -path_count 4
report_checks -path_count 20 -format end
report_checks -path_count 5
puts "synth: register to register"
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_count 10 -format end
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_count 3

# Check latches and macros
set cells [get_cells *]
set latch_count 0
array set macro_count {}
foreach cell $cells {
  set kind [get_property $cell ref_name]
  if {[string match {DHLx*} $kind] || [string match {DLLx*} $kind]} {
    incr latch_count
  }
  if {$kind in $macros} {
    incr macro_count($kind)
  }
}
set macro_total 0
foreach macro [array names macro_count] {
  incr macro_total $macro_count($macro)
}
puts "synth: cells [llength $cells]"
puts "synth: flops [expr {[llength [all_registers -cells]] - $macro_total}]"
puts "synth: worst setup slack, ideal clock, [format %.0f [worst_slack -max]] ps"
puts "synth: latches $latch_count"
foreach macro [lsort [array names macro_count]] {
  puts "synth: macro $macro $macro_count($macro)"
}
if {$latch_count > 0} {
  puts stderr "synth: FAILED, $top holds latches"
  exit 1
}
