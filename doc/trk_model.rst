Tracker pipeline model
======================

The allocation and line check of ``jpm_trk`` is checked with a Murphi model,
``model/trk_pipe.m``, before its RTL. The model follows the RTL pipeline cycle
by cycle, with the same tables, stages and bypass, and with no stall or
bypass that the RTL does not have. You run it with ``make model``, which
checks every model in ``model/`` with a five-minute limit. The tracker model
needs about 110 seconds of CPU time. It finished in 113 seconds on a loaded
machine and in 283 seconds on a heavily loaded one, and once ``make model``
stopped it at the limit on a machine with a load average of about 75 on eight
cores, so run it on a quiet machine.

The pipeline
------------

A request is taken in stage 0, in the cycle of its handshake, on a tracker
that the allocator offered a cycle earlier. The request and its tracker number
are registered at the tracker boundary, and stage 1 writes the tracker entry
from those registers with its device line and marks it pending. Until then
the entry still reads as free, so the allocator counts the trackers in stage
1 as busy, both for its offers and for the drain snapshots. Up to five
requests are taken in one cycle, one from each host and one write-back from
the scrub engine, and their lane order (hosts 0 to 3, then the scrub engine)
is the order in which they take effect.

Stage 1 also compares the new line with three groups, and the youngest match
is the predecessor:

#. Earlier lanes of the same cycle. The highest earlier lane that matches
   wins, and it is always live.
#. The requests in stage 2, which resolve at the end of this cycle. The
   highest matching lane wins.
#. Every resolved tracker that is line-active and the tail of its line. At
   most one tracker per line can match.

Stage 2 resolves the request. A predecessor from the same cycle is linked.
A predecessor from stage 2 or the table is linked only if it is still
line-active and its line work does not end in this cycle, which is the bypass.
Otherwise the request is ready at once. A linked request waits, and the
predecessor's successor pointer names it. A tracker is line-active from stage
2 until its memory work ends, which is its R response for a read and its B
response for a write. A partial write or a write-back stays line-active
through its read, so it holds the line from its read to its write response.
When the line work ends, the successor is woken and the tracker drops out of
the compare. It is freed later, when its response leaves.

Because a tracker that stops being line-active can be freed and taken again
only two cycles later, and a tracker taken again becomes line-active only at
its own stage 2, a link never names a freed or reallocated tracker.

A request in stage 0 needs no compare of its own. Every tracker that is
older than it is in stage 1, in stage 2 or resolved in the table by the time
it reaches stage 1, and line work that ends while it is in stage 0 or stage 1
has already cleared the tracker from the table compare.

The model
---------

.. list-table:: Sizes
   :header-rows: 1

   * - Quantity
     - Model
     - Chip
   * - Host trackers
     - 2
     - 384
   * - Internal trackers
     - 1
     - 16
   * - Allocation lanes
     - 2, the host and the scrub engine
     - 5
   * - Lines
     - 2
     - 2^33
   * - Data values
     - 2
     - 512 bits

The cycle rule chooses a host request (idle, or a read, full write or partial
write of either line), a write-back of either line, and at most one tracker
whose memory operation completes. Like the RTL, the model holds a new
request in stage 1 with its tracker entry still free, writes the entry at the
end of stage 1, and lets its allocator skip the trackers in stage 1. Memory taking a ready tracker and a
response leaving are separate rules, because nothing in a cycle reads them
before the next one. A full write and a partial write both change the line
(the partial write adds one to the old value), so a partial write that
reads the wrong line leaves a wrong value. A reference copy of memory is
updated in allocation order, and each read and each merge checks the data it
sees against it.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - A read returns the last earlier write of its line
     - Assertion
   * - A merge reads the last earlier write of its line
     - Assertion
   * - A link never names a freed tracker
     - Assertion
   * - Stage 1 writes the entry of a free tracker
     - Assertion
   * - A tracker has at most one successor, and a freed tracker is nobody's
       successor
     - Assertion
   * - At most one live tail per line
     - Assertion
   * - At most one ready or issued tracker per line
     - Invariant
   * - Every waiting tracker has a live predecessor of its line
     - Invariant
   * - A successor pointer names a waiting tracker
     - Invariant
   * - Idle memory holds the last write of every line
     - Invariant
   * - From every state, every tracker can be freed
     - Liveness

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``trk_pipe.m`` as shipped
     - No error, 244,356 states and 7,676,068 rules fired, in 283 seconds
       on a heavily loaded machine
   * - Allocation that does not count stage 1 as busy
     - Stage 1 writes the entry of a free tracker fails
   * - Stage 1 without the compare against stage 2
     - At most one ready tracker per line fails
   * - Stage 2 without the bypass
     - Every waiting tracker has a live predecessor fails
   * - Stage 1 without the compare against earlier lanes
     - At most one ready tracker per line fails
   * - First case, with the invariant taken out
     - A merge reads the last earlier write fails

Each cut-down row is a copy of ``trk_pipe.m`` with that one change, run as
the model stands today, with stage 1 writing the entries. Without the busy
count, the allocator offers the host tracker that stage 1 is about to write,
and the next request takes it.

Without the stage 2 compare, a host write of line 1 and a write-back of line 1
allocated in the next cycle are both ready, so the write-back can read the old
line and write it over the host write. The same trace with a full write and a
partial write of one host is design-review finding 1.

Without the bypass, a host read of line 0 links behind an earlier read of
line 0 whose R response arrives in the cycle of the link. The earlier read
never wakes it, and the later read waits forever.

Without the compare against earlier lanes, a host read and a write-back of
line 0 in the same cycle are both ready.

Decisions
---------

These rules were settled while writing the model and the RTL follows them:

* Chaining waits for the predecessor's memory work, not for its response to
  the host, so a slow host does not hold other requests of its line.
* A tracker leaves the line compare as soon as its memory work ends, and its
  successor is woken in the same cycle.
* Error requests and drain markers take no part in the line check, because
  they never reach memory.
* When a host fail-stops, a chained tracker that has not been issued is not
  freed at once. It is marked cancelled, and when its predecessor's line work
  ends it retires without issuing and wakes its own successor. A tracker
  freed from the middle of a chain would leave its predecessor's successor
  pointer naming a tracker that may already belong to another request.

Tests from the counterexamples
------------------------------

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
     - Check
   * - A request meets one still in stage 2
     - ``trk_chain``, ``trk_chain_s2``
     - Back-to-back requests of one host to one line, checked against the
       reference memory, and more than one stage 2 match
   * - A request meets a completion in its stage 2
     - ``trk_bypass``
     - A second request to a line at 24 offsets from the first one, each
       after a full and after a partial write, with line work that ends in
       the handshake cycle, in stage 1 and in stage 2 each seen at least once
   * - Two sources to one line in one cycle
     - ``trk_same_cycle``
     - Hosts 0 to 2 and a write-back to one line in one cycle, and more than
       one same-cycle match

A copy of the RTL with any one of the three compares removed fails its test on
an assertion or the watchdog. A copy whose allocator does not count the
trackers in stage 1 as busy fails ``trk_chain`` on the allocation and link
assertions and then on the watchdog.

What the model leaves out
-------------------------

The model has no ready lists, read return buffer slots, responses, timeouts,
drain markers or fail-stop. The ready lists and the response queues hold
trackers that are already resolved, so they cannot change the order of a
line, and the testbench in ``dv/unit/trk`` covers them along with timeouts,
drains and fail-stop. A fail-stop retirement ends line work like a completion
does, which the model covers through its completion choice. The model has one
host, so the fixed order between hosts in one cycle is covered only by
``trk_same_cycle``.
