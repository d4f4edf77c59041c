# Layout blocks of the design
#
# Each block is laid out alone and must stay under 40,000 cells. A block is a
# module (BLOCK_MODULE, by default the block's name) at its parameters, less
# the children named in BLOCK_CUT, which are cut out with their pins turned
# into ports and laid out as blocks of their own. jpm_dec, the tracker and
# the tracker table hold more than 40,000 cells in their own logic at full
# size, so they and the tracker blocks around the table are laid out at the
# reduced sizes set below. The largest blocks come first, so that a parallel
# make pnr starts the longest layouts and proofs early.

LAYOUT_BLOCKS ?= jpm_lane jpm_msg jpm_msg_tx jpm_csr jpm_ftx jpm_dec jpm_mem_port jpm_frx \
                 jpm_coh_slice0 jpm_coh_slice1 jpm_coh_slice2 jpm_coh_slice3 \
                 jpm_trk_table jpm_trk jpm_ecc jpm_mem_wrsp jpm_trk_ready jpm_scrub jpm_trk_check \
                 jpm_coh jpm_coh_snoop0 jpm_coh_snoop1 jpm_coh_snoop2 jpm_coh_snoop3 \
                 jpm_mem jpm_mem_idlist jpm_trk_rsp jpm_trk_pick_ret jpm_lane_tx \
                 jpm_dec_host0 jpm_dec_host1 jpm_dec_host2 jpm_dec_host3 \
                 jpm_csr_errq_host jpm_csr_errq_glob jpm_trk_look jpm_trk_evq jpm_trk_errq \
                 jpm_trk_alloc jpm_trk_sweep jpm_ltsm jpm_port jpm_top

# Split the units past 40,000 cells
#
# With the snoop messages and the four-buffer flit packer, jpm_msg came to
# 56,379 cells, so the packer (jpm_msg_tx) is cut out. jpm_csr came to 41,286
# with the leave, so its error queues are cut out.
#
# The write data path (jpm_mem_wdata) stays inside jpm_mem_port. With it cut
# out, the equivalence checker found no relation between the registers of the
# rest from every start state, and ran out of its 30 minutes from reset.
jpm_top_CUT      = jpm_port jpm_dec jpm_trk jpm_coh jpm_mem jpm_scrub jpm_csr
jpm_port_CUT     = jpm_lane jpm_ltsm jpm_frx jpm_ftx jpm_msg
jpm_msg_CUT      = jpm_msg_tx
jpm_csr_CUT      = jpm_csr_errq
jpm_lane_CUT     = jpm_lane_tx
jpm_mem_CUT      = jpm_mem_port
jpm_mem_port_CUT = jpm_ecc jpm_mem_wrsp jpm_mem_idlist
jpm_dec_CUT      = jpm_dec_host
jpm_coh_CUT      = jpm_coh_slice jpm_coh_snoop
jpm_trk_CUT      = jpm_trk_table jpm_trk_sweep jpm_trk_alloc jpm_trk_check jpm_trk_ready \
                   jpm_trk_rsp jpm_trk_pick jpm_trk_look jpm_trk_evq jpm_trk_errq

# Lay out each host's decoder, which differ by the HOST parameter
#
# The decoders take the whole owner table as ports, 34,816 of them at full size,
# which would need a die of about 880 um a side for the pins alone. They are
# laid out at the reduced size of jpm_dec instead, which gives 2,176 owner
# ports, so the four layouts are the boxes cut from the jpm_dec layout. With
# the shared-extent table each has 6,767 pins, which take a low utilization.
jpm_dec_host0_MODULE = jpm_dec_host
jpm_dec_host1_MODULE = jpm_dec_host
jpm_dec_host2_MODULE = jpm_dec_host
jpm_dec_host3_MODULE = jpm_dec_host
jpm_dec_host0_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=35 EXTENTS=128 HOST=0
jpm_dec_host1_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=35 EXTENTS=128 HOST=1
jpm_dec_host2_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=35 EXTENTS=128 HOST=2
jpm_dec_host3_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=35 EXTENTS=128 HOST=3
jpm_dec_host0_UTILIZATION = 7
jpm_dec_host1_UTILIZATION = 7
jpm_dec_host2_UTILIZATION = 7
jpm_dec_host3_UTILIZATION = 7

# Lay out the error queues of the register block, one layout for the four
# host queues and one for the global queue, whose sources differ
jpm_csr_errq_host_MODULE = jpm_csr_errq
jpm_csr_errq_glob_MODULE = jpm_csr_errq
jpm_csr_errq_host_PARAMS = SOURCES=4 DEPTH=16
jpm_csr_errq_glob_PARAMS = SOURCES=11 DEPTH=16

# Build the units that take sizes at full size
jpm_top_PARAMS   = EXTENT_LOG2=28 DEVICE_LOG2=39
jpm_scrub_PARAMS = EXTENT_LOG2=28 DEVICE_LOG2=39 INT_TRACKERS=32
jpm_coh_PARAMS   = EXTENT_LOG2=28 DEVICE_LOG2=39 FILTER_SETS=512 FILTER_WAYS=8
jpm_mem_idlist_PARAMS = ENTRIES=128 ID_W=6
jpm_trk_errq_PARAMS   = NUM_IN=4
jpm_mem_wrsp_PARAMS   = PORT=0

# Give the glue of the top and of a host port, a handful of gates each, a
# die of its own size
jpm_top_DIE_AREA   = 0 0 40 40
jpm_top_CORE_AREA  = 2 2 38 38
jpm_port_DIE_AREA  = 0 0 40 40
jpm_port_CORE_AREA = 2 2 38 38

# Leave room for the pins of the blocks with wide borders
#
# The pin placer needs about 0.1 um of die edge for each pin, so a block with
# many pins for its area gets a lower utilization.
jpm_msg_UTILIZATION       = 30
jpm_ecc_UTILIZATION       = 35
jpm_mem_UTILIZATION       = 6
jpm_mem_wrsp_UTILIZATION  = 30
jpm_mem_port_UTILIZATION  = 12
jpm_trk_UTILIZATION       = 7
jpm_trk_table_UTILIZATION = 20
jpm_trk_sweep_UTILIZATION = 6
jpm_csr_UTILIZATION       = 7
jpm_coh_UTILIZATION       = 40
jpm_coh_snoop0_UTILIZATION = 15
jpm_coh_snoop1_UTILIZATION = 15
jpm_coh_snoop2_UTILIZATION = 15
jpm_coh_snoop3_UTILIZATION = 15

# Lay out the decoder at a reduced size
#
# The 2,048-entry owner table alone is about 174,000 cells, so jpm_dec is laid
# out with 128 extents, which keeps it under the cell limit of one layout. With
# the leave and the shared-extent table it came to 41,926 cells at 256
# extents, and 30,856 at 128. A device then holds 128 extents, so DEVICE_LOG2
# shrinks with EXTENTS. The owner table leaves the block to the four host
# decoders, 2,176 pins in all, so the block gets a low utilization for the
# room they need at the die edge.
jpm_dec_PARAMS      = EXTENT_LOG2=28 DEVICE_LOG2=35 EXTENTS=128
jpm_dec_UTILIZATION = 14

# Lay out the tracker, its table and its line check at a reduced size
#
# The tracker table holds the state of every tracker and grows with their
# count, like the line check, and both are far past 40,000 cells at 416
# trackers (the tracker's own logic was about 435,000 cells before its table
# was split out, the line check about 108,000). They are built with 16 host
# and 8 internal trackers (4 scrub, 2 eviction and 2 sweep trackers), with the
# reservation and cap scaled down. With 24 host trackers the tracker's own
# logic came to 54,450 cells even with every child cut out, because its views
# of the table are read at 32 entries from 25 trackers on. The table, the
# timeout sweep, the allocator, the ready lists and the lookup queues are
# built at the same size as the tracker that holds them, so that they match
# its boxes. The response queue and the return pick fit at full size and are
# laid out there.
#
# The table is cut out of jpm_trk apart from the pickers that read it, because
# the equivalence checker found no answer on the two together.
TRK_REDUCED = HOST_TRACKERS=16 INT_TRACKERS=8 EVICT_TRACKERS=2 SWEEP_TRACKERS=2 HOST_RESERVED=2 HOST_CAP=8
jpm_trk_PARAMS       = $(TRK_REDUCED)
jpm_trk_table_PARAMS = HOST_TRACKERS=16 INT_TRACKERS=8 EVICT_FIRST=20 EVICT_TRACKERS=2 SWEEP_TRACKERS=2
jpm_trk_sweep_PARAMS = HOST_TRACKERS=16 INT_TRACKERS=8
jpm_trk_alloc_PARAMS = HOST_TRACKERS=16 INT_TRACKERS=8 SCRUB_TRACKERS=4 EVICT_TRACKERS=2 \
                       HOST_RESERVED=2 HOST_CAP=8
jpm_trk_check_PARAMS = TRACKERS=24
jpm_trk_ready_PARAMS = TRACKERS=24
jpm_trk_look_PARAMS  = TRACKERS=24
jpm_trk_evq_PARAMS   = DEPTH=16 ID_W=5

# Name the blocks that stand in for their parent's boxes at other parameters
#
# The layout check accepts these for every box of their module. They are the
# blocks at a reduced size, the blocks at full size cut from the reduced
# tracker, and the one memory port layout, which stands for all four. PORT
# fixes only the port number in the address of the port's error records.
LAYOUT_STAND_INS = jpm_dec jpm_trk jpm_trk_pick_ret jpm_trk_rsp jpm_mem_port

# Lay out the tracker's return pick at its size in the full tracker
jpm_trk_pick_ret_MODULE = jpm_trk_pick
jpm_trk_pick_ret_PARAMS = N=416

# Lay out each filter slice and each host's snoop queue
#
# The slices differ by the SLICE parameter, which fixes two bits of every
# line address they report, and the snoop queues by HOST, so each is laid out
# at full size as a block of its own.
jpm_coh_slice0_MODULE = jpm_coh_slice
jpm_coh_slice1_MODULE = jpm_coh_slice
jpm_coh_slice2_MODULE = jpm_coh_slice
jpm_coh_slice3_MODULE = jpm_coh_slice
jpm_coh_slice0_PARAMS = SLICE=0 EXTENT_LOG2=28 FILTER_SETS=512 FILTER_WAYS=8
jpm_coh_slice1_PARAMS = SLICE=1 EXTENT_LOG2=28 FILTER_SETS=512 FILTER_WAYS=8
jpm_coh_slice2_PARAMS = SLICE=2 EXTENT_LOG2=28 FILTER_SETS=512 FILTER_WAYS=8
jpm_coh_slice3_PARAMS = SLICE=3 EXTENT_LOG2=28 FILTER_SETS=512 FILTER_WAYS=8
jpm_coh_snoop0_MODULE = jpm_coh_snoop
jpm_coh_snoop1_MODULE = jpm_coh_snoop
jpm_coh_snoop2_MODULE = jpm_coh_snoop
jpm_coh_snoop3_MODULE = jpm_coh_snoop
jpm_coh_snoop0_PARAMS = HOST=0 EXTENT_LOG2=28 TRACKERS=416
jpm_coh_snoop1_PARAMS = HOST=1 EXTENT_LOG2=28 TRACKERS=416
jpm_coh_snoop2_PARAMS = HOST=2 EXTENT_LOG2=28 TRACKERS=416
jpm_coh_snoop3_PARAMS = HOST=3 EXTENT_LOG2=28 TRACKERS=416

# Reach the register file pins of jpm_msg along M4
#
# With vias allowed onto the pins, detailed routing stalled with violations
# between the via enclosures and the macros' supply rails, all at the pin edge
# of the twelve macros. The hook obstructs M5 over each pin column.
jpm_msg_POST_PDN = syn/macro_pin_guard.tcl

# Keep 10 ps of hold slack in hand at the repairs of jpm_msg
#
# Hold repair aims at zero slack on the wires of global routing, and the
# routed wires differ a little from them. After routing, an address pin of an
# ingress register file was left 0.1 ps short of hold at the fast corner.
jpm_msg_HOLD_MARGIN = 10

# Keep the same margin at the repairs of jpm_mem_port
#
# Without it, four flops of the read return buffer's free-slot register
# (u_rrb.free_slot_r) were left up to 1.5 ps short of hold after routing at
# the slow corner, and 2.3 ps at the fast corner.
jpm_mem_port_HOLD_MARGIN = 10

# Prove jpm_mem_port on a flat rebuild, as jpm_msg
#
# With the routed part as an instance of its own, the checker found no
# relation between the registers from every start state on the RTL of this
# round.
jpm_mem_port_EQ_FLAT = 1

# Keep the same margin at the repairs of jpm_trk
#
# Without it, routing left the tracker 5.0 ps short of hold at the slow corner
# on the RTL with the leave's snoop output.
jpm_trk_HOLD_MARGIN = 10

# Prove jpm_lane on a flat rebuild, as jpm_msg
#
# With the routed part as an instance of its own, the checker found no
# relation between the registers from every start state, and the block was
# proved from reset only, with its unreset receiver windows chosen after the
# reset.
jpm_lane_EQ_FLAT = 1

# Prove jpm_msg on one flat module rebuilt from the routed part and the packer
#
# With the part as an instance of its own, the checker paired none of the 14
# register file macros by name and found no answer, from every start state nor
# from reset, while the synthesized netlist before the cut was proved equal.
# Flat, the macros keep the names they have in the RTL.
jpm_msg_EQ_FLAT = 1

# Prove jpm_dec on a flat rebuild, as jpm_msg
#
# With the part as an instance of its own, the checker left four points
# undecided from every start state after its 30 minutes (o_coh_clear among
# them, 1,751 gates over 68 inputs and registers), and found no relation
# between the registers from reset.
jpm_dec_EQ_FLAT = 1

# Reach the register file pins of jpm_mem_port and jpm_mem_wrsp along M4, as
# in jpm_msg, whose macros they are
#
# Without the guard, the router left 275 violations on jpm_mem_wrsp, all at
# the pin column of its one register file.
jpm_mem_port_POST_PDN = syn/macro_pin_guard.tcl
jpm_mem_wrsp_POST_PDN = syn/macro_pin_guard.tcl

# Guard the register file pins of the filter RAMs and the snoop queues too
#
# Without the guard, the router left 2,959 violations on jpm_coh_slice0, 2,460
# of them on M4 at the pin columns of its 20 register files.
jpm_coh_slice0_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_slice1_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_slice2_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_slice3_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_snoop0_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_snoop1_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_snoop2_POST_PDN = syn/macro_pin_guard.tcl
jpm_coh_snoop3_POST_PDN = syn/macro_pin_guard.tcl
