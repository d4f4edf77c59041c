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
   * - ``make pnr-unit``
     - Places and routes one synthesized unit (``PNR_UNIT``, by default
       ``jpm_csr``) to global route at the slow and fast corners, into
       ``build/pnr``
   * - ``make eq-unit``
     - Proves one synthesized unit (``EQ_UNIT``, by default ``jpm_csr``)
       equal to its RTL, into ``build/eq``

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

The full ``jpm_top`` was synthesized at full size with ``make synth`` in
22 minutes of CPU time on 4 threads, with a peak of 8.4 GB. It includes the
``jpm_mem`` slot allocator and ``jpm_trk`` changes described under Worst
paths. It misses the clock by 42 ps by the estimate, which times the whole
block again with the estimate's wires because the units keep their own
hierarchy. The latest path runs inside the ``jpm_mem`` read return buffer
allocator of port 0 (``u_rrb.u_alloc.o_slot`` to itself). An earlier run,
before those changes, missed by 346 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``jpm_top``
   * - Cells
     - 1,771,666
   * - Flops
     - 260,930
   * - Area (um\ :sup:`2`, with macros)
     - 312,212
   * - Setup slack, estimate (ps)
     - -42
   * - Setup slack, ideal clock (ps)
     - -595
   * - Latches
     - 0
   * - Macros
     - 12 fakeram7_256x256, 4 fakeram7_2048x39, 92 fakeregfile_128x64

The five worst endpoints of that run with ideal clocks all cross from the
flit transmitter of a port (``u_msg.u_tx``) into the read return buffer of
``jpm_mem``, and end at the registers that hold the owner of a freed slot.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack, ideal clock (ps)
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r``
     - ``u_mem/g_port[2].u_port.u_rrb.free_owner_r[2]``
     - -595
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r``
     - ``u_mem/g_port[2].u_port.u_rrb.free_owner_r[1]``
     - -554
   * - ``g_port[3].u_port/u_msg.u_tx.fill_r``
     - ``u_mem/g_port[2].u_port.u_rrb.free_owner_r[0]``
     - -538
   * - ``g_port[2].u_port/u_msg.u_tx.fill_r``
     - ``u_mem/g_port[1].u_port.u_rrb.free_owner_r[2]``
     - -461
   * - ``g_port[2].u_port/u_msg.u_tx.fill_r``
     - ``u_mem/g_port[1].u_port.u_rrb.free_owner_r[1]``
     - -455

These paths were not changed. Each unit alone meets the clock on them by the
estimate, because a unit port is timed against its 625 ps budget, and the
whole-block run shows that the packer and the buffer together take more than
the period.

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
``make eq-unit``, with registers free to differ and the RTL allowed any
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

Layout of jpm_csr
-----------------

``jpm_csr`` was placed and routed to global route with ``make pnr-unit`` at
50% core utilization, and timed at both corners after global routing with
propagated clocks. The reset was timed from clock tree synthesis on.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup slack (ps)
     - Hold slack (ps)
   * - Slow (WC, 0.63 V, 100 C)
     - 302.5
     - 52.7
   * - Fast (BC, 0.77 V, 25 C)
     - 745.5
     - 8.6

The layout holds 39,517 instances (381 of them hold buffers) on a die of
8,470 um\ :sup:`2`. Global routing left 6 tracks of overflow on 6 gcell
edges. The worst setup path runs from ``i_host_err_valid`` to an error queue
``drops_r`` counter. From ``i_rst_n`` the worst setup slack is 320 ps and the
worst hold slack 25.7 ps.

What was not run
----------------

* The full ``jpm_top`` was synthesized but not laid out.
* Only ``jpm_csr`` was laid out, and only to global route. Detailed routing,
  DRC and the GDS merge were not run.
* Only the synthesized ``jpm_csr`` netlist was checked against its RTL. The
  other units and the layout netlist were not.
* The synthesized netlists were not simulated.
