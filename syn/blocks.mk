# Layout blocks of the design
#
# Each block is laid out alone and must stay under 40,000 cells. A block is a
# module at its own parameters, less the children named in BLOCK_CUT, which
# are cut out with their pins turned into ports and laid out as blocks of
# their own. Every module that appears in BLOCK_CUT must therefore be a block
# too, or be listed below as not laid out.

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
jpm_port_UTILIZATION     = 30
jpm_mem_UTILIZATION      = 20
jpm_mem_port_UTILIZATION = 40

# Lay out the tracker's return pick at its size in the tracker
jpm_trk_pick_ret_MODULE = jpm_trk_pick
jpm_trk_pick_ret_PARAMS = N=400
