Coherence models
================

The coherence protocol of shared extents is checked with two Murphi models
before its RTL. ``model/coh_msg.m`` follows the protocol message by message,
with host caches, the line chains of the chip, fail-stop and leave.
``model/coh_filter.m`` follows one snoop filter slice cycle by cycle, with
its coherence queue, RAM latency, same-set stall and eviction reservation. In
both, a message that a state does not expect stops the run with an error.

You run them with ``make model``, which checks every model in ``model/``
with a five-minute limit. On one core the message model takes about three
minutes and the pipeline model about two. Note that the checkers use every
hardware thread unless rumur is given ``--threads``, so ``make model`` is
usually faster than the figures below.

Data
----

Neither model carries data values. Each copy of a line (memory, a cache, a
saved write-back, a response, a snoop answer, the data a tracker holds) has a
bit that says whether it holds the last write of the line in chain order.
Every write clears the bit of every other copy. A read checks the bit of the
data it returns, and a write-back or snoop answer checks it when it reaches
memory. This is the check against a last written value with an unbounded
set of values, so two different writes can never look alike. Poison is a
second bit, and the model notes which lines a failed host may have taken the
last write of, because only those may be written poisoned.

The message model
-----------------

The model holds two hosts and two lines that map to the one way of one
filter set, so a miss on one line evicts the other. A host keeps each line
as I, S, clean E or dirty E, with a read or an uncached write outstanding
and the data of a write-back until its CPL. It sends RD_REQ from I, RD_OWN
from I or S, WR_FULL or WR_PART from I with no read outstanding, and WB from
dirty E. It stores once to a clean E line, drops a clean line silently, and
answers a snoop as the specification says: with data when the line is dirty
or a write-back of it waits for its CPL, and without data otherwise.

Each host has one in-order link from the chip, which carries responses and
snoops in the order they were packed, with room for one response and one
snoop, so a snoop never waits behind a response. Snoop answers travel on a
link of their own to the chip, which consumes them at once. A request joins
the chain of its line when it is sent. Nothing reads a request between the
host's link and its place in the chain, so the request link is folded into
the chain.

The chip keeps one chain of trackers per line in arrival order. Only the
head takes its filter step, which decides, sends its snoops and writes the
entry in one step, exactly as the filter table of the specification reads.
When its snoops are answered, the head writes any snoop data or poison, does
its own operation and packs its response, which retires it. An eviction
tracker joins the chain of the victim line. A sweep tracker joins the chain
of each line whose entry names the failed or leaving host.

A fail-stop drops the host's cache and links, cancels its trackers that have
not taken their filter step (one that waits for an eviction included),
completes its snoops without data and starts the sweep. A host that has
failed restarts once no tracker of it is left and the sweep has run. A leave
is an UNMAP in the host's request stream. The host drains, the sweep runs,
and the host leaves the member mask. After the last member leaves, the
extent is zero-filled and shared again. A host that has restarted or left
stays idle, because the model has checked by then that no entry names it and
no tracker or snoop of it is left, and from there on it would only repeat
the states of the first mode.

The model starts in one of three modes:

.. list-table::
   :header-rows: 1

   * - Mode
     - Trackers per host
     - Events
   * - Base
     - 2, one of them for a write-back
     - None
   * - Crash
     - 1
     - One host fails at any time and restarts after the sweep
   * - Leave
     - 1
     - Either host or both leave

The pipeline model
------------------

The model holds one filter slice with one set of one way, three lines in
that set and two hosts. The hosts share three trackers, at most two each,
and the slice has one eviction tracker. That is the smallest size at which a
tracker of the victim line can reach the head ahead of the eviction tracker
while another line waits for the way, and at which a third line finds the
only way evicting.

One rule is one cycle of the slice. In that cycle the lookup whose read has
returned decides from the set as it was read, and writes the set. The
stages move, and the head of the coherence queue issues its read if no
lookup of its set is in the pipeline, the one that writes in this cycle
included. The RAM returns a set as it was before the writes of the cycle of
the read. The read latency is one or two cycles by start state. Everything
else happens between cycles: a tracker at the head of its chain enters the
queue, a tracker whose snoops are answered does its memory work and packs
its response, and a host sends a request or answers a snoop.

The eviction tracker makes two passes through the queue. The first snoops
the victim's holders and frees the entry, which stays evicting and reserved.
The second installs the waiting tracker's line with its grant. A read that
misses and finds every way evicting leaves the queue and waits in its
tracker until an eviction of the set ends. A read that misses while the one
eviction tracker is busy waits in the same way, where the specification
reserves a victim and has the tracker wait for a free eviction tracker.

Hosts send RD_REQ and RD_OWN from I and WB, store, drop clean lines and
answer snoops. A response reaches the host as it is packed, which keeps it
ahead of any later snoop. Snoops wait on a link with room for one per host.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Quantity
     - Message model
     - Pipeline model
     - Chip
   * - Hosts
     - 2
     - 2
     - 4
   * - Lines in a set
     - 2
     - 3
     - many
   * - Ways
     - 1
     - 1
     - 8
   * - Host trackers
     - 2 per host in the base mode, 1 otherwise
     - 3, at most 2 per host
     - 384
   * - Eviction and sweep trackers
     - at most 1 of each, from a pool of 5 trackers
     - 1 eviction tracker
     - 8 and 8
   * - Coherence queue
     - none, the head takes its step in a rule of its own
     - 4
     - per slice
   * - Filter RAM read latency
     - none
     - 1 or 2 cycles
     - 1 or 2 cycles
   * - Messages in flight to a host
     - 1 response and 1 snoop
     - 1 snoop
     - credits
   * - Snoop answers in flight
     - 1 per host
     - none
     - credits

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
     - Models
   * - At most one host holds a line E, and then no other host holds it
     - Invariant
     - both
   * - A host that holds a line is named in its entry, or a snoop of it is
       pending
     - Invariant
     - both
   * - A host that holds a line E is recorded E, or a snoop of it is pending
     - Invariant
     - both
   * - An E entry has exactly one holder, and no two ways hold one line
     - Invariant
     - both
   * - A valid entry has a holder
     - Invariant
     - message
   * - Idle memory holds the last write of every line not held dirty
     - Invariant
     - both
   * - Every read returns the last write, or poison where a failed host took
       it
     - Assertion
     - both
   * - A merge reads the last write
     - Assertion
     - message
   * - A write or store happens only while no other host holds the line
     - Assertion
     - both
   * - Snoop data and a written-back line are the last write
     - Assertion
     - both
   * - Poison is written only to a line whose last write a failed host held
     - Assertion
     - message
   * - A response, CPL or snoop answer arrives only for something
       outstanding, and data comes only from a host recorded E
     - Assertion
     - both
   * - A host that has left holds no line and no entry names it, and
       zero-fill finds no tracker and no entry
     - Assertion
     - message
   * - A restarted host is named in no entry
     - Assertion
     - message
   * - From every state, every request can still be answered and every
       tracker freed
     - Liveness
     - both

The liveness property is checked from every reachable state, crashes and
leaves included. Murphi's deadlock detection is on as well.

Results
-------

The figures are from single-thread checkers built by rumur 2025.02.02 with
``cc -O2 -mcx16``, in runs on a shared machine. With two threads,
``make model`` took 139 s for the message model and 88 s for the pipeline
model.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time on one core
     - Result
   * - ``coh_msg.m``
     - 943,086
     - 3,574,084
     - 172 s to 185 s
     - No error
   * - ``coh_filter.m``
     - 775,506
     - 2,657,193
     - 107 s to 114 s
     - No error

Each row below is a copy of a model with one change, run as the model stands
today.

.. list-table::
   :header-rows: 1

   * - Change
     - Result
   * - Message model, uncached writes do not snoop the requester and the host
       may write a line it has a read outstanding for
     - Filter is inclusive fails after 2,469 states
   * - Message model, uncached writes do not snoop the requester
     - No error, 872,539 states
   * - Message model, the host may write a line it has a read outstanding for
     - No error, 1,455,606 states
   * - Message model, a fail-stop removes the host from the filter at once
       and queues a poison write behind the waiting trackers
     - A merge reads the last write fails after 20,988 states
   * - Message model, a leaving host's write-back gets ERROR
     - A merge reads the last write fails after 114,681 states
   * - Message model, a tracker of the victim line that finds its way freed
       waits for a way like any other miss
     - Deadlock after 93,056 states
   * - Pipeline model, a freed victim way is free for any line
     - Filter is inclusive fails after 97,396 states
   * - Message model, a write-back whose host fails after its filter step
       retires without writing
     - Idle memory holds the last write fails after 37,755 states
   * - Message model, a leave ends without waiting for snoops to the host
     - A host that left holds a line, after 39,799 states
   * - Message model, a leave ends without waiting for write-backs taken
       while leaving
     - Zero-fill with trackers in flight, after 182,853 states
   * - Pipeline model, a miss that cannot evict stays at the head of the
       queue
     - Liveness fails, 702,658 states
   * - Pipeline model, a lookup may read its set in the cycle of that set's
       write
     - Filter is inclusive fails after 1,908 states

The first seven rows are the cases of the design review, each run without
its fix, and the second and third rows each take away one half of the fix of
uncached writes. Either half of the fix of uncached writes is enough
for the model, and both are kept. The host's half keeps a host from losing
its own copy, and the chip's half protects the other hosts from a host that
breaks the rule.

Counterexamples
---------------

Without the requester's snoop and the host rule, a host sends RD_REQ X and
then WR_PART X before the data returns. The read makes it the only sharer.
The write finds only the requester, snoops nobody and frees the entry. The
data arrives and the host holds X with no entry, so a later RD_OWN of the
other host would get X exclusive beside it.

With the fail-stop editing the filter, host 1 holds X dirty and fails while
host 0's WR_PART X waits in X's chain. The entry is freed at once and the
poison write queues behind the WR_PART, which finds no entry, snoops nobody
and merges over the old line. A read in its place would return the old line as
good data.

With a leaving host's write-back refused, host 1 holds X dirty, sends UNMAP
and writes X back. The WB gets ERROR and host 1 drops its saved copy, so the
snoop of host 0's WR_PART is answered without data and the merge reads the
old line.

With the victim way handed to any line, host 1 reads line 1 and host 0's
read of line 0 makes it the victim. The eviction tracker's first pass frees
the way, and host 0's read of line 2 installs line 2 there. The eviction
tracker's second pass then installs line 0 over it, and host 0 holds line 2
with no entry.

With a reader of the victim line that misses again, host 0 writes back line
0 and sends RD_REQ of line 0, and host 1's read of line 1 makes line 0 the
victim. The WB frees the way, and the read of line 0, ahead of the eviction
tracker, waits for a way that only the eviction tracker behind it can free.

The remaining rows are the findings below.

Findings
--------

A write-back whose host fails after its filter step. Host 1 gets line 1
exclusive, stores to it and writes it back. The WB at the head finds host 1
E and frees the entry, and then host 1 fails. Retired without its write, the
tracker leaves the old line in memory, and the sweep finds no entry that
names host 1, so the line is not poisoned either. Later reads return the old
line as good data. The fix is that such a write-back still writes its line.

A leave with a snoop in flight. Host 1 holds line 1 shared and sends UNMAP.
Host 0's RD_OWN of line 1 takes its filter step, which records host 0 E and
snoops host 1. The leave sweep then finds no entry that names host 1, and
host 1 leaves the member mask while the snoop is still on its way and the
line is still in its cache. The fix is that the leave also waits for every
snoop of the host on a line of the extent.

A leave with a write-back in flight. Both hosts leave. Host 1 holds line 1
dirty after its UNMAP and writes it back. The WB, taken after the UNMAP,
frees the entry but has not yet written, the drain ends because the WB came
after the marker, and the sweep finds no entry. Host 1 leaves as the last
member and zero-fill starts, and the WB's write would land over the zeros.
The fix is that the leave waits until the host holds no tracker on a line
of the extent.

A miss that cannot evict. Host 0 holds line 0 exclusive in the only way.
Host 0's RD_OWN of line 2 makes line 0 the victim, and the eviction tracker
joins line 0's chain behind host 1's RD_REQ of line 0. Host 1's RD_REQ of
line 1 then misses, finds the way evicting, and retries at the head of the
coherence queue. The read of line 0 and the eviction tracker wait behind it,
so nothing finishes. The fix is that such a tracker leaves the queue.

A read in the cycle of a write. Host 1's read of line 1 decides and writes
the set while host 0's read of line 0, issued in the same cycle, reads the
set as it was. When host 0's lookup decides, it finds the way free, installs
line 0 over line 1 and drops host 1's entry. The same-set stall therefore
has to last through the cycle of the write.

Decisions
---------

These rules were settled while writing the models, and the specification
states them:

* A WB whose filter step freed its host's E entry writes its line even when
  its host fail-stops before the CPL is packed, and keeps its write data
  slot until that write.
* A leave ends only when the last of its sweep trackers has retired, no
  snoop of the host on a line of the extent waits to be sent, waits for its
  answer or has left snoop data that is not yet written, and the host holds
  no tracker on a line of the extent, write-backs taken while it was
  LEAVING included. After the last member's leave, the zero-fill starts only
  when no tracker on a line of the extent is left.
* A read that misses and finds every way of its set evicting leaves the
  coherence queue and waits in its tracker, and is looked up again when an
  eviction of that set ends. A read that reserves a victim while no eviction
  tracker is free leaves the queue as well and waits for one. Neither holds
  the queue, because the eviction tracker that it waits for needs the queue
  too.
* A lookup of a set starts no earlier than the cycle after that set's
  write, because the filter RAM returns the old set for a read in the cycle
  of a write to it. There is no bypass.
* The eviction tracker passes the coherence queue twice. Its first pass
  snoops the victim's holders and frees the entry, and the way stays
  evicting and reserved. Once the snoop data is written, its second pass
  installs the waiting tracker's line in that way with the waiting
  tracker's grant (a sharer for RD_REQ, E for RD_OWN), and the waiting
  tracker goes to memory without a lookup of its own. Handed over empty,
  the way could be evicted again by a tracker of the victim line before the
  waiting tracker recorded itself. If the waiting tracker's host has
  fail-stopped, the second pass frees the way instead.
* A tracker keeps, with each snoop it sends, whether the filter recorded that
  host E. By the time the answer arrives the entry holds the new state, so
  the check of BI_RSP_DATA and the poison of a fail-stopped E holder use the
  tracker's copy.
* A tracker whose host fail-stops before it has passed the filter, one that
  waits for an eviction included, is cancelled and retires at the head of
  its chain without a lookup. One that has passed it drops its grant as the
  specification says.
* A host applies every RD_DATA and CPL that it received before a BI_SNP
  before it answers that BI_SNP. The model's host takes the messages of the
  chip in arrival order, and the order of RD_DATA ahead of a later snoop is
  what keeps a stale copy out of its cache.

Tests from the counterexamples
------------------------------

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
     - Check
   * - Read and then uncached write of one line by one host
     - ``coh_model_read_then_partial``, ``coh_model_own_then_partial``
     - RD_REQ X, and RD_OWN X, each followed by WR_PART X before the data
       returns. The host gets a snoop after its data, and a later RD_OWN of
       another host snoops nobody it should not
   * - Fail-stop with accesses queued
     - ``coh_model_crash_queued``
     - A host holding X dirty fails while a RD_REQ, a WR_PART and a WR_FULL
       of X from the others wait in X's chain. The read returns POISON, the
       merge completes with ERROR and the full write's value survives
   * - Write-back after UNMAP
     - ``coh_model_leave_last_writeback``, ``coh_leave_rejoin``
     - A leaving host writes back a dirty line after its UNMAP, and the
       others read its data
   * - Reader of the victim line ahead of the eviction
     - ``coh_model_victim_reinstall``
     - With the filter reduced to one set of one way, a WB and a read of the
       victim line reach the head before its eviction tracker, and every
       request completes
   * - Victim way taken by another line
     - ``coh_model_victim_steal``
     - The same reduced filter with three lines, a read of a third line while
       the way is evicting. Every holder is snooped before another host
       gets a line E
   * - Write-back with a failed host
     - ``coh_model_crash_writeback``
     - A host fails right after its WB takes its filter step. The next read
       returns the written-back data as good data
   * - Leave with a snoop in flight
     - ``coh_model_leave_snoop``
     - A host leaves while another host's RD_OWN snoops it. No snoop reaches
       it after it has left
   * - Leave with a write-back in flight
     - ``coh_model_leave_last_writeback``
     - The last member leaves with a write-back taken after its UNMAP, and
       the next owner reads zeros
   * - Miss with every way evicting
     - ``coh_model_all_ways_evicting``
     - The reduced filter, a miss of a third line while the only way evicts.
       It completes, and the queue keeps serving the other lines
   * - Read in the cycle of a write
     - ``coh_model_same_set_back_to_back``
     - Lookups of one set in consecutive cycles from two hosts, each
       checked against the reference model

What the models leave out
-------------------------

The message model has no credits beyond the link sizes, no tags, no
read-only members, no snoop timeout and no misbehaving host. A snoop answer
with an unknown id or with data from a sharer stops the run instead of
fail-stopping the port, because the model's hosts obey the rules. The
request links are folded into the chains, MAP and rejoin are left out, and a
host that has restarted or left stays idle. Only one host fails in a run,
and it does not fail while leaving. Two trackers per host are checked only
in the base mode, where the second is a write-back.

The pipeline model has one set, so the same-set stall holds every lookup
and no two lookups overlap. It has no uncached writes, no upgrade from S to
E, no fail-stop, no leave and no sweep. An uncached write frees an entry as
a write-back does, and the message model covers the rest. With one way and
one eviction tracker, two evictions are never in flight at once, and a
miss never reserves a victim while it waits for an eviction tracker.
Neither model lets a read behind a read of the same line look up before the
first has packed its response, so the overlap of such reads is not checked.
Two ways were tried on an earlier version of the model, with one tracker per
host, and that run did not finish within five minutes. The throughput of the filter
RAM, which must read one set and write another in every cycle, is not
measured here. The four-host bandwidth test covers it.
