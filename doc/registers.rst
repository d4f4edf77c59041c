Jinan-PMC registers
===================

You configure the block and read its status through a 32-bit APB slave with
a 12-bit byte address. Every register is one aligned word. The C header
``sw/jpm_regs.h`` gives the same offsets, masks and shifts as the tables
below.

Bus behaviour
-------------

Every transfer, read or write, completes with exactly one wait state:
``PREADY`` is low in the first cycle of the access phase and high in the
second. A write takes effect at the end of the first access cycle. An
address that no table below lists answers ``PSLVERR`` with ``PRDATA`` zero,
and a write to it is dropped. A write to a read-only register, or to a
read-only field, is ignored without an error. Reserved bits read zero.
While ``i_rst_n`` is low and in the cycle it rises, ``PREADY`` stays low.
A transfer whose access phase is held across a reset is taken as if its
access phase began in the cycle ``i_rst_n`` rises, so a write held that way
takes effect at the end of that cycle.

Every register is reset by ``i_rst_n`` alone. A port restart touches none
of them except ``PRBS_ERRORS``, whose counts sit in the port's lanes. Counters are 32 bits wide, read-only, and wrap at 2^32, so you should
read a counter before and after the interval you want to measure.

Identification and status
-------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4A504D43
     - Reads "JPMC"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010001
     - 31:16 major, 15:0 minor
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``: the extent tables have been written invalid and the
       ports may train. 7:4 ``IRQ_HOST``, 8 ``IRQ_GLOBAL``: the interrupt
       outputs

``INIT_DONE`` rises 2,048 cycles after reset. Until then the ports do
not train and an extent command stays busy, but every register can be read
and written. Every port reads DISABLED meanwhile, from the cycle after the
one in which ``i_rst_n`` rises.

Extent commands
---------------

You write the arguments, then write the operation to ``EXT_CMD``. The
command runs against the values the argument registers hold in that cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x010
     - ``EXT_HOST``
     - RW
     - 0
     - 1:0 host
   * - 0x014
     - ``EXT_INDEX``
     - RW
     - 0
     - 10:0 index in the host's extent table
   * - 0x018
     - ``EXT_DEV``
     - RW
     - 0
     - 10:0 device extent
   * - 0x01C
     - ``EXT_RW``
     - RW
     - 0
     - 0 the mapping allows writes (MAP only)
   * - 0x020
     - ``EXT_CMD``
     - WO
     - 0
     - 1:0 ``OP``: 1 ZERO, 2 MAP, 3 UNMAP. Reads zero
   * - 0x024
     - ``EXT_STATUS``
     - RO
     - 0
     - 0 ``BUSY``. 2:1 ``RESULT``: 0 OK, 1 REFUSED, 2 BUSY. 5:4 ``OP`` of the
       last command written

Writing ``OP`` 1 to 3 while ``BUSY`` is low starts a command. ``BUSY`` is
then high and ``RESULT`` reads 2 until the command is done, when
``RESULT`` holds OK or REFUSED. A write of ``OP`` 0, or any write while
``BUSY`` is high, is ignored. You must poll ``BUSY`` before the next
command.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Arguments
     - Accepted when
     - Done when
   * - ZERO
     - ``EXT_DEV``
     - The extent is DIRTY
     - The extent is ZEROING and handed to the zero-fill
   * - MAP
     - all four
     - The extent is CLEAN and entry ``EXT_INDEX`` of host ``EXT_HOST`` is
       invalid
     - The entry is written and the extent is OWNED
   * - UNMAP
     - ``EXT_HOST``, ``EXT_INDEX``, ``EXT_DEV``
     - The extent is OWNED by that host at that index
     - The entry is invalid and the extent is DRAINING

A command that is not accepted is done with REFUSED and changes nothing.
ZERO and UNMAP end with the extent still on its way to CLEAN, so you poll
``EXT_STATE`` for CLEAN before you map it again. Each host has at most one
extent draining. An UNMAP for a host whose previous UNMAP has not yet
drained stays busy until that drain has ended, and so does every command
behind it.

A MAP or UNMAP stops the host's translation for a few cycles, waits until
every request already in translation has left it, and then applies. Every
request of that host that arrived earlier is translated with the old
mapping, and every later one with the new mapping. A request arrives when it
leaves the port's ingress queue for translation, so requests still queued
when the command applies take the new mapping.

To give device extent ``x`` to entry ``i`` of host ``h``:

1. Write ``x`` to ``EXT_DEV`` and 1 to ``EXT_CMD`` (ZERO), unless the extent
   is already CLEAN, and poll ``EXT_STATUS`` until ``BUSY`` is low.
2. Write ``x`` to ``EXT_QUERY`` and poll ``EXT_STATE`` until ``STATE`` reads
   CLEAN.
3. Write ``h``, ``i`` and the rights to ``EXT_HOST``, ``EXT_INDEX`` and
   ``EXT_RW``, write 2 to ``EXT_CMD`` (MAP), and poll ``EXT_STATUS`` until
   ``BUSY`` is low. ``RESULT`` must read OK.

To take it back, write 3 to ``EXT_CMD`` (UNMAP) with the same arguments.
The extent then reads DRAINING until every earlier request of the host has
retired, ZEROING while it is zero-filled, and CLEAN after that.

Extent state query
------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x028
     - ``EXT_QUERY``
     - RW
     - 0
     - 10:0 device extent to look up
   * - 0x02C
     - ``EXT_STATE``
     - RO
     - 0
     - 2:0 ``STATE``: 0 DIRTY, 1 ZEROING, 2 CLEAN, 3 OWNED, 4 DRAINING. 5:4
       ``HOST``, 18:8 ``INDEX``, 20 ``RW``

``EXT_STATE`` shows the owner-table entry of the extent in ``EXT_QUERY``.
It is current in any transfer after the one that writes ``EXT_QUERY``.
``HOST``, ``INDEX`` and ``RW`` are meaningful in OWNED and DRAINING.

Memory and tracker settings
---------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - ``ARB_WEIGHT``
     - RW
     - 0x00044444
     - 4-bit weight of source ``s`` in bits ``4s+3:4s``. Sources 0 to 3 are
       the hosts, 4 is the scrub engine
   * - 0x044
     - ``TRK_TIMEOUT``
     - RW
     - 64
     - 15:0 memory timeout of a host tracker, in ticks of 256 cycles. 0 turns
       it off
   * - 0x048
     - ``STARVE_LIMIT``
     - RW
     - 64
     - 15:0 limit on a response waiting to be packed, for host credits or
       for room in the flit layer, in ticks of 256 cycles. 0 turns it off

Each AXI port serves the sources in rounds, a source up to its weight a round
and a weight of 0 counting as 1, so sources with requests waiting share the
port in proportion to their weights.

Link settings
-------------

These apply to all four ports. The defaults are those of the interface
specification.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x050
     - ``REPLAY_TIMEOUT``
     - RW
     - 512
     - 15:0 cycles
   * - 0x054
     - ``BUCKET_LEAK``
     - RW
     - 256
     - 15:0 cycles per leak of the error bucket
   * - 0x058
     - ``BUCKET_THRESH``
     - RW
     - 8
     - 7:0
   * - 0x05C
     - ``RETRAIN_LEAK``
     - RW
     - 1,048,576
     - 23:0 cycles per leak of the retrain bucket
   * - 0x060
     - ``RETRAIN_THRESH``
     - RW
     - 4
     - 7:0
   * - 0x064
     - ``TRAIN_TIMEOUT``
     - RW
     - 16,384
     - 15:0 cycles per training attempt. 0 turns the timeout off, and
       other values must be 4,096 or more
   * - 0x068
     - ``SILENCE_TIMEOUT``
     - RW
     - 1,024
     - 15:0 cycles without an arriving flit before an ACTIVE port retrains.
       0 turns it off

Scrub engine
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - ``SCRUB_CTRL``
     - RW
     - 0
     - 0 ``ENABLE`` the patrol
   * - 0x084
     - ``SCRUB_INTERVAL``
     - RW
     - 1024
     - 15:0 cycles between patrol reads
   * - 0x088
     - ``SCRUB_PATROLS``
     - RO
     - 0
     - Patrol reads issued
   * - 0x08C
     - ``SCRUB_WRITEBACKS``
     - RO
     - 0
     - Write-backs handed to a tracker
   * - 0x090
     - ``SCRUB_DROPS``
     - RO
     - 0
     - Write-back requests dropped because the queue was full or the
       extent was no longer OWNED or CLEAN (or SHARED, in a block that
       implements shared extents)

Internal memory errors
----------------------

Each counter adds one for every read of one of its memories that corrects
a single-bit error, including reads of several memories in the same cycle.
How often each memory reads a word, and the outcome of a double-bit error,
are given in the interface specification, under Errors and containment.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Memories
   * - 0x0A0
     - ``SRAM_SEC_DEC``
     - RO
     - 0
     - Extent tables
   * - 0x0A4
     - ``SRAM_SEC_MEM``
     - RO
     - 0
     - Read return buffers
   * - 0x0A8
     - ``SRAM_SEC_PORT``
     - RO
     - 0
     - Replay and write data buffers of all four ports
   * - 0x0AC
     - ``SRAM_SEC_INGRESS``
     - RO
     - 0
     - Ingress queues of all four ports
   * - 0x0B0
     - ``SRAM_SEC_RSP``
     - RO
     - 0
     - Read and write response tables of the four memory managers

Host ports
----------

Port ``p`` (0 to 3) has a block of registers at ``0x100 + 0x40p``. The
offsets below are within that block.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``PORT_STATUS``
     - RO
     - 
     - 3:0 ``STATE``, 7:4 ``REASON``, 8 ``X4``, 9 ``X4_UPPER``, 10
       ``SKIP_VALID``, 15:12 ``SKIP_LANE``, 24:16 ``BAD_LANES``, 25
       ``SESSION``
   * - 0x04
     - ``PORT_CTRL``
     - RW
     - 0x1
     - 0 ``ENABLE``: the port may train. 1 ``RESTART``: write 1 to request
       a restart, reads zero
   * - 0x08
     - ``PORT_RESTART``
     - RO
     - 0
     - 1:0 ``RESULT`` of the last request: 0 none, 1 accepted, 2 refused.
       4 ``NOT_FAILED``, 5 ``HOST_BUSY``, 6 ``RRB_HELD``: why it was
       refused
   * - 0x0C
     - ``TRAIN_ATTEMPTS``
     - RO
     - 0
     - Training attempts started, counting every entry into TRAIN
   * - 0x10
     - ``CRC1_ERRORS``
     - RO
     - 0
     - Received flits whose CRC1 failed
   * - 0x14
     - ``CRC2_ERRORS``
     - RO
     - 0
     - Received DATA flits whose CRC2 failed
   * - 0x18
     - ``IDLE_CRC_ERRORS``
     - RO
     - 0
     - Received IDLE flits whose CRC2 failed
   * - 0x1C
     - ``NAKS_SENT``
     - RO
     - 0
     - Headers sent with status ERROR
   * - 0x20
     - ``REPLAYS``
     - RO
     - 0
     - Replays started
   * - 0x24
     - ``RETRAINS``
     - RO
     - 0
     - Retrains started from ACTIVE
   * - 0x28
     - ``FAIL_STOPS``
     - RO
     - 0
     - Fail-stops
   * - 0x2C to 0x3C
     - ``PRBS_ERRORS0`` to ``PRBS_ERRORS4``
     - RO
     - 0
     - PRBS errors per physical lane, 16 bits each and holding at 0xFFFF.
       While the port trains, from TRAIN until the partner's GO block
       arrives, each counts the PRBS words of its lane that differ from the
       expected word once the lanes are deskewed, and every PRBS word of a
       lane that has not locked once another lane holds the block position.
       The lanes and words left out from the step to CONFIG are given in
       the interface specification (Lanes and training).
       After the partner's GO block has arrived, counting starts again only
       when a retrain or a timed-out attempt has ended its six-cycle receive
       drain. Nothing counts in GO, ACTIVE, DISABLED or FAILED. Register ``k`` holds lane
       ``2k`` in bits 15:0 and lane ``2k + 1`` in bits 31:16, so lane 8 is in
       bits 15:0 of ``PRBS_ERRORS4``. A port restart clears them

.. list-table:: ``PORT_STATUS`` codes
   :header-rows: 1

   * - Value
     - ``STATE``
     - ``REASON``
   * - 0
     - RESET
     - none
   * - 1
     - TRAIN
     - bad lanes
   * - 2
     - MAP
     - retrain bucket
   * - 3
     - CONFIG
     - training timeout
   * - 4
     - READY
     - malformed flit
   * - 5
     - GO
     - credits
   * - 6
     - ACTIVE
     - live tag
   * - 7
     - RETRAIN
     - starved
   * - 8
     - FAILED
     - replay buffer ECC
   * - 9
     - DISABLED
     - sequence number
   * - 10
     - 
     - session
   * - 11
     - 
     - ingress queue ECC

A read of ``PORT_STATUS`` returns the port's state in its first access
cycle. ``SKIP_LANE`` is the physical lane left out of the steering and
``BAD_LANES`` has one bit per physical lane. After a reset of the port,
``SKIP_VALID`` is low until a MAP chooses a width, and ``SKIP_LANE`` reads 8
after a MAP that found no bad lane. ``SESSION`` is high while the
port holds link-layer state.

``ENABLE`` is set after reset, so every port trains as soon as
``INIT_DONE`` rises and keeps training until its partner answers. A port
without a session never fails for want of a partner, and
``TRAIN_ATTEMPTS`` shows it trying while nothing answers, one attempt every
``TRAIN_TIMEOUT + 1`` cycles when ``TRAIN_TIMEOUT`` is not zero. Clear ``ENABLE`` to stop a port, and set it
to start again. Clearing it has no effect on a port whose ``STATE`` is
FAILED, which only a restart leaves, and a fail-stop cause already in the
pipeline when you clear it still takes the port to FAILED. A write of 0
leaves ``ENABLE`` set, and it reads back 1, while the host is a member of a
shared extent or a MAP with ``SHARED`` of the host is busy, unless
``STATE`` is FAILED (see Shared extents).

A write of 0x2 to ``PORT_CTRL`` requests a restart and clears ``ENABLE`` in
the same write. If the restart is accepted, the port comes out of its reset
into DISABLED and stays there until you set ``ENABLE``.

A restart is accepted only when ``STATE`` is FAILED and the host holds no
tracker and no read return buffer slot. The port is then held in reset for
four cycles and trains afresh. Otherwise the request is refused, nothing
happens, and the reason bits say which conditions failed. Because the
retiring trackers may take up to the memory timeout, you should poll until
a restart is accepted.

Error-record queues
-------------------

Each host has a queue of 16 records, fed by its port, its translation and
its trackers. The global queue, also 16 deep, is fed by the four memory
managers and the scrub engine. Queue ``q`` (0 to 3 for the hosts, 4 for
the global queue) has a block at ``0x200 + 0x20q``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``ERRQ_STATUS``
     - RO, W1C
     - 0
     - 4:0 ``COUNT`` of records held. 8 ``OVERFLOW``: a record was dropped.
       31:16 ``DROPS``, records dropped, saturating. Write 1 to bit 8 to
       clear ``OVERFLOW`` and ``DROPS``
   * - 0x04
     - ``ERRQ_CTRL``
     - RW
     - 0
     - 0 ``IRQ_EN``
   * - 0x08
     - ``ERRQ_REC0``
     - RO
     - 0
     - 31:0 address bits 31:0 of the oldest record
   * - 0x0C
     - ``ERRQ_REC1``
     - RO, pops
     - 0
     - 7:0 address bits 39:32, 15:8 ``TAG``, 20:16 ``CODE``, 31 ``VALID``.
       Reading it removes the oldest record

You read ``ERRQ_REC0`` first and ``ERRQ_REC1`` last. Both read zero when
the queue is empty, and a read of ``ERRQ_REC1`` from an empty queue removes
nothing. When several sources raise a record in one cycle, they enter the
queue in the order port, translation, trackers, then code 15 for a host
queue, and memory managers 0 to 3, scrub, then code 15 for the global
queue. A record that finds the queue full is dropped and counted.

A memory manager holds up to 8 records, the one it passes on in a cycle
included, and passes on one a cycle. The records it raises in one cycle leave
it in the order read response, write response, read return buffer, write data
buffer. A record that finds the manager's 8 places taken is dropped and
counted in the global queue's ``DROPS`` and ``OVERFLOW``, as if it had found
the global queue full.

The interrupt of a queue (``o_irq_host[q]`` or ``o_irq_global``) is high
while ``IRQ_EN`` is set and the queue holds a record. It follows a change
of either with a latency of one cycle.

.. list-table:: Record codes
   :header-rows: 1

   * - ``CODE``
     - Meaning
     - Address
   * - 1
     - Host extent index out of range
     - Host line address
   * - 2
     - Host extent entry invalid
     - Host line address
   * - 3
     - Write to a read-only extent
     - Host line address
   * - 4
     - Device extent not owned by the host at that index
     - Host line address
   * - 5
     - Extent-table double-bit error, entry written invalid
     - Host line address
   * - 6
     - Memory timeout
     - Device line address
   * - 7
     - AXI error response
     - Device line address
   * - 8
     - Corrected memory read
     - Device line address
   * - 9
     - Uncorrectable memory read or poison
     - Device line address
   * - 10
     - Write data buffer double-bit error
     - Device line address
   * - 11
     - Port fail-stop
     - ``REASON`` in bits 3:0
   * - 12
     - Lanes marked bad in MAP
     - Bad lanes in bits 8:0
   * - 13
     - Retrain, or a timed-out training attempt
     - Cause in bits 3:0: 1 error bucket, 2 CRC1 run, 3 training timeout,
       4 receive silence
   * - 14
     - Scrub write-back dropped because its queue was full
     - Device line address
   * - 15
     - Internal memory single-bit error
     - Memories that corrected, in the table below
   * - 16
     - Response table double-bit error
     - Slot in bits 6:0, 0 read or 1 write table in bit 7, AXI port in
       bits 9:8
   * - 17
     - Read return buffer double-bit error
     - Slot in bits 6:0, AXI port in bits 9:8

``TAG`` holds the host tag where a record of a host queue belongs to a
request, and zero otherwise. Code 6 goes to the host's queue with the host
tag. Codes 7 to 10, 16 and 17 go to the global queue, because the memory
managers raise them and hold no host tag. Their ``TAG`` is zero, except for
code 8, whose ``TAG`` holds the corrected device (0 to 9). Code 13 names one
cause. When causes meet in one cycle the error bucket comes first, then the
CRC1 run, then silence. Every retrain and every timed-out attempt of a port
that holds a session raises code 13, except the event that fail-stops the
port, which raises code 11 instead. A port without a session raises code 13
only for the first timed-out attempt after its reset that locked a lane, and
never for a timeout that ends its wait for the MAP block after three bad
lanes. A port with a session raises code 12 whenever MAP finds a bad lane,
before any code 11 that the bad lanes cause. A port without a session raises
code 12 only when the set of bad lanes differs from the one in its last code
12, and a reset of the port or the start of a session clears that memory. A
double-bit error that the background sweep of an extent table finds raises
code 5 with tag zero and the first host line address of that entry.

A queue takes one code 15 in each cycle in which one or more of its
memories correct a word. Host queue ``h`` takes it for the replay buffer,
write data buffer and ingress queue of port ``h`` and for the extent table
of host ``h``. The global queue takes it for the read return buffers and
response tables of the four memory managers. The address has one bit per
memory that corrected in that cycle.

.. list-table:: Code 15 address bits
   :header-rows: 1

   * - Queue
     - Bit
     - Memory
   * - Host ``h``
     - 0
     - Extent table of host ``h``
   * - Host ``h``
     - 1
     - Replay buffer of port ``h``
   * - Host ``h``
     - 2
     - Write data buffer of port ``h``
   * - Host ``h``
     - 3
     - Ingress queue of port ``h``
   * - Global
     - ``p``, 0 to 3
     - Read return buffer of AXI port ``p``
   * - Global
     - ``4 + p``
     - Read response table of AXI port ``p``
   * - Global
     - ``8 + p``
     - Write response table of AXI port ``p``

Shared extents
--------------

The fields and registers of this section serve shared extents, which the
interface specification describes under Shared extents. A block that
implements them reads a minor version of 1 or more in ``VERSION``, as this
version does. A block of minor version 0 does not decode the registers below,
so an access to one answers ``PSLVERR``, its new fields of existing registers
read zero, and it runs a MAP with ``SHARED`` set as a private MAP. You must
therefore check ``VERSION`` before you map a shared extent.

.. list-table:: Fields added to existing registers
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``EXT_CMD``
     - 2
     - ``SHARED``
     - With ``OP`` MAP, map the host as a member of a shared extent. Other
       operations ignore it
   * - ``EXT_STATUS``
     - 6
     - ``SHARED``
     - ``SHARED`` of the last command written
   * - ``EXT_STATE``
     - 2:0
     - ``STATE``
     - 5 SHARED
   * - ``EXT_STATE``
     - 27:24
     - ``MEMBERS``
     - Member mask of a SHARED extent, one bit per host
   * - ``EXT_STATE``
     - 31:28
     - ``LEAVING``
     - Members of a SHARED extent that are LEAVING
   * - ``PORT_STATUS``
     - 7:4
     - ``REASON``
     - 12 snoop id, 13 snoop data, 14 snoop timeout
   * - ``PORT_RESTART``
     - 7
     - ``COH_BUSY``
     - The restart was refused because a sweep of the host waits or runs,
       or its write data buffer holds snoop data not yet written

``HOST``, ``INDEX`` and ``RW`` of ``EXT_STATE`` read zero in SHARED.

.. list-table:: Registers added
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x030 to 0x03C
     - ``EXT_MEMBER0`` to ``EXT_MEMBER3``
     - RO
     - 0
     - Member ``h`` of the extent in ``EXT_QUERY``, in register ``h``: 0
       ``MEMBER``, 1 ``LEAVING``, 2 ``RW``, 18:8 ``INDEX``, the host
       extent index
   * - 0x04C
     - ``SNOOP_TIMEOUT``
     - RW
     - 16
     - 15:0 limit on an unanswered snoop, in ticks of 256 cycles. 0 turns
       it off
   * - 0x0B4
     - ``SRAM_SEC_FILTER``
     - RO
     - 0
     - Single-bit corrections in the snoop filter slices
   * - 0x0C0
     - ``COH_STATUS``
     - RO
     - 0
     - 6:0 ``SHARED_ENTRIES``, entries of the shared-extent table in use.
       8 ``LOST``: coherence was lost after a filter double-bit error. 9
       ``CLEARING``: the filter is being written invalid
   * - 0x0C4
     - ``COH_EVICTIONS``
     - RO
     - 0
     - Eviction trackers taken
   * - 0x0C8
     - ``COH_POISONS``
     - RO
     - 0
     - Lines written poisoned because their E holder's port fail-stopped

``EXT_MEMBERh`` is current in any transfer after the one that writes
``EXT_QUERY``, and reads zero unless the extent is SHARED and host ``h`` is
in its member mask. A ``SNOOP_TIMEOUT`` of 0 lets a member that never
answers hold the lines it holds for good, so you should keep it nonzero.

After reset the filter is written invalid within the 2,048 cycles before
``INIT_DONE`` rises, and ``CLEARING`` reads 1 while that runs.

Host ``h`` (0 to 3) also has a block of coherence registers at ``0x300 +
0x10h``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0
     - ``COH_HOST_STATUS``
     - RO
     - 0
     - 5:0 ``SNOOPS``, snoops of the host outstanding. 15:8
       ``SNOOP_LIMIT``, the class-C limit that the host granted at its last
       bring-up, 1 to 128, or 0 before the first. 16 ``SWEEP``: a sweep of
       the host waits or runs. Sweeps run one at a time, so a host's sweep
       can wait behind another host's. While ``LOST`` reads 1 no sweep is
       queued, and one that waited is dropped. 17 ``SNOOP_DATA``: its write data buffer holds
       snoop data not yet written
   * - 0x4
     - ``COH_SNOOPS``
     - RO
     - 0
     - BI_SNP messages sent to the host
   * - 0x8
     - ``COH_SNOOP_DATA``
     - RO
     - 0
     - BI_RSP_DATA messages taken from the host
   * - 0xC
     - ``COH_STALE_WBS``
     - RO
     - 0
     - WB messages of the host dropped as stale

.. list-table:: Commands on shared extents
   :header-rows: 1

   * - Command
     - Arguments
     - Accepted when
     - Done when
   * - MAP with ``SHARED``
     - all four
     - Entry ``EXT_INDEX`` of host ``EXT_HOST`` is invalid, and either the
       extent is CLEAN and a shared-extent table entry is free, or the
       extent is SHARED and the host is not in its member mask, and
       ``LOST`` and ``CLEARING`` of ``COH_STATUS`` read 0, and ``ENABLE``
       of the host's ``PORT_CTRL`` reads 1
     - The entry is written, the extent is SHARED and the host is a member
   * - UNMAP of a member
     - ``EXT_HOST``, ``EXT_INDEX``, ``EXT_DEV``
     - The extent is SHARED and the host is a member at that index that is
       not LEAVING
     - The member is LEAVING

To share device extent ``x`` between hosts, zero it and poll for CLEAN as
for a private extent. Then, for each host ``h`` with entry ``i``, write
``h``, ``i`` and the rights to ``EXT_HOST``, ``EXT_INDEX`` and ``EXT_RW``,
write 0x6 to ``EXT_CMD`` (MAP with ``SHARED``), and poll ``EXT_STATUS``
until ``BUSY`` is low. ``RESULT`` must read OK.

To take a member out, write 3 to ``EXT_CMD`` (UNMAP) with its arguments.
The command is done once the member is LEAVING, and ``LEAVING`` of
``EXT_MEMBERh`` then reads 1 until the member's leave has
ended, when ``MEMBER`` reads 0. You can clear ``ENABLE`` of the host's port
once it is a member of no shared extent. After the last member has left, the extent
reads ZEROING while it is zero-filled and CLEAN after that. A host's next
UNMAP stays busy until its leave has ended.

Shared extents add three record codes. Code 3 is also raised for an RD_OWN
or WB of a read-only member, code 4 also for a WB of a LEAVING member once
its leave has settled (Shared extents, Membership), code 5 also when a member's
extent-table entry is rebuilt from the shared-extent table instead of
written invalid, and code 15 of the global queue has one bit for each
filter slice. Code 20 is raised only while ``LOST`` reads 0, so it names
the double-bit errors that lost coherence and no later one.

.. list-table:: Record codes added
   :header-rows: 1

   * - ``CODE``
     - Meaning
     - Queue
     - Address
   * - 18
     - Request of a LEAVING member other than WB
     - Host
     - Host line address
   * - 19
     - Line written poisoned because its E holder's port fail-stopped
     - Global
     - Device line address
   * - 20
     - Snoop filter double-bit error, coherence lost
     - Global
     - Set in bits 8:0, slice in bits 11:10

.. list-table:: Code 15 address bits added
   :header-rows: 1

   * - Queue
     - Bit
     - Memory
   * - Global
     - ``12 + p``, 0 to 3
     - Snoop filter slice ``p``

Translation raises code 18 in the host's queue with the host tag. The
filter slices raise code 20 and the tracker unit raises code 19, both in the
global queue with tag zero. An AXI error of an eviction or sweep tracker
raises code 7 in its memory manager, as for any tracker. The records of the
slices and of the tracker unit enter the global queue after those of the
scrub engine and before code 15, those of the slices first, slice 0 first,
and those of the tracker unit last. The tracker unit passes on one of them a cycle and holds
up to 8 more, and a record that finds those 8 places taken is dropped and
counted as for a memory manager. The interrupts follow the queues as
before, so shared extents add no interrupt output.
