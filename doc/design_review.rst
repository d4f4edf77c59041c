Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete case
and has been fixed in the plan. A second reading of the plan found six more
cases, listed after the first eight. The last column names the test or run
that covers each case. Every test named passes except where the column says
otherwise.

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
