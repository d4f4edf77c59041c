Replay protocol model
=====================

The go-back-N replay of the flit layer is checked with a Murphi model,
``model/replay.m``, which rumur turns into a checker. The model holds one
transmitter and one receiver joined by two channels, one for flits and one for
acks, and it follows the rules of the interface specification, section
"Reliable delivery", message by message. A message that a state does not
expect stops the run with an error.

You run it with ``make model``, which checks every model in ``model/`` with a
five-minute limit. The replay model takes about a minute.

How the model works
-------------------

The transmitter keeps its ack pointer ``A``, transmit pointer ``T`` and tail
as absolute counts, and puts only their sequence numbers (modulo 8) into
messages, so every window and wrap comparison is made on sequence numbers as
in the RTL. Each DATA flit also carries its absolute index, which only the
checks read. The transmitter also records whether an IGNORED has rewound it
since ``A`` last moved. The receiver keeps ``E``, its discard mode and a
pending ERROR. It sends an ack of ``E - 1`` with status ERROR, IGNORED or
GOOD at any time, and a pending ERROR is cleared when a header carries it.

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

The replay timeout is a rule of its own that can fire at any time while flits
are unacknowledged, which covers every setting of the timer. The constant
``TIMEOUT`` removes it.

The model starts in one of two modes:

.. list-table::
   :header-rows: 1

   * - Mode
     - Faults
     - Replay timeout
   * - Full
     - Up to two of any kind
     - On
   * - Single
     - One on the flit channel and one lost reverse header
     - Off

The single mode checks that recovery needs no timeout when one flit is lost
or damaged, when one ack header is lost, or when both happen and the lost
header is the one that carries the ERROR.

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
In the single mode that rule is the replay timeout.

Results
-------

Each run changes one constant of ``replay.m`` from its shipped value.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Result
   * - ``replay.m`` as shipped
     - 2,906,274
     - No error, in 60 s
   * - ``IGNORED_REWIND`` off
     - 2,443,237
     - Liveness fails in the single mode when the lost header is the ERROR
   * - ``TIMEOUT`` off
     - 577,649
     - Liveness fails in the full mode when a flit and its replay are lost
   * - ``NARROW_ACCEPT`` on, acks accepted from ``A`` only
     - 2,472,462
     - Liveness fails in the single mode
   * - ``ERROR_SPENDS_IGNORED`` off
     - 2,957,669
     - No error, but every error replays twice

The three runs with a switch changed from the shipped value to a failing
one were made while ``ERROR_SPENDS_IGNORED`` was still off, and were not
repeated after it became the default.

The second run is the lost ERROR. A DATA flit fails CRC2, the receiver sends
ERROR once and the header that carries it is lost. From then on the receiver
sends IGNORED until the expected flit arrives, and without the rewind on
IGNORED only the timeout would bring ``T`` back to ``A``. This was the one
single fault that needed the timeout, and the rewind on the first IGNORED at
each position of ``A`` removes it. The rewind is limited to one for each
position of ``A`` because the receiver repeats IGNORED on every header while
it discards. Rewinding on each of them would resend the flit at ``A`` on
every header for a whole round trip.

The third run shows that the timeout is still needed in service. A DATA flit
is lost and the receiver's ERROR rewinds ``T``, but the replayed flit is lost
too. The receiver is already discarding, so it sends no second ERROR, and the
IGNORED rewind of this position of ``A`` has been used up.

The fourth run is the narrow ack window. The receiver has delivered flit 1,
and its GOOD(1) moves ``A`` to 2. Flit 2 then fails CRC2 and the receiver
sends ERROR(1), which names ``A - 1``. Under the narrow rule it is ignored, as
are the IGNORED(1) headers after it, and without the timeout nothing moves
again. With the window from ``A - 1`` the ERROR rewinds ``T`` to 2 and the run
completes.

Decisions
---------

These rules were settled while writing the model and are what the RTL
implements:

* An ack is accepted from ``A - 1`` to ``tail - 1``. When it names a flit at
  or beyond ``T``, ``T`` moves up to the new ``A``, because flits the receiver
  already has need not be sent again.
* An accepted ERROR always sets ``T = A``. An accepted IGNORED sets ``T = A``
  only if no IGNORED has done so since ``A`` last moved. An IGNORED that moves
  ``A`` counts as the first at the new position and rewinds.
* ERROR stays requested until a header carries it. A second error event while
  one is pending merges with it. An event in the cycle that the pending ERROR
  is sent requests one more ERROR, which costs at most one extra replay.
* A duplicate whose CRC2 fails is an error outside discard mode, as the table
  of the specification reads. It costs a replay and never loses a flit.
* The replay timeout must stay enabled in service, because two faults in a
  row still need it. A ``replay_timeout`` of zero turns it off, which the
  tests use to prove that single faults recover without it.

An ERROR is normally followed one header later by the first IGNORED at the
same ``A``. If that IGNORED rewound again, each error would start two
replays about one flit apart and resend the flit at ``A`` once more. An
accepted ERROR therefore uses up the IGNORED rewind of its position of
``A``, which the ``ERROR_SPENDS_IGNORED`` switch models and which is now
its default. The model finds no error with it.

Tests from the counterexamples
------------------------------

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
     - Check
   * - Narrow ack window, CRC1 loss after GOOD
     - ``flit_model_lost_flit``
     - Timeout off, recovery within three cable flights plus 24 cycles
   * - Narrow ack window, CRC2 failure after GOOD
     - ``flit_finding7``
     - The same, and the ERROR named ``A - 1`` when it arrived
   * - Lost ERROR
     - ``flit_lost_error``
     - Timeout off, no ERROR reaches the transmitter, recovery within the
       same limit
   * - Lost ERROR
     - ``flit_model_lost_error``
     - The same with the timeout at 300 cycles, which must not fire

A transmitter without the rewind on IGNORED fails ``flit_lost_error`` on the
watchdog and ``flit_model_lost_error`` on its timeout. A copy whose ack window
starts at ``A`` fails ``flit_model_lost_flit`` and ``flit_finding7`` on the
watchdog and still passes ``flit_noisy_s1``, where the timeout recovers it.

What the model leaves out
-------------------------

The model has no credits, message contents, IDLE payloads or CRC arithmetic,
because none of them changes the order of delivery. Retraining and the resume
of a session, the x4 width and fail-stop are left to the link testbench. The
model bounds faults at two per run and sends 12 flits, so long error bursts
are covered only by the random tests of ``dv/unit/link``.
