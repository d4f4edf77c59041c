# Jinan-PMC timing constraints

set_units -time ps -capacitance fF

# Clock
set clock_period 2083
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Time the ports against the registers of the neighbouring blocks
#
# The neighbours sit on the same balanced clock tree as this block, so their
# registers see the clock as late as ours do. Port delays are therefore given
# against a virtual clock, which the layout aligns with the arrival of the
# clock at this block's registers once the tree is built. Without it an input
# register would meet its neighbour's edge early by the whole insertion delay
# and fail hold, and an output would lose that delay in setup.
create_clock -name port_clock -period $clock_period

# Leave 50 ps of every cycle for the jitter of the clock source. Hold needs
# only the skew that the clock tree leaves, which it reports once propagated.
set_clock_uncertainty -setup 50 [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold 10 [get_clocks {core_clock port_clock}]

# Apply one port delay budget
proc jpm_port_delay {direction patterns max min} {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] == 0} {
    return
  }
  if {$direction eq "input"} {
    set_input_delay -clock port_clock -max $max $ports
    set_input_delay -clock port_clock -min $min $ports
  } else {
    set_output_delay -clock port_clock -max $max $ports
    set_output_delay -clock port_clock -min $min $ports
  }
}

# Drive and load at the boundary
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Budget unit ports and everything not named below
#
# A unit port faces another unit of the block. The far side is mostly a
# register with a short wire, but some handshakes (ready, pop) carry a little
# logic on both sides, so each side gets 30% of the period.
jpm_port_delay input $data_inputs 625 35
jpm_port_delay output [all_outputs] 625 -10

# Budget the PHY ports
#
# The PHY launches and captures its parallel words in its own registers on
# i_clk and sits at the die edge beside its port's lane logic. A quarter of
# the period covers its clock-to-output (or setup) at the slow corner and the
# short wire. The minimum input delay is a register's clock-to-output at the
# fast corner, and the minimum output delay is minus its hold time there.
jpm_port_delay input {i_rx_data* i_rx_valid* i_rx_phy_ready* i_tx_phy_ready*} 520 35
jpm_port_delay output {o_tx_data* o_tx_valid*} 520 -10

# Budget the AXI ports
#
# The DDR5 subchannel controllers register their AXI channels at their own
# boundary but sit across the die, so the wire takes most of 30%.
jpm_port_delay input {i_axi_*} 625 35
jpm_port_delay output {o_axi_*} 625 -10

# Budget the APB port and interrupts
#
# The APB bridge and the interrupt controller serve the whole chip and can be
# placed far from the block. Their signals are registered at the far end, and
# 40% of the period is left for the wire.
jpm_port_delay input {i_psel i_penable i_pwrite i_paddr* i_pwdata*} 833 35
jpm_port_delay output {o_prdata* o_pready o_pslverr o_irq_*} 833 -10

# Budget the reset
#
# i_rst_n comes from a reset synchronizer beside the block, so only its
# clock-to-output (10% of the period) is counted outside. The reset is
# synchronous and reaches every register of the block through its data logic.
jpm_port_delay input {i_rst_n} 208 35

# Exclude the reset until placement has buffered it
#
# Before placement the reset net drives every register with no buffer tree,
# and its delay swamps the real paths. The layout hook time_reset.tcl removes
# this exception before clock tree synthesis, once placement has built the
# tree, and the reset is timed from then on.
set_false_path -from [get_ports -quiet i_rst_n]
