Coverage
========

Line and branch coverage of the RTL is measured with Verilator, which runs the
same testbenches and test lists as the simulator. Each testbench top is built
once with coverage on every core of the machine, every test of that top runs
from that one binary with its own plusargs and seed, and the data of the
passing tests is merged with ``verilator_coverage``. Only files under
``rtl/`` count towards the figures. The target is 90% of the lines and 90% of
the branches over all of ``rtl/jpm.f``, from the unit and top-level tests
together.

The same runs sample the test plan's cover points, which are covergroups in
the top-level testbench. They are reported with the figures but do not count
towards them.

Running it
----------

You run the whole measurement from the repository root with::

    make coverage

CI does not run it yet (see the last paragraph of Builds and scheduling).
The rule calls ``scripts/run_coverage.py`` with
the Verilator options held in ``tools/coverage.mk``. It builds into
``build/coverage/obj``, keeps one folder per test with its log and data under
``build/coverage/run``, and writes:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``build/coverage/report.txt``
     - The figures per file and per unit, the ten lowest files, the
       exclusions, the cover points and their holes, the build and test
       times, the tests that did not count, and every missed line and branch
   * - ``build/coverage/merged.dat``
     - The merged data, for ``verilator_coverage --annotate``
   * - ``build/coverage/merged.info``
     - The same data in lcov's format, which ``genhtml`` turns into pages
   * - ``build/coverage/durations.json``
     - The run time of each passing test, which orders the next run

These make variables change the run:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``COVERAGE_JOBS``
     - ``nproc``
     - Builds and tests run at once, and the ``-j`` of every build
   * - ``COVERAGE_OPT_FAST``
     - ``-O1``
     - Optimization of the evaluation code
   * - ``COVERAGE_OPT_SLOW``
     - ``-O0``
     - Optimization of the code that runs once (construction, initial
       values)
   * - ``COVERAGE_OPTS``
     - 
     - Further options of the script, below

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--subset FILE``
     - Runs only the tests named in ``FILE``, one a line
   * - ``--filter TEXT``
     - Runs only the tests whose name contains ``TEXT``
   * - ``--skip-top TOP``
     - Leaves out every test of the testbench top ``TOP``
   * - ``--timeout S``
     - Stops a test after ``S`` seconds (900 by default)

A second run reuses the builds whose sources have not changed, because
Verilator skips a build whose inputs are identical.

The command exits with 1 when a build or a test fails, when a file of
``rtl/jpm.f`` is in no build that has a passing test, or when either figure
is under the target. A test listed in ``dv/known_issues.list`` that fails is
left out of the merge and named in the report, and does not fail the
command. Cover point holes are listed and fail nothing.

Two top-level tests are left out of the run: ``mem_reassign`` and
``mem_smoke_extent_1k``. They run the testbench at smaller extents, and each
extent size needs a Verilator build of its own, about twenty minutes of
processor time, which put the coverage step past an hour in CI. Both run in
the simulator under ``make test``, and the lines and branches they reach are
not counted here.

Builds and scheduling
---------------------

The test lines of ``dv/**/tests.list`` are read with the grammar of the test
runner. Tests that share a top and the same build options (files, defines,
include folders and ``-G`` parameters) share one binary, so ``tb_top`` is
built once for its 21 tests. Each build is given ``-j`` with the core count,
which Verilator uses for its own threads, for the number of C++ files it
writes, and for the compile. The builds start first, the largest first, and
each test is queued as soon as its build is done, the longest first: by its
time in the previous run where ``durations.json`` has it, or else by its
``+max_cycles``.

The other options of a test line become Verilator run options:

.. list-table::
   :header-rows: 1

   * - Test line
     - Under Verilator
   * - ``+name`` or ``+name=value``
     - Passed to the binary as it is
   * - ``--seed N``
     - ``+verilator+seed+N``
   * - ``--random-init SEED:MODULES``
     - ``+verilator+rand+reset+2 +verilator+seed+SEED``
   * - The simulator's own random-start options
     - The same as ``--random-init``

Verilator cannot start a single module from random values, so a random-start
test randomizes every variable of the model that has no initial value,
testbench included. Such a test starts from a wider random state than under
the simulator.

A test passes as it does in the runner: the binary exits with 0, prints
``TEST PASSED`` and never prints ``TEST FAILED``. A test line whose files
hold no RTL (the host link partner run against itself) is not built.

Optimization level
------------------

The level was chosen on ``tb_top``, whose build and run time dominate. The
figures below were taken with ``/usr/bin/time`` and the report's processor
seconds on the 8-core machine while it was shared with other work (load
average 37 to 78), so the wall times are longer than on an idle machine and
the processor seconds are the figures to compare.

.. list-table::
   :header-rows: 1

   * - Build of ``tb_top``
     - Build wall time
     - Build processor time
     - Run
   * - ``-O0`` for all code, ``-j 4``
     - 308 s
     - not recorded
     - 5,000 cycles of ``mem_smoke``, link training and APB polling, in
       37.9 s of processor (about 130 cycles a second)
   * - ``-O1`` evaluation code, ``-O0`` run-once code, ``-j 3``
     - 991 s (1,721 s in ``make coverage``)
     - 829 s (1,194 s in ``make coverage``)
     - ``mem_smoke`` (3,410 cycles) in 3.6 s of processor (about 1,000
       cycles a second), every top-level test in 5 to 54 s of processor

The builds used three or four jobs because the machine was shared, and the
shipped rule uses every core. Verilator writes 91 MB of evaluation code and
38 MB of run-once code for ``tb_top``. One 6 MB evaluation file took 11.5 s
of processor to compile at ``-O0``, 36.0 s at ``-O1`` and 61.2 s at ``-O2``,
so ``-O1`` adds about 370 s of processor to the whole build. A profile of the
``-O0`` binary put about half of the run time in Verilator's small helper
functions (wide-word indexing, sign extension, compares), which ``-O1``
inlines, and the model ran about eight times faster at ``-O1``. The 21
top-level tests take about 400 s of processor at ``-O1`` and would take close
to an hour at ``-O0``, so ``-O1`` for the evaluation code gives the shortest
build plus run time. A whole ``tb_top`` build at ``-O2`` was not measured,
because its evaluation code compiles 1.7 times slower than at ``-O1`` and
the top-level tests already run in under a minute each. The unit testbenches
use the same settings.

What is measured
----------------

A line is a source line inside a block that Verilator instruments for line
coverage. It is hit when any block that spans it has run, in any instance and
in any passing test.

A branch is one arm of a decision, as Verilator marks it:

* each arm of an ``if`` statement, including the implicit ``else`` of an
  ``if`` without one,
* each arm of a ``?:`` operator, in procedural code or a continuous
  assignment, and
* each item of a ``case`` statement, including ``default``.

Each branch is counted once per source position. The instances of a module,
and its builds with other parameters, are merged, so a branch is hit when any
of them takes it once. Concurrent assertions carry no points. Package files
have no points in Verilator's data, so the report lists them without
figures. Testbench files are measured but left out of the figures. Toggle
and expression coverage are not measured.

Cover points
------------

The test plan's cover points are covergroups in ``dv/tb/jpm_tb_cover.sv``.
They sample only what the testbench sees: the host link partners and their
PHY models, the AXI memory models, the APB bus and the reference model.
``tb_top`` holds one ``jpm_tb_cover`` instance, which watches the APB bus and
the reference model, and the file binds a link monitor into every host link
partner and a memory monitor into every AXI memory model. Every group samples
at the falling clock edge, after the agents have moved. The instances of a
group are merged, so a bin is hit when any host or port reaches it.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
     - Requirement
   * - ``cg_link_up``
     - At each link up: width x8 and x4, the half used at x4, the spare lane
       idle or steered in, zero, one or two bad lanes, first bring-up or a
       retrain, and width crossed with bad lanes
     - Link widths, use case 3
   * - ``cg_link_event``
     - A NAK from the host and from the block, a replay time-out of the host,
       CRC1, CRC2 and idle-flit CRC failures at the host, a bit-error burst
       of the PHY model
     - Use case 1
   * - ``cg_link_down``
     - The link going down with nothing unacked, with unacked flits, while
       the host replays, or while the host waits for a replay of the block
     - Replay during retrain
   * - ``cg_link_corner``
     - See the table below
     - Corner cases 1 to 4
   * - ``cg_bad_host``
     - Each of the nine malformed flit kinds of the host link partner, a
       write-request credit overrun, a return of read-data credits never
       received, a live tag used again
     - Use case 2
   * - ``cg_port``
     - Each fail-stop ``REASON`` of ``PORT_STATUS`` (1 to 10), taken when a
       read first shows FAILED, or shows it with another reason than the
       last one
     - Use cases 2 and 3
   * - ``cg_port_event``
     - A port read ACTIVE at x8 and at x4, ACTIVE after FAILED (a restart),
       ``OVERFLOW`` read in an error-record queue
     - Use cases 2 and 3
   * - ``cg_error_record``
     - Each record ``CODE`` (1 to 15) popped from a queue, and host or
       global queue
     - Error record codes
   * - ``cg_extent_command``
     - ZERO, MAP and UNMAP, each crossed with OK and REFUSED
     - Use case 4
   * - ``cg_extent_state``
     - DIRTY to ZEROING, ZEROING to CLEAN, CLEAN to OWNED, OWNED to
       DRAINING, DRAINING to ZEROING
     - Extent state changes
   * - ``cg_unmap``
     - At each UNMAP, the host's requests in flight to that index: none,
       reads or full writes only, a masked write
     - Use case 4, corner case 5
   * - ``cg_response``
     - Read with OK, ERROR and POISON, full write with OK and ERROR, masked
       write with OK and ERROR
     - Use cases 1, 4 and 5
   * - ``cg_traffic``
     - One, two, three and four hosts with requests in flight at once
     - Use case 1
   * - ``cg_reset``
     - Reset with no request in flight and in mid-traffic
     - Global reset
   * - ``cg_ecc``
     - Each read handshake of a memory model as clean, corrected or
       uncorrectable (poison), by the line-code decode that the model made
       when it presented the line
     - ECC outcomes, use case 5
   * - ``cg_memory``
     - AR, AW and W held by the memory model, a scrub write-back of a
       corrected line, a poisoned line written, SLVERR on a read
     - Use cases 1 and 5

The corner cases of ``cg_link_corner`` are defined at the host link
partner, which sees only its own side of each link:

.. list-table::
   :header-rows: 1

   * - Bin
     - Sampled when
   * - ``second_error_in_block_replay``
     - A flit fails CRC1 or CRC2 at the host while the host already discards
       flits and waits for the block's replay
   * - ``second_nak_in_host_replay``
     - A NAK from the block arrives while the host is still resending the
       flits of an earlier replay
   * - ``ack_lost_across_wrap``
     - A header fails CRC1 at the host, so its ack is lost, while the host's
       unacked flits span sequence number 0
   * - ``nak_lost_across_wrap``
     - The host sends a NAK with its CRC1 broken (``lose_next_nak``) while
       the sequence number it acks lies within 64 of 0
   * - ``header_crc_with_credits``
     - A header fails CRC1 at the host while the block owes the host
       credits, so the credits of that header must be recovered from the
       next one
   * - ``lane_dies_in_replay``
     - A lane of the PHY model is made stuck while the link is up and either
       side is replaying

``cg_unmap`` sees only whether a masked write of the host to that index is
in flight at the UNMAP. Whether the memory path holds its line lock at that
moment is inside the block, and no cover point samples it.

Exclusions
----------

Lines that cannot be reached by design are listed in
``dv/coverage/exclusions.txt``, one region a line, with its reason. A region
runs from a line that matches a pattern (or has a given number) to the next
line that matches a second one, in every file that matches a glob. The report
prints how many lines and branches each exclusion removed, so an exclusion
that no longer matches anything shows 0.

The file holds these exclusions. Each removes points that no input can
reach, and none hides a gap of the tests:

.. list-table::
   :header-rows: 1

   * - File
     - Region
     - Removed
     - Reason
   * - ``jpm_crc64.sv``
     - The functions that fill the CRC matrices and the seed
     - 38 lines, 6 branches
     - They fill localparams, so they run at elaboration and never in
       simulation
   * - ``jpm_trk_pick.sv``
     - ``index_masks``
     - 5 lines
     - It fills the encoder masks, a localparam, at elaboration
   * - ``jpm_ram_1r1w.sv``, ``jpm_ram_1rw.sv``
     - The zero arm of the read guard
     - 6 branches
     - It guards a read past the last word of a depth that is not a power of
       two, and the wrapper asserts that no caller addresses past ``DEPTH``
   * - ``jpm_msg_wdb.sv``
     - The zero arm of the free-list read guard
     - 2 branches
     - A pointer that wraps at ``WDB_SLOTS`` never reads past the list
   * - ``jpm_ltsm.sv``
     - The ``default`` arm of the state case
     - 1 line, 1 branch
     - It serves LS_FAILED and the unused encodings, and LS_FAILED never
       reaches it, because its sticky fail flag is taken by the check above
       the case
   * - ``jpm_dec_host.sv``
     - The ``default`` arm of the command state case
     - 1 line, 1 branch
     - Each of the six command states has its own item, so only the two
       unused encodings reach it

Some RTL files mark constant functions that run only at elaboration with
Verilator's ``coverage_off`` and ``coverage_on`` comments. Those lines never
reach the data and are not counted as exclusions.

Results
-------

The top-level tests pass under Verilator only when the APB driver leaves an
idle cycle between back-to-back transfers. Verilator 5.052 keeps the earlier
of two nonblocking assignments that one suspended task makes to a signal in
one time step, so PSEL stays low when a transfer follows another at once, and
the test times out on PREADY. The figures below were measured with that idle
cycle in ``jpm_tb_apb.sv``.

The figures below were measured with ``make coverage COVERAGE_JOBS=3``. They
cover 199 passing tests: 180 unit tests in 19 builds and 19 of the 21
top-level tests from one ``tb_top`` build. The tests of the host link partner
run against itself (``link_loop_*``) hold no RTL and were not built. The two
top-level tests listed in ``dv/known_issues.list`` (``link_starve`` and
``link_bad_host_malformed``) failed on their throughput targets, as listed,
and their data was left out.

Every file of ``rtl/jpm.f`` reaches 100% of its lines, so the table shows the
files under 100% of their branches, then the top and the port wrapper:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Branch %
   * - ``jpm_csr_errq.sv``
     - 16/16
     - 13/14
     - 92.9
   * - ``jpm_mem_arb.sv``
     - 15/15
     - 19/20
     - 95.0
   * - ``jpm_ecc.sv``
     - 74/74
     - 27/28
     - 96.4
   * - ``jpm_scrub.sv``
     - 61/61
     - 64/66
     - 97.0
   * - ``jpm_trk_alloc.sv``
     - 61/61
     - 33/34
     - 97.1
   * - ``jpm_dec_host.sv``
     - 96/96
     - 57/58
     - 98.3
   * - ``jpm_port.sv``
     - 5/5
     - 2/2
     - 100.0
   * - ``jpm_top.sv``
     - no points
     - no points
     - 
   * - Total
     - 1645/1645
     - 1115/1122
     - 99.4

``jpm_top.sv`` holds only instances and plain continuous assignments, which
Verilator does not instrument, so it has no points. It is built into every
top-level test, and the report lists it as such rather than as unmeasured.
The four package files have no points either.

The seven missed branches are gaps of the tests:

.. list-table::
   :header-rows: 1

   * - Place
     - Not reached
   * - ``jpm_csr_errq.sv``, line 96
     - The drop count saturating at its maximum
   * - ``jpm_mem_arb.sv``, line 63
     - A weight of zero, which the arbiter reloads as one
   * - ``jpm_ecc.sv``, line 54
     - The data-device arm of ``symbol_of``
   * - ``jpm_scrub.sv``, lines 397 and 401
     - The patrol wrapping from the last extent to the first
   * - ``jpm_trk_alloc.sv``, line 64
     - The last step of the population count, whose width check depends only
       on parameters and is not false at the tested sizes
   * - ``jpm_dec_host.sv``, line 474
     - A command request that stays up in the last state of the command
       sequence

Cover point results
-------------------

Of the 115 bins of ``jpm_tb_cover.sv``, 83 were hit and 32 are holes. The
report also lists the ``cover property`` statements of the formal checkers
that the unit testbenches bind, and five of those were not reached.

Every ECC outcome was hit (49,113 clean, 428 corrected and 47 poisoned
reads), as were both link widths, every extent state change and every
extent command with both results, all seven response kinds, one to four
hosts busy at once, a reset in mid-traffic and a masked write in flight at
an UNMAP. Of the corner cases, a second error during the block's replay, a
NAK lost near the sequence wrap and a header CRC failure with credits owed
were hit. The link went down with unacked flits and while the host waited
for a replay of the block, which covers replay during retrain from the
receive side.

The holes are:

.. list-table::
   :header-rows: 1

   * - Group
     - Holes
     - Cause
   * - ``cg_bad_host``
     - The nine malformed flit kinds
     - Only ``link_bad_host_malformed`` sends them, and it is a known issue
       whose data is left out
   * - ``cg_bad_host``
     - A return of read-data credits never received
     - ``link_bad_host_credits`` sends it, but the partner's flag that the
       monitor watches can rise and fall within one time step, so this is
       likely a miss of the monitor. It was not checked further
   * - ``cg_port``
     - Fail-stop reasons retrain bucket, training timeout, malformed,
       starved, replay buffer ECC and sequence number
     - Malformed and starved come from the two known-issue tests. No
       top-level test drives the other four
   * - ``cg_error_record``
     - Codes 4, 5, 6, 10, 11, 12, 13, 14 and 15
     - No top-level test pops records of these codes. Code 15 is where SRAM
       bit flips forced by the testbench would show, and no top-level test
       forces them
   * - ``cg_link_corner``
     - A second NAK during the host's replay, an ack lost across the wrap,
       a lane dying during a replay
     - Not driven by any test
   * - ``cg_link_event``, ``cg_link_down``
     - A replay time-out of the host, the link going down while the host
       replays
     - Not driven by any test
   * - ``cg_link_up``
     - The lower half at x4
     - The x4 test fails lanes of the lower half
   * - ``cg_unmap``
     - An UNMAP with only reads or full writes in flight
     - ``mem_reassign`` keeps a masked write in flight at every UNMAP

Run time
--------

The machine was shared with other work during both runs (load average 50 to
88 on 8 cores), so the figures are wall times under that load, with the
processor seconds beside them:

.. list-table::
   :header-rows: 1

   * - Run
     - Wall time
     - Processor time
   * - ``tb_top`` build, ``-j 3``
     - 1,721 s
     - 1,194 s
   * - The 19 unit builds, ``-j 3`` each, three at a time
     - 2,194 s in all
     - 1,307 s, with four builds reused
   * - The 21 top-level tests
     - 9 to 78 s each
     - 399 to 414 s in all, 54 s the longest
   * - The 180 unit tests
     - under 8 s each
     - 75 s in all
   * - ``make coverage COVERAGE_JOBS=3``, builds new
     - 1,989 s
     - 
   * - ``make coverage COVERAGE_JOBS=3``, evaluation code of ``tb_top``
       compiled again
     - 1,288 s and 951 s
     - 

A full run takes about 3,500 s of processor time. On 8 idle cores the
``tb_top`` build (about 100 s of Verilation and 1,100 s of compile in eight
files) and its tests form the longest path, so the step is estimated at 7 to
8 minutes there, which keeps CI near 17 minutes. That figure is an estimate
from the processor times and was not measured on an idle machine.

That estimate no longer holds. Since the corner, reset and specification
tests were added, Verilator writes the test code of ``tb_top`` into one
21 MB file, and its compile at ``-O1`` ran for more than 19 minutes on one
core without finishing in the last attempt. With the steps before it, that
put the run too near the CI time limit, so ``make coverage`` is run by hand
until the file is split or compiled at a lower level.

What was not run
----------------

* ``-O2`` for a whole ``tb_top`` build, see above.
* Toggle and expression coverage.

