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

A run fails if the design holds a latch or a combinational loop, or if a
memory array over 4,096 bits would be built from flops.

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
     - 2
     - 8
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

Results
-------

The full ``jpm_top`` was synthesized at full size with ``make synth`` on 4
threads, four times in all. The latest run includes the registered APB
address of ``jpm_csr``, the registered R channel ahead of the read ID lists,
the registered frees of the read return buffer, the registered ready-list
pop of ``jpm_trk`` and the tracker size parameters at their full defaults.
It misses the clock by 8 ps by the estimate (0.4% of the period, within the
3% by which the tool says layouts part from its estimate). The estimate
times the whole block again with its own wires, because the units keep their
hierarchy. Its latest path runs inside ``jpm_msg``, from the read-request
count of the flit unpacker (``u_msg.u_rx.reads_received_r``) through the
credit check, which selects the line to write, and the SECDED encoder into
the write data buffer macro. The three runs before it missed by 346 ps,
42 ps and 103 ps, each on a different path, and each of those paths was
changed in the RTL.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``jpm_top``, latest run
     - Previous run
   * - Cells
     - 1,877,913
     - 1,849,571
   * - Flops
     - 274,455
     - 274,494
   * - Area (um\ :sup:`2`, with macros)
     - 325,790
     - 322,515
   * - Setup slack, estimate (ps)
     - -8
     - -103
   * - Setup slack, ideal clock (ps)
     - -273
     - -401
   * - Latches
     - 0
     - 0
   * - Macros
     - 12 fakeram7_256x256, 4 fakeram7_2048x39, 92 fakeregfile_128x64
     - the same

With ideal clocks the latest run's worst endpoints are all in ``jpm_trk``,
where the ideal-clock figure does not let a path gain the clock tree of a
unit input. The estimate, which does, finds none of them late.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack, ideal clock (ps)
   * - ``u_trk/rd_done_r`` (registered read completion)
     - ``u_trk/mstate_r`` (tracker state)
     - -273
   * - ``u_trk/g_port[2].u_ready.pick_valid_r`` (registered ready-list pop)
     - ``u_trk/mstate_r``
     - -271
   * - ``u_trk/g_port[2].u_ready.pick_valid_r``
     - ``u_trk/g_port[2].u_ready.pick_src_r``
     - -254
   * - ``u_trk/g_port[2].u_ready.pick_valid_r``
     - ``u_trk/lpick_id_r``
     - -234
   * - ``u_trk/u_alloc.rotate_r``
     - ``u_trk/u_alloc.cand_id_r``
     - -226

The run before, at -103 ps by the estimate, had its latest path from the APB
address through the register read multiplexer of ``jpm_csr``, and with ideal
clocks its worst endpoints were the read ID-list heads of ``jpm_mem`` from
the AXI read ID (-401 ps), tracker state from the ready-list read pointers
(-254 ps) and the read return buffer's free map from the packer's completion
count (-231 ps). Each of them is registered now.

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
     - 760,575
     - 69,734
     - 94,465
     - 26
     - -195
     - none
   * - ``jpm_mem``
     - 231,323
     - 57,779
     - 48,750
     - 40
     - -322
     - 44 fakeregfile_128x64
   * - ``jpm_scrub``
     - 10,912
     - 1,365
     - 1,459
     - 33
     - -103
     - none
   * - ``jpm_csr``
     - 29,182
     - 5,716
     - 4,053
     - 71
     - -118
     - none

No unit holds a latch or a combinational loop, and every RAM array over
4,096 bits is a macro. The ``jpm_csr`` netlist was proved equal to its RTL by
``make eq-jpm_csr``, with registers free to differ and the RTL allowed any
power-up state.

Worst paths
-----------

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

The block is far past 40,000 cells, so it is laid out in blocks of fewer than
40,000 cells each, all at full size, with the stock OpenROAD-flow-scripts flow
for ASAP7 and one configuration (``syn/config.mk``) and constraint file
(``syn/jpm_top.sdc``). A layout block is a module at its parameters with some
of its children cut out, and each child that is cut out is a block of its
own. ``syn/blocks.mk`` lists the blocks. No unit can be laid out at a reduced
size instead, because the sizes that make them large (the 2,048 extents, the
400 trackers, the 128-slot buffers) are package constants, and
``EXTENT_LOG2`` and ``DEVICE_LOG2`` do not change them.

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Children cut out
   * - ``jpm_top``
     - ``jpm_top``, the top-level glue
     - every unit
   * - ``jpm_csr``, ``jpm_scrub``
     - the unit
     - none
   * - ``jpm_port``
     - ``jpm_port``, with the link state machine and flit receiver
     - ``jpm_lane``, ``jpm_ftx``, ``jpm_msg``
   * - ``jpm_lane``
     - ``jpm_lane``
     - ``jpm_lane_tx``
   * - ``jpm_lane_tx``, ``jpm_ftx``, ``jpm_msg``
     - the module
     - none
   * - ``jpm_mem``
     - ``jpm_mem``
     - ``jpm_mem_port``
   * - ``jpm_mem_port``
     - ``jpm_mem_port``, one layout for all four
     - ``jpm_ecc``, ``jpm_mem_wrsp``
   * - ``jpm_ecc``, ``jpm_mem_wrsp``
     - the module
     - none
   * - ``jpm_dec``
     - ``jpm_dec``
     - ``jpm_dec_host``
   * - ``jpm_dec_host0`` to ``jpm_dec_host3``
     - ``jpm_dec_host`` with ``HOST`` = 0 to 3
     - none
   * - ``jpm_trk``
     - ``jpm_trk``
     - ``jpm_trk_alloc``, ``jpm_trk_check``, ``jpm_trk_ready``,
       ``jpm_trk_rsp``, ``jpm_trk_pick``
   * - ``jpm_trk_alloc``, ``jpm_trk_check``, ``jpm_trk_ready``,
       ``jpm_trk_rsp``
     - the module, one layout for each of the repeated ones
     - none
   * - ``jpm_trk_pick_ret``
     - ``jpm_trk_pick`` with ``N`` = 400, the return pick
     - none

Three blocks are past 40,000 cells in a single module, so the layout rules
stop at them with an error and neither ``jpm_dec`` nor ``jpm_trk`` is laid
out whole. The own logic of ``jpm_dec`` (the 2,048-entry owner table) is
about 174,000 cells, by a synthesis with every module kept. That of
``jpm_trk`` (the state of 400 trackers) is about 435,000, the unit's 741,111
cells less its children synthesized alone, and ``jpm_trk_check`` alone is
108,489 cells. None of them takes a size parameter.

Running the layout
~~~~~~~~~~~~~~~~~~

You need ``FLOW_HOME`` set as for synthesis. Each block is built in
``build/layout/BLOCK``.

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
   * - ``make pnr-check``
     - Reads the reports of every block, prints the table of figures and
       fails if any figure misses or is missing

A block passes when detailed routing has routed every signal net of two pins
or more, the router reports no DRC violation, the worst setup and hold slack
are zero or more at the slow (WC, 0.63 V, 100 C) and fast (BC, 0.77 V, 25 C)
corners with extracted parasitics, and the routed netlist is proved equal to
its RTL. ``scripts/check_layout.py`` makes these checks. A block whose report
or verdict is missing fails.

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
equivalence check reads.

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

The pin placer needs about 0.1 um of die edge for each pin, so the blocks
with many pins for their area are placed at a lower core utilization than the
50% of the others (``jpm_mem`` 6%, ``jpm_mem_port`` 12%, ``jpm_port`` and
``jpm_msg`` 30%, ``jpm_ecc`` 35%). The top-level glue has a fixed die of
40 um by 40 um.

Layout results
~~~~~~~~~~~~~~

The figures below were measured by ``make eq-BLOCK`` for each block, the rules
of ``make pnr``, one thread each, and read back by ``make pnr-check``. The
synthesis column is the estimate of synthesis for the block with its children
boxed. The layout columns are the worst slack of each check at each corner
after detailed routing and fill, with parasitics extracted from the routed
wires. The DRC column is the router's count of violations, and a net counts as
routed when it has wires.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Synthesis (ps)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Routed nets
     - Equivalence
   * - ``jpm_top``
     - 9
     - 122
     - 647.5
     - 105.5
     - 720.9
     - 58.9
     - 0
     - 46 of 46
     - equal
   * - ``jpm_csr``
     - 29,892
     - 11
     - 314.6
     - 10.3
     - 633.7
     - 14.0
     - 0
     - 36,871 of 36,871
     - equal
   * - ``jpm_scrub``
     - 10,792
     - 12
     - 200.3
     - 21.4
     - 767.8
     - 13.9
     - 0
     - 13,991 of 13,991
     - equal
   * - ``jpm_port``
     - 20,868
     - 8
     - 280.5
     - 17.6
     - 589.4
     - 14.1
     - 0
     - 36,098 of 36,098
     - no answer
   * - ``jpm_lane``
     - 35,693
     - 4
     - 211.4
     - 29.1
     - 452.5
     - 13.0
     - 0
     - 42,635 of 42,635
     - no answer
   * - ``jpm_lane_tx``
     - 6,051
     - 62
     - 486.9
     - 3.3
     - 608.2
     - 14.1
     - 0
     - 9,596 of 9,596
     - equal
   * - ``jpm_ftx``
     - 26,338
     - -2
     - 263.9
     - 20.0
     - 519.1
     - 8.4
     - 0
     - 42,373 of 42,373
     - equal
   * - ``jpm_msg``
     - 34,747
     - 46
     - -
     - -
     - -
     - -
     - 1,126
     - -
     - routing stopped
   * - ``jpm_mem``
     - 8,960
     - 9
     - 60.6
     - -68.8
     - 379.1
     - -57.6
     - 0
     - 23,325 of 23,325
     - equal
   * - ``jpm_mem_port``
     - 36,077
     - 2
     - -
     - -
     - -
     - -
     - 1,748
     - -
     - equal
   * - ``jpm_ecc``
     - 13,368
     - 38
     - 648.2
     - 37.3
     - 973.6
     - 11.9
     - 0
     - 25,664 of 25,664
     - equal
   * - ``jpm_mem_wrsp``
     - 12,287
     - 151
     - 401.1
     - 28.7
     - 893.9
     - 17.1
     - 0
     - 13,340 of 13,340
     - equal
   * - ``jpm_dec``
     - about 174,000
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not laid out
   * - ``jpm_dec_host0``
     - 18,428
     - 14
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``jpm_dec_host1``
     - 18,437
     - 50
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``jpm_dec_host2``
     - 18,449
     - 28
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``jpm_dec_host3``
     - 18,466
     - 7
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``jpm_trk``
     - about 435,000
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not laid out
   * - ``jpm_trk_alloc``
     - 19,594
     - 41
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``jpm_trk_check``
     - 108,489
     - 12
     - -
     - -
     - -
     - -
     - -
     - -
     - not laid out
   * - ``jpm_trk_ready``
     - 34,372
     - 4
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``jpm_trk_rsp``
     - 7,855
     - 6
     - 32.5
     - 17.3
     - 387.2
     - 13.5
     - 0
     - 9,538 of 9,538
     - equal
   * - ``jpm_trk_pick_ret``
     - 7,666
     - 4
     - -6.4
     - 13.2
     - 362.2
     - 13.0
     - 0
     - 9,337 of 9,337
     - equal

The blocks that miss are listed below with the best figure of each check.

.. list-table::
   :header-rows: 1

   * - Block
     - Miss
     - Best figure and attempts
   * - ``jpm_mem_port``
     - The router left violations (shorts between nets), so no parasitics
       were extracted and the block was not timed after routing
     - 1,748 violations, one attempt. At global route the worst setup slack
       was 18.5 ps (WC) and 333.4 ps (BC), and hold -33.6 ps (WC) and
       -84.2 ps (BC).
   * - ``jpm_msg``
     - Detailed routing stayed at about 1,100 violations and was stopped
       after 14 iterations
     - 1,126 violations, one attempt. At global route the worst setup slack
       was 36.9 ps (WC) and 348.8 ps (BC), and hold -54.8 ps (WC) and
       -75.0 ps (BC).
   * - ``jpm_trk_pick_ret``
     - Setup at WC, from ``i_req[121]`` through the 400-way pick to
       ``o_index[6]``, a path from port to port that has only the period
       less both unit budgets
     - -6.4 ps, one attempt. The fix belongs in the RTL (a register on one
       side of the pick).
   * - ``jpm_mem``
     - Hold, from input ports such as ``i_egr_port_1`` to ``egr_from_r`` and
       into ``o_egr_data`` registers. The die is sparse for its 4,653 pins,
       and the tree reaches some registers 100 ps after the earliest one,
       which the port clock follows.
     - WC -9.6 ps, BC -57.3 ps with the hold repair at zero margin. A second
       attempt with an 80 ps hold margin gave WC -68.8 ps and BC -57.6 ps, and
       the table shows it.

``jpm_mem_wrsp`` first left 283 router violations at 50% utilization, and
the second attempt at 30% routed clean. That setting is kept in
``syn/blocks.mk``, and the 80 ps hold margin of ``jpm_mem`` is not, because
it made hold worse.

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
On ``jpm_top`` the check was seen to fail when one AND gate of the routed
part was changed into an OR gate.

Netlist simulation
------------------

The synthesized ``jpm_top`` is simulated at the testbench's reduced size
(``EXTENT_LOG2 = 12``, ``DEVICE_LOG2 = 23``), because the top-level
testbench and its model are built for that size. The netlist runs with the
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
       any cycle of the next 200 in which a valid, ready, last, APB response
       or interrupt output is unknown

Both targets synthesize the netlist first if it is missing, into
``build/netsim``. The netlist simulated has 1,646,337 cells and 253,905 flops.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make sim-netlist-reset``
     - Passes: no control output is unknown in any of the 3,000 cycles after
       the reset, which cover the extent table initialization
   * - ``make sim-netlist``
     - Fails: the host links never train

In ``mem_smoke`` on the netlist, every port starts to transmit when the
extent tables are initialized (cycle 2,068) and its transmit valid outputs
turn unknown two cycles later, so training attempts time out over and over.
The unknown value starts in the lane receivers. One cycle after the first
input word is loaded, the lane controller asks for an alignment search, and
``match_r`` captures a comparison against a window whose older word
(``prev_r``, which has no reset) was never loaded. The RTL simulation shows
the same unknown ``match_r`` at cycle 60 of ``mem_smoke``, but there
``locked_r`` comes out known a cycle later. In the netlist the unknown value
reaches ``locked_r``, the alignment offset and the link state machine, and it
never clears. The same result was seen with every flop of the netlist
started from a random value rather than unknown. The fault is in the RTL
(``rtl/link/jpm_lane_rx.sv``), where control state must not depend on a
register without reset.

What was not run
----------------

* ``jpm_dec``, ``jpm_trk`` and ``jpm_trk_check`` were not laid out, because
  each holds more than 40,000 cells in one module and takes no size
  parameter. ``make pnr`` fails on them.
* ``jpm_dec_host0`` to ``jpm_dec_host3``, ``jpm_trk_alloc`` and
  ``jpm_trk_ready`` were synthesized but not laid out in the time
  available, so the decoder and most of the tracker have no layout at all.
* The equivalence of ``jpm_port`` and ``jpm_lane`` is open. Both had no
  answer from every start state. ``jpm_lane`` also had none from reset
  within the budget, nor with unset registers chosen after the reset, and the
  run of ``jpm_port`` from reset was stopped unfinished.
* ``jpm_msg`` and ``jpm_mem_port`` had one layout attempt each, and
  ``jpm_msg`` was stopped in detailed routing.
* The layouts were not run through KLayout's DRC or an LVS. The DRC figures
  are the router's own.
* The top-level assembly of the blocks was not laid out, so the wires between
  blocks and the nets that only pass through a level are not in any layout.
* ``make sim-netlist`` ran ``mem_smoke`` only, which fails as described
  above. No other top-level test was run on the netlist.
* The synthesized ``jpm_top`` that was simulated was built before the port
  delays moved to ``port_clock``, and was not rebuilt after. The constraints
  change the timing of synthesis, not the function of its netlist.
