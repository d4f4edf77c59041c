Formal proofs
=============

The proofs cover the queues, lists and the replay buffer, where simulation
finds loss, duplication and reordering least easily, the extent
ownership of the translation unit, and the invariants of a snoop filter
slice. Each proof binds a reference checker to
the unit, so the RTL is read as it is, and compares the unit with a model
that keeps its contents in the plainest form: a shift register, a table of
live entries, or one watched flit with the pointers kept by the rules of the
specification. The same checkers are bound into the unit
tests (see `Checkers in simulation`_).

You run every proof with ``make formal``. It runs every task of every
SymbiYosys job under ``formal/`` and the equivalence proof of every mutant row
held to be equivalent, each as a process of its own and as many at once as the
machine has cores (``FORMAL_PARALLEL``, ``nproc`` by default). The runner,
``formal/run.py``, starts the tasks that took longest in the last run first,
prints each result and time as a task ends and again in a summary, and writes
the logs to ``build/formal/``. It fails if any task fails, is undecided or runs
past its time limit (``FORMAL_TIMEOUT``, 900 seconds a task).

What is proved
--------------

A proof by induction holds for every reachable state. It is either a
k-induction with the stated depth, or PDR, which finds its own invariant. A
bounded proof holds for every input sequence up to the stated number of cycles
after reset. A complete proof covers every input of a combinational block.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Unit and size
     - Kind
     - Properties
   * - ``fifo`` (``depth1``, ``depth3``, ``depth4``, ``depth6``)
     - ``jpm_fifo``, 4-bit entries, depth 1, 3, 4 and 6
     - k-induction, depth 20
     - Data leaves in order, none lost or repeated. Count, empty and full
       match the reference.
   * - ``wbq`` (``depth4``)
     - ``jpm_scrub_wbq``, five sources as built, depth 4
     - k-induction, depth 2
     - No line is held twice. The front line, the valid flag, the drop count
       and the first dropped line match a reference that merges a request with
       a queued, held or earlier same-cycle line and drops what finds no room.
   * - ``idlist`` (``ids4``)
     - ``jpm_mem_idlist``, 4 AXI IDs (``ID_W = 2``), 4 entries
     - k-induction, depth 2
     - Every pop returns the oldest live entry of that ID, and an ID's list
       is valid exactly while it holds a live entry.
   * - ``idlist`` (``full``)
     - ``jpm_mem_idlist``, all 64 AXI IDs, 4 entries
     - Bounded, 6 cycles
     - As above, at the built ID count.
   * - ``secded`` (``w8``, ``w13``)
     - ``jpm_secded_enc`` and ``jpm_secded_dec``, 8 and 13 data bits
     - Complete (combinational, PDR)
     - With no flipped bit the word passes unflagged. Every single flipped
       bit, check bits included, is corrected and flagged correctable. Every
       pair of flipped bits is flagged uncorrectable and never corrected.
   * - ``secded`` (``w64``)
     - The same pair at 64 data bits, data held at zero
     - Complete for the error patterns (PDR)
     - As above. The code is linear, so the outcome depends only on the
       flipped bits, and the data is held at zero to keep the solver off the
       parity trees.
   * - ``replay`` (``deliver``)
     - ``jpm_ftx`` at 8 replay entries and 4-bit sequence numbers, replay RAM
       storing 2 payload bits a beat and the check bits
     - k-induction, depth 3
     - See `Replay delivery`_.
   * - ``replay`` (``pointers``, ``cover``)
     - ``jpm_ftx`` at the same size, with any replay RAM read data
     - PDR, and cover to 40 cycles
     - The transmitter's own assertions with corrupted RAM words included,
       and reachability of its cover points (a full window, a replay, a sent
       ERROR and the fail-stops among them).
   * - ``trkalloc`` (``trk16``)
     - ``jpm_trk_share`` at 16 host trackers (fair share 4), reservation 1,
       cap 8, headroom 2 and a hold-back wait of 3 cycles
     - k-induction, depth 3
     - See `Tracker share`_.
   * - ``trkalloc`` (``cover``)
     - The same
     - Cover to 16 cycles
     - A refusal that blocks the next cycle, a held-back host at or above its
       share that offers, and a host passed over by three grants.
   * - ``coh_filter`` (``sets2_ways2``)
     - ``jpm_coh_slice`` at 2 sets of 2 ways with four hosts, the filter RAM
       replaced by a register model with the wrapper's one cycle of read
       latency
     - k-induction, depth 3
     - An exclusive entry has exactly one holder, no tag is held twice in a
       set, and a reserved way changes only in the second pass of its own
       eviction, which installs the waiting line with its grant or frees the
       way. The proof starts at reset and the clear of every set. The
       tracker rules are assumptions: an eviction pass names its reserved way
       and victim line, the second pass carries the waiting tracker's line,
       and no other lookup of a waiting line runs.
   * - ``coh_filter`` (``cover``)
     - The same, with lines of few tags, no sweep and no loss of coherence
     - Cover to 20 cycles
     - A victim is chosen and its waiting line installed, and RD_REQ and
       RD_OWN snoop an exclusive holder.
   * - ``equiv`` (``M14``, ``M18``, ``M20``, ``M21``, ``M29``, ``M40``)
     - ``jpm_trk_share`` (M14) at its built size, ``jpm_lane_rx`` (M18),
       ``jpm_mem_arb`` (M20), ``jpm_scrub_wbq`` (M21) and ``jpm_lane`` (M29)
       as built, and ``jpm_dec`` (M40) at 4 extents, each against its mutant
     - Induction over two cycles (equivalence)
     - The mutant has the same outputs and the same other registers as the
       unit from reset, for every input sequence.
   * - ``owner`` (``ext4``)
     - ``jpm_dec`` with its four ``jpm_dec_host`` pipelines, 4 extents
       (``EXTENTS = 4``, ``EXTENT_LOG2 = 8``, ``DEVICE_LOG2 = 10``)
     - k-induction, depth 3
     - See `Extent ownership`_.
   * - ``owner`` (``cover``)
     - The same
     - Cover to 24 cycles
     - A MAP takes an extent to OWNED, and host 0 translates a good
       request.
   * - ``fifo``, ``idlist``, ``wbq`` (``cover``)
     - As their proofs (``idlist`` at 4 IDs)
     - Cover to 8, 6 and 6 cycles
     - The cases that the input rules must leave open (see `Results`_).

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
       cycles. A later ack that moves ``A`` restarts the count. The bound
       ends once a double-bit error in the replay buffer has marked the port
       for fail-stop, because no replay follows it.

The proof assumes three rules of the link layer. A resume or a fresh start
arrives only in the cycle in which the link comes up, no ack arrives in that
cycle, and after the link drops it comes back only with a resume or a fresh
start. The first rule matters, because the transmitter does not clear its
pipeline on a fresh start, so beats of a flit accepted before it would leave
with a sequence number of the new session. A fresh start begins a new
session, so it ends the watch. Payload checks stop at a fail-stop, because
the flit that read an uncorrectable word is sent on purpose with a broken
CRC2. A watch ends once its flit is acknowledged, so that a later flit that
reuses the sequence number is not taken for it.

The task closes by k-induction because the checker also states lemmas on the
transmitter's pipeline. Each is a concurrent assertion named ``l_...`` in the
checker, so the simulation runs them as well.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Meaning
   * - ``l_kind_known``, ``l_stage_index``, ``l_stage_ahead``,
       ``l_stage_behind``, ``l_crc_index``
     - Each flit stays whole and in beat order from the build stage to the
       output stage, every valid stage is as many beats behind the build
       stage as it is stages ahead of it, and the CRC unit counts the beats
       of stage D.
   * - ``l_down_idle``
     - Between a flush and the return of the link only IDLE flits enter the
       pipeline.
   * - ``l_out_beat``, ``l_out_header``, ``l_seq_width``
     - A partly sent flit in the output stage is the one whose beats the lane
       took, and the header of a first beat carries the stage's type and
       sequence number.
   * - ``l_new_order``, ``l_replay_window``, ``l_build_slot``
     - A new flit in the pipeline is one of the last two accepted, the later
       nearer the build stage. A replayed flit was in the window when it
       started. A new flit still being written keeps clear of the slots of
       the flits held.
   * - ``l_body_held``, ``l_partial_order``
     - The body being built for the watched flit is its payload, and a
       partly sent flit after the watched one follows it straight.
   * - ``l_replay_wait``
     - While a replay is due, the beats taken plus the beats still ahead of
       the first beat of the flit at ``A`` are at most 8, and the flits from
       ``A`` up to the next one to start have all started since the ERROR,
       in order.
   * - ``l_ded_marked``
     - A beat marked as read with a double-bit error, in stage D or in the
       flit being finished, implies that the fail-stop is pending.

The proof wrapper ``formal/replay/jpm_ftx_formal.sv`` adds four lemmas that
name its reduced RAM (``l_stored``, ``l_stages``, ``l_order``, ``l_body``):
the stored words and the pipeline stages of the watched flit hold its
payload, and the flits in flight are in order around it. These read the
proof's own RAM model, so they are not part of the simulation.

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

The task closes by k-induction because the checkers also state lemmas that
tie the unit's registers to the owner table. Each is a concurrent assertion,
so the ``dec_`` tests run them as well.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Meaning
   * - ``l_sequencer``, ``l_zero_check``, ``l_unmap_free``, ``l_init``
       (owner checker)
     - A command in flight is the command held at the inputs, with a state
       that fits its operation and an extent and index below ``EXTENTS``.
       ZERO's DIRTY flag matches the owner table, an UNMAP reaches its host
       only once that host's last drain has ended, and nothing moves until
       every table is invalidated.
   * - ``l_zero_slots``, ``l_zero_out``, ``l_drains``, ``l_offer``
       (owner checker)
     - Every extent in ZEROING has at most one holder, a pending slot or the
       scrub engine, and every drain in progress names a DRAINING extent of its
       own until it ends and then sits in its host's slot.
   * - ``l_init``, ``l_command``, ``l_drained``, ``l_check``, ``l_apply``
       (host checker)
     - A host's command states follow the sequencer, its pipeline is empty
       while a command reads and writes, and the owner read for a MAP or
       UNMAP, and the decision made from it, match the owner table.
   * - ``l_table``, ``l_read``, ``l_entry``, ``l_stage``, ``l_cmd_word``,
       ``l_unmap_word`` (host checker)
     - Every table word holds its check bits, and a valid entry maps a device
       extent that this host owns at the entry's index with the same rights.
       The word read and the entry and owner in stage 2 are those of the
       table, the stage indices come from the request addresses, and an
       UNMAP that is done removes the entry of its extent.

The proof checks every table word in every cycle. In simulation
``l_table`` checks one word a cycle in turn, because all 2048 words in every
cycle made the ``dec_`` tests about twenty times slower. The testbench of the
``dec_`` tests also writes table words itself to inject errors. So in
simulation the host checker keeps a copy of every word the unit writes and
compares it with the word scanned and the words being read, and ``l_table``,
``l_read``, ``l_entry`` and ``l_unmap_word`` stop at the first difference.
They stay off for the rest of that test.

The unit is checked at the point of translation, not at the output of its
queue. A MAP or UNMAP waits only until the pipeline is empty, so requests
translated under the old mapping may still wait in the queue while the
owner table already shows the new one, as the specification intends. The
queue itself is covered by the ``fifo`` proof.

Tracker share
^^^^^^^^^^^^^

``jpm_trk_share`` holds the host counts and decides which offered request
may take a tracker by the rule of the tracker pool in the specification. The
checker (``formal/check/jpm_trk_share_check.sv``) keeps its own counts from
the takes and frees, its own hold-back counters and its own refusal flag, and
asserts the following.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_cap``
     - No count exceeds the cap.
   * - ``a_reserve``
     - A host below its reservation that offers a request, has a tracker put
       up for it and shares that tracker with no other offering host is
       admitted.
   * - ``a_contended``
     - In the cycle after a host below its share was refused a shared tracker,
       no host at or above its share takes one.
   * - ``a_held``, ``a_room``
     - A held-back host, or one whose count less the fair share is not below
       its unused credits, takes no tracker at or above its share.
   * - ``a_headroom``
     - When a host at or above its share takes a tracker, the shared takes of
       the cycle leave the headroom free.
   * - ``a_passed``
     - A host that waits in its class is passed over by at most three grants
       to other hosts of that class.
   * - ``a_held_out``, ``a_free_out``
     - The unit's held-back flags and free shared count match the reference.

The task closes by k-induction with four lemmas: ``l_pool`` (the shared
trackers counted never exceed the pool), ``l_count``, ``l_wait`` and
``l_refused`` (the unit's counts, hold-back counters and refusal flag equal
the reference), and ``l_rotate``, which bounds the grants a waiting host has
seen plus the hosts still ahead of it by the pointer of its class to three.
Each is a concurrent assertion of the checker, so the ``trk_`` tests run them
as well.

The proof covers the rule, not the allocator around it. The tracker put up
for each host, whether two hosts share one, the frees and the unused credits
are free inputs, and the counts of freed trackers arrive from
``jpm_trk_alloc`` as it builds them.

Results
-------

One run of ``make formal FORMAL_PARALLEL=3`` took 150 seconds in all on the
shared eight-core machine, at a load average of 51 to 55 from other work, and
every task passed. Three parallel tasks were used because the machine is
shared, and a run on all eight cores of an idle machine was not measured. The
longest task, ``owner`` ``cover``, took 97 seconds, so no run can be shorter
than that. Before the runner, the jobs ran one after the other on one solver
thread, and one such run, with the replay and ownership tasks still bounded,
took 1,375 seconds at a load average of 50 to 70.

The ``trkalloc`` tasks and the five equivalence rows were run again on
their own when the fair share of the tracker pool was built, two at a time,
and all passed in 47 seconds. Their times below come from that run.

The cover tasks reach the cases that the assumptions must leave open: a push
and a pop while the FIFO is full, a full write-back queue, a drop and a merge
with a held line, a pop from a three-deep ID list, a push and last pop of one
ID in the same cycle, a full replay window, a replay and both fail-stops of
the transmitter, an extent mapped and a request translated under it.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time (s)
   * - ``fifo`` ``depth1``, ``depth3``, ``depth4``, ``depth6``
     - smtbmc yices
     - Proved
     - 2, 2, 3, 4
   * - ``fifo`` ``cover`` (depth 3, to 8 cycles)
     - smtbmc yices
     - Reached
     - 1
   * - ``idlist`` ``ids4``
     - smtbmc bitwuzla
     - Proved
     - 6
   * - ``idlist`` ``full``
     - smtbmc bitwuzla
     - Passed to 6 cycles
     - 28
   * - ``idlist`` ``cover`` (4 IDs, to 6 cycles)
     - smtbmc bitwuzla
     - Reached
     - 3
   * - ``replay`` ``deliver``
     - smtbmc yices
     - Proved
     - 80
   * - ``replay`` ``pointers``
     - abc pdr
     - Proved
     - 16
   * - ``replay`` ``cover`` (to 40 cycles)
     - smtbmc boolector
     - Every cover point reached
     - 26
   * - ``secded`` ``w8``, ``w13``, ``w64``
     - abc pdr
     - Proved
     - 3, 8, 5
   * - ``wbq`` ``depth4``
     - smtbmc bitwuzla
     - Proved
     - 54
   * - ``wbq`` ``cover`` (to 6 cycles)
     - smtbmc bitwuzla
     - Reached
     - 4
   * - ``owner`` ``ext4``
     - smtbmc bitwuzla
     - Proved
     - 47
   * - ``owner`` ``cover`` (to 24 cycles)
     - smtbmc bitwuzla
     - Reached
     - 97
   * - ``trkalloc`` ``trk16``
     - smtbmc bitwuzla
     - Proved
     - 4
   * - ``trkalloc`` ``cover`` (to 16 cycles)
     - smtbmc bitwuzla
     - Every cover point reached
     - 4
   * - ``equiv`` ``M18``, ``M20``, ``M21``, ``M29``
     - Yosys ``equiv_simple`` and ``equiv_induct``
     - Proved
     - 4, 1, 44, 10
   * - ``equiv`` ``M14``
     - Yosys ``equiv_simple`` and ``equiv_induct``
     - Proved
     - 5

Each proof was also run once against a copy of its unit with a one-line fault
(the FIFO count held on a pop, the queue's merge with held lines removed, the
ID list linking behind a tail that leaves in the same cycle, and the SECDED
double-error flag cut to one syndrome bit). Each fault stopped its task short
of a pass. The delivery checker was run in the ``flit_noisy_s1`` test against
a copy of ``jpm_ftx`` that replays from the neighbouring slot, and
``a_watched_payload`` failed there. A copy of ``jpm_ftx`` that sends
``out_seq_r`` from stage C instead of stage D failed ``l_out_beat``,
``l_new_order`` and ``l_partial_order`` in the ``flit_clean`` test.

The ``trkalloc`` ``trk16`` task was run against three copies of
``jpm_trk_share``: one that lets a host at or above its share take in the
cycle after a refusal, one that moves a pointer past the first host served
instead of the last, and one that ignores the unused credits. They failed
``a_contended``, ``l_rotate`` and ``a_room`` in the induction step.

While the ``owner`` ``ext4`` task was bounded to 24 cycles, it was run against
two copies of ``jpm_dec_host``. In the first, MAP also accepts a DIRTY extent,
and ``a_owned_entry`` failed at cycle 10. In the second, the read-only check
is removed from translation, and ``a_translate_owned`` failed at cycle 21.
The first copy was also run in the ``dec_commands`` test, where the testbench
and ``a_owned_entry`` failed, and with the lemmas now in the checkers
``l_apply`` failed as well.

The induction proofs were run against a copy with a fault as well: the
``deliver`` task against the replay from the neighbouring slot and the
``ext4`` task against MAP of a DIRTY extent. Both faults lie deeper than the
three cycles of the base case, so each task failed in its induction step, on
``l_stages`` and on ``l_apply``, and left no trace from reset. The bounded
runs and the tests above show the same faults from reset.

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
   * - ``jpm_trk_share``
     - A host takes a tracker exactly when it offers a request and is
       admitted. A host frees no more trackers in a cycle than its count.
       Two hosts share a tracker symmetrically and transitively, and no host
       shares one with itself. The offers, the trackers put up, the frees,
       the waits at the response port and the unused credits are otherwise
       free.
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

Row M14 is proved on ``jpm_trk_share``, where the line now lies, at its built
size of 384 host trackers.

What is not proved
------------------

- ``jpm_mem_idlist`` is proved by induction at 4 IDs and 4 entries. At 8 IDs
  and 8 entries the same proof did not finish within ten minutes. The built
  ID count is checked to 6 cycles only.
- ``jpm_scrub_wbq`` is proved at depth 4. Induction at its built depth of 16
  did not finish within a few minutes. The held lines are free inputs, so the
  proof does not show that a queued line is never also held. That follows
  from the scrub pipeline, which the proof leaves out.
- The replay delivery proof holds for every reachable state, but only at 8
  replay entries and 4-bit sequence numbers, and it compares two payload bits
  of each beat. It does not flip stored bits, and the ``pointers`` task covers
  the corrupted words. It does not show that a replay is ever sent (only that
  one starts in time once due), and it does not check CRC1 and CRC2 of a sent
  flit.
- Ownership in ``jpm_dec`` is proved for every reachable state at 4 extents,
  not at the built 2048 extents. The host tables are never given a bit error
  in the proof, so translation after a corrected or uncorrectable entry is
  left to the ``dec_ecc`` tests.
- ``abc pdr`` proved the ``owner`` job of the earlier checkers, without the
  lemmas, in 34 minutes on the loaded machine. That is too long for a
  routine run, and the k-induction with the lemmas replaces it.
- The SECDED pair is proved for any data only at 8 and 13 bits, and for the
  error patterns at 64 bits. The 512-bit and 576-bit words of the replay
  buffer, the read return buffer and the write data buffer did not finish
  within five minutes and are left to simulation.
- The message unit's credit counters are not proved, because they are not a
  separate module.
- The tracker share is proved at 16 host trackers, not at 384, and without
  the allocator that puts up the trackers. That a host which stops returning
  credits can come down to its share follows from ``a_room`` and the packer's
  credit count, and is not proved.

Checkers in simulation
----------------------

Every checker is written as concurrent assertions, so the simulator and
Verilator (with ``--assert``) run the same properties that the proofs read.
With ``FORMAL`` clear the checkers assert the input rules instead of assuming
them and leave out the free choice of the watched flit. The lemmas of
``jpm_ftx_check``, ``jpm_dec_owner_check``, ``jpm_dec_host_check`` and
``jpm_trk_share_check`` run in simulation (see `Extent ownership`_ for the table lemmas), while those of the
FIFO, the write-back queue, the ID list and the replay proof wrapper are left
out of it.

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
   * - ``jpm_trk_share_check``
     - ``dv/unit/trk/files.f``
     - Every ``trk_`` test

``formal/check/files.f`` attaches its checkers to every ``jpm_fifo``,
``jpm_scrub_wbq`` and ``jpm_mem_idlist`` instance at its own size. You add it
after the design's file list:

.. code-block:: text

   -f rtl/jpm.f -f dv/unit/mem/files.f -f formal/check/files.f --top tb_mem
