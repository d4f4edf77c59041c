Formal proofs
=============

The proofs cover the queues, lists and the replay buffer, where simulation
finds loss, duplication and reordering least easily, and the extent
ownership of the translation unit. Each proof binds a reference checker to
the unit, so the RTL is read as it is, and compares the unit with a model
that keeps its contents in the plainest form: a shift register, a table of
live entries, or one watched flit with the pointers kept by the rules of the
specification. The same checkers are bound into the unit
tests (see `Checkers in simulation`_).

You run every proof with ``make formal``. It runs each SymbiYosys job under
``formal/`` with all its tasks, one after the other on one solver thread, and
then the equivalence proofs of the mutant rows held to be equivalent. It
writes the logs to ``build/formal/`` and fails if any task fails, is
undecided or runs past the time limit (``FORMAL_TIMEOUT``, 900 seconds a
job).

What is proved
--------------

A proof by induction holds for every reachable state. A bounded proof holds
for every input sequence up to the stated number of cycles after reset.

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
   * - ``idlist`` (``ids4``)
     - ``jpm_mem_idlist``, 4 AXI IDs (``ID_W = 2``), 4 entries
     - Induction
     - Every pop returns the oldest live entry of that ID, and an ID's list
       is valid exactly while it holds a live entry.
   * - ``idlist`` (``full``)
     - ``jpm_mem_idlist``, all 64 AXI IDs, 4 entries
     - Bounded, 6 cycles
     - As above, at the built ID count.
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
   * - ``replay`` (``deliver``)
     - ``jpm_ftx`` at 8 replay entries and 4-bit sequence numbers, replay RAM
       storing 2 payload bits a beat and the check bits
     - Bounded, 16 cycles
     - See `Replay delivery`_.
   * - ``replay`` (``pointers``, ``cover``)
     - ``jpm_ftx`` at the same size, with any replay RAM read data
     - Induction, and cover to 40 cycles
     - The transmitter's own assertions with corrupted RAM words included,
       and reachability of its cover points (a full window, a replay, a sent
       ERROR and the fail-stops among them).
   * - ``equiv`` (``M18``, ``M20``, ``M21``, ``M29``)
     - ``jpm_lane_rx`` and ``jpm_lane`` as built, each against its mutant
     - Induction (equivalence)
     - The mutant has the same outputs and the same other registers as the
       unit from reset, for every input sequence.
   * - ``owner`` (``ext4``)
     - ``jpm_dec`` with its four ``jpm_dec_host`` pipelines, 4 extents
       (``EXTENTS = 4``, ``EXTENT_LOG2 = 8``, ``DEVICE_LOG2 = 10``)
     - Bounded, 24 cycles
     - See `Extent ownership`_.
   * - ``owner`` (``cover``)
     - The same
     - Cover to 24 cycles
     - A MAP takes an extent to OWNED, and host 0 translates a good
       request.

The proofs also take in the unit's own assertions. Before the unit is read,
each single-cycle implication (``A |-> B``) in its copy is rewritten to
``!(A) || (B)``, which is the form the proof front end reads. Assertions that
look across cycles or use ``$isunknown`` are left out of the proof copy and
stay simulation checks.

Replay delivery
^^^^^^^^^^^^^^^

The ``deliver`` task gives the transmitter a replay RAM with real storage.
The flit payload is cut to two bits in each beat (flit bits 65:64, 513:512,
1025:1024 and 1537:1536), the other payload bits are driven with zero, and
the RAM stores those four data bits of each word and all its check bits. An
assertion that every other written bit is zero keeps the reduction exact.

The checker (``formal/check/jpm_ftx_check.sv``) keeps ``A`` and the tail by
the rules of the specification and watches one flit. In the proof the solver
chooses the watched flit freely among the flits accepted. In simulation the
next flit accepted is watched as soon as the last one is acknowledged, and the
whole payload is compared. It asserts the following.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_ack_pointer``, ``a_tail_pointer``
     - The transmitter's ``A`` and tail equal the reference. A flit leaves
       the buffer only when an accepted ack or a resume covers it.
   * - ``a_window``
     - No flit is accepted while the window is full.
   * - ``a_watched_payload``
     - Every DATA flit sent with the watched flit's sequence number, while
       that flit is unacknowledged, carries its payload.
   * - ``a_watched_order``
     - The DATA flit after the watched one completes only straight after the
       watched flit, in the first send and after every replay, so the watched
       flit is never skipped.
   * - ``a_replay_bound``
     - After an accepted ERROR that leaves flits to replay, at most 8 beats
       taken by the lane come before the first beat of the flit at ``A``,
       because one flit may still be built and one is in the output pipeline.
       While the lane takes a beat every cycle, that is a delay of at most 8
       cycles. A later ack that moves ``A`` restarts the count.

The proof assumes three rules of the link layer. A resume or a fresh start
arrives only in the cycle in which the link comes up, no ack arrives in that
cycle, and after the link drops it comes back only with a resume or a fresh
start. The first rule matters, because the transmitter does not clear its
pipeline on a fresh start, so beats of a flit accepted before it would leave
with a sequence number of the new session. A fresh start begins a new
session, so it ends the watch. Payload checks stop at a fail-stop, because
the flit that read an uncorrectable word is sent on purpose with a broken
CRC2.

Extent ownership
^^^^^^^^^^^^^^^^

Two checkers are bound into the translation unit. ``jpm_dec_host_check``
watches each host pipeline where a translated request is pushed into its
output queue. ``jpm_dec_owner_check`` keeps the owner table of the last cycle
and the command, zero-fill and drain inputs of the last cycle, and checks
every extent whose state changed. Each property is one clocked
``assert property`` over all extents. The input rules sit in
``jpm_dec_owner_check`` (see `Assumptions`_), and ``jpm_dec_host_check`` has
none of its own.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_translate_owned``
     - A good request (no error, not a drain marker) has an in-range index, a
       device extent below ``EXTENTS`` that is OWNED by this host at the
       request's index, read-write rights in the owner table if it writes,
       and the line offset of the host address.
   * - ``a_reset_dirty``, ``a_dirty_at_reset``
     - Every extent is DIRTY after reset, and no extent enters DIRTY
       otherwise.
   * - ``a_zeroing_entry``
     - An extent enters ZEROING only from DIRTY under a ZERO command for it,
       or from DRAINING when its host's drain ends.
   * - ``a_clean_entry``
     - An extent enters CLEAN only from ZEROING when its zero-fill is done.
   * - ``a_owned_entry``
     - An extent becomes OWNED, or changes while OWNED, only from CLEAN under
       a MAP for it, with the host, index and rights of the command, and the
       command is done with OK in that cycle.
   * - ``a_draining_entry``
     - An extent becomes DRAINING, or changes while DRAINING, only from
       OWNED under an UNMAP for it by the owning host at the owned index,
       and the command is done with OK in that cycle.
   * - ``a_state_known``
     - The state field never holds a value above DRAINING.

Together the entry rules fix every state change of the owner table, because
a change into a state is checked against the state it left. The unit's own
assertions (that a zero-fill or a drain ends only on an extent in ZEROING or
DRAINING, one command acknowledge, the output queue credit and the table port
sharing) are proved in the same run.

The unit is checked at the point of translation, not at the output of its
queue. A MAP or UNMAP waits only until the pipeline is empty, so requests
translated under the old mapping may still wait in the queue while the
owner table already shows the new one, as the specification intends. The
queue itself is covered by the ``fifo`` proof.

Results
-------

One run of ``make formal`` on a shared eight-core machine, at a load average
near 50, took 206 seconds in all. Every task passed. The cover tasks reach the cases that the
assumptions must leave open: a push and a pop while the FIFO is full, a full
write-back queue, a drop and a merge with a held line, a pop from a
three-deep ID list, a push and last pop of one ID in the same cycle, a full
replay window, a replay and both fail-stops of the transmitter.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time (s)
   * - ``fifo`` ``depth1``, ``depth3``, ``depth4``, ``depth6``
     - smtbmc yices
     - Proved
     - 1, 1, 1, 3
   * - ``fifo`` ``cover`` (depth 3, to 8 cycles)
     - smtbmc yices
     - Reached
     - 1
   * - ``idlist`` ``ids4``
     - smtbmc bitwuzla
     - Proved
     - 5
   * - ``idlist`` ``full``
     - smtbmc bitwuzla
     - Passed to 6 cycles
     - 20
   * - ``idlist`` ``cover`` (4 IDs, to 6 cycles)
     - smtbmc bitwuzla
     - Reached
     - 1
   * - ``replay`` ``deliver``
     - abc bmc3
     - Passed to 16 cycles
     - 75
   * - ``replay`` ``pointers``, ``cover``
     - abc pdr, smtbmc boolector
     - Proved, every cover point reached
     - 9, 19
   * - ``secded`` ``w8``, ``w13``, ``w64``
     - abc pdr
     - Proved
     - 1, 4, 4
   * - ``wbq`` ``depth4``
     - smtbmc bitwuzla
     - Proved
     - 37
   * - ``wbq`` ``cover`` (to 6 cycles)
     - smtbmc bitwuzla
     - Reached
     - 2
   * - ``equiv`` ``M18``, ``M20``, ``M21``, ``M29``
     - Yosys ``equiv_simple`` and ``equiv_induct``
     - Proved
     - 3, 8
   * - ``owner`` ``ext4``
     - smtbmc bitwuzla
     - Passed to 24 cycles
     - 160
   * - ``owner`` ``cover`` (to 24 cycles)
     - smtbmc bitwuzla
     - Reached
     - 155

Each proof was also run once against a copy of its unit with a one-line fault
(the FIFO count held on a pop, the queue's merge with held lines removed, the
ID list linking behind a tail that leaves in the same cycle, and the SECDED
double-error flag cut to one syndrome bit). Each fault stopped its task short
of a pass. The delivery checker was run in the ``flit_noisy_s1`` test against
a copy of ``jpm_ftx`` that replays from the neighbouring slot, and
``a_watched_payload`` failed there.

The ``owner`` job was added after that run, and its times come from a run
of that job alone on the same machine, 317 seconds for both tasks. Its ``ext4`` task was run against two
copies of ``jpm_dec_host``. In the first, MAP also accepts a DIRTY extent,
and ``a_owned_entry`` failed at cycle 10 of the bounded run. In the second,
the read-only check is removed from translation, and ``a_translate_owned``
failed at cycle 21. The first copy was also run in the ``dec_commands``
test, where the testbench and ``a_owned_entry`` both failed.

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
   * - ``jpm_ftx``
     - A resume or a fresh start only in the cycle in which the link comes
       up, and no ack in that cycle. After the link drops, it comes back only
       with a resume or a fresh start.
   * - ``jpm_dec``
     - The command is held, valid and unchanged, from the cycle after it is
       first presented until it is done. Its device extent and index are
       below ``EXTENTS``. A zero-fill is done only for an extent that the
       unit offered and the scrub engine took and has not yet finished. A
       host's drain ends only while an UNMAP of that host is outstanding and
       its end has not yet been reported. Requests, ready signals and the
       command fields are otherwise free.

The induction proofs of the FIFO, the write-back queue and the ID list also
state lemmas that tie the unit's registers to the reference (pointers, counts,
each stored entry, and each ID's head, tail and links). They are checked like
the other assertions and are left out of simulation.

Mutant equivalence
------------------

``formal/mutant/equiv.py`` applies a row of ``dv/mutants/table.csv`` to a copy
of its unit, the way the mutant runner does, and proves the copy equal to the
unit with Yosys's equivalence passes. Signals of the same name are matched,
except the registers that the mutant changes on purpose, and every match is
proved by induction over two cycles under the assumption that all matches held
before. The two copies start from the same reset state. Submodules that the
row leaves alone (``jpm_lane_rx`` and ``jpm_lane_tx`` for M29) are read as black
boxes in both copies, and a pair counts as equal once its inputs are. A copy
of ``jpm_lane`` that leaves the GO flag set on a realign, which is not
equivalent, fails the proof. eqy was tried first, but it split the flattened
``jpm_lane`` into about 30,000 partitions, far too many to run. Row M29 leaves
``go_armed_r`` set in flit mode, where ``freeze`` is already held by
``rx_flit_r``, and the proof shows that no output and no other register of
``jpm_lane`` changes. Row M18 changes nothing in ``jpm_lane_rx``.

Row M14 is not proved, because the proof front end cannot read
``jpm_trk_alloc`` and ``jpm_trk_pick`` (``$onehot0``, an unrolled loop past
its limit and an operation on a memory variable), and it stays waived by the
argument in ``dv/mutants/README.rst``.

What is not proved
------------------

- ``jpm_mem_idlist`` is proved by induction at 4 IDs and 4 entries. At 8 IDs
  and 8 entries the same proof did not finish within ten minutes. The built
  ID count is checked to 6 cycles only.
- ``jpm_scrub_wbq`` is proved at depth 4. Induction at its built depth of 16
  did not finish within a few minutes. The held lines are free inputs, so the
  proof does not show that a queued line is never also held. That follows
  from the scrub pipeline, which the proof leaves out.
- The replay delivery proof is bounded. A full window needs 32 cycles, so
  the bound does not reach a wrap of the sequence numbers or eight flits
  outstanding. Induction was tried with ``abc pdr`` and lemmas that tie the
  stored words, the pipeline stages and the order of the flits in flight to
  the watched flit (``formal/replay/jpm_ftx_formal.sv``). In about ten
  minutes it proved the pointer assertions of the checker and most of the
  transmitter's own, but closed neither the lemmas nor the payload, order and
  replay-bound assertions, so the task runs as a bounded check. After the
  solver's own reductions the model holds about 2,200 registers. Each cycle
  past 16 adds more than the last, and 19 cycles took 14 minutes on the
  loaded machine.
- The delivery proof compares two payload bits of each beat and does not
  flip stored bits, and the ``pointers`` task covers the corrupted words. It
  does not show that a replay is ever sent (only that one starts in time once
  due), and it does not check CRC1 and CRC2 of a sent flit.
- Ownership in ``jpm_dec`` is checked to 24 cycles at 4 extents, not for
  every reachable state, and not at the built 2048 extents. The first
  extent becomes OWNED at cycle 18 and the first request is translated at
  cycle 21, so the bound reaches one mapping and requests under it,
  but not a drain and zero-fill back to CLEAN followed by a second MAP.
  Each cycle past 20 took 10 to 20 seconds. Induction was tried at depth 4
  and failed first on ``a_zero_done_expected`` from an unreachable state in
  which the checker's record of a taken zero-fill names an extent that is
  not ZEROING. Closing it needs lemmas that tie the zero-fill slots, the
  drain registers and every word of the four host tables (decoded through
  SECDED) to the owner table, and these were not written. The host tables
  are never given a bit error in the proof, so translation after a
  corrected or uncorrectable entry is left to the ``dec_ecc`` tests.
- The SECDED pair is proved for any data only at 8 and 13 bits, and for the
  error patterns at 64 bits. The 512-bit and 576-bit words of the replay
  buffer, the read return buffer and the write data buffer did not finish
  within five minutes and are left to simulation.
- The message unit's credit counters are not proved, because they are not a
  separate module.

Checkers in simulation
----------------------

Every checker is written as concurrent assertions, so the simulator and
Verilator (with ``--assert``) run the same properties that the proofs read.
With ``FORMAL`` clear the checkers assert the input rules instead of assuming
them and leave out the lemmas and the free choice of the watched flit.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound by
     - Unit tests that run it
   * - ``jpm_fifo_check``, ``jpm_scrub_wbq_check``, ``jpm_mem_idlist_check``
     - ``formal/check/files.f``
     - ``common_fifo``, every ``mgr_`` test and every ``scrub_`` test
   * - ``jpm_ftx_check``
     - ``dv/unit/link/files.f``
     - Every ``flit_`` test
   * - ``jpm_dec_owner_check``, ``jpm_dec_host_check``
     - ``dv/unit/dec/files.f``
     - Every ``dec_`` test

``formal/check/files.f`` attaches its checkers to every ``jpm_fifo``,
``jpm_scrub_wbq`` and ``jpm_mem_idlist`` instance at its own size. You add it
after the design's file list:

.. code-block:: text

   -f rtl/jpm.f -f dv/unit/mem/files.f -f formal/check/files.f --top tb_mem
