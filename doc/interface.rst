Jinan-PMC interface specification
=================================

Jinan-PMC connects four hosts to a pool of DDR5 memory. Each host reaches the
block over its own link of nine 64-bit lanes, one of them a spare, and sees
the extents it has been given as plain memory. The block reaches memory
through four AXI4 manager ports, one per DDR5 subchannel controller, and is
configured over an APB slave. Everything you see at the ports is specified
here, fully enough to build a link partner, a memory model and a driver from.

Everything runs on one clock, ``i_clk``, at 480 MHz, with one synchronous
active-low reset, ``i_rst_n``. A lane moves 64 bits per cycle, so an x8 link
moves one 512-bit beat per cycle and one 256-byte flit every four cycles.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``EXTENT_LOG2``
     - 28
     - log2 of the extent size in bytes (256 MiB)
   * - ``DEVICE_LOG2``
     - 39
     - log2 of the device size in bytes (512 GiB)

The device holds ``2^(DEVICE_LOG2-EXTENT_LOG2)`` extents, at most 2048.
``EXTENT_LOG2`` must be at least 10, so that an extent covers one 256-byte
stripe on each of the four memory ports.
Tests shrink both, for example ``EXTENT_LOG2 = 12`` and ``DEVICE_LOG2 = 23``
give 2048 extents of 4 KiB.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset of the whole block
   * - ``i_rx_data[h][l]``
     - in
     - 4 x 9 x 64
     - Receive word of host ``h``, physical lane ``l``. Bit 0 is first on the wire
   * - ``i_rx_valid[h][l]``
     - in
     - 4 x 9
     - The lane word is present this cycle
   * - ``i_rx_phy_ready[h]``
     - in
     - 4
     - The receive PHY of host ``h`` is up. While low, the block takes no word
   * - ``o_tx_data[h][l]``
     - out
     - 4 x 9 x 64
     - Transmit word of host ``h``, physical lane ``l``
   * - ``o_tx_valid[h][l]``
     - out
     - 4 x 9
     - The lane word is sent this cycle. Lanes not in use drive it low
   * - ``i_tx_phy_ready[h]``
     - in
     - 4
     - The transmit PHY takes words this cycle. While low, nothing is sent and the transmit stream holds
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - 4 ports
     - AXI4 managers, AW, W, B, AR and R channels, 6-bit IDs, 40-bit addresses, 512-bit data, 128-bit WUSER and RUSER
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - 12-bit address, 32-bit data
     - APB slave
   * - ``o_irq_host[h]``
     - out
     - 4
     - Level interrupt of host ``h``'s error-record queue
   * - ``o_irq_global``
     - out
     - 1
     - Level interrupt of the global error-record queue

Every AXI transaction moves one 64-byte line: ``AxLEN = 0``, ``AxSIZE = 6``,
``AxBURST = INCR``, ``WSTRB`` all ones and ``WLAST`` high. The block accepts
``RRESP`` and ``BRESP`` of OKAY and EXOKAY as success and SLVERR or DECERR as an
error. ``RREADY`` and ``BREADY`` are always high outside reset.

Flits
-----

A flit is 2048 bits sent as four 512-bit beats. Beat ``b`` carries flit bits
``[512b+511:512b]``. At x8, logical lane ``i`` carries bits ``[64i+63:64i]`` of
each beat. At x4 a beat takes two cycles. The first cycle carries beat lanes 0
to 3 (beat bits 255:0) on the four active logical lanes in order, and the
second carries beat lanes 4 to 7 (beat bits 511:256).

.. list-table::
   :header-rows: 1

   * - Flit bits
     - Field
   * - 63:0
     - Flit header
   * - 447:64
     - Message header slots 0 to 5, 64 bits each, slot 0 in bits 127:64
   * - 1983:448
     - Data slots 0 to 2, 512 bits each, slot 0 in bits 959:448
   * - 2047:1984
     - CRC2

.. list-table:: Flit header
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - type
     - 0 IDLE, 1 DATA. Other values are malformed
   * - 9:2
     - seq
     - Sequence number of a DATA flit. In an IDLE flit, the sequence number
       the next new DATA flit will carry. The receiver does not use it in an
       IDLE flit
   * - 17:10
     - ack_seq
     - Last DATA sequence number received in order
   * - 19:18
     - ack_status
     - 0 GOOD, 1 ERROR, 2 IGNORED. 3 is malformed
   * - 27:20
     - credit_a
     - Cumulative credits returned, class A
   * - 35:28
     - credit_b
     - Cumulative credits returned, class B
   * - 47:36
     - reserved
     - Zero. A nonzero value is malformed
   * - 63:48
     - CRC1
     - CRC-16 of header bits 47:0

CRC1 uses the polynomial ``x^16 + x^12 + x^5 + 1`` (0x1021) and CRC2 the
polynomial 0x42F0E1EBA9EA3693 of CRC-64/ECMA-182. Both start from all ones
and take the message bits in order from bit 0 upward, with no reflection and
no final inversion. For each message bit ``d``, the register is shifted left
by one and, when ``d`` XOR the old top bit is 1, the polynomial is XORed in.
CRC2 covers flit bits 1983:0, which include the header and CRC1.

An IDLE flit carries a pseudo-random payload in bits 1983:64. Its header
carries acks and credits like any other, and its payload is checked only
through CRC2.

Messages
--------

.. list-table:: Message header slot
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - opcode
   * - 11:4
     - tag
   * - 13:12
     - status, responses only: 0 OK, 1 ERROR, 2 POISON
   * - 23:14
     - reserved, zero
   * - 63:24
     - host line address, requests only (host byte address bits 45:6)

.. list-table:: Opcodes
   :header-rows: 1

   * - Opcode
     - Message
     - Direction
     - Slots
     - Data
     - Credit class
   * - 0
     - EMPTY
     - both
     - 1, all zeros
     - no
     - 
   * - 1
     - RD_REQ
     - host to chip
     - 1
     - no
     - read request (chip class A)
   * - 2
     - WR_FULL
     - host to chip
     - 1
     - yes
     - write request (chip class B)
   * - 3
     - WR_PART
     - host to chip
     - 2, the second holds the byte mask
     - yes
     - write request (chip class B)
   * - 8
     - CPL
     - chip to host
     - 1
     - no
     - completion (host class A)
   * - 9
     - RD_DATA
     - chip to host
     - 1
     - yes
     - read data (host class B)

Bit ``i`` of a byte mask enables byte ``i`` of the line, and byte ``i`` of a
line is bits ``[8i+7:8i]`` of its data slot. Messages fill the header slots
from slot 0 with no gap, and every slot after the last message is EMPTY.
Data-bearing messages take data slots 0, 1 and 2 in header-slot order. A
DATA flit may carry no message. Request fields that have no meaning
(status, reserved) are zero, and so is the address of a response. The
content of unused data slots is free.

A host-to-chip DATA flit is malformed, and fail-stops the port, when its
header checks good and any of these hold: an opcode other than 0 to 3, a
nonzero reserved or status field, a nonempty slot after an EMPTY one, an EMPTY
slot with nonzero bits, a WR_PART in slot 5, or more than three data-bearing
messages.

Each read gets exactly one RD_DATA and each write exactly one CPL. RD_DATA
with ERROR carries zeros. RD_DATA with POISON carries data that must not be
used.

Tags are 8 bits per host. A tag is live at the chip from the flit that
carries the request until the flit that carries its response is built. A
request whose tag is live fail-stops the port. A host may reuse a tag once it
has received the response.

Credits
-------

The chip grants each host 128 read-request credits (class A) and 96
write-request credits (class B). Each host grants the chip a completion
limit (class A) and a read-data limit (class B) of 1 to 128 in the training
exchange. Each message takes one credit of its class.

Credits are returned as cumulative counts, modulo 256, in the ``credit_a``
and ``credit_b`` fields of every flit header, and start at zero on a first
bring-up. A sender may send a message when the messages of that class it has
sent, less the credits returned, are fewer than the limit. The chip returns
a read-request credit when the request leaves its ingress queue, and one
write-request credit for each write data buffer slot it frees. A slot is
freed when the memory write reads its data or, for a write whose data is
never read, when translation refuses the write or when its ERROR or stale
completion is sent (for a masked write whose read fails or times out, among
others). A fail-stopped port frees no slot until its restart, which frees
every slot. The frees of a port reach the credit count at one a cycle and
are never dropped. A header is used for
credits as soon as its CRC1 passes, even if its CRC2 later fails.

The chip fail-stops the port when a host sends more messages of a class
than its limit allows, or returns more credits of a class than the chip has
sent messages of that class.

Shared extents add a third class, C, in each direction, and grow the write
data buffer to 112 slots (see `Class C credits`_).

Reliable delivery
-----------------

DATA flits carry 8-bit sequence numbers. At most 64 DATA flits are
unacknowledged, and the transmitter keeps each one in a replay buffer. The
flit header, CRC1 and CRC2 are built on every send, so a replayed flit
carries the current acks and credits.

The receiver keeps ``E``, the next sequence number expected, and sends
``ack_seq = E - 1``. It handles each flit as follows.

.. list-table::
   :header-rows: 1

   * - Received flit
     - Action
   * - DATA, CRC1 and CRC2 good, ``seq = E``
     - Deliver its messages, ``E = E + 1``, leave discard mode, status GOOD
   * - DATA, CRC1 and CRC2 good, ``E - seq`` in 1 to 64
     - Duplicate, discarded
   * - DATA, CRC1 good, ``seq - E`` in 1 to 63
     - Sequence gap, treated as an error
   * - DATA, CRC1 good, any other ``seq``
     - Fail-stop
   * - DATA, CRC1 good, CRC2 bad
     - Error
   * - IDLE, CRC1 good, CRC2 bad
     - Counted, no other action
   * - CRC1 bad
     - Error, as a lost DATA flit

On an error outside discard mode, the receiver sends one header with status
ERROR, enters discard mode and sends IGNORED until it leaves it. In discard
mode every flit but the expected one is discarded. A DATA flit whose header
checks good, whose ``seq = E`` and whose CRC2 fails makes the receiver send
ERROR once more. GOOD, ERROR and IGNORED all acknowledge every flit up to
``ack_seq``.

The transmitter keeps its ack pointer ``A`` (the oldest unacknowledged flit),
its transmit pointer ``T`` and its tail (the next new sequence number). An
ack is accepted when ``ack_seq`` lies between ``A - 1`` and ``tail - 1``;
then ``A = ack_seq + 1``, and ``T`` moves up to ``A`` if it was behind. Any
other ack is ignored. An accepted ERROR also sets ``T = A``, so an ERROR that
names the flit just before the ack pointer still rewinds. An accepted
IGNORED sets ``T = A`` too, but only if neither an IGNORED nor an ERROR has
rewound since ``A`` last moved. This
recovers a lost ERROR within a round trip, because the receiver sends
IGNORED on every header while it discards. While ``T`` is behind the tail,
the transmitter replays from the buffer and sends no new flit. When ``A``
has not moved for the replay timeout while flits are unacknowledged, the
transmitter sets ``T = A``. IDLE flits are sent whenever there is no DATA
flit to send, and are never sequenced or replayed.

The ERROR of an event is held until a header carries it. Error events that
arrive while it waits are merged into it, and an event in the cycle in which
it is sent asks for one more ERROR. A duplicate whose CRC2 fails is treated
as an error outside discard mode. The IDLE payload comes from a 64-bit LFSR
(``x^64 + x^4 + x^3 + x + 1``) stepped once per beat, and logical lane ``i``
carries it rotated left by ``8i`` bits. The form and seed of the LFSR are
free, because a receiver checks an IDLE flit only by its CRCs.

Lanes and training
------------------

Physical lane 8 is the spare. The link uses eight logical lanes. Logical lane
``i`` takes physical lane ``i`` below the skipped lane and ``i + 1`` at and above
it. With no bad lane, lane 8 is skipped.

Training runs on all nine lanes. Each lane sends training blocks of 16 words
back to back:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Marker 0x9E3779B97F4A7C15
   * - 1
     - Control word
   * - 2 to 15
     - PRBS words

The PRBS is PRBS-23 (``x^23 + x^18 + 1``). Its 23-bit register is loaded
with ``0x400000 | (l + 1)`` for physical lane ``l`` at the start of every
block's word 2. Each step computes ``n = r[22] XOR r[17]``, shifts ``n`` into
bit 0 of ``r``, and emits ``n`` as the next bit of the lane, starting at bit
0 of word 2. The 14 PRBS words of a lane are therefore the same in every
block.

.. list-table:: Control word
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - lane: the physical lane it is sent on
   * - 6:4
     - state: 0 TRAIN, 1 MAP, 2 CONFIG, 3 READY, 4 GO
   * - 15:7
     - rx_good: lanes the sender receives without error
   * - 16
     - resume: the sender holds link-layer state
   * - 24:17
     - next_seq: the sender's next expected receive sequence number
   * - 32:25
     - credit_a: the limit the sender grants in class A
   * - 40:33
     - credit_b: the limit the sender grants in class B
   * - 47:41
     - reserved, zero
   * - 63:48
     - CRC-16 of bits 47:0, computed as CRC1 but with the register starting
       at zero

A received control word is valid when its CRC passes, its lane field equals
the physical lane it arrived on, and the lane is locked to the marker. It is
taken only at word 1 of the deskewed block, so a lane that is not aligned
gives none. The lock condition keeps an all-zero word on a dead lane 0,
which passes a CRC that starts from zero, from being taken as a TRAIN word.
Its CRC starts from zero rather than all ones, so a control word that lands
in the header position of a flit always fails CRC1. Without this, a receiver
still in ACTIVE while its partner retrains would take the control word as a
malformed header and fail-stop.

A receiver finds the marker on each lane at any bit offset and then removes
up to 96 UI of skew between lanes. A lane is good once four consecutive blocks
on it are received without error, with the marker in place, a valid control
word and every PRBS bit correct. Any error in training makes it bad until
four more clean blocks are seen.

Bring-up follows the control-word state, which each side raises as follows:

1. TRAIN. Send blocks and align the lanes. Leave for MAP when every lane is
   good, or once 64 blocks have been received while at least one lane was
   locked, with ``rx_good`` then frozen. A block is counted when its control
   word arrives valid on a locked lane, so the count pauses during gaps,
   while ``i_rx_phy_ready`` is low and while no lane is locked. A side that has locked no lane stays in
   TRAIN, and a side whose receiver stalls does not freeze ``rx_good`` before
   its good lanes have had their four clean blocks. A link partner should
   count in the same way. One that leaves TRAIN before it hears the block
   reports no good lane, and the attempt fails.
2. MAP. Send the frozen ``rx_good``, which every control word from MAP
   through GO carries. On a valid control word from the partner in state
   MAP or later, take the bad lanes as those missing from either side's
   ``rx_good``, choose the width below, and go to CONFIG.
3. CONFIG. Send ``resume``, ``next_seq`` and the credit limits. On a valid
   control word in state CONFIG or later, keep the partner's values and go to
   READY.
4. READY. On a valid control word in state READY or later, send exactly one
   block in state GO at the next block boundary, and start sending flits
   right after it.

A side receives flits from the first word after the block in which the
partner's GO arrived. The link is ACTIVE when both directions carry flits.
From then on every cycle carries part of a flit, and idle time is filled with
IDLE flits.

.. list-table:: Width rule
   :header-rows: 1

   * - Bad lanes
     - Width and steering
   * - 0
     - x8, physical lane 8 skipped
   * - 1
     - x8, the bad lane skipped
   * - 2
     - x4, the higher bad lane skipped. The lower one maps to a logical lane
       below 4, so x4 uses logical lanes 4 to 7, or maps to 4 or above, so x4
       uses logical lanes 0 to 3
   * - 3 or more
     - Fail-stop

The receiver deskews the lanes against the latest lane of a set, whose words
are not delayed. Lanes are compared by the cycle in which their marker word is
whole at the pins, so lanes whose markers are whole in the same cycle arrive
together whatever their skew in UI. Until the width is chosen in the step to
CONFIG, the set holds every locked lane, because training judges all nine, the
spare included. From that step until the next attempt, it holds only the lanes
in use, which are the eight logical lanes at x8 or the four of the chosen half
at x4, so flit words never wait for a lane that carries none. A lane outside
the set whose marker is whole no later than that of the latest lane in use
stays aligned. One whose marker is whole in a later cycle is no longer
aligned, so it gives no valid control word and counts no PRBS errors until the
next attempt aligns it again. Where the step moves the reference to an earlier
lane, the block position of every lane moves forward by the difference. The
receiver skips those words and counts no PRBS errors on any lane from the jump
until the next marker. Which PRBS words around the step are counted is
therefore free, from those whose last bit reaches the pins three cycles before
the first cycle in which ``STATE`` reads CONFIG, or earlier where gaps or a
low ``i_rx_phy_ready`` hold words in the receiver, up to that marker.

Every training attempt has a timer that runs from its entry into TRAIN through
MAP, CONFIG, READY and GO. The timer starts again from zero once per attempt,
in the cycle after the first lane locks, so a partner that starts late gets a
whole attempt to finish the bring-up. An attempt that has not reached ACTIVE
when the timer reaches ``train_timeout`` times out, and the next attempt
enters TRAIN in the following cycle. With a nonzero ``train_timeout``, an
attempt in which no lane locks therefore lasts ``train_timeout + 1`` cycles.
When the timeout and the first lock fall in the same cycle, the timeout wins
and the new attempt starts with no lane locked. A side whose attempt times out
in GO finishes the flit in progress, as a retraining side does, before its
first training block. A flit has started once its first lane word is
offered with ``o_tx_valid`` high, taken or not, and the rest of that flit is
then sent unchanged. A side that times
out in GO before it has started a flit finishes the training block in
progress and sends no flit. Its receiver goes on for six cycles after the
timeout, as after a clear of ``ENABLE`` (see Retraining). Whether a
timed-out attempt counts toward fail-stop depends on the session, as
described under Retraining. ``train_timeout`` must
be zero or at least 4,096 cycles. It must cover a partner that runs up to one
TRAIN period (64 blocks, 1,024 cycles) behind, plus that TRAIN period itself
and the three round trips of the control words that follow. With 2,048 cycles,
two sides that fell out of step by a lost MAP block can time out in turn, each
just before the other's MAP word arrives, and the port never comes up.

A side that meets three or more bad lanes in MAP ends the attempt. With a
session it raises a lane record and fail-stops. Without one it stays in MAP
and starts a new attempt at TRAIN in the cycle after the last word of the
first block whose marker went out after it met the bad lanes. That whole
MAP block tells the partner which lanes are bad, so the partner ends its
attempt as well rather than wait in MAP for a control word that never
comes. If the attempt times out first, for example while
``i_tx_phy_ready`` is low, the timeout starts the next attempt and raises
no retrain record. Lane records of a port without a session are described
under Retraining.

Sessions
^^^^^^^^

A side holds a session from the first DATA flit that it sends or accepts
until it is reset. A flit is accepted when its sequence number is the one
expected and both its CRCs pass. Because a DATA flit can carry a request,
the session is taken at that point even when the side's own GO has not yet
gone out and it has not reached ACTIVE. An IDLE flit, a flit that fails a
CRC and a gap give no session, so a first bring-up whose GO is lost in one
direction times out on both sides with ``resume = 0`` and comes up at the
next attempt. The chip sends DATA flits only to carry responses, so it
takes its session with the first DATA flit it accepts. A side sends
``resume = 1`` while it holds a session.

* Both sides send ``resume = 0``. Sequence numbers start at 0, ``ack_seq`` at 255 and
  the credit counts at 0.
* Both sides send ``resume = 1``. Nothing is reset. Each transmitter sets
  ``T`` to the partner's ``next_seq`` and takes every flit before it as
  acknowledged. A ``next_seq`` outside ``A`` to ``tail`` fail-stops the port
  with ``REASON`` sequence number.
* The chip holds a session and the host sends ``resume = 0``. The port
  fail-stops, because its trackers may still answer tags from the old
  session. Software drains and restarts it.
* The chip sends ``resume = 0`` and the host sends ``resume = 1``. The host
  must drop its session, treat every outstanding request as lost, and start
  afresh. The chip only does this after a reset of the port.

The first flit after a GO block is an IDLE flit, and a replay starts with
the next.

Retraining
^^^^^^^^^^

While ACTIVE a side starts retraining in three cases:

* Its error bucket passes its threshold.
* Four consecutive flits fail CRC1, which is what a partner that has started
  retraining causes.
* No flit has started to arrive for ``silence_timeout`` cycles, which is what
  a partner that has stopped sending causes. Cycles in which every lane is a
  gap, or ``i_rx_phy_ready`` is low, count toward this timeout. A partner
  that holds its transmit for that long while ACTIVE therefore causes a
  retrain, and the retrain counts like any other.

A retraining side stops sending flits at a flit
boundary, sends training blocks, realigns every lane and goes through the
same states with ``resume = 1``. The receiver never looks for the marker in
ACTIVE, so user data equal to the marker is harmless.

When two causes meet in one cycle, the retrain record names the error
bucket before the CRC1 run, and the CRC1 run before silence. The silence
counter runs only while ACTIVE. It is cleared in every other state,
DISABLED included, and by every flit that starts to arrive.

The error bucket adds one for every flit that fails CRC1 or CRC2 while
ACTIVE, leaks one every ``bucket_leak`` cycles, and starts a retrain when its
count is greater than ``bucket_thresh``. It is cleared when a retrain starts.

The retrain bucket counts events of a port that holds a session. An event is a
retrain started from ACTIVE or a training attempt that times out. A port can
reach ACTIVE without a session when only IDLE flits have passed. Its retrains
from ACTIVE do not enter the retrain bucket and raise no record, but
``RETRAINS`` counts them. The bucket adds one for every event and leaks one
every ``retrain_leak`` cycles, with the leak period counted from the port's
reset. An event that arrives while the count is already ``retrain_thresh`` or
more fail-stops the port instead, with ``REASON`` training timeout for a
timed-out attempt and retrain bucket for a retrain. With the defaults the
fifth event within the leak time fail-stops. Starting from an empty bucket, a
port whose partner goes silent while ACTIVE therefore retrains once, times out
three attempts, and fail-stops when the fourth attempt times out, unless the
retrain bucket leaks in between. Every event that does not fail-stop raises a
retrain record.

A port that holds no session does not count its timed-out attempts and never
fail-stops because of them. It trains again and again, without limit, until
its partner answers or you clear ``ENABLE`` in ``PORT_CTRL``, and you can
follow the attempts in ``TRAIN_ATTEMPTS``. The block therefore comes up with
a host that starts at any time after reset, with no register write. After a
reset of the port, the first such timeout of an attempt that locked a lane
raises one retrain record with cause training timeout, so that you can see
a partner that answers but never finishes. A timeout that ends a wait for
the MAP block after three bad lanes is not such a timeout. Other timed-out
attempts of a port without a session raise no record.

A port without a session raises a lane record only when the set of bad
lanes found in MAP differs from the set in the last lane record that it
raised. A reset of the port and the start of a session clear that memory,
so the first set after either is always recorded. A port whose three dead
lanes make it start again about every 1,150 cycles therefore raises one
lane record, not one per attempt. A port with a session raises a lane
record every time MAP finds a bad lane.

Clearing ``ENABLE`` stops a port that has not fail-stopped, which sends
nothing from the second cycle after the write's transfer completes. A lane
word that the transmit PHY has not taken by then is dropped, so the next
attempt starts with a training block however long ``i_tx_phy_ready`` has
been low. Its state reads DISABLED, and it keeps its session, if any. The
messages of every flit that was accepted before the port stopped are still
delivered, because the expected sequence number has already moved past that
flit and the host will not replay it. Their responses wait until the port is
ACTIVE again. A fail-stop cause that is already in the pipeline, from a flit
that arrived before ``ENABLE`` was cleared, still fail-stops the port within
the usual bound, and FAILED takes precedence over DISABLED. The receiver
goes on for six cycles after the write, so a flit whose last beat reaches
the pins no later than the fourth cycle after the first access cycle of the
write is handled as usual: a good DATA flit is accepted and its messages
delivered, and a malformed one fail-stops the port. Lane skew, gaps and
``i_rx_phy_ready`` do not move that bound, at x8 or x4. A later flit is
dropped, but the header of one whose first beat reached the pins by then
(all its lane words, two on each lane at x4) is still checked, so its ack
and credits take effect, or the port fail-stops if the header is malformed.
Setting ``ENABLE`` again starts a new attempt, which does not count as an
event, once those six cycles have passed.

The receiver of a side that starts retraining, or whose attempt times out
in GO, goes on in the same way for six cycles, with the same rules for a
late flit, its header, skew, gaps and ``i_rx_phy_ready``. Its bound is the
second cycle after the first cycle in which ``STATE`` reads RETRAIN or
TRAIN. A clear of ``ENABLE`` within those
cycles gives the receiver six cycles from the clear, with the bound of the
clear.

A retraining side finishes the flit in progress (four beats, or eight lane
words at x4) before its first training block. A leak period or timeout of
zero turns that leak or timeout off.

Lane words
^^^^^^^^^^

A PHY presents the words of all lanes in the same cycles. A cycle in which
``i_rx_valid`` is low on every lane is a gap that carries no word, and the
receiver skips it. The block sends such a gap, with ``o_tx_valid`` low on
every lane, when it has no word to send, and a link partner must skip it in
the same way. While training, a lane that has locked to the marker and then
sees no marker for 64 words drops its lock and searches again. The control
word of a block carries the state of the cycle before the transmit PHY
takes its marker word, so a block whose marker is held by a low
``i_tx_phy_ready`` carries the state of its last held cycle. A GO block
whose marker is held across a timeout in GO therefore goes out as a TRAIN
block of the next attempt, unless the marker leaves in the first cycle of
that attempt. A block whose marker has been taken is sent whole, even when
its attempt ends during it, unless the port stops.

.. list-table:: Link defaults
   :header-rows: 1

   * - Setting
     - Default
   * - ``bucket_leak``
     - 256 cycles
   * - ``bucket_thresh``
     - 8
   * - ``retrain_leak``
     - 1,048,576 cycles
   * - ``retrain_thresh``
     - 4
   * - ``train_timeout``
     - 16,384 cycles
   * - ``silence_timeout``
     - 1,024 cycles
   * - ``replay_timeout``
     - 512 cycles

The testbench PHY and cable model adds 40 cycles in each direction between
the block's pins and the link partner.

Address translation
-------------------

A host line address ``a`` selects entry ``a >> (EXTENT_LOG2 - 6)`` of the
host's 2048-entry extent table. An index of 2048 or more is out of range. An
entry holds a valid bit, a read-write bit and a device extent ``x``. The
device line is ``x << (EXTENT_LOG2 - 6)`` plus the line's offset within the
extent.

Device byte address bits 9:8 (device line bits 3:2) select the AXI port, so consecutive 256-byte
blocks rotate over the four ports. The AXI address is the device byte
address with bits 9:8 removed.

A request is an error request, which still gets its response, when its
index is out of range, its entry is invalid, it writes a read-only entry,
the owner table does not show the device extent owned by this host at this
index, or the entry reads back with a double-bit error. An error read gets
RD_DATA with ERROR and an error write gets CPL with ERROR, and its data is
never written. A record goes to the host's error queue, and the port stays
up.

Extents
-------

Every device extent has one state in the owner table.

.. list-table::
   :header-rows: 1

   * - State
     - Entered by
     - Left by
   * - DIRTY
     - reset
     - ZERO command
   * - ZEROING
     - ZERO command, or the end of a drain
     - zero-fill done
   * - CLEAN
     - zero-fill done
     - MAP
   * - OWNED
     - MAP of a CLEAN extent
     - UNMAP
   * - DRAINING
     - UNMAP
     - every request of the host that arrived before the UNMAP has retired

Commands are written through the registers and applied one at a time. ZERO
is refused unless the extent is DIRTY. MAP is refused unless the extent is
CLEAN and the host's entry is invalid. UNMAP is refused unless the extent is
OWNED by that host at that index. A command that is accepted takes effect at
one point in the host's request stream: requests that arrived before it see
the old mapping and complete, and requests after it see the new one. After an
UNMAP, the host's accesses to that index get ERROR, the extent drains, is
zero-filled, and becomes CLEAN, so the next owner reads zeros until it
writes.

Shared extents add the owner-table state SHARED and its commands (see
`Membership`_).

Memory and ECC
--------------

A line is stored as 512 data bits and 128 check bits, the check bits on
WUSER and RUSER. Device ``d`` (0 to 7) holds data bits ``[64d+63:64d]``;
device 8 holds user bits 63:0 and device 9 user bits 127:64. Byte ``k`` of
every device forms codeword ``k``, so a line is eight codewords.

Each codeword is Reed-Solomon (10,8) over GF(2^8) with primitive polynomial
``x^8 + x^4 + x^3 + x^2 + 1`` and generator ``(x - a)(x - a^2)``, ``a = 2``.
Device ``d``'s byte is the coefficient of ``x^(9-d)``, and devices 8 and 9
hold the remainder of ``m(x) x^2`` modulo the generator, so the code is
systematic. An all-zero line has zero check bits.

A read is corrected when every codeword with a nonzero syndrome shows a
single error at the same device. Any other nonzero syndrome makes the line
uncorrectable, and it is returned as POISON. A poisoned line is stored as a
fixed 640-bit pattern that is uncorrectable in every codeword and stays
uncorrectable with any one device reading all zeros or all ones.

A full write replaces the line, and a poisoned line becomes good again. A
partial write reads the line, corrects it, merges the enabled bytes, encodes
and writes it, and no other access to that line can come between. When the
read is uncorrectable, the line is written poisoned and the write completes
with ERROR. A corrected read returns corrected data with OK, adds a record,
and the line is written back by the scrub engine.

The scrub engine walks the lines of OWNED and CLEAN extents, at most one
patrol read every ``SCRUB_INTERVAL`` cycles while ``SCRUB_CTRL`` enables it. A
read waits until the previous one has returned and the walk has reached its
line, which skips each ineligible extent in at least two cycles, and an
interval that passes meanwhile is not made up. A corrected patrol read or host
read asks for a write-back of its line. The requests wait in a queue of 16
lines, where a request for a line already queued merges with it, and a request
that finds the queue full is dropped and counted in ``SCRUB_DROPS``, so the
queue never holds up a read. Each write-back takes one of the 16 internal
trackers and runs as a partial write with no byte enabled, which writes the
corrected line under the line lock. Its own read raises no further write-back.

A write-back is checked against the owner table in the cycle it takes its
tracker, and it is dropped and counted in ``SCRUB_DROPS`` unless its extent
is OWNED or CLEAN then. A zero-fill starts only when no internal tracker
targets its extent. Both checks are made in the same pipeline stage, so a
write-back queued before an UNMAP never writes old data over the zeros that
the next owner reads.

Ordering
--------

Requests of one host to one line take effect in arrival order, so a read
returns the data of the last write of that host to that line before it.
Requests to different lines, and responses, have no order. Hosts never
share a line of a private extent. Lines of shared extents are ordered as
described under `Shared extents`_.

Tracker pool
------------

Every request that reaches the tracker unit, an error request included, holds
a host tracker from the cycle it is taken until its response has been packed
into a flit. The block has 384 host trackers, shared by the four hosts, and 16
internal trackers that only carry scrub write-backs and are not part of the
rules below. Shared extents add 8 eviction and 8 sweep trackers, which are
not part of them either, so the table holds 416 (see `Internal trackers`_).

The rules of this section are stated at the ports of the tracker unit
(``jpm_trk``), where its own testbench checks them. At the block's pins they
show only through the throughput of the hosts, because the ingress queue and
translation lie in between.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_req_valid[h]``, ``i_req[h]``
     - in
     - 4, 4 x ``trk_req_t``
     - Request or drain marker of host ``h`` offered
   * - ``o_req_ready[h]``
     - out
     - 4
     - The offered request or marker is taken in this cycle
   * - ``o_rsp_valid[h]``, ``i_rsp_ready[h]``
     - out, in
     - 4
     - Response of host ``h`` offered to its packer, and taken
   * - ``i_credit_room[h]``
     - in
     - 4 x 8
     - Unused credits of host ``h`` (condition 3 below)
   * - ``i_fail_stop[h]``
     - in
     - 4
     - Port of host ``h`` is fail-stopped
   * - ``o_host_busy[h]``
     - out
     - 4
     - Host ``h`` holds a tracker

Requests and drain markers of a host reach the tracker unit in one stream, so
a drain marker is offered only after every earlier request of that host has
been taken or dropped. A marker takes no tracker, is never refused for want of
one, counts as no offer below, and waits only for the drain before it. Its
drain ends when the trackers taken before it have been freed. While a host's
port is fail-stopped (``i_fail_stop`` high), its requests are accepted and
dropped: ``o_req_ready`` is high, no tracker is taken, no response follows,
and the request counts neither as an offer nor as a refusal below. Its drain
markers are taken as usual and never dropped.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Host trackers
     - 384
   * - Reserved per host
     - 12
   * - Shared trackers
     - 336
   * - Fair share ``F``
     - 96
   * - Cap per host
     - 192
   * - Headroom
     - 16
   * - Hold-back wait
     - 32 cycles

Each host holds at most 32 of the 128 read return buffer slots of an AXI
port, so at most 128 of its reads are at the memory at once and its other
reads wait in their trackers.

The tracker unit takes at most one request per host per cycle. You see a
request offered when ``i_req_valid`` of its host is high, and taken in that
cycle when ``o_req_ready`` is high as well. ``o_req_ready`` does not depend on
the host's own ``i_req_valid``. A request that the rule below admits is taken
in the cycle it is offered, unless it waits for a tracker as described under
`Order and rotation`_.

Counts
^^^^^^

The allocator decides from a count per host. The count rises by one in the
cycle after a request of that host is taken, and falls by one in the fourth
cycle after one of the host's responses is taken at its response port
(``o_rsp_valid`` and ``i_rsp_ready`` high in the same cycle). Two kinds of
request keep their tracker longer, so their count falls later: a request that
timed out waits for its memory response, and a read that memory answered with
an error first releases its read buffer slot. A tracker that a fail-stop
retires without a response lowers the count three cycles after it is freed,
so the count of a fail-stopped host is zero by the cycle after its
``o_host_busy`` falls. The count is never lower than the trackers the host
holds.

The free shared count is 336 less the sum of ``count - 12`` over the hosts
whose count is above 12. Every decision of cycle ``t`` uses the counts, the
free shared count and the classes below as they stand at the start of cycle
``t``, all taken from the same registers.

.. list-table::
   :header-rows: 1

   * - Class
     - Count
     - Takes a tracker
   * - Reserved
     - below 12
     - Always, from its reservation. It is never refused for want of shared
       trackers.
   * - Below share
     - 12 to 95
     - Whenever the free shared count is larger than the number of
       below-share hosts that offer a request before it in the cycle's order.
   * - At or above share
     - 96 to 192
     - Only under the five conditions below.

A host at or above its share takes a shared tracker in cycle ``t`` only when
all of the following hold:

1. Its count is below the cap of 192.
2. It is not held back.
3. Its count less 96 is below its unused credits, ``i_credit_room`` of the
   host in cycle ``t``. The packer drives it with the smaller of the host's
   unused read-data and completion credits in cycle ``t - 1``, and with zero
   while the port's flit layer is not running. Left open in a testbench, it
   reads 255.
4. No below-share host was refused a shared tracker in cycle ``t - 1``.
5. The free shared count, less one for every below-share host that offers a
   request in cycle ``t`` and one for every host at or above its share that
   is served before it in cycle ``t``, is larger than the headroom. The
   headroom is 16 while another host has a count from 1 to 95, and 0
   otherwise. A host whose peers all hold no tracker or sit at or above
   their share can therefore climb to 96 plus its unused credits, at most
   192, and two busy hosts fill the pool between them. The cost falls on a
   host that starts from zero after them: it takes its 12 reserved trackers
   at once, and every further one only as trackers free.

A below-share host is refused a shared tracker when it offers a request and
the free shared count is not larger than the number of below-share hosts that
offer before it. That refusal blocks every host at or above its share in the
next cycle, so freed trackers go first to the hosts below their share.

Order and rotation
^^^^^^^^^^^^^^^^^^

Within a cycle, hosts in their reservation are served first, then
below-share hosts, then hosts at or above their share. Each of the last two
classes has its own pointer, and hosts in their reservation follow the
below-share pointer. Within a class, hosts are served
in the order of host numbers starting at the pointer and wrapping from 3 to
0. When a host of a class is served a shared tracker, the pointer of that
class moves to the host after the last one of that class served in the
cycle. Both pointers are host 0 after reset.

Within its class, a host that offers a request in every cycle, and at or
above its share meets conditions 1 to 3 in every cycle, is therefore passed
over by at most three shared grants to other hosts of its class before it is
served. For hosts at or above their share, the grants are counted only in
cycles in which no below-share host is refused.

A request that the rule admits can still wait for a tracker. The allocator
prepares one free tracker for each host a cycle ahead, and a request waits
when no tracker was free then, when the tracker prepared for its host was
taken by another host in the previous cycle, or when a host served before it
in the same cycle takes the same one. While a below-share host or a host at
or above its share waits, the hosts after it in its class are not served
either. Such a wait is not a refusal for want of shared trackers and does
not block hosts at or above their share.

Held-back hosts and withheld credits
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A host is held back in cycle ``t`` when its response port showed a response
(``o_rsp_valid`` high) that was not taken (``i_rsp_ready`` low) in each of
the 32 cycles ``t - 32`` to ``t - 1``. It is free again from the cycle after
the first cycle without such a wait, for example a cycle in which one of its
responses is taken. The flag stops the climb of a host whose responses wait
for room in the flit layer, for example during a replay, while its link is
down, or while its acks do not advance.

Withheld credits are bounded by condition 3 instead. A host that stops
returning credits keeps taking trackers while it has credits in hand, and
stops once its count less 96 reaches its unused credits. Of the trackers whose
response has not yet been sent, a host at or above its share therefore holds
no more beyond its share than it has credits in hand, and it can still send a
response for each of them. At most its fair share of trackers is left waiting
on its credits. Trackers whose response has been sent but that still wait,
for a memory response after a timeout or for a read buffer slot after a read
error, are not part of this bound. A host's responses leave through one
queue, so a completion that waits on credits also holds back the read data
behind it, and a host that grants few completion credits climbs past its share
only by that many trackers.

The trackers that still wait are retired when the port fail-stops, at the
starve limit (see `Errors and containment`_) or at the retrain limit. With the
defaults, a port whose partner falls silent fail-stops about 66,600 cycles
after its last flit (the silence timeout and four training attempts that time
out), or about 132,000 cycles when every attempt locks a lane late. A partner
that completes each bring-up just before its timeout adds one retrain event
each time, so the hold lasts until the event that passes ``RETRAIN_THRESH``.
With ``STARVE_LIMIT`` or ``TRAIN_TIMEOUT`` at zero, or with ``ENABLE``
cleared, nothing ends the hold.

Errors and containment
----------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - CRC failure or sequence gap
     - ERROR ack, replay, error bucket
   * - Error bucket over its threshold, CRC1 run, receive silence
     - Retrain
   * - Training attempt times out, port holds no session
     - New attempt
   * - Three bad lanes, port holds no session
     - New attempt, lane record if the set of bad lanes changed
   * - Three bad lanes with a session, retrain bucket over its threshold
     - Fail-stop
   * - Malformed flit or message
     - Fail-stop
   * - Credit overrun, credit return beyond what was sent
     - Fail-stop
   * - Request with a live tag
     - Fail-stop
   * - A response waits to be packed past ``starve_limit``
     - Fail-stop
   * - Partner's first bring-up while the port holds a session
     - Fail-stop
   * - Internal memory double-bit error
     - Per memory, in the table below
   * - Translation failure
     - ERROR response, record
   * - Memory timeout, AXI error response
     - ERROR response, record
   * - Correctable memory error
     - Corrected data, record, write-back
   * - Uncorrectable memory error or poison
     - RD_DATA with POISON, record
   * - Internal memory single-bit error
     - Corrected, counted, record

The starve timer measures how long the response at the head of the host's
packer has waited. It counts while that response is offered and not taken,
for want of a host credit or of room in the flit layer, and restarts from
zero in every cycle in which the head response is taken or none is offered.
Every pack therefore restarts it. A host that returns credits and
acknowledgements slowly but steadily is never fail-stopped, however small
its limits, while a host that withholds its credits, or stops acknowledging
flits so that the replay buffer fills, is fail-stopped once one response has
waited for the limit. The timer counts ticks of 256 cycles of a free-running
counter, so the port fail-stops after between (``starve_limit`` - 1) x 256 + 1
and ``starve_limit`` x 256 cycles of one wait. The timer runs only while the
flit layer runs, which is from GO through ACTIVE and RETRAIN until the next
attempt enters TRAIN. In every other state it restarts from zero. With the
defaults a silent partner is retrained long before the starve limit, so it
reaches the retrain limit without a starve fail-stop.

Each memory operation of a host tracker is timed from its issue, the cycle in
which its AXI port takes it from the ready list, so a request that waits
behind another of its line is not timed. The operation times out between
(``TRK_TIMEOUT`` - 1) x 256 + 2 and ``TRK_TIMEOUT`` x 256 + 384 cycles after
its issue, where the 384 cycles cover the sweep of the 384 host trackers,
which checks one tracker a cycle. A write that times out may still be written
when the memory takes it, so the line holds the old or the new data until it
is written again.

A port fail-stops within 64 cycles of the last beat of the offending flit at
its pins, whether or not ``ENABLE`` has been cleared in the meantime. It
stops transmitting from the cycle after the first cycle in which ``STATE``
reads FAILED, drops a lane word that the transmit PHY has not taken,
drops its queued requests and retires its requests. The
lines of read responses that were already packed are still read from the
read buffers, and their data dropped, so that their slots free as well. A
restart through the registers is accepted once the host holds no request
and no read buffer slot. It resets the port and brings the link up afresh. The other ports do not see a fail-stop.

Internal memories
^^^^^^^^^^^^^^^^^

Every RAM that maps to a macro stores each word with SECDED check bits
(an extended Hamming code). A read that finds one bit wrong, data or check
bit, uses the corrected word and adds one to the memory's counter in the
registers, for every such read. A read that finds two bits wrong ends as
the table below says. Nothing read from a word with a double-bit error is
used as an address, a tag, a tracker number or a slot number. The owner
table, the AXI ID lists and the other tables of the block are held in
flops, which carry no check bits.

.. list-table::
   :header-rows: 1

   * - Memory
     - Each
     - Double-bit error
     - Record
   * - Replay buffer
     - port
     - The replayed flit is sent with CRC2 inverted and the port fail-stops,
       ``REASON`` replay buffer ECC
     - 11
   * - Write data buffer
     - port
     - The line is written poisoned and the write gets CPL with ERROR
     - 10
   * - Ingress queue
     - port
     - The request is not passed on and the port fail-stops, ``REASON``
       ingress queue ECC
     - 11
   * - Extent table
     - host
     - The request is an error request and the entry is written invalid
     - 5
   * - Read return buffer
     - AXI port
     - RD_DATA with POISON. For a partial write, the line is written poisoned
       and the write gets CPL with ERROR
     - 17
   * - Read response table
     - AXI port
     - The read ends as after an AXI error response. A read gets RD_DATA with
       ERROR, a partial write gets CPL with ERROR and writes nothing, and a
       patrol read or corrected host read raises no write-back
     - 16
   * - Write response table
     - AXI port
     - The write gets CPL as its ``BRESP`` decides. A zero-fill write
       completes as usual and a scrub write-back ends
     - 16

A response table is indexed by the slot that the AXI ID lists give for the
response. The table macro holds only the device line address of each slot.
The tracker number, the read kind and the zero-fill flag of every slot are
held in flops beside it, so a double-bit error never changes which tracker
is answered or freed, and every other tracker is answered as usual. A
response whose table entry has a double-bit error raises code 16 and no
other record, whatever its AXI response and the result of its memory ECC.

After a read response table error, the read's return buffer slot is freed
as after an AXI error response. The line lock and the same-line order are
released by tracker number, not by address, so a later read of the same
line returns the data the line held before. A response that arrives after
its request has timed out raises code 16 only and answers nobody, because
the host has had its answer. A write response table error cannot change
the data path, because the tracker, the data and the write itself were
intact, so a host write gets CPL with OK unless ``BRESP`` is an error.

A double-bit error in the ingress queue fail-stops the port within 8 cycles
of the read. The port's other queued requests are dropped with the rest of
the queue. The drop resets the queue pointers and reads nothing from the
banks, so no further error is found in them.

The table below gives how often each memory reads a word. A word with a
single-bit error stays wrong until it is written again and is counted on
every read that corrects it, except where the table says the corrected word
is written back.

.. list-table::
   :header-rows: 1

   * - Memory
     - Reads of a word
   * - Replay buffer
     - Each of the four words of a flit once per replay of that flit
   * - Write data buffer
     - Once per write, when the data is fetched for the AXI write
   * - Ingress queue
     - Once, when the request leaves the queue
   * - Extent table
     - Once per translation, command and sweep of the entry. A translation
       or sweep that corrects the entry writes it back corrected, so reads
       that start after the write-back see it clean. Reads already in the
       pipeline count again
   * - Read return buffer
     - Once, when the line is sent to the host or merged into a partial
       write
   * - Read response table
     - Once per R beat
   * - Write response table
     - Once per B response

Forcing memory errors in simulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The RAM wrappers (``jpm_ram_1r1w`` and ``jpm_ram_1rw``) contain a
behavioral model, which is compiled unless ``JPM_MACROS`` is defined. The
model holds the stored words, check bits included, indexed by word address.
A read and a write of the same address in one cycle of ``jpm_ram_1r1w``
return the old word, and the macros behave the same way. A testbench
corrupts stored words only through the two tasks of the model, which act
through the model's own write process:

.. code-block:: systemverilog

   task flip_next_read(input logic [WIDTH-1:0] pattern, input int address = -1);
   task flip_word(input int address, input logic [WIDTH-1:0] pattern);

``flip_next_read`` inverts the bits set in ``pattern`` in the stored word in
the cycle of the next read of the array, so that read sees them. With an
``address`` of 0 or more, it waits for the next read of that word and lets
reads of other words pass, which keeps a background sweep from taking the
flip. A later call replaces a pattern that is still waiting.

``flip_word`` inverts the bits set in ``pattern`` in the word at
``address`` at the next rising edge of ``i_clk``, and returns at once. A
write to the same word at that edge replaces the word and the flip is lost.

Either way the word stays corrupted until it is written again. A pattern
with one bit set makes a single-bit error and a pattern with two bits set a
double-bit error, wherever the bits lie in the word.

.. list-table::
   :header-rows: 1

   * - Memory
     - Instance under ``jpm_top``
     - Words x bits
     - Read when
   * - Replay buffer
     - ``g_port[h].u_port.u_ftx.u_replay_ram``
     - 256 x 523
     - A flit is replayed
   * - Write data buffer
     - ``g_port[h].u_port.u_msg.u_wdb.u_ram``
     - 96 x 587
     - A write's data is fetched for the AXI write
   * - Ingress queue
     - ``g_port[h].u_port.u_msg.u_ingress.g_bank[b].u_ram``
     - 2 x 128 x 64
     - A request leaves the queue, but see below
   * - Extent table
     - ``u_dec.g_host[h].u_host.u_table``
     - 2048 x 19
     - A request is translated, a command runs or the sweep reads the entry
   * - Read return buffer
     - ``u_mem.g_port[p].u_port.u_rrb.u_ram``
     - 128 x 523
     - The line is sent to the host or merged into a partial write
   * - Read response table
     - ``u_mem.g_port[p].u_port.u_rd_table.u_ram``
     - 128 x 40
     - An R beat arrives on AXI port ``p``
   * - Write response table
     - ``u_mem.g_port[p].u_port.u_wrsp.u_meta``
     - 128 x 40
     - A B response arrives on AXI port ``p``

The ingress queue writes entry ``n`` of a port, counted from 0 at the port's
reset, to bank ``n mod 2`` at word ``(n mod 256) / 2``. An entry that
arrives while the queue is empty and its output is free bypasses the banks
and is never read from them, so a pattern waits for the next entry that
queues behind another. The queue takes up to two requests a cycle and
passes on one, so flits that carry several requests each will queue some
of them. A response table word is the slot number, and the device line
address sits in its low 33 bits. Shared extents add the filter slices and
grow the write data buffer to 112 words (see `Memories`_).

Reset
-----

``i_rst_n`` resets the whole block. While it is low and in the cycle it rises,
no port accepts a transfer: ``o_tx_valid``, every AXI valid and ready, and
``o_pready`` are low. They and the interrupt outputs are low from the first
cycle of a reset, before any clock edge has seen ``i_rst_n`` low. ``i_rst_n`` must be asserted together
with the reset of the AXI interfaces of all four memory controllers, because
the write channel carries no ID and a write split by a reset cannot be matched
again. After reset the block writes every extent-table entry invalid, which
takes 2048 cycles, before any port trains. Registers can be read and written
during that time, and extent commands wait for it. A block with shared extents
also clears its snoop filter in that time (see `The snoop filter`_).

A port restart resets only that port's lanes, training, flit layer and
message logic. The extent tables, the owner table and other hosts are
untouched.

Latency
-------

Idle read latency is measured from the first beat of the request's flit at
the receive pins to the last beat of the data's flit at the transmit pins,
less the cycles from the AR handshake to the R handshake. The limit is 48
cycles.

Shared extents
--------------

A shared extent is a device extent that two to four hosts map at the same
time and may cache. The block keeps their copies coherent with a snoop
filter, which records every host that may hold a line of a shared extent
and invalidates the copies of other hosts (back-invalidation) when a host
needs the line. Private extents, described in the sections above, keep their
behaviour, latency and throughput exactly.

This version of the RTL implements shared extents, and ``VERSION`` reads a
minor version of 1. A block of minor version 0 does not implement them, so
you must read ``VERSION`` before you map a shared extent, because such a
block would map it as a private one.

Membership
^^^^^^^^^^

The owner table gains one state, SHARED, which points to an entry of the
shared-extent table. That table has 64 entries, held in flops, and each entry
holds the device extent, a member mask with one bit per host, and for each
member its host extent index, its rights (read-write or read-only) and a
LEAVING flag. The other owner-table states and the private commands are
unchanged.

.. list-table:: Commands on shared extents
   :header-rows: 1

   * - Command
     - Accepted when
     - Effect
   * - MAP with ``SHARED``
     - The host's entry is invalid, and either the extent is CLEAN and a
       shared-extent table entry is free, or the extent is SHARED and the
       host is not in its member mask, and coherence is not lost and the
       filter is not being written invalid (``LOST`` and ``CLEARING`` of
       ``COH_STATUS`` read 0), and ``ENABLE`` of the host's port reads 1
     - The host becomes a member at its index and with its rights, at the
       command's point in its request stream. A CLEAN extent becomes
       SHARED with this host as its only member
   * - UNMAP of a member
     - The extent is SHARED and the host is a member at that index that is
       not LEAVING
     - The member is LEAVING from the command's point in its request stream.
       Its leave then runs as described below
   * - ZERO, MAP without ``SHARED``
     - As released, so never on a SHARED extent, which is neither DIRTY nor
       CLEAN
     - As released

MAP is refused while the host is in the member mask, LEAVING included, so a
host holds at most one place in an extent. UNMAP needs no flag, because the
owner table tells a private owner from a member. A member's host extent entry
stays valid, with its rights, until its leave ends.

A leave runs in three steps:

#. Drain. Every request of the host that arrived before the UNMAP retires,
   as for a private UNMAP.
#. Sweep. The block reads the filter and takes a sweep tracker for every
   entry of the extent that names the host. Each sweep tracker acts at the
   head of its line's chain by the rule table below, so the host is
   snooped and its dirty data reaches memory.
#. End. The leave ends once the last sweep tracker of the leave has retired,
   no snoop of the host on a line of the extent waits to be sent, waits for
   its answer, or has left snoop data that is not yet written, and the host
   holds no tracker on a line of the extent, write-backs taken while it was
   LEAVING included. The host then leaves the member mask and its extent
   entry becomes invalid. If it was the last member, the shared-extent table
   entry is freed and the extent goes to ZEROING. Its zero-fill starts only
   when no tracker on a line of the extent is left, and the extent then goes
   on to CLEAN as after a private UNMAP.

The end waits for snoops as well as for the sweep because a snoop that a
lookup decided before the sweep read the set no longer shows in the filter.
Sent after the leave, it would reach a host that is no longer a member, and
whose write-back of that line now fails translation, so its dirty data
would be lost. The end waits for the host's own trackers because a
write-back taken while LEAVING may free its entry before the sweep reads the
set, and its write must still reach memory before the zero-fill.

A host has at most one drain or leave in progress. An UNMAP of a host whose
previous UNMAP or leave has not ended stays busy until it has, and is then
judged as any UNMAP, so it is refused if the host has meanwhile left.
Commands are taken one at a time, so while it waits no other command is
taken either. Because the WBs of a LEAVING member fail translation once its
leave has settled (see below), that wait ends once the WBs taken before then
have retired, even while the host keeps sending WBs.

A MAP with ``SHARED`` puts the host into the member mask in the cycle it is
accepted, and the host's requests translate as a member's from the command's
point in its request stream. A leave that ends after that acceptance
therefore never finds the leaving host the last member.

Translation of a request to a shared extent passes when the host is a
member at this index and the request is allowed by the table below. A
request that fails gets an ERROR response and a record, as any translation
failure, and never reaches the filter.

.. list-table:: Requests of a member
   :header-rows: 1

   * - Member
     - RD_REQ
     - RD_OWN, WR_FULL, WR_PART
     - WB
   * - Read-write
     - Allowed
     - Allowed
     - Allowed
   * - Read-only
     - Allowed
     - ERROR, record code 3
     - ERROR, record code 3
   * - Read-write, LEAVING
     - ERROR, record code 18
     - ERROR, record code 18
     - Allowed, and handled by the rule table, until the leave has settled.
       ERROR, record code 4, after that
   * - Read-only, LEAVING
     - ERROR, record code 18
     - ERROR, record code 18
     - ERROR, record code 3

A host that is not a member fails translation as for a private extent that
it does not own. RD_OWN and WB to a private extent of the host are handled
as RD_REQ and WR_FULL, so a host can use one cache protocol for all its
memory.

A leave has settled once both of these hold:

* Its sweep step is over. That is the case once the sweep has read every
  set and every sweep tracker of the leave has retired, and ``SWEEP`` of
  ``COH_HOST_STATUS`` then falls unless a fail-stop sweep of the host waits.
  A leave whose sweep is dropped, or that has none because coherence is
  lost, is past its sweep step from that moment.
* No snoop of the host on a line of the extent waits to be sent, waits for
  its answer, or has left snoop data that is not yet written.

Once the leave has settled, a WB of the leaving host to that extent fails
translation as the WB of a host that is not a member would, so it never
reaches the filter and the End step does not wait for it. The block finds
the second condition by asking the trackers, and it starts to refuse the
WBs within 200 cycles after both conditions hold. No register shows that
moment, so a WB taken in those 200 cycles may have either outcome. A WB
taken before the leave has settled is handled by the rule table as before.

A WB refused in this way can only be stale. The drain leaves no read of the
host in flight, so no lookup records the host after the sweep has read its
set, and the sweep takes the host out of every entry of the extent. The
dirty data of such a WB has gone to memory with the host's answer (a
BI_RSP_DATA with the saved WB data) to the snoop that took the line from it,
because that snoop was answered before the leave settled. A host can
therefore get CPL with ERROR for a WB that crossed such a snoop, and it
drops the saved data as after any CPL.

Shared-extent messages
^^^^^^^^^^^^^^^^^^^^^^

Five messages are added. They use the message header slot of the released
messages, with the snoop id in the tag field where a snoop is named. The
status field and the reserved field are zero in all of them.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Message
     - Direction
     - Bits 11:4
     - Bits 63:24
     - Data
     - Credit class
   * - 4
     - RD_OWN, read for an exclusive copy
     - host to chip
     - tag
     - host line address
     - no
     - chip class A
   * - 5
     - WB, write-back of an exclusive line
     - host to chip
     - tag
     - host line address
     - yes, full line
     - chip class B
   * - 6
     - BI_RSP, the host no longer holds the line and had no dirty data
     - host to chip
     - snoop id
     - zero
     - no
     - chip class C
   * - 7
     - BI_RSP_DATA, the same with the dirty line
     - host to chip
     - snoop id
     - zero
     - yes, full line
     - chip class C
   * - 10
     - BI_SNP, invalidate the line
     - chip to host
     - snoop id
     - host line address of the snooped host
     - no
     - host class C

Each of them takes one header slot. RD_OWN is answered by RD_DATA and WB by
CPL, with the host's tag and the live-tag rule of the released requests. On
a shared line, RD_REQ reads for a shared copy, and WR_FULL and WR_PART are
uncached writes. BI_RSP and BI_RSP_DATA take no tag and get no response.
A BI_SNP names the line by the snooped host's own address, at that host's
extent index.

With shared extents a host may send opcodes 0 to 7, and every other rule of
the released message set applies to the new messages as well. A
host-to-chip DATA flit is then malformed when it carries an opcode above 7,
a BI_RSP or BI_RSP_DATA with a nonzero address field, or more than three
data-bearing messages, where WB and BI_RSP_DATA count with WR_FULL and
WR_PART.

Class C credits
^^^^^^^^^^^^^^^

Snoops and their answers travel in a third credit class, C, in each
direction. The flit header returns class-C credits in bits taken from its
reserved field:

.. list-table:: Flit header bits 47:36 with shared extents
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 43:36
     - credit_c
     - Cumulative credits returned, class C
   * - 47:44
     - reserved
     - Zero. A nonzero value is malformed

The other header fields are unchanged, and CRC1, which covers header bits
47:0, covers ``credit_c``. The counts are cumulative modulo 256 and start at
zero on a first bring-up, as in classes A and B.

.. list-table::
   :header-rows: 1

   * - Class
     - Messages
     - Limit
     - Returned by the receiver
   * - Chip class C
     - BI_RSP, BI_RSP_DATA
     - 16 per host, one per snoop data slot
     - For BI_RSP when the chip takes it from the flit. For BI_RSP_DATA
       when its data is read from the buffer for the last time, or when the
       data is dropped
   * - Host class C
     - BI_SNP
     - The host's snoop limit, 1 to 128
     - When the host chooses, once it has taken the BI_SNP

The limits are exchanged in the training control word, in bits 47:41, which
the released word leaves reserved:

.. list-table:: Control word bits 47:41 with shared extents
   :header-rows: 1

   * - Bits
     - Field
   * - 47:41
     - credit_c: the limit the sender grants in class C, less one

The chip sends 15, which grants 16. A host sends its snoop limit less one,
so 0 to 127 grant 1 to 128. A partner built to the released specification
sends zero there, which reads as a limit of one. Such a host cannot answer a
snoop, so you must never make it a member of a shared extent. If you do,
its first snoop goes unanswered and the snoop timeout fail-stops its port.

The chip fail-stops the port, with ``REASON`` credits, when a host has more
class-C messages outstanding than 16, or returns more class-C credits than
the chip has sent BI_SNP messages. The chip also holds at most 32 snoops
outstanding per host (the snoop table below), so a snoop limit above 32
acts as 32.

Host obligations
^^^^^^^^^^^^^^^^

A host partner must keep the following rules, and the testbench's host
partner keeps them with a cache model. The block relies on them for
coherence between the hosts, and it checks only the ones named under
`Coherence errors`_.

A host holds each line of a shared extent in one of three states: I
(invalid), S (shared, clean) or E (exclusive, clean or dirty). It may
read S and E lines from its cache and write E lines there.

.. list-table::
   :header-rows: 1

   * - Host's state
     - What the host may do with the line
   * - I, with no read of the line outstanding
     - Send RD_REQ (for S) or RD_OWN (for E), or write it uncached with
       WR_FULL or WR_PART
   * - S
     - Send RD_OWN to move to E, which returns the data again, or drop the
       line silently
   * - E clean
     - Drop the line silently
   * - E dirty
     - Send WB, after which it holds the line I

A line with a read outstanding counts as held, so the host sends no second
read and no uncached write of it until the RD_DATA arrives. The host keeps
the data of every WB until the WB's CPL arrives. After a first bring-up of
its link the host holds no line of a shared extent, and it drops any it held
without writing them back.

The host installs the data of an RD_DATA only when its status is OK. After
RD_DATA with ERROR or POISON it holds the line I, whatever it held before,
and it may then write the line only uncached, so a partial write keeps the
poison and a full write makes the line good again. The filter may still
record the host as a holder, which costs no more than a snoop answered with
BI_RSP. A host that cached such a line would later write it back or answer
a snoop with it as good data, because WB and BI_RSP_DATA carry no poison.

When coherence has been lost (see `Coherence errors`_), every host must drop
every line of its shared extents, without writing it back, before you unmap
any member. The block decides no snoop while coherence is lost and clears the
filter once the last member has left, so a line still cached after that
would be held with no record of it in the filter.

The host answers every BI_SNP by the first row of this table that applies,
whatever its own requests are waiting for:

.. list-table::
   :header-rows: 1

   * - Host's state of the line when the BI_SNP is taken
     - Answer
     - Afterwards
   * - A WB of the line waits for its CPL
     - BI_RSP_DATA with the saved WB data
     - I. The data is kept until the CPL
   * - E dirty
     - BI_RSP_DATA with the line
     - I
   * - I, S or E clean, with no read outstanding
     - BI_RSP
     - I
   * - A read (RD_REQ or RD_OWN) of the line outstanding
     - BI_RSP
     - I until the RD_DATA arrives, which the host then installs as the
       read asked

A host must apply every RD_DATA and CPL that it received before a BI_SNP, in
an earlier flit or an earlier slot of the same flit, before it answers that
BI_SNP. It must send each answer within 1,024 cycles of receiving the flit
that carried the BI_SNP, not counting cycles in which it holds no chip
class-C credit or its flit layer is not running. It never lets a message of
class A or B that waits for credits hold up a class-C message, and never
waits for a chip response before it answers a snoop. It never drops a dirty
line, and it never sends BI_RSP_DATA for a line that it held only as S.

The snoop filter
^^^^^^^^^^^^^^^^

The filter is held in four slices, one per AXI port, and device line bits 3:2
select the slice as they select the port. Each slice is inclusive of every
line of a shared extent that any host may hold. Lines of private extents
never enter the filter.

.. list-table:: Filter parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``FILTER_SETS``
     - 512
     - Sets per slice, a power of two from 1 to 512
   * - ``FILTER_WAYS``
     - 8
     - Ways per set, 1 to 8

With the defaults the filter holds 16,384 lines, which is 1 MiB of cached
shared lines. The set of a line is its port line address (the device line
address with bits 3:2 removed) modulo ``FILTER_SETS``, and the tag is the
rest of the port line address. Each way holds a tag, a holder mask with one
bit per host, an exclusive flag, an evicting flag and a valid bit, with
SECDED over the way.

After reset the block writes every way of every slice invalid, one set per
cycle, while it writes the extent tables, so the filter is clear before
``INIT_DONE`` rises. ``CLEARING`` in ``COH_STATUS`` reads 1 meanwhile.

A tracker of a shared line uses the filter only when the trackers ahead of
it in its line's chain let it, as described below. Because the chain already
orders every access to a line, the order in which trackers of a line pass
the filter is the chip's order for that line. The tracker enters its slice's
coherence queue instead of the memory ready list. The slice takes trackers
from its queue in order, starts at most one lookup per cycle, and in one
pass reads the set, applies the rule table below, and writes the set back
with the entry's final state, before any snoop of that lookup is sent. A
lookup takes three cycles from its start to its write. A lookup whose set is
still being looked up waits, with the trackers behind it, and starts no
earlier than the cycle after that set's write, because the filter RAM
returns the old set for a read in the cycle of a write to it. There is no
bypass.

A tracker has passed the filter once its lookup has written the set with its
own result, which for a tracker that reserved a victim is when the eviction
tracker's second pass installs its line. A tracker that waits for an
eviction, or waits outside the queue because every way of its set is
evicting, has not passed it.

A tracker of a line of a shared extent enters the queue only when every
tracker ahead of it in the line's chain has ended its memory work and has
packed its response, if it has one, or retired without one. Every response
of the line is then on its way to its host before a later lookup can snoop
that host. One exception lets several hosts read a line at once. An RD_REQ
whose row of the rule table sends no snoop lets an RD_REQ right behind it in
the chain enter the queue as soon as it has recorded its own requester in
the filter. The entry then has no E holder, so the second lookup sends no
snoop either, and with no write between them the two reads return the same
data. On a private line the next tracker is still woken when the memory work
ends.

Every lookup writes its set back, corrected where a way had a single-bit
error. The slice also looks up one set in turn every 1,024 cycles, changing
no entry, so that a set that no tracker reads is still corrected.

Rule table
^^^^^^^^^^

This table is the whole coherence rule of the block. A holder is a host
named in the entry's holder mask, and an E entry has one holder with the
exclusive flag set. An entry that is evicting and has no holder counts as no
entry for its own line and as taken for every other line.

.. list-table::
   :header-rows: 1
   :widths: 14 18 16 26 26

   * - Request at the head
     - Filter shows
     - Snoops sent to
     - Entry afterwards
     - Memory
   * - RD_REQ
     - No entry
     - None
     - Requester S, in a free way or a victim's way
     - Read
   * - RD_REQ
     - Sharers only, or the requester E
     - None
     - Requester added as a sharer. E by the requester becomes S
     - Read
   * - RD_REQ
     - Another host E
     - That host
     - Requester the only sharer
     - Snoop data, then read
   * - RD_OWN
     - No entry, or the requester the only holder
     - None
     - Requester E
     - Read
   * - RD_OWN
     - Other holders
     - Every holder but the requester
     - Requester E
     - Snoop data, then read
   * - WR_FULL, WR_PART
     - No entry
     - None
     - No entry
     - Write
   * - WR_FULL, WR_PART
     - Any holder
     - Every holder, the requester included
     - Freed
     - Snoop data, then the write. A partial write merges over the new line
   * - WB
     - The requester E
     - None
     - Freed
     - Write, CPL with OK
   * - WB
     - Anything else
     - None
     - Unchanged
     - Nothing. The WB is stale, frees its write slot and returns its
       credit, and gets CPL with OK
   * - Eviction, first pass
     - Holders
     - Every holder
     - Freed, and the way stays evicting and reserved
     - Snoop data
   * - Eviction, first pass
     - No holder
     - None
     - Unchanged, evicting and reserved
     - None
   * - Eviction, second pass
     - The reserved way
     - None
     - The waiting tracker's line, with that tracker's own result from this
       table. Freed instead if the waiting tracker's host has fail-stopped
     - None
   * - Sweep
     - The swept host among the holders
     - The swept host, unless its port is fail-stopped
     - Swept host removed, freed when no holder is left
     - Snoop data
   * - Sweep
     - The swept host not a holder
     - None
     - Unchanged
     - None

"Snoop data" means that the tracker, once every snoop it sent is answered,
writes any data of a BI_RSP_DATA to memory as a full line through the write
path, from the snooped host's buffer, and issues its own operation only
after that write's B response. A read then reads memory as usual, a partial
write merges over the line just written, and a full write overwrites it.
The snoop of a host whose port is fail-stopped counts as answered at once
without data. If that host held the line E, the tracker writes the line
poisoned, in place of snoop data. The tracker that writes the poison raises
record code 19 when the write's B response arrives with OKAY, and nothing
else raises it. Its own operation follows, so a read gets POISON and a full
write makes the line good again.

Victims and reservation
^^^^^^^^^^^^^^^^^^^^^^^

A lookup that must record a holder for a line that has no entry takes an
invalid way of its set. When every way is valid, it chooses a victim among
the ways that are not evicting, by a pointer of the slice that advances at
every choice. Which way is chosen is not specified. The slice marks the
victim way evicting and reserved for the waiting tracker and writes the set,
and the lookup ends there whether or not an eviction tracker is free. The
waiting tracker leaves the queue, keeping its place in its own line's chain,
and asks for an eviction tracker on the victim's line. Free eviction
trackers go to the waiting trackers in the order in which their lookups
ended, and lookups of several slices that end in one cycle are taken in
slice order. A lookup never waits for an eviction tracker, because the
trackers it would wait for can sit behind it in its slice's queue, or behind
trackers that do. When every way of the set is evicting, the tracker waits
outside the queue, keeping its place in its line's chain, and is looked up
again when an eviction of that set ends.

The eviction tracker joins the victim line's chain like any other tracker,
so it acts only after every earlier tracker of that line has retired. A
tracker of the victim line that reaches the head before it uses the
evicting way as the line's entry. If such a tracker frees the entry, the way
keeps its tag and stays evicting and reserved, no other line may take it,
and a later tracker of the victim line installs the line in that same way.
A tracker of the victim line therefore never needs an eviction of its own.

The eviction tracker passes its slice's coherence queue twice. Its first
pass snoops the victim's holders and frees the entry, and the way stays
evicting and reserved. Once its snoop data is written, the eviction tracker
enters the queue again, and its second pass installs the waiting tracker's
line in the reserved way with the waiting tracker's grant (a sharer for
RD_REQ, E for RD_OWN). The waiting tracker then goes on to memory without a
lookup of its own. The way is not handed over empty, because a tracker of the
victim line could then evict it again before the waiting tracker recorded
itself. If the waiting tracker's host has fail-stopped, the second pass
frees the way instead, and the waiting tracker retires as a cancelled one.

Internal trackers
^^^^^^^^^^^^^^^^^

Coherence adds 16 internal trackers to the 16 of the scrub engine, in two
pools that never lend to each other: 8 eviction trackers and 8 sweep
trackers. The tracker table therefore has 416 entries, 384 host trackers and
32 internal ones, and the line compare covers all 416. An eviction tracker
never waits for another eviction, so evictions always progress, and a sweep
tracker waits only on chains whose heads can take eviction trackers. A sweep
that needs a sweep tracker while all 8 are taken waits for one. Internal
trackers have no memory timeout and wait for their responses. The memory
timeout of a host tracker does not cover its wait for snoop answers, which
the snoop timeout bounds.

The scrub engine patrols SHARED extents as it patrols OWNED and CLEAN ones,
and keeps a write-back whose extent is SHARED. Its patrol reads and
write-backs do not use the filter, because they only write back the value
that memory already holds, but a write-back still joins its line's chain.

Snoops
^^^^^^

A lookup that sends snoops records in its tracker which hosts it snoops and
how many answers it waits for. Each host has a snoop table of 32 entries,
held in flops, and the snoop id of a BI_SNP is the index of its entry, so
ids 32 to 255 are never outstanding. An entry names the waiting tracker and
whether the filter recorded the snooped host E. The check of a BI_RSP_DATA
and the poison of a fail-stopped E holder use this copy, because by the time
the answer comes the entry already holds its new state. The snoops of one
host are sent in the order of the lookups that decided them, each when the
host's snoop table has a free entry and the chip holds a host class-C
credit. A lookup never waits for snoop table space.

A BI_RSP clears its entry and counts down its tracker. A BI_RSP_DATA does
the same and leaves its line in a snoop data slot of that host's write
data buffer, which holds 16 snoop data slots beside its 96 write slots, so
112 in all. The snoop data stays there until the waiting tracker writes it
to memory. A BI_SNP never waits behind a response that waits for host
credits, and snoop answers never wait behind requests and take no tracker,
so no chain of waits passes through a host.

Order
^^^^^

These are the outcomes that a host may rely on wherever its requests and
snoops meet on one line of a shared extent. Requests to different lines
have no order, as for private extents.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Requests of several hosts to one line
     - They take effect in the order in which their trackers pass the
       filter, which is the order of the line's chain. The requests of one
       host keep their arrival order, and the interleaving of hosts is
       free. Every read returns the data of the last write before it in
       that order, where a write is an uncached write, a WB that is not
       stale, snoop data or a poisoned line
   * - RD_DATA or CPL of a request, and a BI_SNP of the same line decided
       after it
     - The host receives the RD_DATA or CPL first, in an earlier flit or an
       earlier slot of the same flit
   * - A BI_SNP reaches a host while its own read of the line is
       outstanding
     - The snoop was decided before that read. The host answers as the
       host obligations say, and the read, which passes the filter after
       the snoop, returns data that holds every write before it
   * - A WB crosses a BI_SNP of its line
     - The host answers BI_RSP_DATA from the saved WB data. The WB passes
       the filter later, finds the host no longer E, is dropped and gets
       CPL with OK. A stale WB never overwrites newer data. A WB of a
       LEAVING host that reaches translation after its leave has settled
       gets CPL with ERROR instead (see Membership)
   * - An uncached write by a host that holds the line
     - Every holder is snooped, the writer included, and the writer gets
       its BI_SNP after the CPL of any earlier request of that line
   * - Snoops of one host
     - They are sent in the order decided. The host may answer them in any
       order
   * - Holders of a line
     - At every lookup, a line has one E holder and no other holder, or
       any number of S holders
   * - Which hosts are snooped
     - Only members of the line's extent, LEAVING members included. Snoop
       data is written only to the line that its snoop named

Coherence errors
^^^^^^^^^^^^^^^^

A fail-stop in this table is the port fail-stop of `Errors and
containment`_. One that a flit causes comes within 64 cycles of the last
beat of that flit at the receive pins. When one flit gives several of the
causes in this table, ``REASON`` names the one that comes first in it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - New message malformed (see Shared-extent messages), nonzero header
       bits 47:44
     - Fail-stop, ``REASON`` malformed flit
   * - Class-C credit overrun, or class-C credit return beyond the BI_SNPs
       sent
     - Fail-stop, ``REASON`` credits
   * - BI_RSP or BI_RSP_DATA whose snoop id is not outstanding at that host
     - Fail-stop, ``REASON`` snoop id
   * - BI_RSP_DATA for a snoop of a host that was a sharer, not E
     - The data is dropped. Fail-stop, ``REASON`` snoop data
   * - Snoop unanswered past ``SNOOP_TIMEOUT``
     - Fail-stop of the snooped port, ``REASON`` snoop timeout
   * - A BI_SNP waits to be packed past ``STARVE_LIMIT``
     - Fail-stop, ``REASON`` starved
   * - A lookup would snoop a host whose port is fail-stopped
     - The snoop counts as answered at once without data. If the host was
       E, the line is written poisoned before the tracker's own operation,
       record code 19
   * - A member's port fail-stops
     - Its outstanding and unsent snoops complete without data, and a
       tracker whose snoop went to it as the E holder writes the line
       poisoned before its own operation, record code 19. A sweep of the
       host follows, as below, unless coherence is lost
   * - A requester's port fail-stops before its response is packed
     - A tracker that has not yet passed the filter (see `The snoop
       filter`_) is cancelled. It makes no lookup and retires without a
       response once it is at the head of its line's chain. If it waits for
       an eviction, the eviction tracker's second pass frees the reserved
       way. One that has passed the filter waits for its snoops, writes any
       snoop data and carries out its own memory operation, so that a WB
       whose entry it freed still reaches memory. Such a WB keeps its write
       data slot until the write has read the data from it. The tracker
       then passes the filter once more to remove any grant it recorded for
       its host, and retires without a response. No poison is written,
       because the host never received the line. Only a read records a
       grant, so a write or WB retires after its own write without that
       pass
   * - WB from a host that the filter does not show E
     - Dropped, CPL with OK, counted in ``COH_STALE_WBS``. This is a normal
       race, not an error
   * - RD_OWN, WR_FULL, WR_PART or WB from a read-only member
     - ERROR response, record code 3
   * - Any request but WB from a LEAVING member
     - ERROR response, record code 18
   * - WB from a LEAVING read-write member after its leave has settled
     - ERROR response, record code 4 (see Membership)
   * - Double-bit error in a filter way
     - Coherence is lost, as below, record code 20

Answers that arrive in flits accepted before the flit that causes a
fail-stop are used as usual, so snoop data already received is written. The timer of each outstanding
snoop counts ticks of 256 cycles of a free-running counter from the cycle its
BI_SNP is packed. A tick counts only while the snooped port's flit layer
runs, as for the starve timer, and the chip holds fewer than 16 of that
host's class-C messages whose credits it has not returned, so that neither a
retrain nor a slow snoop data write can fail-stop a healthy member. When
every tick counts, the port fail-stops between (``SNOOP_TIMEOUT`` - 1) x 256
+ 1 and ``SNOOP_TIMEOUT`` x 256 cycles after the BI_SNP is packed. A
second starve timer, with the rules and the limit of the first, measures the
BI_SNP at the head of the port's class-C queue, which waits only for a host
class-C credit or room in the flit layer.

The port of a member is never DISABLED while its host can hold a line,
because a snoop of a DISABLED port would wait without a time limit, and so
would the other hosts' accesses to the lines that it holds, a sweep tracker
that reaches such a line, and the sweeps queued behind that sweep. A write
of 0 to ``ENABLE`` in ``PORT_CTRL`` therefore leaves it set while the host
is in the member mask of a shared extent, LEAVING included, or while a MAP
with ``SHARED`` of the host is in progress, unless the port's ``STATE`` is
FAILED. MAP with ``SHARED`` is refused while ``ENABLE`` of the host's port
reads 0. A snoop of a FAILED port counts as answered at once, so the
restart request still clears ``ENABLE``. After the restart the member's port
stays DISABLED until you set ``ENABLE``, but the restart waited for the
host's sweep and trackers, so the filter names the host on no line (or,
while coherence is lost, decides no snoop of it), and the host takes no line
until its port has trained. To stop the port of a member, unmap the host
from every shared extent and wait for its leaves to end. A member's snoops
still wait while its port trains without reaching GO, and the retrain bucket
ends that wait with a fail-stop (see Retraining) unless ``TRAIN_TIMEOUT`` is
zero.

A fail-stop sweep works like the sweep of a leave. It reads every set of
every slice, takes a sweep tracker for every entry that names the failed
host in any shared extent, and edits no entry itself. Sweeps run one at a
time, in the order in which they were started. Each sweep tracker, at the
head of its line's chain, removes the host and writes the line poisoned if
the host was E, because the host's latest value was lost. A line granted E to a host that
fails is therefore poisoned even if the host never wrote it. A grant that a
tracker of the failed host records after the sweep has read its set is
removed by that tracker itself, as the table says. A sweep reads a set in a
cycle in which the slice starts no lookup, and takes priority over lookups in
one cycle of every 16, and its reads take no part in the same-set wait. A
sweep read corrects a single-bit error for its own use and counts it, but
does not write the set back, and a double-bit error found by a sweep read
loses coherence as any other read does. A
restart of the port is accepted only once no sweep of the host waits or runs,
that is once every set of its sweeps has been read and every sweep tracker of
them has retired, and its write data buffer holds no snoop data that
waits to be written (``COH_BUSY`` in ``PORT_RESTART``). The host's
memberships are configuration and survive the fail-stop.

A double-bit error in a filter way loses the record of which line the way
held and who holds it, so the block stops giving any coherent answer. From
the lookup that finds the error, every tracker of a shared line that reaches
a slice gets an ERROR response (RD_DATA with ERROR, or CPL with ERROR and
nothing written), sends no snoop and changes no entry. A tracker that waits
for an eviction gets its ERROR response at once, and eviction and sweep
trackers retire at their next lookup. Snoops that lookups decided before the
error, sent or still queued, are sent, answered and their data written as
usual, and the trackers that wait for them go on as usual until their next
lookup, and a leave needs no sweep but still ends only when its
drain is done and the host's snoops on the extent have ended, as in the End
step of a leave. An ERROR response given because coherence is lost raises
no record, so a WB of a LEAVING host that reaches a slice then gets CPL with
ERROR and no record. ``LOST`` in ``COH_STATUS`` is set, MAP with ``SHARED`` is
refused, and hosts must treat the data of their shared extents as lost and
drop their lines, as the host obligations require. Once every member of
every shared extent has left, the block writes every way of the filter
invalid, which takes ``FILTER_SETS`` cycles, and clears ``LOST``. This clear
leaves ``INIT_DONE`` set and the ports as they are. Record code
20 is raised only by a read that finds a double-bit error while ``LOST``
reads 0, so a later find, by a lookup or a sweep read, raises none.

No sweep starts while coherence is lost. The filter is written invalid
before it is used again, and every shared extent is zero-filled when its
last member leaves, so a line that a sweep would remove or poison can never
be read again. A member whose port fail-stops while ``LOST`` reads 1
therefore gets no fail-stop sweep, and no sweep poisons its lines. Its
snoops that lookups decided before coherence was lost still complete as
the fail-stop row of the table above says, so a tracker whose snoop went to
it as the E holder still writes the line poisoned, with record code 19. When
coherence is lost, every sweep that waits is dropped, and a leave whose
sweep is dropped goes on to its End step. A sweep that runs at that moment is
not stopped. Its reads of the remaining sets find no line, the lines that
it found before still take sweep trackers, and each of its sweep trackers
ends as the trackers above do, so the sweep ends. A restart is accepted by
the usual rule, so while coherence is lost it waits at most for a sweep of
the host that was running when ``LOST`` rose.

A snoop data write that gets an AXI error response raises record code 7,
or code 6 where a host tracker's write times out, and the tracker then
writes the line poisoned in its place, because the snooped host no longer holds the data and memory may
still hold an older value. The poison write is issued only once the B
response of the failed write has arrived, which after a timeout can be much
later, so that it cannot be overtaken by the failed write. A double-bit
error in a snoop data slot writes the line poisoned in the same way, with
record code 10. Either way the tracker's own operation follows. A poison
write that gets an AXI error response, or that times out in a host
tracker, raises code 7 or 6 and ends the tracker as an error of its own
operation would.

Figures
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Target
   * - Private extents
     - Every figure of the released block, unchanged
   * - Idle read of a shared line that needs no snoop, measured as the
       idle read
     - At most 48 cycles
   * - Four hosts reading lines of shared extents with RD_REQ only, so
       that no snoop is sent, once with each host on lines of its own and
       once with all four reading the same lines in the same order
     - At least 80% of the memory models' bandwidth in each run
   * - Filter lookups
     - One per cycle per slice
   * - Shared lines beyond the filter's 16,384, every read a miss with a
       clean victim held by one host
     - At least 0.07 lines per cycle for the block

Beyond the filter's reach every new shared line costs an eviction. An
eviction tracker is busy for about one snoop round trip, 105 cycles with the
testbench PHY (40 cycles each way) and a host that answers at once, so the 8
eviction trackers give about 8 / 105 = 0.076 evictions per cycle, which the
target rounds down to 0.07. A dirty victim also waits for its snoop data
write, and then the rate falls to about half.

Memories
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Memory
     - Each
     - Instance under ``jpm_top``
     - Words x bits
     - Double-bit error
   * - Snoop filter
     - slice
     - ``u_coh.g_slice[p].u_slice.u_ram``
     - 512 x 288
     - Coherence lost, record code 20
   * - Write data buffer
     - port
     - ``g_port[h].u_port.u_msg.u_wdb.u_ram``
     - 112 x 587
     - As released. A snoop data slot writes the line poisoned
   * - Extent table
     - host
     - ``u_dec.g_host[h].u_host.u_table``
     - 2048 x 19
     - As released, unless the shared-extent table shows the host as a
       member at that index. The entry is then rebuilt from the
       shared-extent table and written back, and the request is translated
       with it. Record code 5

The filter size is that of the default parameters. A filter word is one set
of ``FILTER_WAYS`` ways, and way ``w`` takes bits ``[Bw+B-1:Bw]``, where
``B`` is 45 - log2(``FILTER_SETS``), so 36 at 512 sets. A way holds a tag of
31 - log2(``FILTER_SETS``) bits, 7 bits of holder mask and flags, and 7
check bits. The tag is sized for the 31-bit port line address of the default
device whatever ``DEVICE_LOG2`` is, and its upper bits are zero in a smaller
device, so ``B`` depends on ``FILTER_SETS`` alone. Each way is a SECDED code
word of its own, so a flip of two bits in one way is a double-bit error, and
a flip of one bit in each of two ways is two single-bit errors. A set is
read once per lookup, per patrol lookup and per sweep read, and a lookup
writes it back corrected. Write data buffer words 96 to 111 are the snoop
data slots and are read once, when their data is written to memory.

A member's extent-table entry is rebuilt, by a translation or by the
background sweep, because writing it invalid would fail the member's
write-backs while the filter still records it as a holder, and its dirty
lines would be lost.

Registers
---------

The registers are specified in the register map (``doc/registers.rst``),
and software reaches them through the register header ``sw/jpm_regs.h``.
