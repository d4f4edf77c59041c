Synthesis and timing
====================

The block is synthesized for ASAP7 at the slow corner (RVT cells, SS, 0.63 V,
100 C) at 480 MHz, a period of 2083 ps. One constraint file,
``syn/jpm_top.sdc``, serves the whole block, each unit synthesized alone and
the layout. RAM arrays over 4,096 bits become ASAP7 fakeram and fakeregfile
macros, and everything else is built from standard cells. The commands of each
tool are in ``tools/`` (see ``tools/README.rst``).

Running synthesis
-----------------

You need ``FLOW_HOME`` set to the OpenROAD-flow-scripts ``flow`` folder, whose
ASAP7 platform gives the Liberty and LEF files.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Synthesizes ``jpm_top`` at full size (``EXTENT_LOG2 = 28``,
       ``DEVICE_LOG2 = 39``) into ``build/synth/jpm_top``
   * - ``make synth-units``
     - Synthesizes ``jpm_port``, ``jpm_dec``, ``jpm_trk``, ``jpm_mem``,
       ``jpm_scrub`` and ``jpm_csr`` one by one, each at full size and with the
       same constraints, into ``build/synth/UNIT``
   * - ``make pnr``
     - Lays out every block and checks the figures (see `Layout`_)
   * - ``make sim-netlist``, ``make sim-netlist-reset``
     - Simulates the synthesized ``jpm_top`` (see `Netlist simulation`_)

Each run prints its summary as ``synth:`` lines and keeps its full log beside
the netlist. The log holds the cell usage, the RAM macros, the 20 worst
endpoints, the five worst paths in full, and the ten worst paths from register
to register. ``SYNTH_THREADS`` sets the number of threads (4 by default).
Every run keeps what each module builds to in ``build/synth-cache``
(``SYNTH_CACHE``), and a later run takes the modules whose text and ports are
unchanged from there. The netlist is the same with or without the cache.

A run fails if the design holds a latch or a combinational loop, or if a
memory array over 4,096 bits would be built from flops.

The whole block with shared extents needs about 13 GB of memory at its peak
and about 25 minutes of processor time on 4 threads. On a machine shared
with other jobs, make sure that this much memory stays free for the whole
run, because the kernel ends the run when memory runs out.

Constraints
-----------

Every port but ``i_clk`` has a maximum and a minimum delay. The maximum delay
is the share of the period used outside the block, and the minimum delay
bounds hold. A minimum input delay of 35 ps is the clock-to-output of an ASAP7
flop at the fast corner, and a minimum output delay of -10 ps is minus the
hold time of the flop that captures the output, so the output must stay
stable 10 ps past the edge.

.. list-table::
   :header-rows: 1

   * - Ports
     - Max (ps)
     - Min (ps)
     - Reason for the maximum
   * - Unit ports (all not listed below)
     - 625 in, 625 out
     - 35 in, -10 out
     - A unit port faces another unit. Its far side is mostly a flop with a
       short wire, but some handshakes carry logic on both sides, so each side
       gets 30% of the period.
   * - ``i_rx_*``, ``i_tx_phy_ready``, ``o_tx_*``
     - 520
     - 35 in, -10 out
     - The PHY launches and captures its words in its own flops on ``i_clk``
       and sits at the die edge beside the lane logic. A quarter of the period
       covers its clock-to-output or setup and the short wire.
   * - ``i_axi_*``, ``o_axi_*``
     - 625
     - 35 in, -10 out
     - The memory controllers register their AXI channels but sit across the
       die, so the wire takes most of 30%.
   * - APB and ``o_irq_*``
     - 833
     - 35 in, -10 out
     - The APB bridge and the interrupt controller serve the whole chip and
       can be placed far away. 40% is left for the wire.
   * - ``i_rst_n``
     - 208
     - 35
     - The reset comes from a synchronizer beside the block, so only its
       clock-to-output counts outside, and the rest of the period is left for
       the buffer tree.

The clock has 50 ps of setup uncertainty for the jitter of its source and
10 ps of hold uncertainty. Inputs are driven by a ``BUFx2`` cell and outputs
carry 4 fF.

Reset
-----

``i_rst_n`` is a synchronous reset, so it reaches every flop through its data
logic and is timed like data. Before placement its net drives every flop of
the block with no buffer tree, and its delay would hide the real paths. The
constraints therefore declare a false path from ``i_rst_n``, and the layout
hook ``syn/time_reset.tcl`` removes it before clock tree synthesis, once
placement has buffered the net. From then on the reset is timed with the
208 ps input delay above. The port resets that the register block drives are
flops inside the block and are always timed.

RAM macros
----------

The RAM wrappers map an array onto macros when ``JPM_MACROS`` is defined,
which synthesis always does. Single-port arrays take the shallowest
fakeram7 macro that holds them, tiled in width, and two-port arrays take
fakeregfile_128x64, tiled in width and depth. Synthesis reads the macros'
Liberty files after the cells, and the layout lists their LEF files in
``ADDITIONAL_LEFS``. The macros are characterized at one corner only, which
both layout corners use.

.. list-table::
   :header-rows: 1

   * - RAM
     - Macro
     - Per instance
     - In the block
   * - Replay buffer (``jpm_ftx``)
     - fakeram7_256x256
     - 3
     - 12
   * - Write data buffer (``jpm_msg``)
     - fakeregfile_128x64
     - 10
     - 40
   * - Ingress queue, two banks (``jpm_msg``)
     - fakeregfile_128x64
     - 4
     - 16
   * - Extent table (``jpm_dec``)
     - fakeram7_2048x39
     - 1 per host
     - 4
   * - Read return buffer (``jpm_mem``)
     - fakeregfile_128x64
     - 9 per AXI port
     - 36
   * - Read and write response tables (``jpm_mem``)
     - fakeregfile_128x64
     - 2 per AXI port
     - 8
   * - Snoop filter set, 8 ways of 36 bits (``jpm_coh_slice``)
     - fakeregfile_128x64
     - 20 per slice
     - 80
   * - Snoop queue, four banks (``jpm_coh_snoop``)
     - fakeregfile_128x64
     - 4 per host
     - 16

Results
-------

Shared extents
~~~~~~~~~~~~~~

The RTL with shared extents adds the snoop filter (``jpm_coh``: four slices
with their set RAMs, the rule table and the snoop queues), 32 internal
trackers (416 in all), the coherence step and sweep trackers of the tracker
unit, and a packer with four flit buffers. The whole block was synthesized
with ``make synth`` at full size on 4 threads, and it misses the clock.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Flops
     - Area (um\ :sup:`2`, with macros)
     - Slack, estimate (ps)
     - Slack, ideal clock (ps)
     - Wall time (min)
   * - ``7e40068`` with the rule-table ports of ``8fa17de``
     - 2,643,088
     - 356,141
     - 453,552
     - -707
     - -884
     - 47

The run holds no latch and 212 macros: 4 fakeram7_2048x39, 12
fakeram7_256x256 and 196 fakeregfile_128x64. It took 24 minutes of processor
time and peaked at 12.8 GB. Two earlier runs of the same RTL were ended by
the kernel when the machine ran out of memory, and gave no figures.

The five worst endpoints with ideal clocks all start at the fill pointer of
the response packer of port 3 (``u_msg.u_tx.fill_r``) and end in the
registered pick of a memory ready list of the tracker unit.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack, ideal clock (ps)
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r[0]``
     - ``u_trk/g_port[3].u_ready.picked_r[2]``
     - -883.6
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r[0]``
     - ``u_trk/g_port[3].u_ready.picked_r[8]``
     - -876.5
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r[0]``
     - ``u_trk/g_port[3].u_ready.picked_r[0]``
     - -875.7
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r[0]``
     - ``u_trk/g_port[3].u_ready.picked_r[4]``
     - -869.4
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r[0]``
     - ``u_trk/g_port[3].u_ready.picked_r[6]``
     - -868.3

The picks of all four ready lists end such paths, from -830 ps to -884 ps.
The estimate finds two kinds of path late. The first is the path above
(-707 ps), and the second runs from the AXI read response input
(``i_axi_rresp``) into the syndrome stage of the read ECC of a memory port
(``u_mem/g_port[0].u_port.u_ecc.syn2_r``, -15.5 ps), against the 625 ps
input budget of the AXI ports. The estimate of ``jpm_port``, which gives
each side of a unit border a share of the period, also misses on the same
ready (-45.6 ps), on the snoop input of the packer from ``jpm_coh`` into its
header registers (-9.8 ps) and on three status outputs of the link state
machine (-18.0 ps to -15.9 ps). These shares are guesses of the estimate and
only the paths of the whole block decide.

Two units were also synthesized alone from the same script and constraints.
``jpm_coh`` has 77,329 cells and 11,820 flops and meets the clock by the
estimate with 2 ps to spare, on a path from its snoop timeout input to its
fail-stop reason output that crosses the unit with both port budgets. Its
rule table (``s2_req_r`` to ``s3_ways_r`` of a slice) has 60 ps to spare by
the estimate and -166 ps with ideal clocks. ``jpm_port`` meets the clock by
19 ps, see `Worst paths`_.

Before shared extents
~~~~~~~~~~~~~~~~~~~~~

The full ``jpm_top`` was synthesized at full size with ``make synth`` on 4
threads. The estimate times the whole block again with its own wires, because
the units keep their hierarchy. The table gives the runs on the RTL with
the fair share of the tracker pool and with ``jpm_trk``, ``jpm_mem``,
``jpm_csr`` and ``jpm_ltsm`` split into files of their own. The first of them
missed the clock by 142 ps, and each run after it measured one more change
(see `Worst paths`_). Five runs before these, on the RTL before
the fair share and the splits, missed by 346 ps, 42 ps, 103 ps and 8 ps and
then met the clock with 5 ps to spare. The estimate prints whole
picoseconds, and the last two rows give the slack of its latest path to a
tenth.

.. list-table::
   :header-rows: 1

   * - Commit
     - Change measured
     - Cells
     - Flops
     - Area (um\ :sup:`2`, with macros)
     - Slack, estimate (ps)
     - Slack, ideal clock (ps)
     - Wall time (min)
   * - ``964d0ad``
     - Fair share and file splits
     - 1,888,575
     - 274,899
     - 326,746
     - -142
     - -349
     - 14
   * - ``9482b45``
     - Ready-list pick registered by source
     - 1,872,828
     - 274,915
     - 325,456
     - -3
     - -362
     - 8
   * - ``6719dc1``
     - Pick pointer from the fill of the pick
     - 1,855,053
     - 274,899
     - 324,628
     - -8
     - -264
     - 11
   * - ``1aa048a``
     - Response pick gated at its grant
     - 1,848,102
     - 274,899
     - 324,114
     - 4
     - -299
     - 26
   * - ``9f08eb1``
     - Write enable of the write data buffer held low in reset, egress reads
       kept after a fail-stop
     - 1,847,937
     - 274,899
     - 324,057
     - -0.4
     - -266
     - 6
   * - ``ce6141a``
     - Write base of the flit unpacker back to zero with the last line
     - 1,846,128
     - 274,899
     - 323,746
     - 0.2
     - -377
     - 12

Every run holds no latch and the same macros: 12 fakeram7_256x256, 4
fakeram7_2048x39 and 92 fakeregfile_128x64. The wall times are those of a
machine shared with other jobs, with the build cache of an earlier run (see
`Running synthesis`_), and each run peaked at about 9 GB.

The latest run, on commit ``ce6141a``, the last RTL before shared extents, meets the
clock by the estimate with 0.2 ps to spare. Its latest path runs from the
write base of the flit unpacker (``u_msg.u_rx.write_base_r``) through the
line select and the SECDED encoder of the write data buffer into the write
data of its macro, and the next runs inside ``jpm_ftx``, from the beat index
of the flit builder into the write data of the replay buffer macro, with
1.9 ps to spare. The run before it, on ``9f08eb1``, missed by 0.4 ps on the
same path, where the select still compared the write count with zero (see
`Worst paths`_). With ideal clocks the worst endpoints of the latest run
(-377 ps to -361 ps) are the read address queue of a memory port and the pop
of a tracker ready list, both reached from the fail flag of another port's
link state machine (``u_ltsm.u_train.fail_r``), which fans out to every unit
that retires that port's work. The ideal-clock figure does not let a path
gain the clock tree or buffering, and the estimate finds none of these late.
The run on ``9f08eb1`` had its worst ideal-clock endpoint in the count of a
ready list (-266 ps), and the runs before it in tracker states reached from
the registered pick of a ready list (-299 ps), the lane transmitter's output
word (``u_lane.u_tx.data_r``, -349 ps), the entries of a ready list (-362 ps)
and tracker states reached from the count of a ready list (-264 ps).

Each unit was also synthesized alone with ``make synth-units``, at full size
and from the same constraints, to show which unit holds which paths. There,
paths between units are timed only against the unit port budgets above.

Two slack figures are given. The estimate is synthesis' own, with the clock
tree, wires and port buffers of a layout. The ideal-clock figure times the
netlist with ideal clocks and wire loads by fan-out, before any repair. It is
pessimistic at the unit inputs, because it does not let an input gain the
clock tree latency.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um\ :sup:`2`, with macros)
     - Slack, estimate (ps)
     - Slack, ideal clock (ps)
     - Macros
   * - ``jpm_port`` (one of four)
     - 125,022
     - 21,900
     - 29,250
     - 39
     - -5
     - 3 fakeram7_256x256, 12 fakeregfile_128x64
   * - ``jpm_dec``
     - 251,472
     - 39,696
     - 49,090
     - 1
     - -25
     - 4 fakeram7_2048x39
   * - ``jpm_trk``
     - 763,880
     - 69,830
     - not recorded
     - 38
     - -147
     - none
   * - ``jpm_mem``
     - 300,004
     - 69,820
     - not recorded
     - 66
     - -48
     - 44 fakeregfile_128x64
   * - ``jpm_scrub``
     - 10,912
     - 1,365
     - 1,459
     - 33
     - -103
     - none
   * - ``jpm_csr``
     - 31,690
     - 6,253
     - not recorded
     - 2
     - 14
     - none

The unit rows come from earlier runs, before the fair share of the tracker
pool, the file splits and the tracker changes above, which the whole-block
runs include. ``make synth-units`` was not run on the current RTL. The
``jpm_trk``, ``jpm_mem`` and ``jpm_csr`` rows come from the runs after the
registered ready-list pop, whose area was not recorded, and the other rows
from runs before the replay fail-stop change of ``jpm_ftx``, the retrain cause
of ``jpm_ltsm`` and the write select of the flit unpacker. No unit holds a latch or a combinational loop, and every
RAM array over 4,096 bits is a macro. The ``jpm_csr`` netlist was proved equal to its RTL by
``make eq-jpm_csr``, with registers free to differ and the RTL allowed any
power-up state.

Worst paths
-----------

The latest path of the block with shared extents crosses two units. The
response packer offers its ready (``o_rsp_ready``) from the header and line
counts of the filling buffer, selected by the fill pointer, and from the
credit counts of the host. The tracker unit uses the ready in the same
cycle, in its response handshake (``rsp_fire``) and in the stall input of its
allocator, and from there the path reaches the registered pick of every
memory ready list.
With ideal clocks the packer's part takes 775 ps over 10 cells and the
tracker unit's part 2,111 ps over 47 cells. The tracker unit's part misses
the clock by itself, so the path can only be closed in the tracker unit, by
registering what it takes from the ready before the ready lists see it.
That change was not made, and the block misses the clock until it is.

The packer now keeps the two counts of the filling buffer in registers of
their own (``fill_hdr_count_r``, ``fill_line_count_r``), which takes the
four-way select off its part of the path. The next buffer is always empty
when the filling one is sealed, or is emptied by that cycle's send, so the
copies are cleared at a seal, and an assertion (``a_head_select``) checks
them against the counts of the buffer.

In ``jpm_port`` alone the two latest paths ended in the write data of a
macro behind a SECDED encoder. The first ran from the head pointer of the
packer through the select of the head buffer into the replay buffer of
``jpm_ftx`` (19 ps to spare), and the second from the write base of the
flit unpacker into the write data buffer (22 ps). The second is the path
that left the RTL before shared extents 0.2 ps in the whole block. The packer now selects
its head buffer with a one-hot copy of the head pointer and a mask of the
used line slots, and the unpacker selects its line with a one-hot copy of
the write base, so neither select needs a decode or a compare. Both change
no cycle of either unit, and an assertion ties each copy to its pointer.
With both changes ``jpm_port`` meets the clock by 51 ps, and its latest
path runs from the read count of the unpacker into the write data of the
ingress queue. The replay buffer path has 62 ps to spare, and the write data
buffer path is no longer among the eight latest. With the registered fill
counts as well, ``jpm_port`` meets the clock by 25 ps. Its latest path then
runs inside ``jpm_ftx``, from the beat index of the flit builder into the
write data of the replay buffer, which none of the three changes touched,
so that figure moves by some tens of picoseconds between runs that change
other logic of the unit.

.. list-table::
   :header-rows: 1

   * - ``jpm_port`` alone
     - Cells
     - Slack, estimate (ps)
     - Latest path
   * - Before the changes
     - 147,082
     - 19
     - Packer head pointer to the replay buffer
   * - One-hot head and write selects
     - 149,143
     - 51
     - Unpacker read count to the ingress queue
   * - Registered fill counts as well
     - 148,060
     - 25
     - Flit builder beat index to the replay buffer

The effect of the registered fill counts on the latest path of the whole
block was not measured, because the whole block was not synthesized again
with them. The next run of ``make synth`` gives that figure.

``jpm_mem`` first missed the clock by 330 ps in its slot allocators. In the
read return buffer and in the write response table, the free map was updated
with the slot allocated and the slots freed in the same cycle, and the lowest
free slot of the 128 was then searched in that cycle too, starting at the
egress request or the arbitration of the ready heads. The allocator now
searches the registered map with the offered slot masked, so this cycle's
allocation and frees only pick between two registered results, and a freed
slot is offered a cycle later. The per-host slot counts of the read return
buffer then led at -597 ps with ideal clocks, because the owner of a freed
slot was read from the 128-entry owner table in the cycle of the free. The
owner is now looked up in that cycle and counted in the next, which can hold
a host back for a cycle but never lets it past its cap. With both changes
``jpm_mem`` meets the clock by the estimate with 40 ps to spare (``make
synth-units SYNTH_UNITS=jpm_mem``), and the full-block figures above include
both changes.

``jpm_trk`` missed the clock by 398 ps with ideal clocks from its request
inputs into the tracker table. The handshake with ``jpm_dec`` depends on the
drain bit of the request and on the host tracker counts, and every table
entry was written from it in the same cycle. The requests taken and their
tracker numbers are now registered at the tracker boundary, and the table is
written from these registers in the next cycle, which is stage 1 of the line
check. The pipeline keeps its length, so the idle read latency stays at 40
cycles (``mem_measure``). The allocator counts the trackers in stage 1 as
busy, and ``doc/trk_model.rst`` describes how the model and the tests cover
the stage. With this change ``jpm_trk`` meets the clock by the estimate with
23 ps to spare (``make synth-units SYNTH_UNITS=jpm_trk``).

Two paths of that run still missed with ideal clocks, by 262 ps and 176 ps,
and both were changed afterwards. The offer of the next free tracker decoded
each candidate number into a 400-bit mask, chose between fresh and free trackers, picked and then
added the bank offset. The candidates and last cycle's takes are now kept as
one-hot masks, both picks run side by side, and the encoder folds in the bank
offset. A read completion woke its tracker's successor through a 400-way view
of each tracker's line-work end, which muxed the completion status by the
tracker's port. The status is now taken from the port that delivered the
completion, which is always the tracker's own. With both changes ``jpm_trk``
meets the clock by the estimate with 26 ps to spare, and its row above is
from that run. Its worst path with ideal clocks now runs from a registered
read completion into the tracker state, at -195 ps.

With the fair share of the tracker pool and the file splits, the whole block
missed the clock by 142 ps by the estimate. The latest path ran from the
registered pick of a ready list (``pick_valid_r`` of ``jpm_trk_ready``)
through the room check of each source, the 400-way pick of the ready trackers
and the tracker table into the tracker state (``mstate_r``). The pick is now
registered by its source (``picked_r``), so the room check starts at a
register. The next run missed by 3 ps in the pointer of the round-robin pick
(``jpm_trk_pick``), which filled the registered one-hot grant again to find
the positions above it. That fill is now taken from the pick itself and
registered in place of the grant. The run after that missed by 8 ps from the count
of a response queue (``jpm_trk_rsp``) through its room check, the 384-way pick
of the pending responses and the encoder of the picked tracker number
(``rpick_id_r``). The room now gates the grant and holds the pointer, instead
of masking every request ahead of the pick. Each of these changes keeps the
behaviour of its module cycle for cycle, and the tracker unit tests and
``mem_smoke`` pass after each.

With the three changes the whole block met the clock by the estimate
(`Results`_). They were measured in the whole block only, not by
``make synth-units``.

Two one-line fixes of the message unit followed (the write enable of the
write data buffer held low in reset, and the queued egress reads kept after
a fail-stop), and the next run missed by 0.4 ps from the write count of the
flit unpacker (``write_left_r``) into the write data of the buffer macro.
The line to write was selected by the write base only while the count was
nonzero, so the count's compare sat ahead of a select that fans out to 576
data and mask bits and then the buffer's SECDED encoder. The write base
register now returns to zero with the last line of a flit, which makes the
compare unnecessary, and an assertion (``a_write_base_idle``) checks that
the base is zero whenever no line is left to write. The unit tests and every
top-level test pass with the change, and the whole block meets the clock by
the estimate with 0.2 ps to spare. That margin is thin, and the replay
buffer path of ``jpm_ftx`` is within 2 ps of the clock as well. Registering
the write port of each buffer would give both paths a cycle of their own at
the cost of one cycle of write latency, and was not done.

The other units meet the clock by the estimate. Their worst paths with ideal
clocks are listed below. All but the ``jpm_trk`` paths start at unit input
ports, where the ideal-clock figure is pessimistic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Logic
     - Slack, ideal clock (ps)
   * - ``jpm_csr``
     - ``i_host_err_valid``
     - error queue ``drops_r``
     - Dropped-record counter
     - -118
   * - ``jpm_scrub``
     - ``i_scr_ready``
     - ``patrol_count_r``
     - 32-bit patrol counter
     - -103
   * - ``jpm_port``
     - ``i_cfg``
     - ``u_ltsm.retrain_bucket_r``
     - Leaky bucket of retrains against its configured leak
     - -5
   * - ``jpm_dec``
     - ``i_cmd``
     - ``owner_r``
     - Owner table write decode, 2048 entries
     - -25
   * - ``jpm_trk``
     - ``rd_done_r``
     - ``mstate_r``
     - Tracker state update on a read completion
     - -195

Layout
------

The block is far past 40,000 cells, so it is laid out unit by unit in blocks
of fewer than 40,000 cells each, with the stock OpenROAD-flow-scripts flow for
ASAP7 and one configuration (``syn/config.mk``) and constraint file
(``syn/jpm_top.sdc``). A layout block is a module at its parameters with some
of its children cut out, and each child that is cut out is a block of its
own. ``syn/blocks.mk`` lists the blocks. Most blocks are laid out at full
size. The decoder, the tracker and the tracker table hold more than 40,000
cells in their own logic, so they are laid out at reduced sizes through their
parameters: the decoder and its host decoders with 128 extents (``EXTENTS``),
and the tracker with the blocks cut from it with 16 host and 8 internal
trackers (4 scrub, 2 eviction and 2 sweep trackers), 2 reserved and at most
8 per host (``HOST_TRACKERS``, ``INT_TRACKERS``, ``EVICT_TRACKERS``,
``SWEEP_TRACKERS``, ``HOST_RESERVED``, ``HOST_CAP``).

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Children cut out
   * - ``jpm_top``
     - ``jpm_top``, the top-level glue
     - every unit
   * - ``jpm_scrub``
     - the unit
     - none
   * - ``jpm_csr``
     - ``jpm_csr``
     - the error queues (``jpm_csr_errq``)
   * - ``jpm_csr_errq_host``, ``jpm_csr_errq_glob``
     - ``jpm_csr_errq`` with 4 sources, one layout for the four host queues,
       and with 11 sources, the global queue
     - none
   * - ``jpm_port``
     - ``jpm_port``, the glue of a host port
     - ``jpm_lane``, ``jpm_ltsm``, ``jpm_frx``, ``jpm_ftx``, ``jpm_msg``
   * - ``jpm_lane``
     - ``jpm_lane``
     - ``jpm_lane_tx``
   * - ``jpm_msg``
     - ``jpm_msg``, with its unpacker, write data buffer and ingress queue
     - the flit packer (``jpm_msg_tx``)
   * - ``jpm_ltsm``, ``jpm_frx``, ``jpm_lane_tx``, ``jpm_ftx``,
       ``jpm_msg_tx``
     - the module, with its own children inside
     - none
   * - ``jpm_mem``
     - ``jpm_mem``
     - ``jpm_mem_port``
   * - ``jpm_mem_port``
     - ``jpm_mem_port``, one layout for all four, with its issue, write data
       and read response steps inside
     - ``jpm_ecc``, ``jpm_mem_wrsp``, the read ID list (``jpm_mem_idlist``)
   * - ``jpm_ecc``, ``jpm_mem_wrsp``, ``jpm_mem_idlist``
     - the module
     - none
   * - ``jpm_coh``
     - ``jpm_coh``, the sweep walk and the glue of the snoop filter
     - ``jpm_coh_slice``, ``jpm_coh_snoop``
   * - ``jpm_coh_slice0`` to ``jpm_coh_slice3``
     - ``jpm_coh_slice`` with ``SLICE`` = 0 to 3, each with its filter RAM
       of 20 register files
     - none
   * - ``jpm_coh_snoop0`` to ``jpm_coh_snoop3``
     - ``jpm_coh_snoop`` with ``HOST`` = 0 to 3, each with its snoop queue
       of 4 register files
     - none
   * - ``jpm_dec``
     - ``jpm_dec`` with 128 extents
     - ``jpm_dec_host``
   * - ``jpm_dec_host0`` to ``jpm_dec_host3``
     - ``jpm_dec_host`` with ``HOST`` = 0 to 3 and 128 extents
     - none
   * - ``jpm_trk``
     - ``jpm_trk`` with 16 host and 8 internal trackers
     - ``jpm_trk_table``, ``jpm_trk_sweep``, ``jpm_trk_alloc``,
       ``jpm_trk_check``, ``jpm_trk_ready``, ``jpm_trk_rsp``,
       ``jpm_trk_pick``, ``jpm_trk_look``, ``jpm_trk_evq``,
       ``jpm_trk_errq``
   * - ``jpm_trk_table``, ``jpm_trk_sweep``, ``jpm_trk_alloc``,
       ``jpm_trk_check``, ``jpm_trk_ready``, ``jpm_trk_look``,
       ``jpm_trk_evq``
     - the module at the tracker's reduced size, one layout for each of the
       repeated ones (the allocator with its share counter inside, the lookup
       queue with its pick)
     - none
   * - ``jpm_trk_rsp``, ``jpm_trk_errq``
     - the module at full size, where its size does not depend on the
       tracker count, one layout for the repeated ones
     - none
   * - ``jpm_trk_pick_ret``
     - ``jpm_trk_pick`` with ``N`` = 416, the return pick
     - none

At full size the own logic of ``jpm_dec`` (the 2,048-entry owner table) is
about 174,000 cells, the tracker state of 400 trackers, now in
``jpm_trk_table``, about 435,000, and ``jpm_trk_check`` alone 108,489, which
is why these are reduced. The host decoders are about 18,400 cells each at
full size, but there each takes the whole owner table as 34,816 input ports,
and a full-size layout of one of them missed setup by 2,420 ps across its die
and was stopped, so they are laid out at the decoder's reduced size too.
With the leave and the shared-extent table, ``jpm_dec`` came to 41,926 cells
at 256 extents, so it is now laid out with 128. With the coherence step and
the eviction and sweep trackers, the own logic of ``jpm_trk`` came to 54,450
cells with 24 host and 8 internal trackers even with every child cut out,
because its views of the table are read at 32 entries from 25 trackers on.
With 16 host trackers it is 27,705 cells. The message unit came to 56,379
cells with the snoop messages and the four-buffer flit packer, and
``jpm_csr`` to 41,286, so the packer and the error queues are cut out of
them.

Every block with register file macros obstructs M5 over their pin columns
(``syn/macro_pin_guard.tcl``): ``jpm_msg``, ``jpm_mem_port``,
``jpm_mem_wrsp``, the filter slices and the snoop queues. Vias dropped onto
those pins left M4 spacing violations against the macros' supply rails
(2,959 router violations on ``jpm_coh_slice0`` without the guard, 2,460 of
them on M4).

Running the layout
~~~~~~~~~~~~~~~~~~

You need ``FLOW_HOME`` set as for synthesis. Each block is built in
``build/layout/BLOCK``. Start ``make pnr`` from an empty build folder, so that
no report of an earlier run is read. A block is synthesized again when the
RTL, the constraints, the synthesis script or its module, parameters or cut
in ``syn/blocks.mk`` change. Every RTL file is a prerequisite of every block,
so after a change of the RTL use ``make recheck-BLOCK`` to keep the blocks
whose netlist did not change. The synthesis of a block records the last
commit of ``rtl/`` (``rtl_commit``), and the table gives it for each row.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make pnr``
     - Builds every block as below, ``LAYOUT_JOBS`` (2) at a time with
       ``LAYOUT_THREADS`` (2) threads each, then runs ``make pnr-check``
   * - ``make synth-BLOCK``
     - Synthesizes the block with its cut children as black boxes and cuts
       them out of the netlist
   * - ``make pnr-BLOCK``
     - Places, routes and fills the block at both corners, to GDS
   * - ``make eq-BLOCK``
     - Proves the routed block equal to its RTL
   * - ``make recheck-BLOCK``
     - Synthesizes a laid-out block again from the tree as it is. Where the
       netlist is the same byte for byte and no layout setting has changed,
       it marks the layout current, so that the next ``make eq-BLOCK`` keeps
       the layout and only proves it again against the RTL. Otherwise the
       block is laid out again.
   * - ``make pnr-check``
     - Reads the reports of every block, prints the table of figures, writes
       it as ``build/layout/table.rst`` and fails if any figure misses or is
       missing

A block passes when detailed routing has routed every signal net of two pins
or more, the router reports no DRC violation, the worst setup and hold slack
are zero or more at the slow (WC, 0.63 V, 100 C) and fast (BC, 0.77 V, 25 C)
corners with extracted parasitics, and the routed netlist is proved equal to
its RTL. ``scripts/check_layout.py`` makes these checks. It fails a block
when:

* a report is missing (the synthesis summary, the cut report, the layout
  figures, the router's DRC report or log, or the equivalence verdict), or a
  line of one of them is not understood;
* the block holds more than 40,000 cells, and so was not laid out;
* the block was synthesized from RTL with changes that are not committed;
* a child that it cuts out is not laid out by any block of the list, or only
  at other parameters than the box it leaves, unless that block is named in
  ``LAYOUT_STAND_INS`` of ``syn/blocks.mk`` (the reduced blocks, the blocks
  at full size cut from the reduced tracker, and the one memory port layout
  that stands for all four);
* a slack is negative, or is not a number that a timed path gives;
* the router left a DRC violation or a net without wires;
* the equivalence checker did not end with exit 0 and an ``EQUIVALENT``
  verdict.

Cutting a block
~~~~~~~~~~~~~~~

Synthesis leaves the children to be cut as black boxes, named by their
parameters, and ``syn/cut_netlist.py`` removes them from the netlist. A net
between the remaining cells and a box or a port of the block becomes a port
of the part that is laid out (``MODULE_part``). Where the net is a port of the
block, the part's port keeps that name with the bit appended
(``i_axi_rdata_17``), so the port budgets still find it. The other ports are
named after the box pin (``u_ecc_o_data_3``). Nets that run only between
boxes, or from a port straight into a box, have no cell in the part and are
left to the level above. The clock is a port of every part. The script also
writes ``whole.v``, the module rebuilt from the part and the boxes, which the
equivalence check reads, and lists the boxes in its report.

Constraints of a block
~~~~~~~~~~~~~~~~~~~~~~

Every block is timed with ``syn/jpm_top.sdc`` as it stands. A port of the
block that is a port of ``jpm_top`` keeps its PHY, AXI or APB budget, and
every other port, a unit port or the pin of a cut child, faces another block
and gets the unit budget (625 ps maximum, 35 ps minimum in and -10 ps out).
The reset is excluded before clock tree synthesis and timed after it, as
described in `Reset`_.

The port delays are given against a virtual clock, ``port_clock``, of the
same period and uncertainty as ``core_clock``. The neighbouring blocks sit on
the same balanced clock tree, so their registers see the edge as late as the
registers of the block do. After the floorplan the router keeps the latency
of ``port_clock`` at the arrival of ``core_clock`` at the block's registers
(the earliest arrival for hold, the latest early one for setup). Synthesis
and the steps before the clock tree time both clocks as ideal. Without this,
an input register of ``jpm_msg`` met its neighbour's edge early by the
440 ps insertion delay, and thousands of inputs failed hold that hold repair
could not mend.

Each corner is timed in a mode of its own, with the same constraints
(``syn/corner_modes.tcl``, run each time the flow loads the design). A
virtual clock has one latency in a mode, so with both corners in one mode the
latency of ``port_clock`` ran from the earliest arrival of the fast tree to
the latest of the slow tree. On ``jpm_mem_port`` that was 189 ps to 343 ps,
where the fast tree alone spans 188 ps to 227 ps and the slow tree 323 ps to
381 ps. Every port path then read well over 100 ps worse than it is, hold
repair padded about 11,500 outputs at the fast corner, the rows near them
filled up, and the routed block missed hold at the fast corner by 1.4 ps in
three attempts. With a mode for each corner, the same block needs 311 hold
buffers after the clock tree and meets hold at both corners. The scenes that
the flow makes for its corners stay behind in a mode without constraints,
where nothing is timed.

The pin placer needs about 0.1 um of die edge for each pin, so the blocks
with many pins for their area are placed at a lower core utilization than the
50% of the others (``jpm_mem`` and ``jpm_trk_sweep`` 6%, ``jpm_trk``,
``jpm_csr`` and the host decoders 7%, ``jpm_mem_port`` 12%, ``jpm_dec``
14%, the snoop queues 15%, ``jpm_trk_table`` 20%, ``jpm_msg`` and
``jpm_mem_wrsp`` 30%, ``jpm_ecc`` 35%, ``jpm_coh`` 40%). Where a block's
pins do not fit, the pin placer stops with the die perimeter it needs
(PPL-0024), and the utilization is lowered by the square of the ratio of the
two perimeters, with some margin. The top-level glue and the glue of a host
port have a fixed die of 40 um by 40 um.

Layout results
~~~~~~~~~~~~~~

Every block passes, read back by one ``make pnr-check`` on the final RTL
(RTL commit ``97bbe8c``). That RTL changes the lane receiver and link
training: the lanes in use are deskewed against the latest lane in use once
the lane map is set, and no receive word reaches the flit layer in the
realign cycle that ends a drain. The change touches ``jpm_lane``,
``jpm_ltsm`` and ``jpm_ltsm_train``, and ``jpm_port`` gains one wire
(``lane_map_set``) from ``jpm_ltsm`` to ``jpm_lane``.

The 40 blocks other than ``jpm_lane``, ``jpm_ltsm`` and ``jpm_port`` were
laid out on the RTL before that change (``7dd576a``) by two ``make pnr``
runs into the same build folder, one of 37 blocks and one of
``jpm_trk_alloc``, ``jpm_trk_sweep`` and ``jpm_top``. Each of the 40
was then synthesized again with ``make recheck-BLOCK`` on the final RTL and
gave the same netlist byte for byte, so every one of these layouts was kept.
``jpm_top`` is among them, because the ports of ``jpm_port`` did not change.
A last ``make pnr`` over the whole list of ``syn/blocks.mk`` then laid out
``jpm_lane``, ``jpm_ltsm`` and ``jpm_port`` on the final RTL, left the 40
kept layouts as they were, and proved every block equal to the final RTL.
Both ends of the new wire are cut children of ``jpm_port``, so the part of
``jpm_port`` that is laid out holds the same 19 cells as on the RTL before
the change. No ECO was made, and the tree holds no ECO or metal-change
script.

The final RTL was checked out in a second tree. Note that the recheck
compares the layout settings with the layout by file time, and a fresh
checkout gives every file a new time, so it would have sent every block
back. Before the rechecks, each file that the final commit leaves unchanged
was therefore given the time of its copy in the first tree. The layout
settings, the constraints, the scripts and the Makefile are the same in both
trees.

The RTL column gives the commit at which a row was proved and, where the
layout was kept, the commit at which it was laid out. Each block took two
threads, on a machine shared with test runs. The run of 37 blocks took two
at a time and 64 minutes, the run of three blocks took one at a time and
3 minutes, the rechecks took three at a time and 2 minutes, and the last
run, which laid out three blocks and proved all 43, took three at a time
and 6.5 minutes. The synthesis column is the estimate of synthesis for the block
with its children boxed. The layout columns are the worst slack of each
check at each corner after detailed routing and fill, with parasitics
extracted from the routed wires. The area is the placed area of cells and
macros. The DRC column is the router's count of violations, and a net counts
as routed when it has wires. The cells are those of the part that is laid
out, without the cut children.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um\ :sup:`2`)
     - Synthesis (ps)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Routed nets
     - RTL
     - Equivalence
   * - ``jpm_lane``
     - 35,723
     - 4,977
     - 5
     - 313.2
     - 43.6
     - 550.0
     - 24.4
     - 0
     - 39,701 of 39,701
     - ``97bbe8c``
     - equal
   * - ``jpm_msg``
     - 26,481
     - 8,244
     - 10
     - 261.5
     - 35.5
     - 670.5
     - 10.3
     - 0
     - 35,540 of 35,540
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_msg_tx``
     - 28,743
     - 4,586
     - 16
     - 110.6
     - 53.6
     - 454.3
     - 20.8
     - 0
     - 33,698 of 33,698
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_csr``
     - 14,278
     - 2,588
     - 83
     - 200.0
     - 6.2
     - 396.3
     - 11.4
     - 0
     - 27,734 of 27,734
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_ftx``
     - 26,886
     - 13,131
     - 41
     - 306.6
     - 36.0
     - 635.3
     - 10.4
     - 0
     - 36,672 of 36,672
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_dec``
     - 30,624
     - 5,238
     - 3
     - 234.6
     - 55.7
     - 551.2
     - 17.6
     - 0
     - 41,055 of 41,055
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_mem_port``
     - 36,013
     - 9,260
     - 31
     - 78.4
     - 34.9
     - 434.3
     - 11.5
     - 0
     - 54,291 of 54,291
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_frx``
     - 19,487
     - 3,329
     - 9
     - 308.0
     - 52.0
     - 877.2
     - 27.4
     - 0
     - 24,191 of 24,191
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_slice0``
     - 9,747
     - 7,257
     - 3
     - 498.9
     - 52.7
     - 640.8
     - 24.2
     - 0
     - 13,487 of 13,487
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_slice1``
     - 9,747
     - 7,269
     - 3
     - 514.3
     - 53.6
     - 643.5
     - 22.4
     - 0
     - 13,674 of 13,674
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_slice2``
     - 9,747
     - 7,286
     - 3
     - 510.9
     - 57.0
     - 644.7
     - 17.6
     - 0
     - 13,823 of 13,823
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_slice3``
     - 9,747
     - 7,266
     - 3
     - 421.6
     - 52.4
     - 644.0
     - 24.3
     - 0
     - 13,609 of 13,609
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_table``
     - 19,487
     - 3,131
     - 25
     - 403.3
     - 7.4
     - 923.7
     - 12.5
     - 0
     - 27,226 of 27,226
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk``
     - 33,239
     - 5,885
     - -52
     - 24.4
     - 9.2
     - 360.0
     - 14.7
     - 0
     - 55,854 of 55,854
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_ecc``
     - 13,368
     - 2,436
     - 38
     - 652.5
     - 18.3
     - 1051.7
     - 12.9
     - 0
     - 18,667 of 18,667
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_mem_wrsp``
     - 16,685
     - 2,790
     - 35
     - 612.7
     - 43.4
     - 1002.2
     - 17.2
     - 0
     - 17,690 of 17,690
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_ready``
     - 11,091
     - 1,835
     - 0
     - 91.0
     - 47.6
     - 447.1
     - 15.2
     - 0
     - 13,771 of 13,771
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_scrub``
     - 11,033
     - 1,656
     - 19
     - 268.8
     - 14.9
     - 862.3
     - 16.3
     - 0
     - 13,564 of 13,564
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_check``
     - 8,525
     - 1,167
     - 254
     - 440.6
     - 31.7
     - 621.8
     - 24.4
     - 0
     - 11,644 of 11,644
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh``
     - 1,856
     - 330
     - 5
     - 258.1
     - 51.1
     - 533.2
     - 27.8
     - 0
     - 3,861 of 3,861
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_snoop0``
     - 8,549
     - 2,500
     - 16
     - 80.2
     - 67.7
     - 437.7
     - 21.0
     - 0
     - 13,389 of 13,389
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_snoop1``
     - 8,549
     - 2,500
     - 16
     - 88.3
     - 68.1
     - 434.4
     - 12.9
     - 0
     - 13,328 of 13,328
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_snoop2``
     - 8,549
     - 2,494
     - 16
     - 81.8
     - 69.3
     - 439.1
     - 13.7
     - 0
     - 13,338 of 13,338
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_coh_snoop3``
     - 8,549
     - 2,493
     - 16
     - 88.1
     - 68.1
     - 441.6
     - 19.6
     - 0
     - 13,318 of 13,318
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_mem``
     - 8,957
     - 1,742
     - 16
     - 186.6
     - 18.0
     - 490.4
     - 19.9
     - 0
     - 16,099 of 16,099
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_mem_idlist``
     - 7,710
     - 1,178
     - 18
     - 257.9
     - 64.4
     - 521.8
     - 23.7
     - 0
     - 7,965 of 7,965
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_rsp``
     - 7,258
     - 916
     - 5
     - 87.6
     - 49.8
     - 444.2
     - 17.3
     - 0
     - 8,664 of 8,664
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_pick_ret``
     - 6,583
     - 844
     - 3
     - 71.8
     - 48.8
     - 436.8
     - 15.7
     - 0
     - 7,963 of 7,963
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_lane_tx``
     - 5,802
     - 958
     - 71
     - 568.6
     - 45.4
     - 675.7
     - 30.2
     - 0
     - 7,762 of 7,762
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_dec_host0``
     - 14,667
     - 2,650
     - 3
     - 71.4
     - 51.4
     - 427.5
     - 17.6
     - 0
     - 23,773 of 23,773
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_dec_host1``
     - 14,788
     - 2,651
     - 33
     - 64.5
     - 55.3
     - 413.7
     - 20.4
     - 0
     - 24,060 of 24,060
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_dec_host2``
     - 15,011
     - 2,624
     - 23
     - 70.1
     - 50.2
     - 433.2
     - 15.9
     - 0
     - 23,736 of 23,736
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_dec_host3``
     - 15,890
     - 2,761
     - 26
     - 79.4
     - 53.4
     - 433.4
     - 18.0
     - 0
     - 25,075 of 25,075
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_csr_errq_host``
     - 4,204
     - 705
     - 64
     - 312.8
     - 44.7
     - 554.7
     - 32.5
     - 0
     - 5,026 of 5,026
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_csr_errq_glob``
     - 7,817
     - 1,259
     - 0
     - 56.5
     - 57.6
     - 432.3
     - 34.0
     - 0
     - 9,768 of 9,768
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_look``
     - 1,815
     - 287
     - 7
     - 123.5
     - 50.0
     - 463.3
     - 18.4
     - 0
     - 2,258 of 2,258
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_evq``
     - 3,152
     - 486
     - 134
     - 722.4
     - 58.0
     - 1075.9
     - 25.4
     - 0
     - 3,704 of 3,704
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_errq``
     - 2,192
     - 378
     - 34
     - 674.7
     - 58.8
     - 1051.4
     - 21.4
     - 0
     - 2,815 of 2,815
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_alloc``
     - 2,079
     - 274
     - 2
     - 110.9
     - 44.3
     - 460.9
     - 24.3
     - 0
     - 2,455 of 2,455
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_trk_sweep``
     - 1,267
     - 277
     - 107
     - 232.1
     - 48.2
     - 564.7
     - 15.5
     - 0
     - 3,712 of 3,712
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal
   * - ``jpm_ltsm``
     - 1,410
     - 193
     - 112
     - 239.0
     - 46.9
     - 702.7
     - 26.3
     - 0
     - 1,889 of 1,889
     - ``97bbe8c``
     - equal
   * - ``jpm_port``
     - 19
     - 14
     - 222
     - 671.4
     - 73.2
     - 730.8
     - 45.1
     - 0
     - 84 of 84
     - ``97bbe8c``
     - equal
   * - ``jpm_top``
     - 16
     - 12
     - -18
     - 616.9
     - 91.9
     - 704.2
     - 42.6
     - 0
     - 44 of 44
     - ``97bbe8c`` (laid out at ``7dd576a``)
     - equal

No flow setting, constraint or clock was changed for these layouts. The
pin guard and the lower utilizations of `Constraints of a block`_ stay in
force. Without the lower utilizations, pin placement stopped with more pins
than die edge (PPL-0024, 8,763 pins on ``jpm_trk`` and 6,767 on each host
decoder). ``jpm_msg``, ``jpm_mem_port`` and ``jpm_trk`` keep 10 ps of hold
slack in hand at their repairs (``BLOCK_HOLD_MARGIN``). Without it, routing left ``jpm_mem_port`` 1.5 ps
short of hold at the slow corner and 2.3 ps at the fast one, in four flops
of the read return buffer's free-slot register, and left ``jpm_trk`` 5.0 ps
short of hold at the slow corner on the RTL with the leave's snoop output
(``sdone_r``, ``s1_dline_r``). With it they meet hold with 34.9 ps
(``jpm_mem_port``) and 9.2 ps (``jpm_trk``) to spare at the slow corner in
the table above. ``jpm_msg``, ``jpm_dec``, ``jpm_lane`` and
``jpm_mem_port`` are proved on a flat rebuild of their routed parts (see
`Equivalence`_), where the checker found no answer on the cut form.

Every block is timed alone against the port budgets of the constraints.
The latest path of the whole block by the synthesis estimate (``make synth``
on commit ``7e40068``, -707 ps) runs from the packer's response ready in
``jpm_msg_tx`` through ``jpm_trk`` into the pick of every memory ready list.
No block layout sees it, because each side of it ends at a unit port with
its own budget. The block layouts therefore do not show that the whole
block meets the clock. The synthesis estimates of ``jpm_trk`` (-52 ps) and
``jpm_top`` (-18 ps) miss on paths between the ports of boxed children, each
end timed with a unit budget, and the routed blocks, timed the same way,
meet setup with 24.4 ps and 616.9 ps to spare at the slow corner.

Before each corner had a mode of its own, ``jpm_msg``, ``jpm_mem``,
``jpm_mem_port`` and ``jpm_dec`` gave hold repair a budget of as many buffers
as the block has cells, where the flow stops at 20%. ``jpm_dec`` then took
about 19,900 hold buffers, and ``jpm_mem_port`` missed hold at the fast corner
by 1.4 ps in three attempts (the first two also stopped in detailed routing
with 1,748 and 3,324 violations at the register file pins, which the pin guard
cleared). With the corner modes no block needs more than the default cap.

Equivalence
-----------

Each routed block is proved equal to its RTL by the equivalence checker, as
part of ``make eq-BLOCK``. The reference is built from the RTL at the block's
parameters, with the same children left as black boxes. The netlist side is
the routed netlist of the part, read together with ``whole.v`` for a block
that was cut. Black boxes and RAM macros are compared at their pins.
Registers are free to differ between the two sides, and the RTL may power up
in any state. Where the checker finds no answer that way, it is run again
with the reset held for two cycles, which proves the two sides equal from
reset on rather than from every start state. Only a proof passes: a
difference, a refused job or no answer within the time budget of 30 minutes
fails the block.

A cut block is proved with its children as boxes, and each child is proved in
its own block, so together the proofs cover every module that was laid out.
The netlist side of a cut block is read as the block rebuilt around an
instance of its routed part (``whole.v``), or, for the blocks with
``BLOCK_EQ_FLAT``, as one flat module in which ``syn/flatten_part.py`` has
written the cells of the routed part in place of that instance. The flat
form keeps the names of the RTL for the part's registers and macros, which
the checker pairs by name.
Where the checker found no answer on a block, the block was made smaller by
cutting more children out, or the proof was taken from reset, as listed
below. Every other block is proved from every start state, with the stages of
its own synthesis as hints.

.. list-table::
   :header-rows: 1

   * - Block
     - How the proof is decided
   * - ``jpm_port``
     - The link state machine and the flit receiver are cut out as
       ``jpm_ltsm`` and ``jpm_frx``. With them inside, the checker gave no
       answer from every start state nor from reset in three attempts. Each
       of the three is now proved from every start state.
   * - ``jpm_trk``
     - The tracker table with its next-state logic and the timeout sweep are
       cut out as ``jpm_trk_table`` and ``jpm_trk_sweep``, apart from the
       pickers that read them. With the table inside, the checker gave no
       answer in two attempts. Each of the three is now proved from every
       start state.
   * - ``jpm_lane``
     - On a flat rebuild, from every start state. With the routed part read
       as an instance of its own, the checker found no relation between the
       registers from every start state, and the block was proved from reset
       only, with its unreset receiver windows chosen after the reset.
   * - ``jpm_mem_port``
     - On a flat rebuild, from every start state, with the write data path
       (``jpm_mem_wdata``) inside. Cut out as a block of its own, that path
       was proved alone, but the checker found no relation between the
       registers of the rest from every start state and ran out of its 30
       minutes from reset. With the path inside and the routed part read as
       an instance of its own, the checker again found no relation between
       the registers from every start state on the RTL of this round.
   * - ``jpm_msg``
     - On a flat rebuild (``BLOCK_EQ_FLAT``, ``syn/flatten_part.py``), from
       every start state. With the packer cut out and the routed part read
       as an instance of its own, the checker paired none of the 14 register
       file macros by name and found no answer, from every start state nor
       from reset, while the synthesized netlist before the cut was proved
       equal. The flat rebuild writes the cells of the routed part into the
       block itself, in place of its instance, so the macros keep the names
       they have in the RTL.
   * - ``jpm_dec``
     - On a flat rebuild, from every start state. With the routed part read
       as an instance of its own, the checker left four points undecided from
       every start state after its 30 minutes (``o_coh_clear`` among them,
       1,751 gates over 68 inputs and registers), and found no relation
       between the registers from reset in another 30 minutes. Flat, the
       proof took under a minute.
   * - ``jpm_trk``
     - With the coherence step, the lookup queues, the eviction queue and
       the error queue are cut out as well (``jpm_trk_look``,
       ``jpm_trk_evq``, ``jpm_trk_errq``), to bring the block under 40,000
       cells. Each is proved from every start state.

On ``jpm_top`` the check was seen to fail when one AND gate of the routed
part was changed into an OR gate. The same change in one gate made the
checker report a difference (exit 1) on ``jpm_trk_look``, read in the cut
form, and on ``jpm_dec``, read as a flat rebuild.

Netlist simulation
------------------

The synthesized ``jpm_top`` is simulated at the testbench's reduced size
(``EXTENT_LOG2 = 12``, ``DEVICE_LOG2 = 23``, with the filter at its full 512
sets and 8 ways), because the top-level testbench and its model are built
for that size. The testbench sets all four sizes by parameter, so the
netlist declares them, unused, in its header. The netlist runs with the
ASAP7 cell models without timing and the behavioral RAM macro models of the
unit tests, and every register starts unknown.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make sim-netlist``
     - Runs one top-level test (``NETSIM_TEST``, by default ``mem_smoke``)
       of ``dv/tb/tb_top.sv`` on the netlist
   * - ``make sim-netlist-reset``
     - Runs ``dv/gate/tb_gate_reset.sv``, which holds every input idle,
       asserts the reset for 16 cycles from unknown state and then fails on
       any cycle of the next 3,000 in which a valid, ready, last, APB response
       or interrupt output is unknown

Both targets synthesize the netlist first if it is missing or older than the
RTL, into ``build/netsim``. The occupancy probe reads internals of the RTL,
so the netlist build swaps in the stand-in of ``dv/gate/``, which fails the
test that prints the probe. The netlist build also defines ``JPM_NETLIST``,
which turns each RAM flip of the specification tests into a failure of its
test, because the flips reach into the RAM models of the RTL. The other tasks
and functions of the specification tests, which the gap and link tests share,
are compiled as they are.

The results below were measured on commit ``ce6141a``, the RTL of version
1.0. Neither target was run on the RTL of version 1.1 (see `What was not
run`_). The netlist simulated has 1,740,041
cells and 268,451 flops, and its synthesis took 7 minutes on four threads
with the build cache, peaking at 8.5 GB.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Wall time
   * - ``make sim-netlist-reset``
     - Passes: no control output is unknown in any of the 3,000 cycles after
       the reset, which cover the extent table initialization
     - 1 minute
   * - ``make sim-netlist``
     - Passes ``mem_smoke``: the extent tables are ready at cycle 2,067, all
       four links train at x8 by cycle 2,381, and 23 of 23 responses are
       correct
     - 1.5 minutes

What was not run
----------------

* ``make sim-netlist`` and ``make sim-netlist-reset`` were not run on the
  RTL of version 1.1. The synthesis of the netlist at the testbench's size
  needs about 9 GB. On the shared machine it was killed once by the kernel
  (out of memory) and then not run again, so as not to take the memory of
  the test runs of the same tree. The header that declares the filter sizes
  was checked on a one-line stand-in of the netlist only. On the RTL of
  version 1.0, ``make sim-netlist`` ran ``mem_smoke`` only.
* ``make synth`` of the whole block was not run on the final RTL. Its figures
  are of ``7e40068`` with the rule-table ports of ``8fa17de`` (`Shared
  extents`_).
* ``make synth-units`` was not run again after the tracker changes of
  ``jpm_trk_ready``, ``jpm_trk_pick`` and ``jpm_trk_rsp``, the change of the
  flit unpacker or the lane and training changes of the final RTL. The
  layout blocks that hold them were synthesized on the final RTL and proved
  against it (`Layout results`_).
* The layouts were not run through KLayout's DRC or an LVS. The DRC figures
  are the router's own.
* The top-level assembly of the blocks was not laid out, so the wires between
  blocks and the nets that only pass through a level are not in any layout.
* The decoder, the tracker and its table were laid out at reduced sizes only
  (128 extents, and 16 host and 8 internal trackers), and the full-size
  ready lists (416-way) were not laid out.
* One memory port layout (``PORT`` = 0) stands for all four, as in version
  1.0. ``PORT`` sets only the port number in the address of the port's
  error records.
* The layout of each block times its ports against budgets, so paths between
  blocks are not checked by any layout. The whole block misses the clock by
  the synthesis estimate on such a path (see `Layout results`_).
