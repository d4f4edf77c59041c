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
     - The receive PHY of host ``h`` is up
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
a read-request credit when the request leaves its ingress queue, and a
write-request credit when the write data is read from its buffer for the last
time, or when the write is found to be an error write. A header is used for
credits as soon as its CRC1 passes, even if its CRC2 later fails.

The chip fail-stops the port when a host sends more messages of a class
than its limit allows, or returns more credits of a class than the chip has
sent messages of that class.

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
carries it rotated left by ``8i`` bits.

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

A received control word is valid when its CRC passes, its lane field
equals the physical lane it arrived on, and the lane is locked to the
marker. The last condition keeps an all-zero word on a dead lane 0, which
passes a CRC that starts from zero, from being taken as a TRAIN word. Its CRC starts from zero rather than
all ones, so a control word that lands in the header position of a flit
always fails CRC1. Without this, a receiver still in ACTIVE while its
partner retrains would take the control word as a malformed header and
fail-stop.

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

Every training attempt has a timer that runs from its entry into TRAIN
through MAP, CONFIG, READY and GO. The timer starts again from zero once per
attempt, in the cycle after the first lane locks, so a partner that starts
late gets a whole attempt to finish the bring-up. An attempt that has not
reached ACTIVE when the timer reaches ``train_timeout`` times out, and the
next attempt enters TRAIN in the following cycle. With a nonzero
``train_timeout``, an attempt in which no lane locks therefore lasts
``train_timeout + 1`` cycles. When the timeout and the
first lock fall in the same cycle, the timeout wins and the new attempt
starts with no lane locked. Whether a timed-out attempt counts toward
fail-stop depends on the session, as described under Retraining.
``train_timeout`` must be zero or at least 4,096 cycles. It must cover a
partner that runs up to one TRAIN period (64 blocks, 1,024 cycles) behind,
plus that TRAIN period itself and the three round trips of the control
words that follow. With 2,048 cycles, two sides that fell out of step by a
lost MAP block can time out in turn, each just before the other's MAP word
arrives, and the port never comes up.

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
  acknowledged. A ``next_seq`` outside ``A`` to ``tail`` fail-stops the port.
* The chip holds a session and the host sends ``resume = 0``. The port
  fail-stops, because its trackers may still answer tags from the old
  session. Software drains and restarts it.
* The chip sends ``resume = 0`` and the host sends ``resume = 1``. The host
  must drop its session, treat every outstanding request as lost, and start
  afresh. The chip only does this after a reset of the port.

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

The retrain bucket counts events of a port that holds a session. An event is
a retrain started from ACTIVE or a training attempt that times out. A port
can reach ACTIVE without a session when only IDLE flits have passed. Its
retrains from ACTIVE are neither counted nor recorded, like its timed-out
attempts. The
bucket adds one for every event and leaks one every ``retrain_leak`` cycles,
with the leak period counted from the port's reset. An event that arrives
while the count is already ``retrain_thresh`` or more fail-stops the port
instead, with ``REASON`` training timeout for a timed-out attempt and retrain
bucket for a retrain. With the defaults the fifth event within the leak time
fail-stops. Starting from an empty bucket, a port whose partner goes silent
while ACTIVE therefore retrains once, times out three attempts, and
fail-stops when the fourth attempt times out, unless the retrain bucket
leaks in between. Every event that does not fail-stop raises a retrain
record.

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

Clearing ``ENABLE`` stops, in the next cycle, a port that has not
fail-stopped. It sends nothing, its state reads DISABLED, and it keeps its
session, if any. The messages of every flit that was accepted before the
port stopped are still delivered, because the expected sequence number has
already moved past that flit and the host will not replay it. Their
responses wait until the port is ACTIVE again. A fail-stop cause that is already in the pipeline, from a
flit that arrived before ``ENABLE`` was cleared, still fail-stops the port
within the usual bound, and FAILED takes precedence over DISABLED. Setting
``ENABLE`` again starts a new attempt, which does not count as an event.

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
word state of a block is fixed at its marker word.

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

The scrub engine walks the lines of OWNED and CLEAN extents, one patrol read
every ``SCRUB_INTERVAL`` cycles while ``SCRUB_CTRL`` enables it. A corrected
patrol read or host read asks for a write-back of its line. The requests wait
in a queue of 16 lines, where a request for a line already queued merges with
it, and a request that finds the queue full is dropped and counted in
``SCRUB_DROPS``, so the queue never holds up a read. Each write-back takes one
of the 16 internal trackers and runs as a partial write with no byte enabled,
which writes the corrected line under the line lock. Its own read raises no
further write-back.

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
share a line.

Tracker pool
------------

Every request that reaches the tracker unit, an error request included, holds
a host tracker from the cycle it is taken until its response has been packed
into a flit. The block has 384 host trackers, shared by the four hosts, and 16
internal trackers that only carry scrub write-backs and are not part of the
rules below.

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

A port fail-stops within 64 cycles of the last beat of the offending flit at
its pins, whether or not ``ENABLE`` has been cleared in the meantime. It
stops transmitting, drops its queued requests and retires its requests. The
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
address sits in its low 33 bits.

Reset
-----

``i_rst_n`` resets the whole block. While it is low and in the cycle it
rises, no port accepts a transfer: ``o_tx_valid``, every AXI valid and
ready, and ``o_pready`` are low. ``i_rst_n`` must be asserted together with
the reset of the AXI interfaces of all four memory controllers, because the
write channel carries no ID and a write split by a reset cannot be matched
again. After reset the block writes every extent-table entry invalid, which
takes 2048 cycles, before any port trains. Registers can be read and
written during that time, and extent commands wait for it.

A port restart resets only that port's lanes, training, flit layer and
message logic. The extent tables, the owner table and other hosts are
untouched.

Latency
-------

Idle read latency is measured from the first beat of the request's flit at
the receive pins to the last beat of the data's flit at the transmit pins,
less the cycles from the AR handshake to the R handshake. The limit is 48
cycles.

Registers
---------

The registers are specified in the register map (``doc/registers.rst``),
and software reaches them through the register header ``sw/jpm_regs.h``.
