Replay protocol model
=====================

The go-back-N replay of the flit layer is checked with a Murphi model,
``model/replay.m``, which rumur turns into a checker. The model holds one
transmitter and one receiver joined by two channels, one for flits and one for
acks, and it follows the rules of the interface specification, section
"Reliable delivery", message by message. A message that a state does not
expect stops the run with an error.

You run it with ``make model``, which checks every model in ``model/`` with a
five-minute limit. The replay model takes under a minute.

How the model works
-------------------

The transmitter keeps its ack pointer ``A``, transmit pointer ``T`` and tail
as absolute counts, and puts only their sequence numbers (modulo 8) into
messages, so every window and wrap comparison is made on sequence numbers as
in the RTL. Each DATA flit also carries its absolute index, which only the
checks read. The receiver keeps ``E``, its discard mode and a pending ERROR.
It sends an ack of ``E - 1`` with status ERROR, IGNORED or GOOD at any time,
and a pending ERROR is cleared when a header carries it.

Both channels are FIFOs, so they delay but never reorder. A fault is chosen
when a message is sent:

.. list-table::
   :header-rows: 1

   * - Fault
     - Effect at the receiver
   * - CRC1 failure of a DATA flit
     - Lost DATA flit
   * - CRC2 failure of a DATA flit
     - Good header, bad body
   * - CRC1 failure of an IDLE flit
     - Seen as a lost DATA flit
   * - Lost reverse header
     - The ack and its status never arrive

The replay timeout is a rule that can fire at any time while flits are
unacknowledged, which covers every setting of the timer.

The model starts in one of two modes. In the full mode up to two faults of any
kind occur and the timeout is on. In the single mode one fault on the flit
channel occurs and the timeout is off, which checks that one lost or damaged
flit is recovered through ERROR alone.

.. list-table:: Sizes
   :header-rows: 1

   * - Quantity
     - Model
     - Chip
   * - Sequence number
     - 3 bits
     - 8 bits
   * - Unacknowledged DATA flits
     - 3
     - 64
   * - Duplicate range, ``E - seq``
     - 1 to 3
     - 1 to 64
   * - Gap range, ``seq - E``
     - 1 to 2
     - 1 to 63
   * - Flits sent
     - 12, one wrap
     - unbounded
   * - Flits or acks in flight
     - 3 each way
     - about 10 each way at the PHY latency

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - A delivered flit is the next one in order
     - Assertion
   * - A flit discarded as a duplicate was delivered before
     - Assertion
   * - No DATA flit arrives outside the duplicate and gap ranges
     - Assertion
   * - No ack arrives outside ``A - 1`` to ``tail - 1``
     - Assertion
   * - ``A <= T <= tail`` and ``tail - A <= 3``
     - Invariant
   * - ``A <= E <= tail``
     - Invariant
   * - From every state, every flit can still be delivered and acknowledged
     - Liveness

The liveness property is checked from every reachable state, so it rules out
deadlock and any state in which recovery needs a rule that is switched off.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Result
   * - ``replay.m`` as shipped
     - 2,414,043
     - No error, in under a minute
   * - ``NARROW_ACCEPT`` set, acks accepted from ``A`` only
     - 2,408,109
     - Liveness fails in the single mode
   * - Single mode with one lost reverse header added
     - 2,578,470
     - Liveness fails when the lost header is the ERROR

The second run is the narrow ack window. The transmitter has flits 7 and 8
on the way, the receiver has delivered flit 6, and its GOOD(6) moves ``A``
to 7. Flit 7 then fails CRC2 and the receiver sends ERROR(6), which names
``A - 1``. Under the narrow rule it is ignored, the transmitter fills its
window with new flits that the receiver discards, and without the timeout
nothing moves again. With the window from ``A - 1`` the ERROR rewinds ``T``
to 7 and the run completes. The same trace with a CRC1 failure of flit 7
fails in the same way.

The third run shows that a lost ERROR cannot be recovered without the
timeout. The receiver sends ERROR once and then IGNORED until the expected
flit arrives, and IGNORED never rewinds the transmitter, so only the timeout
brings ``T`` back to ``A``. This takes two faults, a damaged flit and then the
loss of the one header that carries ERROR. Every single fault recovers
without the timeout.

Decisions
---------

These rules were settled while writing the model and are what the RTL
implements:

* An ack is accepted from ``A - 1`` to ``tail - 1``. When it names a flit at
  or beyond ``T``, ``T`` moves up to the new ``A``, because flits the receiver
  already has need not be sent again.
* ERROR stays requested until a header carries it. A second error event while
  one is pending merges with it. An event in the cycle that the pending ERROR
  is sent requests one more ERROR, which costs at most one extra replay.
* A duplicate whose CRC2 fails is an error outside discard mode, as the table
  of the specification reads. It costs a replay and never loses a flit.
* The replay timeout must stay enabled in service. A ``replay_timeout`` of
  zero turns it off, which the tests use to prove that a single fault
  recovers through ERROR alone.

Tests from the counterexamples
------------------------------

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
     - Check
   * - Narrow ack window, CRC1 loss after GOOD
     - ``link_model_lost_flit``
     - Timeout off, recovery within three cable flights plus 24 cycles
   * - Narrow ack window, CRC2 failure after GOOD
     - ``link_finding7``
     - The same, and the ERROR named ``A - 1`` when it arrived
   * - Lost ERROR
     - ``link_model_lost_error``
     - Recovery only after the replay timeout, and soon after it

A copy of the transmitter whose ack window starts at ``A`` fails the first two
tests on the watchdog and still passes ``link_noisy_s1``, where the timeout
recovers it.

What the model leaves out
-------------------------

The model has no credits, message contents, IDLE payloads or CRC arithmetic,
because none of them changes the order of delivery. Retraining and the resume
of a session, the x4 width and fail-stop are left to the link testbench. The
model bounds faults at two per run and sends 12 flits, so long error bursts
are covered only by the random tests of ``dv/unit/link``.
