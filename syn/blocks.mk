# Layout blocks of the design
#
# Each block is laid out alone and must stay under 40,000 cells. A block is a
# module (BLOCK_MODULE, by default the block's name) at its parameters, less
# the children named in BLOCK_CUT, which are cut out with their pins turned
# into ports and laid out as blocks of their own. jpm_dec and jpm_trk hold
# more than 40,000 cells in their own logic, so the layout rules stop at them.

LAYOUT_BLOCKS ?= jpm_csr jpm_scrub jpm_top jpm_port jpm_lane jpm_lane_tx \
                 jpm_ftx jpm_msg jpm_mem jpm_mem_port jpm_ecc jpm_mem_wrsp \
                 jpm_dec jpm_dec_host0 jpm_dec_host1 jpm_dec_host2 jpm_dec_host3 \
                 jpm_trk jpm_trk_alloc jpm_trk_check jpm_trk_ready jpm_trk_rsp \
                 jpm_trk_pick_ret

# Split the units past 40,000 cells
jpm_top_CUT      = jpm_port jpm_dec jpm_trk jpm_mem jpm_scrub jpm_csr
jpm_port_CUT     = jpm_lane jpm_ftx jpm_msg
jpm_lane_CUT     = jpm_lane_tx
jpm_mem_CUT      = jpm_mem_port
jpm_mem_port_CUT = jpm_ecc jpm_mem_wrsp
jpm_dec_CUT      = jpm_dec_host
jpm_trk_CUT      = jpm_trk_alloc jpm_trk_check jpm_trk_ready jpm_trk_rsp jpm_trk_pick

# Lay out each host's decoder, which differ by the HOST parameter
jpm_dec_host0_MODULE = jpm_dec_host
jpm_dec_host1_MODULE = jpm_dec_host
jpm_dec_host2_MODULE = jpm_dec_host
jpm_dec_host3_MODULE = jpm_dec_host
jpm_dec_host0_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=39 HOST=0
jpm_dec_host1_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=39 HOST=1
jpm_dec_host2_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=39 HOST=2
jpm_dec_host3_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=39 HOST=3

# Build the units that take sizes at full size
jpm_top_PARAMS   = EXTENT_LOG2=28 DEVICE_LOG2=39
jpm_scrub_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=39
jpm_dec_PARAMS   = EXTENT_LOG2=28 DEVICE_LOG2=39

# Give the top-level glue, a handful of gates, a die of its own size
jpm_top_DIE_AREA  = 0 0 40 40
jpm_top_CORE_AREA = 2 2 38 38

# Leave room for the pins of the blocks with wide borders
#
# The pin placer needs about 0.1 um of die edge for each pin, so a block with
# many pins for its area gets a lower utilization.
jpm_port_UTILIZATION     = 30
jpm_msg_UTILIZATION      = 30
jpm_ecc_UTILIZATION      = 35
jpm_mem_UTILIZATION      = 6
jpm_mem_wrsp_UTILIZATION = 30
jpm_mem_port_UTILIZATION = 12

# Lay out the tracker's return pick at its size in the tracker
jpm_trk_pick_ret_MODULE = jpm_trk_pick
jpm_trk_pick_ret_PARAMS = N=400

# Reach the register file pins of jpm_msg along M4
#
# With vias allowed onto the pins, detailed routing stalled with violations
# between the via enclosures and the macros' supply rails, all at the pin edge
# of the twelve macros. The hook obstructs M5 over each pin column.
jpm_msg_POST_PDN = syn/macro_pin_guard.tcl

# Prove jpm_lane from reset, with its unreset registers chosen after the reset
#
# From every start state the checker finds no relation between the registers,
# and from reset it needs the data registers of the lane receivers (which have
# no reset) to be picked after the reset is seen, and more time than the
# default budget on a loaded machine.
jpm_lane_EQ_FROM_RESET = 1
jpm_lane_EQ_UNSET      = chosen_after_reset
jpm_lane_EQ_BUDGET     = 3600
