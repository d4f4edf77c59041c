Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete case
and has been fixed in the plan. A second reading of the plan found six more
cases, listed after the first eight. Two later changes to the error rules
were read in the same way before they were built, by readers who had only
the requirements, the specification and the change: the training rule for
a partner that starts late (rows 15 to 27, two readings) and SECDED on every
RAM macro (rows 28 to 34). The fair share of the host tracker pool was read
in the same way before it was built, twice (rows 35 to 44 and 45 to 51), and
the section as built once more (rows 52 to 62). The last column names the
test or run that covers each case. Every test named passes except where the
column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A flit carries WR_FULL(L) and then WR_PART(L). The two allocate in
       consecutive cycles, the second misses the first in the pipelined line
       compare, and the masked write's read returns the old line and
       overwrites the full write. A scrub write-back and a host write
       allocated in one cycle lose the host write in the same way, and a
       request can link to a tracker that retires in the cycle of the match.
     - High
     - The line check also compares with requests in the allocation pipeline
       and with same-cycle allocations in a fixed order, and sees a
       retirement in the cycle of the match.
     - ``trk_chain``, ``trk_same_cycle`` and ``trk_bypass``, the tracker
       pipeline model (``make model``)
   * - 2
     - Writes to unmapped or read-only extents get ERROR but never read their
       write-buffer slot, so their write credits never return and the host
       stops writing after 96 of them.
     - High
     - An error write frees its slot and returns its credit when its tracker
       is allocated.
     - ``mem_access_errors`` (300 error writes, then good writes),
       ``trk_error``, ``msg_release``
   * - 3
     - A corrected read queues a write-back of a line in extent E. E is
       unmapped and drained, zero-fill starts because no internal tracker
       targets E yet, and the write-back then writes old data over the zeros,
       which the next owner reads.
     - High
     - A write-back is dropped when it takes a tracker unless its extent is
       OWNED or CLEAN, and zero-fill starts only when no internal tracker
       targets the extent. Both checks are made in one pipeline stage.
     - ``scrub_order``, ``mem_reassign``
   * - 4
     - A port fail-stops while read data waits in a read buffer or the
       packer. Those trackers never see another AXI response, are never
       freed, and the restart is refused forever.
     - High
     - Fail-stop retires trackers in every state, and frees at once those
       whose response is already held, with their read-buffer slots.
     - ``trk_failstop``, ``link_bad_host_malformed`` and
       ``link_bad_host_credits`` (restart after fail-stop under traffic)
   * - 5
     - With a failed device every read is corrected. The write-back's own
       read is corrected too and raises another write-back of the same line,
       without end, and too few internal trackers fall far behind the
       corrected-read rate.
     - Medium
     - Reads made for a partial write or a write-back raise no write-back.
       The write-back queue merges requests for one line and drops and counts
       when full, never holding the read path. Sixteen internal trackers.
     - ``mem_device``
   * - 6
     - Two hosts that stop returning read-data credits each hold half of a
       port's read buffer, so the other hosts' reads to that port cannot
       issue.
     - Medium
     - At most 32 read-buffer slots per host, and a port whose responses wait
       on credits past a programmed limit fail-stops.
     - ``link_starve`` on three seeds. ``link_starve_cap`` fails: two such
       hosts at the 192-tracker cap leave the others only their 12 reserved
       trackers until the fail-stop (a known issue)
   * - 7
     - The transmitter already holds GOOD(N-1) when flit N fails. The
       receiver's ERROR(N-1) lies just outside the window of unacknowledged
       flits, is ignored, and recovery waits for the replay timeout.
     - Medium
     - Acks are accepted from the last acknowledged sequence number up to the
       last one sent.
     - The replay model (``make model``), ``flit_finding7``
   * - 8
     - With about 40 cycles of PHY and cable latency each way, 64 read
       credits allow 0.62 lines per cycle, under the 70% fill target, and 64
       write slots allow 0.56.
     - High
     - 128 read-request credits and 96 write-request credits, with the PHY
       latency of the testbench stated.
     - ``mem_measure``
   * - 9
     - A poisoned all-zero line has zero normal check bytes, so devices 8 and
       9 hold a fixed pattern in every codeword. Device 8 dies and reads
       zeros, every codeword shows one error in device 9, all agree, and the
       host gets zeros with OK while the write-back clears the poison.
     - High
     - Poison is stored as a fixed 640-bit line that differs between
       codewords, covers all ten devices, and stays uncorrectable with any
       one device reading all zeros or all ones, checked by enumeration
       when the constant is generated.
     - ``ecc_cases_poison``, ``mgr_poison_enum``, ``mem_device``
   * - 10
     - A host streams masked writes to one AXI port. Their reads take every
       read-buffer slot the host may hold, and the write phases queue behind
       the next read that waits for a slot, so the host hangs on that port.
     - High
     - The write phase of a partial write or write-back has its own ready
       list per host and port, needs no new slot, and is served ahead of new
       reads.
     - ``mgr_pwrite_stream``, ``trk_pwrite``
   * - 11
     - User data equal to the training marker makes an ACTIVE receiver join a
       retraining nobody started. The flit is replayed with the same data
       after each resume, and the retrain counter fail-stops a healthy port.
     - Medium
     - The receiver never looks for the marker while ACTIVE. Retraining
       starts on the error bucket or on four consecutive CRC1 failures,
       which a partner's training causes and a good flit never does.
     - ``lane_marker``, ``link_marker_data``
   * - 12
     - A host resets its link logic and starts a first bring-up while the
       port is ACTIVE with reads in flight. If the port simply resumes, an
       old RD_DATA for a tag answers the host's new request with that tag.
     - High
     - A port that holds a session and sees the partner's first bring-up
       fail-stops, drains and must be restarted. A host that sees the chip's
       first bring-up drops its own session.
     - ``lane_session``, ``link_session``
   * - 13
     - A port fail-stops while a read waits in a line chain behind an issued
       write. Freeing the read at once lets it be reallocated, and the
       write's later retirement releases the new owner's request early.
     - High
     - Unissued chained trackers of a fail-stopped port are cancelled, retire
       without issuing when their predecessor retires, and are freed only
       then.
     - ``trk_failstop``
   * - 14
     - The block is reset alone after a controller accepted an AW but before
       its W beat. AXI write data has no ID, so later writes take the wrong
       data with valid ECC.
     - High
     - The specification requires the block reset to be asserted with the
       reset of all four controllers' AXI interfaces.
     - ``mem_global_reset`` resets the memory models with the block
   * - 15
     - A port without a session is in READY with its own GO held back
       (transmit PHY not ready) when the partner's GO and a DATA flit with a
       read arrive. The read reaches a tracker, then the attempt times out
       and the port restarts fresh with the tracker live, so a reused tag
       gets the old read's data.
     - High
     - A side holds a session from the first DATA flit it accepts. A later
       timeout counts and the next attempt resumes with ``resume = 1``.
     - ``lane_early_flit``
   * - 16
     - A port without a session locks, the partner crashes before any lane is
       good and returns within the same attempt. The port reaches MAP with
       stale lane status, sees nine bad lanes and fail-stops.
     - Medium
     - Without a session, three or more bad lanes in MAP end the attempt and
       start a new one. TRAIN counts its 64 blocks only while a lane is
       locked.
     - ``lane_crash_early``, ``lane_three_dead``, ``lane_die_sequence``
   * - 17
     - Software clears ``ENABLE`` a few cycles after a flit with a live tag,
       before the check ends, so the fail-stop is lost and a later enable
       resumes the bad host.
     - Medium
     - A fail-stop cause already in the pipeline still takes the port to
       FAILED, and FAILED takes precedence over DISABLED.
     - ``lane_fail_disable``
   * - 18
     - The silent-partner count assumed an empty retrain bucket and did not
       say whether the starve timer runs outside ACTIVE.
     - Medium
     - The starve timer runs only while flits are exchanged, and the stated
       count starts from an empty bucket.
     - ``lane_silent_partner``, ``spec_silent_partner``
   * - 19
     - Two retrain causes meet in one flit, and record 13 names neither
       reliably.
     - Low
     - The bucket comes first, then the CRC1 run, then silence.
     - ``lane_bucket``, ``lane_silent_partner``, and ``gap_retrain_meet``,
       which meets the bucket and the CRC1 run in one flit. A meeting with
       silence is not tested
   * - 20
     - The timeout sentences disagreed, a restart written with ``ENABLE``
       clear was unstated, and no minimum ``TRAIN_TIMEOUT`` was given.
     - Low
     - Specification text, and a minimum in the register header.
     - ``lane_timeout``, ``lane_late_partner``
   * - 21
     - With ``TRAIN_TIMEOUT`` at the old minimum of 2,048, a MAP block lost
       at the partner leaves the two sides one TRAIN period out of step for
       ever.
     - Medium
     - The minimum is 4,096, which covers a partner one TRAIN period behind
       plus three round trips.
     - ``lane_lost_map`` (shows 4,096 comes up. It does not reproduce the
       loop at 2,048)
   * - 22
     - A port with a session retrains after a lane sticks, its receive PHY
       stalls in TRAIN, the count of sent blocks runs on and MAP finds eight
       bad lanes, so it fail-stops instead of moving onto the spare.
     - Medium
     - TRAIN counts control words received on a locked lane.
     - ``lane_rx_stall``
   * - 23
     - Taking the session on the first word after the partner's GO fail-stops
       a first bring-up whose own GO is lost.
     - Medium
     - The session is taken on the first accepted DATA flit. An IDLE flit, a
       corrupt word or a gap gives none.
     - ``lane_go_lost``, ``link_session``
   * - 24
     - Software clears ``ENABLE`` one cycle after a read's flit is accepted,
       and the read could be dropped while its sequence number is already
       acknowledged.
     - Medium
     - The messages of every accepted flit are delivered, and their responses
       wait until the port is ACTIVE again. The RTL already did this.
     - ``flit_disable_cut`` (flit receiver), ``gap_disable_delivery`` (eight
       disables while a host's requests arrive, 14 accepted flits that no
       ack had covered, each answered after the resume)
   * - 25
     - The lane status carried after MAP was unstated, so the two sides could
       choose different steering.
     - Low
     - Every control word from MAP through GO carries the frozen lane status.
     - Assertions in every lane test
   * - 26
     - The exit from MAP after bad lanes could be read 16 cycles apart, and
       conflicted with a timeout while the transmit PHY is not ready.
     - Low
     - The side leaves at the end of the first block that started after the
       event, and a timeout that comes first wins without a record.
     - ``lane_map_exit``
   * - 27
     - Three dead lanes without a session raise a lane record every attempt,
       so the queue overflows and the interrupt never stays clear.
     - Low
     - A port without a session records a bad-lane set only when it differs
       from the last one recorded.
     - ``lane_three_dead``
   * - 28
     - A read times out and its tag is reused, then the late R beat meets a
       double-bit error in its table entry, and the error answer goes to the
       new request.
     - Medium
     - The tracker number is held in flops, a timed-out tracker ignores the
       response, and only record 16 is raised.
     - ``gap_late_dbe`` (a clean late beat, then one with a double-bit
       error, each while its reused tag waits on another AXI port)
   * - 29
     - Inverting bits of a RAM array from the testbench gives it two drivers
       and races a write in the same cycle.
     - Medium
     - Flips go through tasks of the RAM models that use the model's own
       write process.
     - ``common_ram``, ``msg_sram_flip``
   * - 30
     - A flipped word is counted on every read that corrects it, so the
       counters cannot be predicted.
     - Medium
     - Each counter adds every correction, and the specification gives how
       often each memory reads a word.
     - ``csr_regs``, ``mgr_sram``, ``mgr_tables``, ``msg_ingress_flip``, the
       ``spec_flip_*`` tests
   * - 31
     - One manager raises several records in a cycle that cannot stall its
       AXI ready, in no stated order.
     - Low
     - An 8-deep record queue per manager with a stated order. Losses count
       in the global drops.
     - ``csr_sram_records``, ``mgr_errors``
   * - 32
     - A write-table double-bit error on a scrub write-back had no stated
       outcome.
     - Low
     - The write-back ends with record 16 only.
     - ``mgr_tables``
   * - 33
     - The owner table was not listed among the protected memories.
     - Low
     - It is built from flops, which carry no SECDED anywhere in the block,
       and the specification says so.
     - None (text only)
   * - 34
     - Which queue takes record 15 was unstated, and the replay buffer's
       corrections, record 10 and record 15 were never raised.
     - Low
     - Record 15 goes to the host or the global queue with one bit per
       memory, and the three missing events are raised.
     - ``csr_sram_records``, ``csr_regs``, ``mgr_errors``
   * - 35
     - Two hosts withhold their read-data credits and hold 96 each while two
       light hosts hold 20 each. One light host pauses for 1,024 cycles, drops
       out of the active set, and the withholding hosts take its headroom,
       which never frees. A host that trains after they have climbed finds
       the same.
     - High
     - No activity window. A host at or above its share takes a shared
       tracker only while it is not held back and its count less 96 is below
       its unused credits, so what it cannot release never exceeds its share.
     - ``link_starve_cap``, the ``trkalloc`` proof (``a_held``, ``a_room``)
   * - 36
     - A host at its cap loses its cable. Retrains restart the starve timer,
       so it keeps 192 trackers for about 66,500 cycles, and with
       ``STARVE_LIMIT`` or ``TRAIN_TIMEOUT`` at zero, or ``ENABLE`` cleared,
       for good.
     - Medium
     - What it can keep is bounded by rows 35 and 46. The time bound belongs
       to the starve timer of the message unit, which this change leaves
       alone, and the specification now states it as it is.
     - None (text only)
   * - 37
     - One host at its cap withholds credits while the other three start
       full traffic. They share 192 trackers, so the stated 0.95 of their
       throughput cannot follow from the rule.
     - Medium
     - As row 35. The withholding host can come down to its share, and the
       other three get 288.
     - ``link_starve_one``
   * - 38
     - Three hosts send one read every 500 cycles and stay active, so the
       busy fourth host is held to 96 while 249 shared trackers stay free.
     - Medium
     - The headroom is 16 in all, not 84 for each host below its share, and
       it applies only while another host holds 1 to 95 trackers. A constant
       16 would also stop the second of two busy hosts at 152 in an idle
       pool, where ``trk_limits`` expects 168.
     - ``trk_fair_headroom``, ``trk_limits``, ``link_greedy_readers``
   * - 39
     - Two hosts at or above their share and one below it offer every cycle.
       With one pointer moved by both classes, host 0 loses every grant to
       host 3, and a host above its share waits behind every grant below it.
     - Low
     - A pointer per class, the bound stated per class. A host whose bank has
       no free tracker is also offered one from the whole pool, because with
       offers from one bank per host the bank rotation, not the pointer,
       decided a contended grant.
     - ``trk_fair_rotate``, the ``trkalloc`` proof (``a_passed``)
   * - 40
     - A host below its share turns over one tracker a cycle. Its take is
       subtracted from the free count and also kept in the headroom, so a
       host above its share is refused a tracker that is spare.
     - Low
     - The headroom is a constant, and the test subtracts the offers of hosts
       below their share and the earlier takes of hosts above it.
     - ``trk_fair_headroom``, ``link_greedy_readers``, the ``trkalloc``
       proof (``a_headroom``)
   * - 41
     - The reservation was stated on trackers held, but the rule works on a
       count that lags a free, so a host holding 11 can be refused.
     - Low
     - Stated on the count, which falls four cycles after a response is
       taken.
     - ``trk_fair_reserve``, the ``trkalloc`` proof (``a_reserve``)
   * - 42
     - If the headroom register took a new count some cycles after the free
       count, hosts above their share would take trackers freed by a host
       below it.
     - Low
     - The free count, the classes and the counts come from the same
       registers in the same cycle.
     - The ``trkalloc`` proof (``l_count``, ``a_free_out``)
   * - 43
     - A fail-stopped port holding one timed-out tracker stays active and
       keeps a claim on 84 shared trackers it will never use.
     - Low
     - No headroom is tied to a host. The requests of a fail-stopped port are
       dropped and count neither as offers nor as refusals.
     - ``trk_failstop``, ``link_bad_host_malformed``
   * - 44
     - The specification had no rule of the tracker pool to verify against.
     - Medium
     - The tracker pool section of the specification, with every figure,
       cycle count and order.
     - ``trk_fair_rotate``, ``trk_fair_cap``, ``trk_fair_reserve``,
       ``trk_fair_headroom``
   * - 45
     - Second reading. Two busy hosts climb to 164 each while returning
       credits, then stop. The held-back flag only stops further takes, so
       they keep about 159 each, and the light hosts share 66 until the
       fail-stop.
     - High
     - The excess over the share is bounded by the unused credits, which the
       packer reports a cycle late, and by none while the flit layer is not
       running.
     - ``link_starve_cap``, ``link_starve_one``, the ``trkalloc`` proof
       (``a_room``)
   * - 46
     - A host's acks stop advancing. Its responses wait on the replay window
       with credits in hand, so it is never held back and its port never
       fail-stops, and it climbs to 192 for good.
     - High
     - A host is held back after its response has waited 32 cycles at the
       response port for any reason, and its excess stays below its credits.
       The starve timer now also runs while the head response waits for room
       in the flit layer, so such a port fail-stops at the starve limit.
     - The ``trkalloc`` proof (``a_held``), ``msg_starve``
   * - 47
     - The stated bound of the hold, "about four training timeouts", is low
       by a factor of 3 to 13, because retrains restart the starve timer and
       attempts that lock late last nearly two timeouts.
     - Medium
     - The specification no longer gives a time. It states that retrains
       restart the starve timer. Measuring the age of the oldest response
       would change the message unit and is not built here.
     - None (text only)
   * - 48
     - A host that grants a read-data limit of 32 and returns every credit
       has a response waiting on credits in every cycle, so the starve timer
       fail-stops it after 16,384 cycles.
     - Medium
     - The starve timer is the wait of the head response and restarts at
       every pack, so such a host is never fail-stopped. The tracker does not
       use the timer, and its credit bound holds such a host near its share.
     - ``msg_starve``
   * - 49
     - A lone host grants a completion limit of 2. Its held-back flag and its
       credit bound stop its reads at 96 while completions wait.
     - Low
     - None. A host's responses leave through one queue, so a completion
       that waits on credits holds the read data behind it as well, and a
       bound per response class would not let reads drain. The specification
       states it.
     - None (text only)
   * - 50
     - A host's offer is refused, then its port fail-stops. Nothing said
       whether the request still takes a tracker, reaches memory, or blocks
       the hosts above their share.
     - Low
     - The requests of a fail-stopped port are accepted and dropped. They
       take no tracker and count as no refusal.
     - ``trk_failstop``, ``link_bad_host_malformed``
   * - 51
     - The checkable rules of the change still spoke of activity, and nothing
       checked the block after a refusal.
     - Low
     - The specification gives the rules of this table. The proof and the
       checker in every ``trk_`` test check the block after a refusal.
     - The ``trkalloc`` proof (``a_contended``), every ``trk_`` test
   * - 52
     - Third reading, of the section as built. A write waits at the tracker
       unit for credits while an UNMAP of its extent drains. The section said
       the drain marker waits only for the drain before it, so the write
       could seem to be passed and later write into the next owner's extent.
       A marker of a fail-stopped port was not said to survive.
     - High
     - Text only, because the unit already keeps one stream per host. A
       marker is offered only after every earlier request of its host has
       been taken or dropped, and the markers of a fail-stopped port are
       taken as usual.
     - ``trk_drain``, ``mem_reassign``
   * - 53
     - The section said nothing fail-stops a port whose acks never advance,
       while the starve timer now fail-stops it.
     - Medium
     - The sentence is removed. The held-back flag only stops such a host's
       climb until the starve fail-stop.
     - None (text only)
   * - 54
     - The starve timer restarted "in every cycle in which no response
       waits, so at every pack", two rules that differ for a host whose
       queue stays full, and its limit was given in ticks only.
     - Medium
     - The starve timer is stated as the wait of the head response,
       restarted at every pack, with its bounds in cycles, under Errors and
       containment.
     - ``msg_starve``, ``link_starve``
   * - 55
     - No rule of the section can be checked at the block's ports or
       registers.
     - Medium
     - The section is stated at the tracker unit's ports, with their table,
       and checked by its own testbench. Counters of tracker counts and
       refusals in the registers were not added.
     - ``trk_fair_rotate``, ``trk_fair_cap``, ``trk_fair_reserve``,
       ``trk_fair_headroom``
   * - 56
     - A fail-stop retires a host's trackers without responses, and by the
       text its count never falls, so the other hosts never get its trackers
       back.
     - Medium
     - Text only. A retired tracker lowers the count three cycles after it
       is freed, and the count is zero by the cycle after ``o_host_busy``
       falls.
     - ``trk_failstop``, ``link_bad_host_malformed``
   * - 57
     - An admitted request can wait for a tracker, and which free tracker is
       prepared for which host is not given, so a cycle-exact model cannot
       predict ``o_req_ready``.
     - Low
     - None in the allocator. Distinct trackers for every host would change
       the offer path. The section states every case of a wait and the
       service order of the reservation class, and the rotation bound holds
       through waits.
     - The ``trkalloc`` proof (``a_passed``)
   * - 58
     - "Stops climbing past its fair share within 32 cycles" is false for a
       host that stops returning credits while it still has 100 in hand.
     - Low
     - The sentence is removed. Condition 3 bounds withheld credits, and the
       held-back flag covers waits for room in the flit layer.
     - ``link_starve_cap``, the ``trkalloc`` proof (``a_room``)
   * - 59
     - The credit bound fails for timed-out requests and error reads, whose
       responses have gone but whose trackers still wait.
     - Low
     - The bound is stated on trackers whose response has not been sent, and
       the two kinds are named.
     - None (text only)
   * - 60
     - A host at or above its share that has few credits left offers every
       cycle but may take once in ten, so it is passed over by nine grants.
     - Low
     - The rotation bound is stated for a host that meets conditions 1 to 3
       in every cycle. The checker counts passes only then.
     - The ``trkalloc`` proof (``a_passed``), ``trk_fair_rotate``
   * - 61
     - The stated reason for a headroom of zero was false, a host starting
       from zero after two busy hosts waits for frees, and a lone host with a
       small completion limit cannot climb to the cap.
     - Low
     - Text only. The section states the reason (two busy hosts fill the
       pool, as ``trk_limits`` expects), the cost to a host that starts from
       zero, and the climb to 96 plus the unused credits.
     - ``trk_limits``, ``trk_fair_headroom``
   * - 62
     - The hold of a retraining link was "several starve limits", not a
       number.
     - Low
     - The section gives the defaults' figures: about 66,600 cycles after a
       silent partner's last flit, about 132,000 with late locks, and the
       retrain events of a partner that comes back before each timeout.
     - None (text only)

Shared extents
--------------

The plan for shared extents with back-invalidation coherence was reviewed
once before design work, by a reader who had only the requirements, the
architecture, the specification of the released block and the plan. Each
fault in rows S1 to S5 was shown with a concrete case and has been fixed in
the plan, and rows S6 to S10 are the lesser points of the same reading. Rows
S11 to S16 were found while the plan was written into the specification. The
specification of shared extents was then read in the same way, with only the
requirements, the specification and the change. Every case in rows S17 to
S28 held against that text, and rows S26 to S28 are contradictions and gaps
in the text rather than faults of the design. Rows S29 to S31 are faults
that the Murphi models of the protocol found and that no earlier row covers.
Every fix is part of the specification (Shared extents) or of the register
map. The models are written and run (``doc/coherence_model.rst``). The first
version of the RTL implements shared extents without the leave, the sweeps
and the removal of a cancelled requester's grant, and the specification
states what it does instead (Shared extents, Outcome in this version). That
change was read in the same way, with only the requirements, the
specification and the change, and rows S32 to S38 are its faults. The leave,
the leave and fail-stop sweeps and the ungrant pass were then built and the
outcome table removed, and that change was read once more in the same way.
Rows S39 to S46 are its faults. The rules that close rows S41, S42 and S45
were read in the same way, and rows S47 to S50 are their faults. The last
column names each test with its state.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - Host A sends RD_OWN X and then WR_PART X before the data returns. The
       RD_OWN makes A exclusive, the write then finds A the only holder,
       snoops nobody and frees the entry, and A installs the old line as
       exclusive with no entry. B's RD_OWN then also gets X exclusive, so
       two hosts write the line, and A's later WB is dropped as stale.
     - High
     - An uncached write snoops every holder, the requester included, and
       that snoop reaches A after its RD_DATA. A host counts a line with a
       read outstanding as held and writes uncached only lines it does not
       hold.
     - ``model/coh_msg.m``, ``coh_model_read_then_partial`` and
       ``coh_model_own_then_partial`` (read and write in one flit),
       ``coh_own_then_partial`` (RD_OWN then WR_PART of one line by one host,
       with and without a store on arrival, the write 0 to 50 cycles after the
       read) and ``coh_read_then_full`` (RD_REQ then WR_FULL). Each checks that
       the writer is snooped once, after its RD_DATA, and that a later RD_OWN
       of another host snoops nobody. All four pass
   * - S2
     - Member A holds X exclusive and dirty and fail-stops while B's RD_REQ
       X waits in X's chain. A sweep that edits the filter directly removes
       A first, so B finds no entry and reads the old value with OK. A full
       write of C queued ahead of the poison write is overwritten with
       poison, and poison writes behind misses can take every internal
       tracker.
     - High
     - The sweep edits no entry. It takes a sweep tracker for every entry
       that names the failed host, which at the head of the line's chain
       removes the host and poisons the line if the host was exclusive. A
       lookup that would snoop a fail-stopped host counts the snoop as
       answered without data and first poisons the line if that host was
       exclusive.
     - ``model/coh_msg.m`` run with a crash, ``coh_model_crash_queued`` and
       ``coh_crash_dirty`` (use case 7 with reads and full writes of the
       crashed host's exclusive dirty lines already queued). Both pass on
       three seeds
   * - S3
     - After the UNMAP of member A, A evicts its dirty exclusive line X and
       sends WB X, which gets ERROR as an access after the UNMAP. A frees
       its saved data, the leave sweep's snoop is answered clean, and the
       other members read the old value.
     - High
     - The member is LEAVING until its leave ends. Its WB to the extent is
       still handled by the rule table, and every other access gets ERROR.
       The leave sweep also runs through sweep trackers.
     - ``model/coh_msg.m`` run with a leave, ``coh_model_leave_last_writeback`` and
       ``coh_leave_rejoin`` (100 leaves and rejoins under traffic, with
       write-backs sent after each UNMAP). Both pass on three seeds
   * - S4
     - Way 3 of a full set holds V and becomes the victim for X's miss.
       B's WB V, ahead of the eviction tracker, frees the entry, and C's
       RD_REQ Y of the same set installs Y in the freed way. The eviction
       tracker then installs X over Y and loses C's copy, and D gets Y
       exclusive while C reads a stale copy. Keeping the way reserved but
       making V's next reader miss again deadlocks once every eviction
       tracker is taken.
     - High
     - A freed victim way stays evicting and reserved, no other line may
       take it, and a tracker of the victim line that reaches the head
       before the eviction tracker installs the line in that way again.
       Eviction and sweep trackers are two pools that never lend to each
       other.
     - ``model/coh_msg.m`` and ``model/coh_filter.m``,
       ``coh_model_victim_reinstall`` and ``coh_model_victim_steal`` (one set
       of two ways, at a sweep of offsets, each failing if its order is never
       reached), and ``coh_one_set`` (one set of two ways: the case of this row
       at a sweep of offsets, then random traffic of four hosts, each part
       ending with every line written by one host and read by the others). All
       three pass, the two races reached in 4 and 5 of 6 rounds
   * - S5
     - Nearly every shared read writes its set back, and a filter RAM with
       one port does a read or a write per cycle, so a slice manages 0.5
       lookups per cycle against the 0.67 lines per cycle that 80% of a
       memory port needs.
     - High
     - The filter RAM reads one set and writes another in every cycle.
     - ``coh_measure`` (four hosts reading shared lines with RD_REQ only, on
       lines of their own and on the same lines, and the idle read). It
       passes: 46 cycles, and 83.7% of the memory bandwidth on own lines and
       80.3% on the same lines, against 80%. The limit had been the read data
       link, where the four packers' in-order reads of the read return buffers
       collided and a flit whose lines came late went out idle. The packer
       now keeps four flit buffers and spreads its buffer reads over the
       ports
   * - S6
     - A member's link retrains for 2,000 cycles while a snoop of it waits,
       and a snoop timer that ran through the retrain fail-stops a healthy
       member.
     - Low
     - The snoop timer counts only while the snooped port's flit layer
       runs, as the starve timer does.
     - ``coh_retrain_member`` (a retrain in the middle of snoops with a small
       ``SNOOP_TIMEOUT``). It passes on three seeds
   * - S7
     - A snoop limit of 128 does not fit the seven free bits of the
       training control word.
     - Low
     - The control word carries the limit less one, and a released partner
       that sends zero reads as a limit of one.
     - ``coh_snoop_limit`` (bring-up with limits 1 and 128, the default and a
       partner that sends zero, read back from ``SNOOP_LIMIT``, then 64 snoops
       of each host). It passes
   * - S8
     - Beyond the filter's 16,384 lines every new shared line needs an
       eviction, and no rate was given, so no test could fail.
     - Low
     - The specification states 0.07 lines per cycle for the block, from 8
       eviction trackers and a snoop round trip of about 105 cycles.
     - ``coh_evict_rate`` (a filter of 16 sets a slice, so that it fills in 512
       reads, then 1,024 reads of new lines, each evicting a clean line held by
       one host). A run at 128 sets gives the same rate, so the reduced filter
       measures the rate of the full one. It fails at 0.064 lines per cycle. At
       2 sets a slice the evictions in flight meet in one set and the rate
       falls to 0.029
   * - S9
     - A requester fail-stops after its RD_OWN has recorded it exclusive but
       before its RD_DATA is packed. Poisoning the line, as for a lost
       exclusive holder, destroys a value that no host changed.
     - Low
     - The tracker removes its own grant at the head of its line and
       retires without a response.
     - ``model/coh_msg.m`` run with a crash, ``trk_ungrant`` and
       ``trk_ungrant_s2`` (unit). They pass
   * - S10
     - A MAP of a host that is still LEAVING the same extent gives it a
       second place, and the end of the old leave then removes the new
       membership.
     - Low
     - MAP is refused while the host is in the member mask, LEAVING
       included.
     - ``coh_map_leaving``, not written yet, because this version refuses the
       UNMAP of a member
   * - S11
     - Host A's RD_OWN X reads memory, and its R response wakes B's RD_REQ
       X, as a private chain does. B's lookup finds A exclusive and sends a
       BI_SNP in class C, which passes A's RD_DATA while that waits for A's
       read-data credits. A answers BI_RSP as for a read outstanding and
       then installs the line exclusive, while the filter records only B.
     - High
     - A tracker of a shared line wakes the next tracker of its line only
       once its response has been packed, so a BI_SNP decided after a
       request always follows that request's response.
     - ``model/coh_msg.m``, ``coh_own_credit_hold`` (A withholds its credits
       while B reads or takes the line, once with an RD_OWN waiting and once
       with a WR_FULL and an RD_REQ waiting). It passes
   * - S12
     - A host has answered 16 snoops with data while a memory port holds
       AWREADY low, so the chip returns none of its class-C credits. The
       host cannot answer its next snoop, and a snoop timer that counts
       through the wait fail-stops a healthy host.
     - Medium
     - The snoop timer also stops while the host holds no chip class-C
       credit.
     - ``coh_snoop_credit_wait``, not written yet, because this version has no
       snoop timeout
   * - S13
     - Member A's WB X passes the filter, which frees A's exclusive entry,
       and A's port fail-stops before the write is issued. A fail-stop
       cancels unissued work, so the line falls back to an older value, and
       no sweep poisons it because the entry is gone.
     - High
     - A tracker that has passed the filter carries out its memory
       operation whatever happens to its requester's port.
     - ``model/coh_msg.m`` run with a crash, ``coh_model_crash_writeback``. It
       passes on three seeds
   * - S14
     - A member fail-stops after answering a snoop with data that is still
       in its write data buffer, and its restart resets the buffer before
       another host's tracker has written that data to memory.
     - High
     - A restart also waits until the host's buffer holds no snoop data
       (``COH_BUSY``).
     - ``coh_restart_snoop_data``, not written yet, because this version has no
       fail-stop sweep
   * - S15
     - A double-bit error in a filter way loses its tag and holders. B's
       read of that line then misses and returns the old value with OK, and
       A's WB of its dirty copy is dropped as stale.
     - Medium
     - Coherence is declared lost. Every later shared access gets ERROR
       until every member has left, and the filter is then cleared.
     - ``coh_filter_dbe``, not written yet
   * - S16
     - A member whose port has ``ENABLE`` cleared, or whose training
       timeout is off, never has its snoops timed out, so the other hosts'
       accesses to the lines it holds wait without limit.
     - Medium
     - None. Counting that time would fail-stop a member that software
       paused on purpose. The specification states the wait.
     - None (text only)
   * - S17
     - Slice 0's queue holds lookups X1 to X20. X1 to X8 each reserve a
       victim and take the 8 eviction trackers, which reach the heads of
       their victim lines and queue behind X20. X9 needs a victim, finds no
       eviction tracker free and waits at the head of the queue, so no
       eviction ends and every shared access of the slice hangs. A tracker
       of a victim line that sits behind X9 in the queue and ahead of the
       eviction tracker in its line's chain hangs the slice in the same way
       without any backlog.
     - High
     - A lookup that reserves a victim ends whether or not an eviction
       tracker is free. The waiting tracker leaves the queue and asks for
       one, and free eviction trackers go to the waiting trackers in the
       order of their lookups.
     - ``model/coh_filter.m``, in which a miss that cannot evict leaves the
       queue (its one eviction tracker never has a backlog), and
       ``coh_evict_backlog`` (two sets, one of them full of one host's lines,
       16 misses into it, and reads and writes of the victim lines by two other
       hosts among them). It passes
   * - S18
     - Members A and B. A holds L exclusive and dirty, and B's RD_OWN L
       records B, removes A and sends a BI_SNP that waits for A's class-C
       credit. A is unmapped, the sweep finds no entry that names A, and
       the leave ends. A's WB L then fails translation, A drops the data and
       answers the BI_SNP with BI_RSP, and B reads the old value. If A's
       index is first mapped to another extent, A answers from that
       extent's line and its data is written into L. If A was the last
       member, the zero-fill can run before a snoop data write.
     - High
     - A leave ends only when no snoop of the host on a line of the extent
       waits to be sent, waits for its answer or has left snoop data that
       is not yet written. After the last member's leave the zero-fill
       starts only when no tracker on a line of the extent is left.
     - ``model/coh_msg.m`` run with a leave, ``coh_model_leave_snoop``,
       ``coh_leave_snoop_pending`` (UNMAP while a snoop of the member waits for
       a class-C credit, with a WB after the UNMAP, a new mapping of the index,
       and the last member leaving). The two tests are not written yet, because
       this version refuses the UNMAP of a member
   * - S19
     - Line L is poisoned. A's RD_OWN L records A exclusive and returns
       POISON, and no rule stops A installing the line, writing 8 bytes of
       it and writing it back. A WB carries no poison, so B then reads 56
       poisoned bytes as good data. After an RD_OWN answered with ERROR, A's
       write-back puts its own garbage over a good line.
     - High
     - Host obligation: after RD_DATA with ERROR or POISON the host holds
       the line I and writes it only uncached, so a partial write keeps the
       poison. WB and BI_RSP_DATA need no poison status, because a host
       never holds a bad line.
     - ``coh_poison_read`` (RD_REQ and RD_OWN of a poisoned line and of a line
       whose read times out, then a partial write by the reader and a read by
       another host), not written yet
   * - S20
     - Member A holds L exclusive and dirty when the extent-table sweep
       finds a double-bit error in A's entry and writes it invalid. A stays
       a member and the filter still shows it exclusive. A's WB L fails
       translation and A drops the data, and B then reads the old value as
       good data.
     - High
     - A member's entry with a double-bit error is rebuilt from the
       shared-extent table and written back, and the request that found the
       error is translated with the rebuilt entry.
     - ``coh_table_dbe_member`` (a double-bit error forced in a member's entry,
       found once by a WB and once by the sweep), not written yet
   * - S21
     - An eviction tracker snoops A, which answers BI_RSP_DATA, and the
       snoop data write gets an AXI error response. The eviction tracker
       has no host, so no one sees an error, and B then reads the old value
       as good data. A host tracker in the same case answers its own
       requester with ERROR, and later readers still read the old value as
       good. The queue for the record of an eviction or sweep tracker is
       not given.
     - High
     - A snoop data write that times out or gets an error response raises
       code 6 or 7, and the line is then written poisoned once the failed
       write's B response has arrived. Records of eviction and sweep
       trackers go to the global queue.
     - ``coh_snoop_write_error`` (AXI error and timeout on the snoop data write
       of an eviction tracker and of a host tracker, then reads by other
       hosts), not written yet. The memory model has no error response for a
       write
   * - S22
     - A holds L exclusive and dirty when a filter double-bit error sets
       ``LOST``. The leaves end after their drain without a snoop, the
       filter is cleared and ``LOST`` clears. The extent is then shared
       again by A at the same index and by B. A still caches L, B's RD_OWN
       L gets it exclusive as well, and A's later WB is dropped as stale.
     - Medium
     - Host obligation: once coherence is lost, every host drops every line
       of its shared extents without writing it back, before any member is
       unmapped.
     - ``coh_lost_rejoin`` (``LOST`` with dirty lines cached, the recovery, and
       the extent shared again), not written yet, because this version refuses
       the UNMAP of a member
   * - S23
     - A's RD_OWN L1 reserves a victim and waits for the eviction when A's
       port fail-stops. Whether the tracker has passed the filter is not
       defined. If it is cancelled, the eviction either installs a grant to
       A after the fail-stop sweep has read that set, which A's next
       fail-stop turns into poison over good data, or leaves the way
       evicting and reserved for no tracker, and a set full of such ways
       stops every miss to it.
     - Medium
     - A tracker that waits for an eviction, or waits outside the queue
       because every way of its set is evicting, has not passed the filter
       and is cancelled. The eviction tracker's second pass then frees the
       reserved way instead of installing the line.
     - ``model/coh_msg.m`` run with a crash, ``coh_requester_crash_victim``
       (the filter reduced to one set, and the requester fail-stops while its
       tracker waits for an eviction). The test is not written yet, because
       this version has no fail-stop sweep
   * - S24
     - Nothing writes the filter after reset, and its RAM powers up with
       any contents. The first lookup reads garbage, so a double-bit error
       sets ``LOST`` for good, and a random valid way can snoop a host that
       is not a member.
     - High
     - After reset the block writes every way invalid, one set per cycle,
       before ``INIT_DONE`` rises, with ``CLEARING`` set meanwhile.
     - ``coh_reset_filter`` (random initial state, ``CLEARING`` seen before
       ``INIT_DONE``, then reads of every set of every slice that must snoop
       nobody, evict nothing and correct nothing). It passes
   * - S25
     - Four hosts read the same shared lines in step. A tracker of a shared
       line lets the next one look up only after its response is packed,
       so the four reads of a line run one after another and a tracker
       lives about 2.5 t, where t is the time from its wake to its pack. At
       0.67 lines per cycle a host needs 1.67 t trackers against its share
       of 96, so t must stay under 57 cycles and the memory latency under
       about 40, while the memory models take 60 to 150. The figure did not
       say whether the hosts read the same lines.
     - Medium
     - An RD_REQ that sends no snoop lets the RD_REQ behind it in the chain
       look up as soon as it has recorded its requester, so reads of one
       line overlap. Every other tracker still waits until every response
       ahead of it is packed, because only a read behind a read can know
       before its lookup that it will neither snoop nor write. The figure
       is measured with the hosts on lines of their own and on the same
       lines.
     - ``coh_measure`` (both workloads), failing on the share as row S5 says.
       Neither model overlaps reads of one line
   * - S26
     - ``SCRUB_DROPS`` counts write-backs dropped because their extent is
       no longer OWNED or CLEAN, while the specification keeps the
       write-backs of SHARED extents.
     - Low
     - ``SCRUB_DROPS`` names OWNED, CLEAN or SHARED.
     - ``coh_scrub_shared`` (corrected reads of shared lines are written back
       and not counted as dropped). It passes
   * - S27
     - The specification has the tracker that writes the poison raise code
       19, and the register map has the filter slices raise it, so neither
       the source nor the time of the record is defined.
     - Low
     - The tracker that writes the poison raises code 19 when the write's
       B response arrives with OKAY. The slices raise only code 20.
     - ``coh_crash_exclusive``, which checks the code 19 records against the
       lines written poisoned, not written yet, because this version has no
       fail-stop sweep
   * - S28
     - The filter way width is given as 36 bits at 512 sets, which holds
       only for the default device, so at the test sizes a testbench cannot
       place its bit flips in one way or in two.
     - Low
     - The tag is sized for the default device whatever ``DEVICE_LOG2`` is,
       so a way takes 45 - log2(``FILTER_SETS``) bits.
     - ``coh_filter_dbe`` at the test sizes (two bits flipped in one way, and
       one bit in each of two ways), not written yet
   * - S29
     - Both hosts leave. Host 1 holds line 1 dirty after its UNMAP and
       writes it back. The WB, taken after the UNMAP, frees the entry but
       has not yet written, the drain ends because the WB came after the
       UNMAP, and the sweep finds no entry. Host 1 leaves as the last member
       with the write still to come, and a zero-fill started at the end of
       the leave would be overwritten by it.
     - Low
     - A leave ends only when the host also holds no tracker on a line of
       the extent, write-backs taken while it was LEAVING included. The
       zero-fill wait of S18 already kept this case from losing data.
     - ``model/coh_msg.m`` run with a leave,
       ``coh_model_leave_last_writeback``. The test is not written yet, because
       this version refuses the UNMAP of a member
   * - S30
     - One set of one way holds line 0, which host 0's RD_OWN of line 2
       makes the victim. Its eviction tracker joins line 0's chain behind
       host 1's RD_REQ of line 0. Host 1's RD_REQ of line 1 then misses,
       finds the only way evicting and retries at the head of the coherence
       queue. The read of line 0 waits behind it in the queue and the
       eviction tracker behind that read, so nothing completes.
     - High
     - A miss that finds every way of its set evicting leaves the queue,
       keeping its place in its line's chain, and is looked up again when
       an eviction of that set ends.
     - ``model/coh_filter.m``, ``coh_model_all_ways_evicting`` (one set of two
       ways: while both ways are evicting and their holder answers 600 cycles
       late, a miss of another line waits and a write of a line with no entry
       completes). It passes
   * - S31
     - Host 1's lookup of line 1 writes its set in the cycle in which host
       0's lookup of line 0 reads it, and the filter RAM returns the set as
       it was. Host 0's lookup finds the way free, installs line 0 over line
       1 and drops host 1's entry, so host 1 holds line 1 with no record.
     - High
     - A lookup starts no earlier than the cycle after its set's write,
       with no bypass.
     - ``model/coh_filter.m``, ``coh_model_same_set_back_to_back`` (one set of
       two ways, misses of two hosts 0 to 4 cycles apart, then a write of each
       line that must snoop its reader). It passes
   * - S32
     - Hosts 0 and 1 are read-write members. Host 1 takes line L exclusive
       and dirties it, then reboots, so its port fail-stops. No lookup
       reaches L while the port is fail-stopped. The port is restarted
       without a sweep, host 1 comes up fresh and drops its lines, and host
       0's RD_REQ L snoops host 1, which answers BI_RSP, so host 0 reads
       the old value with OK.
     - High
     - Until the fail-stop sweep exists, ``PORT_RESTART`` of a host that is
       a member of any shared extent is refused with ``COH_BUSY``. The port
       stays fail-stopped, so every later lookup of its lines counts its
       snoop as answered and poisons the line where it was exclusive.
     - ``csr_shared`` and ``csr_shared_s2`` (unit, refusal for a member and
       acceptance once the host is no member), ``coh_restart_member``
   * - S33
     - A read-only member that holds many lines shared fail-stops and is
       restarted. Its port trains or waits disabled while the filter still
       names it, its snoops wait without a limit, and the other hosts'
       accesses to those lines and every eviction that picks one of them
       wait behind it, for good if the host never comes back.
     - High
     - As S32. The port of a member is not restarted in this version.
     - As S32
   * - S34
     - A member whose link stays up and returns credits never answers a
       BI_SNP. Another host's read of its line waits for good, every later
       tracker of the line waits behind it, and nothing cuts the silent
       host off, because the first version left out the snoop timeout.
     - High
     - The snoop timeout is built as specified, so the silent host's port
       fail-stops and its snoops complete as for any fail-stopped member.
     - ``filter_snoop_timeout`` and ``filter_snoop_timeout_s2`` (unit, the
       bounds of the timer with the flit layer stopped and the class-C
       credits full for a while), ``coh_snoop_timeout``
   * - S35
     - A double-bit error in a filter way loses coherence. ``LOST`` clears
       only after every member has left, and no member can leave in this
       version, so every shared access gets ERROR until the block is reset,
       which the text did not say.
     - Medium
     - The outcome table states it. It ends when the leave is built.
     - ``filter_dbe`` (unit, the lost state and its ERROR answers). The
       top-level ``coh_filter_dbe`` is not written yet
   * - S36
     - The register table gave ``VERSION`` a reset value of minor version
       0, while the text says that this version reads minor version 1 and
       that software must check it before mapping a shared extent.
     - Low
     - The register table gives 0x00010001.
     - ``coh_use`` and the reference model read ``VERSION``
   * - S37
     - The README said that every feature is in and that no data
       corruption or hang is known, and listed none of the missing parts.
     - Low
     - The README's known issues list each missing part and each missed
       figure with its reason.
     - None, a document
   * - S38
     - The command table and the membership text still described the leave
       as available, and "the sweeps" could mean the leave and fail-stop
       sweeps or the background sweep of the extent tables, so a test could
       not tell whether the filter patrol runs.
     - Low
     - The register page marks the UNMAP of a member as refused in this
       version, and the outcome table names the two sweeps that are left
       out and says that the patrol and the background sweep run.
     - ``coh_use`` (UNMAP of a member refused), ``filter_patrol`` (unit)
   * - S39
     - An eviction tracker has sent a BI_SNP to a host that holds the victim
       exclusive and dirty when another lookup finds a double-bit error. The
       text let eviction and sweep trackers retire at once, while their
       snoops, already sent, were to be answered and their data written, so
       the answer would find no tracker or its data would be written late.
     - Medium
     - A tracker whose snoops were decided before the error waits for their
       answers and writes their data as usual. Eviction and sweep trackers
       retire at their next lookup, which gets the ERROR.
     - ``coh_lost_evict`` and its seeds: the eviction's snoop is answered
       and its data written. The read that waits for the eviction gets its
       ERROR late, so the test fails and is listed (README, Known issues)
   * - S40
     - A lookup decides a snoop of an exclusive holder, and the snoop waits
       for a class-C credit when a double-bit error is found. The text said
       that no snoop is sent while coherence is lost, so the waiting tracker
       would either hang or read memory without the holder's data.
     - High
     - Snoops that lookups decided before the error are sent, answered and
       their data written as usual. Only lookups after the error decide none.
     - ``coh_lost_credit`` (snoop waiting for a class-C credit) and
       ``coh_lost_snoop`` (snoop out), three seeds each
   * - S41
     - Host H fail-stops while its sweep tracker waits at the head of line
       L behind a read that snoops member D, whose port software has
       DISABLED. The snoop waits without a limit, so H's sweep never ends,
       H's restart is refused, and every sweep queued behind it waits too.
     - High
     - A write of 0 to ``ENABLE`` leaves it set while the host is a
       member, LEAVING included, or a MAP with ``SHARED`` of it is busy,
       unless the port is FAILED, and MAP with ``SHARED`` is refused while
       ``ENABLE`` is 0. A member's port is then never DISABLED while its
       host can hold a line. This replaces the pause of a member that row
       S16 kept. To stop a member's port, you unmap the host first.
     - ``csr_port_enable`` and ``csr_port_enable_s2`` (unit, the hold
       against a model over random memberships, port states and
       commands), ``dec_shared_port_enable`` (unit, the MAP refusal),
       ``coh_leave_disable`` (passes)
   * - S42
     - A LEAVING read-write member keeps sending WBs to lines of the
       extent, always with one in flight. Each is handled, stale or not, and
       its tracker keeps the End step from ever seeing the host without a
       tracker on the extent, so the leave never ends and a second UNMAP
       holds the command interface of every host.
     - High
     - Once the leave has settled, a WB of the host to the extent fails
       translation with record code 4, as for a host that is not a member.
       A leave has settled when its sweep step is over and no snoop of the
       host on the extent is left (rows S47 and S48). The drain and the
       sweep leave the host in no entry of the extent, so such a WB is
       stale, and its data reached memory in the answer to the snoop that
       took the line. The End step then waits only for the WBs taken before
       the leave settled.
     - ``dec_shared_leave_wb`` and ``dec_shared_leave_wb_s2`` (unit, one WB
       always in flight, the leave and a second UNMAP end within 2,000
       cycles of the sweep, each WB's outcome checked against a model, and
       no refusal while a snoop of the host is held). ``coh_leave_wb_flood``
       (top level, four WBs always in flight, three seeds): the leave ends
       and no WB is refused before the last snoop answer, but the End step
       came before any WB was refused, so code 4 is not reached at the top
   * - S43
     - The last member H is LEAVING when a MAP with SHARED of host G is
       accepted. If G became a member only at the command's point in its
       request stream, H's End would free the entry and zero the extent
       under G.
     - Medium
     - The host enters the member mask in the cycle the MAP is accepted,
       and the End step reads the mask, so the leave never frees an entry
       with a member. The text now says so.
     - None. No test maps a host while the last member's leave ends
   * - S44
     - The command table accepted UNMAP only for a member that is not
       LEAVING, while the text said that a second UNMAP of a LEAVING host
       stays busy, so a test could not tell refusal from waiting.
     - Medium
     - The second UNMAP waits (``BUSY``) until the leave has ended and is
       then judged as any UNMAP, so it is refused once the host has left.
       While it waits, no other command is taken.
     - ``dec_shared_leave`` and ``dec_shared_leave_traffic`` (unit)
   * - S45
     - A member fail-stops while coherence is lost. The text did not say
       whether its fail-stop sweep runs, whether its reads of the bad set
       raise record code 20 again, or when the sweep ends, and the restart
       waits for it.
     - Medium
     - No sweep starts while coherence is lost. A fail-stop then queues
       none, and no sweep poisons its lines, because the filter is cleared and every
       shared extent zero-filled before its lines are read again. Waiting
       sweeps are dropped when coherence is lost, and a leave whose sweep is
       dropped goes on to its End step. A running sweep ends on its own.
       Code 20 is raised only while ``LOST`` reads 0. The restart follows
       the usual rule.
     - ``dec_shared_lost_sweeps`` and ``dec_shared_lost_sweeps_s2`` (unit,
       one sweep running and two waiting when coherence is lost, and a
       fail-stop while it is lost), ``coh_lost_fail_stop`` and
       ``coh_lost_fail_queue`` (top level, three seeds each)
   * - S46
     - A host that fail-stops during its own leave has two sweeps, and the
       restart text named one, so a restart between the two was undefined.
     - Low
     - A restart is accepted only once no sweep of the host waits or runs,
       which is what ``SWEEP`` and ``COH_BUSY`` show.
     - ``csr_shared`` (unit, a waiting sweep refuses the restart)
   * - S47
     - Hosts A and B are read-write members, and A holds L exclusive and
       dirty. B's RD_OWN L decides a snoop of A, which waits for a class-C
       credit. A is then unmapped, and its sweep finds no entry naming A and
       ends. A's WB L was refused at translation as soon as the sweep was
       over, so A dropped the saved data, and when the snoop arrived it
       answered BI_RSP. B read the old L with OK.
     - High
     - The refusal waits until no snoop of the host on the extent waits to
       be sent, waits for its answer, or has snoop data not yet written. The
       decoder learns that from a second answer to the leave query. A WB
       taken before then goes to its line's chain behind the snooping
       tracker, so its CPL follows the snoop as before.
     - ``dec_shared_leave_wb`` and ``_s2`` (unit, a snoop of the host held
       for up to 400 cycles after the sweep, and a check that no WB is
       refused while it is held)
   * - S48
     - "The sweep step is over" could be read as the sweep's last set read,
       while a sweep tracker still waits in a line's chain behind another
       host's read. A WB refused then would be lost when that tracker's
       snoop is answered with BI_RSP. A WB taken in the cycle the step ends
       had two expected outcomes.
     - Medium
     - The step is over once every set is read and every sweep tracker of
       the leave has retired, which ``SWEEP`` shows. The refusal starts no
       later than 200 cycles after the leave has settled, and a WB in
       between may have either outcome.
     - ``dec_shared_leave_wb`` (unit, the refusal checked against both
       bounds)
   * - S49
     - The text said that none of the lines of a member that fail-stops
       while coherence is lost is poisoned, while the fail-stop row has a
       tracker whose snoop went to that member as the E holder write the
       line poisoned. Built as written, such a tracker would return the old
       line with OK.
     - Medium
     - The sentence now covers only the sweep. Snoops decided before the
       error still complete as the fail-stop row says, with poison. The RTL
       already did so.
     - None. No test was written for this case
   * - S50
     - A leave whose sweep is dropped when coherence is lost, or whose sweep
       runs on, had no stated outcome for its WBs, and a WB that reaches a
       slice while coherence is lost had no stated record.
     - Low
     - A dropped sweep puts the leave past its sweep step, so its WBs are
       refused once it has settled. An ERROR response given because
       coherence is lost raises no record.
     - ``dec_shared_lost_sweeps`` and ``_s2`` (unit, the dropped leave goes
       to its end). The record rule is not tested

Link, credit and reset mends
----------------------------

Five faults seen at the block's pins were mended in the RTL: a training
attempt that timed out in GO in the middle of a flit left the transmitter
silent for good, a masked write whose read failed kept its write-request
credit, a malformed flit at the pins was dropped when ``ENABLE`` was cleared,
``PRBS_ERRORS`` counted outside training, and the handshake outputs showed
their flops in the first cycle of a reset. The specification of the mends,
with the rules they changed, was read by a reviewer who had only the
requirements, the specification and a description of the change. Rows F1 to
F3 were faults of the mends as built and are fixed in the RTL. The other
rows held against the RTL, and the text now states what it does.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - F1
     - The frees of a host's write data slots passed through a list of 8
       that took two a cycle (a write refused at translation and an error
       completion) and gave one. Twelve held ERROR completions of masked
       writes, sent while the host streams refused writes, overflow it in
       about 12 cycles, and each lost free costs the host a slot and a
       credit until a restart.
     - High
     - One bit per slot and host marks the slots owed a free, up to two a
       cycle, and a round-robin pick gives one a cycle. A slot is owed at
       most once, so nothing is dropped (``a_owed_once``).
     - ``trk_release_flood`` (unit)
   * - F2
     - Writes whose data is never read might keep their slot: a write to a
       shared line while coherence is lost, a masked write whose read table
       entry has a double-bit error, a masked write whose read is
       uncorrectable.
     - High
     - None needed. The first two free the slot with their ERROR
       completion, and the third still reads its data for the poisoned
       write. Credits states the rule for every way a write ends.
     - ``mem_part_write_error_credit``, ``trk_pwrite_error``
   * - F3
     - A free queued for a host whose port fail-stops could leave after a
       quick restart had freed every slot, so one slot was freed twice.
     - High
     - A fail-stop clears the host's owed frees and blocks new ones, so
       none is given later than the cycle after the fail-stop.
     - ``trk_release_restart`` (unit, two seeds)
   * - F4
     - A timeout in GO before any flit has started leaves no flit to
       finish, so the transmit flit layer might stay on into the next
       attempt.
     - Medium
     - None needed. The flit layer stops at the end of the first training
       block, which the lane sends without a flit beat. Lanes and training
       states it.
     - ``port_go_block_timeout`` (unit)
   * - F5
     - A timeout in GO while a DATA flit with read data is sent might send
       its last beats after the message layer stops.
     - Medium
     - None needed. The flit layer takes the whole flit with its first beat,
       so the rest is sent unchanged. Lanes and training states it.
     - ``gap_go_timeout_data`` (five rounds, each timeout at beat 2 or 3
       of a DATA flit with read data; beats 0 and 1 are not reached)
   * - F6
     - The receive drain after a clear of ``ENABLE`` might be a cycle short
       at full skew, and a gap in the lane valid might hold a flit past it.
     - Medium
     - None needed. The pipeline loads each word as it arrives and the
       last lane in use to arrive has no deskew delay (row H1), so the bound
       holds at any skew and with gaps. Retraining gives the bound in
       cycles of the write.
     - ``port_disable_malformed_skew`` (unit), ``gap_disable_malformed``
   * - F7
     - A flit whose header reaches the receiver in the drain but whose last
       beat does not had no stated outcome.
     - Low
     - The header is checked as usual and the flit dropped. Retraining
       states it.
     - None (text only)
   * - F8
     - At x4 a flit takes eight lane words, so the drains might not cover
       it.
     - Low
     - None needed. A beat at x4 has the same latency and deskew.
       Retraining states it.
     - ``gap_x4_lower``
   * - F9
     - ``PRBS_ERRORS`` named no states, and a port restart clearing them
       contradicted the rule that a restart touches no register.
     - Low
     - The row names the states, and the bus rules name ``PRBS_ERRORS`` as
       the one exception.
     - ``link_prbs_clean``, ``link_prbs_lane``
   * - F10
     - RREADY and BREADY might be high in the cycle ``i_rst_n`` rises, and
       an APB transfer held across a reset had no outcome.
     - Low
     - None needed for the readies, which come from a register that the
       reset clears. The bus rules state that a held transfer is taken as
       if its access phase began as ``i_rst_n`` rises.
     - ``reset_outputs_low``, ``reset_apb_held``

Stop and drain mends
--------------------

Two faults of the same causes as those above were seen at the pins on other
paths, and were mended in the RTL. A transmit PHY held not ready from inside
a flit through a DISABLED period left the lane transmitter inside its flit,
so the port sent nothing in any later attempt, and an attempt that timed out
in GO realigned the receive lanes at once, so a malformed flit still in the
receive pipeline was dropped without a fail-stop. The lanes now drop a word
the PHY has not taken as soon as they are turned off, and a timeout in GO
drains the receiver for six cycles as a retrain and a clear of ``ENABLE``
do. The change was read by a reviewer who had only the requirements, the
specification and the change. The top-level tests of the change found the
held GO block of G4, whose mend was read by a second reviewer in the same
way (G5).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - G1
     - A clear of ``ENABLE`` whose first access cycle is the cycle after a
       timeout in GO carried on with the rest of the timeout's drain, so a
       malformed flit whose last beat reached the pins three or four cycles
       after the clear, inside the clear's bound, was dropped.
     - Moderate
     - A clear during the drain of a timeout starts the six cycles again,
       and the specification states that the clear's bound then holds.
     - ``port_timeout_clear`` (unit), ``stop_timeout_clear``
   * - G2
     - The timeout's drain did not state the rules of a flit whose header
       reached the pins in time and its last beat did not, nor that skew,
       gaps and ``i_rx_phy_ready`` leave the bound alone.
     - Low
     - The specification gives the timeout and the retrain the same rules
       as the clear of ``ENABLE``, in one paragraph.
     - ``gap_timeout_header``, ``gap_timeout_malformed_skew``, ``_gaps``,
       ``_rx_ready``
   * - G3
     - The bound is counted from the first cycle in which ``STATE`` reads
       TRAIN, but the register map did not say which cycle a read returns.
     - Low
     - A read of ``PORT_STATUS`` returns the state of its first access
       cycle.
     - ``gap_timeout_malformed``, which finds that cycle by reads
   * - G4
     - A GO block whose marker the transmit PHY held across a timeout in GO
       was sent whole at the start of the next attempt, so a partner could
       take it for the GO of that attempt and switch to flits while the port
       trained.
     - Moderate
     - While its marker is held, a block takes its control word again each
       cycle, so it carries the state of the cycle before the marker leaves.
     - ``gap_timeout_go_block``, ``port_go_marker_hold``,
       ``port_marker_hold_state`` (unit)
   * - G5
     - The first text of G4 said the control word carries the state of the
       cycle the marker leaves, but the lane takes it one cycle earlier, so
       a marker taken in the first cycle of the new attempt still starts a
       GO block.
     - Moderate
     - The specification gives the cycle before the marker is taken, and
       states the first-cycle case, which is the same as a GO block whose
       marker left just before the timeout.
     - None (text only)
   * - G6
     - The receive bound of a retrain from ACTIVE, the point at which a flit
       has started, and a block in progress when an attempt ends were not
       stated.
     - Low
     - The specification states each.
     - ``stop_retrain_malformed``, ``stop_retrain_held``, ``stop_map_held``
   * - G7
     - The cycle from which a fail-stopped port sends nothing was not
       stated.
     - Low
     - From the cycle after the first cycle in which ``STATE`` reads
       FAILED.
     - ``hold_fail_restart``, ``stop_fail_ready``

Deskew reference mend
---------------------

A malformed flit that reached the pins within the bound of a clear of
``ENABLE`` or of a timeout in GO was dropped without a fail-stop when a lane
that carries no flit word arrived after the lanes in use. The receiver
deskewed every locked lane against the latest one, so the lanes in use
waited in the deskew line for that lane, and the drain ended before their
beats reached the flit layer. From the step to CONFIG the reference is now
chosen among the lanes in use. The top-level tests of the retrain path then
showed that its drain passed one word more than its bound allows, which the
late lane had hidden (H5), and the lanes no longer pass the word of the
realign cycle. Each change was read by a reviewer who had only the
requirements, the specification and the change (H2 to H4 for the first, H6
and H7 for the second).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - H1
     - At x8 with the spare lane 96 UI behind the lanes in use, or at x4
       with a lane outside the x4 set behind them, a malformed flit whose
       last beat reached the pins within the bound of a clear of ``ENABLE``
       or a timeout in GO was dropped without a fail-stop. Gaps or a low
       ``i_rx_phy_ready`` after the flit held it in the deskew line longer.
     - Moderate
     - From the step to CONFIG the deskew reference is the latest lane in
       use, so no flit word waits for a lane that carries none and the
       six-cycle drains hold.
     - ``lag_clear`` (seven rows), ``lag_stop_timeout``,
       ``lag_stop_timeout_x4``, ``lag_stop_timeout_clear``,
       ``port_disable_malformed_spare_lag``, ``_spare_gaps``, ``_x4_lag``,
       ``port_go_timeout_malformed_spare_lag``, ``_spare_gaps``,
       ``_x4_lag``, ``lane_spare_lag``, ``lane_spare_lag_gaps``,
       ``lane_x4_out_lag``, ``lane_x4_upper_out_lag`` (unit)
   * - H2
     - The first text compared lanes by arrival in UI, but the receiver
       compares the cycles in which their markers are whole, so a spare lane
       8 UI behind the lanes in use could stay aligned and count PRBS
       errors that the text said it would not.
     - Low
     - The text compares lanes by the cycle in which the marker word is
       whole at the pins.
     - None (text only)
   * - H3
     - The rule for a valid control word did not say that a lane that is
       no longer aligned gives none, so a model took control words from a
       late spare lane that the receiver does not.
     - Low
     - The rule states that a control word is taken only at word 1 of the
       deskewed block.
     - None (text only)
   * - H4
     - When the reference moves at the step to CONFIG, the words between
       the old and the new block position are never checked, which the text
       did not state.
     - Low
     - The text states the jump and that no lane counts PRBS errors until
       the next marker.
     - None (text only)
   * - H5
     - After a retrain from ACTIVE the receiver passed on the word of the
       realign cycle, so a malformed flit whose last beat reached the pins
       three cycles after the first cycle that reads RETRAIN fail-stopped
       the port, where the text drops it. This held with no lane delay too.
     - Moderate
     - The lanes pass no word to the flit layer in the realign cycle, which
       ends every drain, as the timeout and the clear had already stopped
       the receiver by then.
     - ``lag_stop_retrain`` (three retrain causes, both sides of the bound)
   * - H6
     - After H5, a header whose own lane word reached the pins by a drain's
       bound but whose first beat was completed later (x4, or skew at x8)
       was no longer checked in a retrain, where the text asked for it. The
       timeout and the clear had never checked it.
     - Moderate
     - The text gives the header rule by the first beat, every lane word of
       it, which each drain meets.
     - ``lag_header_retrain_x4``, ``_clear_x4``, ``_retrain_x8``,
       ``_clear_x8``, each with the first beat at the bound and one cycle
       after it, the header's own word by the bound
   * - H7
     - The text did not say in which cycle the reference moves at the step
       to CONFIG, so a model could not tell whether a PRBS word checked in
       the first cycles that read CONFIG is counted.
     - Low
     - The text makes the count free for the words from three cycles
       before the first cycle that reads CONFIG up to the next marker.
     - None (text only)
