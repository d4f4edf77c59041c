Formal proofs
=============

The proofs cover the queues and lists in which simulation finds loss, duplication
and reordering least easily. Each proof binds a reference checker to the unit, so
the RTL is read as it is, and compares the unit with a model that keeps its
contents in the plainest form, a shift register or a table of live entries. The
same checkers are bound into simulation (see `Checkers in simulation`_).

You run every proof with ``make formal``. It runs each SymbiYosys job under
``formal/`` with all its tasks, one after the other on one solver thread, writes
the logs to ``build/formal/`` and fails if any task fails, is undecided or runs
past the time limit (``FORMAL_TIMEOUT``, 900 seconds a job).

What is proved
--------------

A proof by induction holds for every reachable state. A bounded proof holds for
every input sequence up to the stated number of cycles after reset.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Unit and size
     - Kind
     - Properties
   * - ``fifo`` (``depth1``, ``depth3``, ``depth4``, ``depth6``)
     - ``jpm_fifo``, 4-bit entries, depth 1, 3, 4 and 6
     - Induction
     - Data leaves in order, none lost or repeated. Count, empty and full
       match the reference.
   * - ``wbq`` (``depth4``)
     - ``jpm_scrub_wbq``, five sources as built, depth 4
     - Induction
     - No line is held twice. The front line, the valid flag, the drop count
       and the first dropped line match a reference that merges a request with
       a queued, held or earlier same-cycle line and drops what finds no room.
   * - ``idlist`` (``full``)
     - ``jpm_mem_idlist``, all 64 AXI IDs, 4 entries
     - Bounded, 6 cycles
     - Every pop returns the oldest live entry of that ID, and an ID's list
       is valid exactly while it holds a live entry.
   * - ``secded`` (``w8``, ``w13``)
     - ``jpm_secded_enc`` and ``jpm_secded_dec``, 8 and 13 data bits
     - Complete (combinational)
     - With no flipped bit the word passes unflagged. Every single flipped
       bit, check bits included, is corrected and flagged correctable. Every
       pair of flipped bits is flagged uncorrectable and never corrected.
   * - ``secded`` (``w64``)
     - The same pair at 64 data bits, data held at zero
     - Complete for the error patterns
     - As above. The code is linear, so the outcome depends only on the
       flipped bits, and the data is held at zero to keep the solver off the
       parity trees.
   * - ``replay`` (``prove``, ``cover``)
     - ``jpm_ftx`` at 8 replay entries and 4-bit sequence numbers
     - Induction, and cover to 40 cycles
     - The transmitter's own assertions, and reachability of its cover points
       (a full window, a replay, a sent ERROR and the fail-stops among them).

The proofs also take in the unit's own assertions. Before the unit is read, each
single-cycle implication (``A |-> B``) in its copy is rewritten to ``!(A) || (B)``,
which is the form the proof front end reads. Assertions that look across cycles
or use ``$isunknown`` are left out of the proof copy and stay simulation checks.

Results
-------

One run of ``make formal`` on a shared eight-core machine took 167 seconds in
all. Every task passed. The cover tasks reach the cases that the assumptions
must leave open: a push and a pop while the FIFO is full, a full write-back
queue, a drop and a merge with a held line, a pop from a three-deep ID list, and
a push and last pop of one ID in the same cycle.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time (s)
   * - ``fifo`` ``depth1``, ``depth3``, ``depth4``, ``depth6``
     - smtbmc yices
     - Proved
     - 2, 1, 1, 4
   * - ``fifo`` ``cover`` (depth 3, to 8 cycles)
     - smtbmc yices
     - Reached
     - 1
   * - ``idlist`` ``full``
     - smtbmc bitwuzla
     - Passed to 6 cycles
     - 40
   * - ``idlist`` ``cover`` (to 6 cycles)
     - smtbmc bitwuzla
     - Reached
     - 16
   * - ``replay`` ``prove``, ``cover``
     - abc pdr, smtbmc boolector
     - Proved, every cover point reached
     - 9, 27
   * - ``secded`` ``w8``, ``w13``, ``w64``
     - abc pdr
     - Proved
     - 1, 3, 4
   * - ``wbq`` ``depth4``
     - smtbmc bitwuzla
     - Proved
     - 48
   * - ``wbq`` ``cover`` (to 6 cycles)
     - smtbmc bitwuzla
     - Reached
     - 2

Each proof was also run once against a copy of its unit with a one-line fault
(the FIFO count held on a pop, the queue's merge with held lines removed, the ID
list linking behind a tail that leaves in the same cycle, and the SECDED
double-error flag cut to one syndrome bit). Each fault stopped its task short
of a pass. The FIFO, ID list and SECDED tasks gave a counterexample from reset,
and the queue task failed its induction step.

Assumptions
-----------

Each checker has a ``FORMAL`` parameter. Set, it assumes the unit's input rules
and starts the proof in reset. Clear, it asserts the same rules, so a simulation
also checks the units around it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Input rules
   * - ``jpm_fifo``
     - No push when full unless there is a pop in the same cycle. No pop when
       empty.
   * - ``jpm_scrub_wbq``
     - No pop while the queue is empty. The held lines are free inputs.
   * - ``jpm_mem_idlist``
     - A pushed entry is not live, or it is the entry popped in the same
       cycle. A pop names an ID that holds a live entry.

The induction proofs of the FIFO and the write-back queue also state lemmas that
tie the unit's registers to the reference (pointers, counts and each stored
entry). They are checked like the other assertions and are left out of
simulation.

What is not proved
------------------

- ``jpm_mem_idlist`` is bounded. Its ID count comes from the shared package and
  cannot be reduced through a parameter. At 64 IDs, induction with lemmas for
  the list structure did not finish within a few minutes, and each cycle past
  six roughly doubles the run time.
- ``jpm_scrub_wbq`` is proved at depth 4. Induction at its built depth of 16 did
  not finish within a few minutes. The held
  lines are free inputs, so the proof does not show that a queued line is never
  also held. That follows from the scrub pipeline, which the proof leaves out.
- The SECDED pair is proved for any data only at 8 and 13 bits, and for the
  error patterns at 64 bits. The 512-bit and 576-bit words of the replay buffer,
  the read return buffer and the write data buffer did not finish within five
  minutes and are left to simulation.
- The message unit's credit counters are not proved, because they are not a
  separate module.

Checkers in simulation
----------------------

``formal/check/files.f`` lists the checkers and a bind file that attaches them to
every ``jpm_fifo``, ``jpm_scrub_wbq`` and ``jpm_mem_idlist`` instance at its own
size. You add it after the design's file list:

.. code-block:: text

   -f rtl/jpm.f -f dv/unit/mem/files.f -f formal/check/files.f --top tb_mem

The checkers then assert the reference and the input rules in every cycle. The
simulator and Verilator (with ``--assert``) both run them.
