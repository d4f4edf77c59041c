Coverage
========

Line and branch coverage of the RTL is measured with Verilator, which runs the
same testbenches and test lists as the simulator. Each testbench top is built
once with coverage, every test of that top runs with its own plusargs and
seed, and the data of the passing tests is merged with
``verilator_coverage``. Only files under ``rtl/`` count. The target is 90% of
the lines and 90% of the branches.

Running it
----------

You run the whole measurement from the repository root with::

    make coverage

The rule calls ``scripts/run_coverage.py`` with the Verilator options held in
``tools/coverage.mk``. It builds into ``build/coverage/obj``, keeps one folder
per test with its log and data under ``build/coverage/run``, and writes:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``build/coverage/report.txt``
     - The figures per file and per unit, the exclusions, the cover points, the
       builds and the tests that did not count
   * - ``build/coverage/merged.dat``
     - The merged data, for ``verilator_coverage --annotate``
   * - ``build/coverage/merged.info``
     - The same data in lcov's format, which ``genhtml`` turns into pages

You can pass options to the script through ``COVERAGE_OPTS``:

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
   * - ``--details``
     - Lists every missed line and branch by file and line number
   * - ``--timeout S``
     - Stops a test after ``S`` seconds (900 by default)

``COVERAGE_JOBS`` sets the number of parallel builds and runs (4 by default).
A second run reuses the builds whose sources have not changed, because
Verilator skips a build whose inputs are identical.

The command exits with 1 when a build or a test fails, when a file of
``rtl/jpm.f`` was not measured by any passing test, or when either figure is
under the target.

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
of them takes it once. Concurrent assertions carry no points.

Package files have no points in Verilator's data, so the report lists them
without figures.

Cover points are the bins of covergroups and the ``cover property``
statements, in the testbenches and the RTL. The report lists each one with its
hit count. They are not part of the line and branch figures.

Testbench files are measured but left out of the figures. Toggle and
expression coverage are not measured.

How test lines are run
----------------------

The test lines of ``dv/**/tests.list`` are read with the grammar of the test
runner. Tests that share a top and the same build options (files, defines,
include folders and ``-G`` parameters) share one binary. The other options
become Verilator run options:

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
``TEST PASSED`` and never prints ``TEST FAILED``. A test that fails, times
out or cannot be built under Verilator is left out of the merge, and the
report names it. A test line whose files hold no RTL (the host link partner
run against itself) is not built.

Exclusions
----------

Lines that cannot be reached by design are listed in
``dv/coverage/exclusions.txt``, one region a line, with its reason. A region
runs from a line that matches a pattern (or has a given number) to the next
line that matches a second one, in every file that matches a glob. The report
prints how many lines and branches each exclusion removed, so an exclusion
that no longer matches anything shows 0.

Some RTL files mark constant functions that run only at elaboration with
Verilator's ``coverage_off`` and ``coverage_on`` comments. Those lines never
reach the data and are not counted as exclusions.

Results
-------

The figures below were measured with::

    make coverage COVERAGE_OPTS="--skip-top tb_top --details"

They cover 169 passing unit tests in 19 builds. Every unit test that was
built passed under Verilator. The tests of the host link partner run against
itself (``link_loop_*``) hold no RTL and were not built.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - common
     - 20/20
     - 100.0
     - 42/42
     - 100.0
   * - csr
     - 165/165
     - 100.0
     - 106/107
     - 99.1
   * - dec
     - 154/154
     - 100.0
     - 116/117
     - 99.1
   * - ecc
     - 74/74
     - 100.0
     - 27/28
     - 96.4
   * - lane
     - 260/260
     - 100.0
     - 203/203
     - 100.0
   * - link
     - 142/142
     - 100.0
     - 106/106
     - 100.0
   * - mem
     - 197/197
     - 100.0
     - 125/126
     - 99.2
   * - msg
     - 186/186
     - 100.0
     - 148/148
     - 100.0
   * - trk
     - 356/356
     - 100.0
     - 144/145
     - 99.3
   * - Total
     - 1554/1554
     - 100.0
     - 1017/1022
     - 99.5

The scrub testbench did not build in that run. Its file list now includes
``formal/check/jpm_mem_idlist_check.sv``, which imports ``jpm_mem_pkg``, and
that package is not in the list, so its 11 tests did not count and
``jpm_scrub.sv`` and ``jpm_scrub_wbq.sv`` were not measured. In the run
before that change, the scrub unit reached 80/80 lines and 82/84 branches.

The exclusions removed 45 lines and 16 branches. The points that were missed
are real gaps of the unit tests:

.. list-table::
   :header-rows: 1

   * - Place
     - Not reached
   * - ``jpm_csr_errq.sv``, line 96
     - The drop count saturating at its maximum
   * - ``jpm_dec_host.sv``, line 474
     - A command request that stays up in the last state of the command
       sequence
   * - ``jpm_ecc.sv``, line 54
     - The data-device arm of ``symbol_of``
   * - ``jpm_mem_arb.sv``, line 63
     - A weight of zero, which the arbiter reloads as one
   * - ``jpm_scrub.sv``, lines 397 and 401 (run before)
     - The patrol wrapping from the last extent to the first
   * - ``jpm_trk_alloc.sv``, line 64
     - The last step of the population count, whose width check depends only
       on parameters and is not false at the tested sizes

No covergroup or ``cover property`` exists yet in the testbenches or the RTL,
so no cover point was counted.

``jpm_top.sv`` and ``jpm_port.sv`` are instantiated only by the top-level
testbench, which was left out, so they were not measured and the command
reported the target as not met.

Run time
--------

With four jobs on a machine shared with other work, the unit run took 5 to 6
minutes when every testbench was built again, and 1 minute 46 seconds when
the builds were reused. The builds take most of the time. The largest unit build
(``tb_mem``) took 2 minutes.

The top-level testbench builds under Verilator in about 5 minutes, and its
tests run far slower than the unit tests, because the whole design is
simulated with coverage and without optimization. Its first two tests took
about 8 minutes each. A full run with the top-level tests does not fit the
budget of about 8 minutes, so CI should run the units with
``--skip-top tb_top`` until those tests are shorter.

What was not run
----------------

* The top-level tests (``tb_top``) were not part of the figures above. In a
  separate run, ``link_bringup`` and ``link_dead_lane`` failed under
  Verilator: APB reads got no ``PREADY`` and host 1 reported port state 15.
  The other top-level tests were stopped before they ran.
* Toggle and expression coverage.
* The test plan's cover points, which do not exist yet.
