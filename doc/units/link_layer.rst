===============
7.3 Link layers
===============

The transmit link layer (``snz_link_tx``) turns each flit cycle into one flit,
numbers data flits, keeps them in the retry buffer and appends the CRC. The
receive link layer (``snz_link_rx``) checks the CRC and the sequence number
of every arriving flit and passes each data flit to the unpacker once, in
order. Both use the same three-stage CRC module (``snz_crc32``). The flit
format is given in section 3.

7.3.1 CRC pipeline
==================

The CRC covers flit bits 0 to 2015. Because that length is fixed, the CRC is
a linear function of the covered bits plus the CRC of the all-zero vector, so
each CRC bit is the parity of the covered bits selected by one row of a
constant 32 by 2016 matrix. The matrix and the zero-vector CRC are held in
``snz_crc32_table_pkg``, which ``scripts/gen_crc32_table.py`` generates from
the reflected polynomial 0xEDB88320. The script checks the table against
Python's ``zlib.crc32`` on 2006 vectors (all zeros, all ones, four single bits
and 2000 random vectors) before it writes the package, and it is run again
after any change to the covered width:

.. code-block:: sh

   python3 scripts/gen_crc32_table.py

The module splits the work into three registered stages, listed in the table
below.

=====  ==========================================================  =========
Stage  Function                                                    Registers
=====  ==========================================================  =========
1      Parity of each 252-bit chunk under each matrix row          8 x 32
2      XOR of the chunk results into two halves                    2 x 32
3      XOR of the halves and the zero-vector CRC                   32
=====  ==========================================================  =========

``o_valid`` follows ``i_valid`` by exactly three clocks. The result registers
load only when their stage holds a valid input.

7.3.2 Transmit link layer
=========================

On every ``i_tick`` while ``i_link_up`` is high and ``i_retrain`` is low the
transmitter starts exactly one flit. It sends a replay flit while a replay is
in progress, otherwise a new data flit when the packer offers a payload and
the retry window has room, and an idle flit otherwise. ``o_pay_ready`` is
asserted in every such tick clock in which the window has room, no replay is
in progress or starts and ``i_far`` brings no NAK, and it does not depend on
``i_pay_valid``. A NAK that starts no replay therefore still costs one flit
cycle. The packer must hold ``i_pay_valid`` and ``i_pay`` until the transfer.

A data flit carries the next sequence number, which starts at 0 when the link
comes up and counts modulo 256. An idle flit carries the same number without
consuming it. Every header receives ``i_local_ack``, ``i_local_nak`` and
``i_local_freed`` as they are in the tick clock. ``o_local_nak_sent`` is
registered and is asserted in the clock after the tick of a flit that carries
the NAK. The receive side still shows the NAK in that clock, so the header
built in it leaves the NAK out, and the receive side clears its request at the
end of it. The receive side cannot request a new NAK while one is pending, so
the NAK that is left out is always the one already sent. In the small build
no flit is built in that clock.

``o_pay_ready`` is the only output that does not leave from a register. A
registered ready would delay by one clock both the reuse of a retry entry
freed by an acknowledge and the block of a take by a starting replay. The part
of the ready that needs no acknowledge (window room, replay state and replay
timer expiry) is therefore registered from the next state. An acknowledge
that frees an entry always leaves room and stops the timer, so in the clock
itself only the compares of the acknowledge against the registered window
bounds and the NAK bit remain. The budget of ``o_pay_ready`` is given in
section 11.3.2. Every other output, the flit included, comes from a register.

The retry window is counted as the number of data flits sent but not yet
acknowledged (``outstanding``). A new data flit is allowed when this number is
below RETRY_DEPTH (128 in the large build, 32 in the small build). A far
acknowledge with ``i_far_valid`` is taken only if it lies between the last
acknowledge and the last sequence number sent. It frees its entries in the
clock in which it arrives, and a new flit can be taken in that same clock.
The acknowledge round trip is therefore counted from the clock that takes a
flit to the clock in which its acknowledge arrives, and both builds run at
full rate with a round trip of 128 clocks.

The retry buffer is one ``snz_ram_1p`` of RETRY_DEPTH rows of 1950 bits
(``payload_t``). A new data flit is written at row ``seq mod RETRY_DEPTH`` in
the clock it is taken, directly from ``i_pay``.

The header register is loaded with the offered payload whether or not it is
taken. For an idle flit the slot count, slot map and slots are cleared at the
output of the header register, so the take does not drive the whole flit
width in the clock of ``o_pay_ready``.

The pipeline has a fixed latency of four clocks from the tick to
``o_flit_valid``, as listed below.

=====  ================================  =======================================
Clock  Stage                             Registered content
=====  ================================  =======================================
0      Flit selection                    Sequence and window state, retry write
1      Header                            Covered flit bits with the new header
2      CRC stage 1                       Chunk parities, flit bits
3      CRC stage 2                       Half results, flit bits
4      CRC stage 3                       CRC and flit bits (``o_flit``)
=====  ================================  =======================================

When ``i_link_up`` is low the sequence number returns to 0, the last
acknowledge to 255, the window to empty and the replay state to idle. Flits
already in the pipeline still leave it, up to four clocks later, and the lane
unit must ignore them outside data mode. While ``i_retrain`` is high the
pipeline valid bits are cleared, so no flit leaves from the clock after
retrain starts.

The state registers of the transmitter are listed below.

====================  =====  ===========  ==================================================
Register              Width  Link-up      Content
====================  =====  ===========  ==================================================
``next_seq_r``        8      0            Sequence number of the next data flit
``last_seq_r``        8      255          Sequence number of the last data flit taken
``far_ack_r``         8      255          Last far acknowledge taken
``outstanding_r``     8      0            Data flits not yet acknowledged, at most RETRY_DEPTH
``replaying_r``       1      0            A replay is in progress or armed
``replay_seq_r``      8      0            Sequence number of the next replay flit
``progress_r``        1      1            Acknowledge progress since the last replay start
``timer_r``           16     0            Clocks without progress while flits are outstanding
``timer_due_r``       1      0            ``timer_r`` has reached the previous ``i_replay_timeout`` (1 with a
                                          timeout of 0)
``window_wraps_r``    1      0            ``last_seq_r`` is below ``far_ack_r``, so the window wraps past 255
``ready_no_ack_r``    1      1            Window room, no replay and no timer expiry, the ready without an
                                          acknowledge
``nak_sent_r``        1      0            The last header built carried the NAK (``o_local_nak_sent``)
``retrain_r``         1      0            ``i_retrain`` one clock earlier
====================  =====  ===========  ==================================================

7.3.3 Receive link layer
========================

Flits from the lane unit enter the CRC pipeline while ``i_link_up`` is high.
After the three CRC stages, one sequence stage compares the computed CRC with
the received one and the sequence number with the expected one, which starts
at 0 when the link comes up. Data flit results appear on ``o_acc_valid`` and
``o_acc`` four clocks after ``i_flit_valid``. Every CRC-good flit also
delivers its acknowledge, NAK and freed counts on ``o_far_valid`` and
``o_far`` in the same clock.

The sequence check uses ``d = (sequence - expected) mod 256``. A data flit
with ``d`` from 1 to RETRY_DEPTH - 1 is ahead and any other nonzero ``d`` is
a duplicate. An idle flit with a nonzero ``d`` is always ahead. The parameter
RETRY_DEPTH is 128 by default. The small build is classified correctly with
either 32 or 128, because its flits are at most 32 ahead or behind. The
outcome of each flit is given in the table below.

====================================================  ================================================
Flit                                                  Outcome
====================================================  ================================================
CRC good, data, ``d = 0``                             Accepted, expected number advanced, discard ends
CRC good, data, duplicate                             Dropped, ``duplicate`` event
CRC good, data or idle, ahead                         Dropped, discard state, ``seq_error`` outside it
CRC good, idle, ``d = 0``                             Discard ends
CRC good, slot count above 14                         Dropped, ``fatal`` event
CRC bad, after the first good flit                    Dropped, discard state, ``crc_error`` event
CRC bad, before the first good flit                   Dropped without an event
====================================================  ================================================

Bad flits before the first good one are not counted because the far side can
still be sending alignment markers when the link comes up. ``o_local_ack``
holds the sequence number of the last accepted flit and is 255 after link-up.
When ``i_link_up`` is low the expected number, the acknowledge and the first
good flit flag return to their link-up values, and flits still in the CRC
stages are dropped in the sequence stage. Retrain clears the first good flit
flag as well and holds it clear while ``i_retrain`` is high, together with the
discard state and the pending NAK, because the far lanes can still send
alignment markers when the link returns to ACTIVE. A flit ignored in this way
is never lost silently, because the next good flit is then ahead. Because
discard state is held clear, every CRC-good flit that is ahead while
``i_retrain`` is high raises ``seq_error``. One flit lost in the retrain
request step therefore adds one to SEQ_ERRORS for each flit that arrives after
it until the far lanes stop carrying flits, where one lost flit in ACTIVE adds
one in all.

The state registers of the receiver are listed below.

==================  =====  ===========  ========================================
Register            Width  Link-up      Content
==================  =====  ===========  ========================================
``expected_r``      8      0            Sequence number of the next data flit
``ack_r``           8      255          Last accepted sequence (``o_local_ack``)
``synced_r``        1      0            A CRC-good flit has arrived
``discard_r``       1      0            Discard state
``nak_r``           1      0            NAK requested and not yet sent (``o_local_nak``)
``nak_timer_r``     16     0            Clocks in discard state since the NAK was sent
``bad_count_r``     16     0            Consecutive bad flits in ACTIVE, saturating
``run_reported_r``  1      0            The present run has been reported
==================  =====  ===========  ========================================

The bad-flit count of section 4.6 counts the flits that raise ``crc_error``
while ``i_link_active`` is high and ``i_retrain`` is low, and every CRC-good
flit clears it. Outside ACTIVE the count and the report flag are cleared in
every clock. The flit whose count reaches ``i_bad_threshold`` (count + 1 at
or above the threshold, which is not 0) raises ``o_bad_run`` for one clock,
in the clock in which its other events appear. ``o_synced`` is
``synced_r`` and tells the link manager whether a good flit has arrived since
link-up or retrain. Both outputs come from flops.

7.3.4 Replay
============

The replay rules are those of the link protocol specification (section 4.5).
This section gives the implementation.

A replay is started in clock ``c`` by a far NAK with something to replay or
by the replay timer, both after the far acknowledge of clock ``c`` has been
applied. Clock ``c`` takes no new flit, because it reads the first replay row
from the one-port retry buffer, and its tick (if it has one) sends the flit
chosen before the start, which is either an idle flit or, when an earlier
replay is restarted, the next flit of that replay. From clock ``c + 1`` every
tick sends a replay flit until the flit before ``next_seq_r`` has been sent.
A NAK that arrives in the same clock as a tick therefore acts from the next
tick. The model of the protocol covers this order, because a flit already
built is never recalled.

While a replay is armed the retry buffer is read in every clock at the row of
the next replay flit (``replay_seq_nxt``), and no row is written, so the read
data always holds the row of ``replay_seq_r``. In the small build the read is
repeated until the tick arrives. The read address is computed from the far
acknowledge in the same clock, so the first replay flit is ready one clock
after the start and the tick-to-flit latency stays at four clocks.

A replay flit takes slot count, slot map and slots from the read data and its
sequence number from ``replay_seq_r``. Acknowledge, NAK and freed counts come
from the inputs of the tick clock, as for every flit. Acknowledges free rows
during a replay but never move ``replay_seq_r``, and the freed rows are not
written again until the replay ends.

The replay timer (``timer_r``) counts while the link is up, not in retrain,
and at least one flit is outstanding. Acknowledge progress and every replay
start clear it, and it fires when it reaches ``i_replay_timeout``. During
retrain the replay is armed in every clock from the oldest unacknowledged
flit, so the first tick after retrain sends it.

The link manager counts replays from the ``replay_start`` and ``no_progress``
events as described in the table below, and requests a retrain when its
count reaches ``retrain_threshold``.

=====================================  ===============================
Event                                  No-progress count
=====================================  ===============================
``replay_start`` with ``no_progress``  Increased by 1, saturating at the threshold
``replay_start`` alone                 Set to 1
Entering RETRAIN                       Cleared
=====================================  ===============================

The receive side keeps ``discard_r``, ``nak_r`` and ``nak_timer_r`` in the
sequence stage, and ``o_local_nak`` is ``nak_r``. ``i_local_nak_sent`` is
asserted for exactly one clock, the clock after a tick whose header carried the
NAK, and clears ``nak_r`` at the end of that clock. A NAK requested in that
same clock stays pending and goes out in the next header. This can happen only
when discard state ended in the clock in which the header of the earlier NAK
was built. The NAK timer counts only while the receiver is in discard state with no
NAK pending, so it starts in the clock after the clear, and it fires when it
reaches ``i_nak_timeout``.

7.3.5 Events
============

Both units register their event outputs, which go to the link manager
counters. The events that are driven are listed below.

=============  ==================  ==============================================================
Unit           Event               Asserted for one clock when
=============  ==================  ==============================================================
Transmitter    ``data_flit``       A new data flit has been taken
Transmitter    ``replay_start``    A replay started or restarted, or the replay after retrain began
Transmitter    ``timer_expiry``    The replay timer fired
Transmitter    ``nak_received``    A CRC-good flit carried a NAK, including one with nothing to replay
Transmitter    ``no_progress``     A replay started with no acknowledge progress since the last one
Receiver       ``crc_error``       A flit with a bad CRC arrived after the first good one
Receiver       ``seq_error``       A CRC-good flit ahead of the expected number started discard state
Receiver       ``duplicate``       A CRC-good data flit was a duplicate
Receiver       ``nak_sent``        The pending NAK was placed in an outgoing header
Receiver       ``fatal``           A CRC-good flit had a slot count above 14
Receiver       ``o_bad_run``       A bad-flit run reached ``i_bad_threshold`` (own port)
=============  ==================  ==============================================================

7.3.6 Assertions
================

Each module ends with concurrent assertions, which are compiled unless
``SYNTHESIS`` is defined. They are listed below, apart from one per module
that checks the control outputs for unknown values.

=======================================  ========================================================
Assertion                                Rule
=======================================  ========================================================
``snz_crc32_latency_a``                  A valid input gives a valid result three clocks later
``snz_crc32_no_spurious_a``              A valid result has a valid input three clocks earlier
``snz_link_tx_window_a``                 At most RETRY_DEPTH data flits are unacknowledged
``snz_link_tx_window_count_a``           The window count equals last sent minus far acknowledge
``snz_link_tx_out_window_a``             Every new data flit leaves inside the window
``snz_link_tx_out_seq_a``                New data flits leave with consecutive sequence numbers
``snz_link_tx_first_seq_a``              The first data flit after link-up has sequence 0
``snz_link_tx_flit_per_tick_a``          A tick gives one flit four clocks later unless retrain drops it
``snz_link_tx_flit_from_tick_a``         Every flit comes from such a tick
``snz_link_tx_crc_lockstep_a``           A flit leaves with a valid CRC result
``snz_link_tx_retrain_drop_a``           No flit leaves in the clock after a retrain clock
``snz_link_tx_header_a``                 Acknowledge, NAK and freed counts are those of the tick
``snz_link_tx_ready_a``                  ``o_pay_ready`` only in a tick while the link is up
``snz_link_tx_pay_hold_a``               The packer holds an offered payload until it is taken
``snz_link_tx_pay_count_a``              A taken payload has 1 to 14 slots
``snz_link_tx_nak_sent_a``               ``o_local_nak_sent`` only in the clock after a tick with a pending NAK
``snz_link_tx_nak_sent_due_a``           A tick with a pending NAK not just sent gives ``o_local_nak_sent``
``snz_link_tx_nak_masked_a``             The header built with ``o_local_nak_sent`` carries no NAK
``snz_link_tx_nak_once_a``               ``o_local_nak_sent`` is never asserted in two clocks in a row
``snz_link_tx_ack_taken_a``              The acknowledge compares agree with the window count
``snz_link_tx_ack_advance_a``            An acknowledge frees entries exactly when it lies past the last one
``snz_link_tx_nak_replay_a``             A NAK replays exactly when its acknowledge leaves flits outstanding
``snz_link_tx_wraps_a``                  The registered wrap flag agrees with the window bounds
``snz_link_tx_ready_no_ack_a``           The registered ready terms agree with the window, replay and timer state
``snz_link_tx_ready_form_a``             ``o_pay_ready`` agrees with the window count after the acknowledge
``snz_link_tx_timer_due_a``              The registered expiry agrees with the timer and the timeout
``snz_link_tx_one_port_a``               No new flit is written while a replay is armed
``snz_link_tx_replay_row_a``             During a replay the read data holds the row of the next replay flit
``snz_link_tx_replay_range_a``           The next replay flit lies within RETRY_DEPTH of the next new one
``snz_link_tx_no_take_in_replay_a``      No payload is taken during a replay or in the clock that starts one
``snz_link_tx_idle_payload_a``           An idle flit leaves with slot count, slot map and slots cleared
``snz_link_tx_replay_not_idle_a``        A flit built during a replay is a data flit
``snz_link_tx_replay_pointer_a``         Acknowledges do not move the replay pointer
``snz_link_tx_start_outstanding_a``      A replay starts only with flits outstanding
``snz_link_tx_empty_nak_a``              A NAK with nothing to replay starts no replay
``snz_link_tx_no_progress_a``            ``no_progress`` comes only with ``replay_start``
``snz_link_tx_timer_quiet_a``            The replay timer is stopped in retrain and with nothing outstanding
``snz_link_rx_acc_in_order_a``           Each accepted flit follows the last accepted one
``snz_link_rx_ack_steady_a``             The acknowledge changes only with an accepted flit
``snz_link_rx_acc_count_a``              An accepted flit has 1 to 14 slots
``snz_link_rx_acc_latency_a``            An accepted flit arrived four clocks earlier
``snz_link_rx_far_latency_a``            Far fields come from a flit that arrived four clocks earlier
``snz_link_rx_acc_far_a``                An accepted flit also delivers its far fields
``snz_link_rx_crc_lockstep_a``           The CRC result is aligned with the flit registers
``snz_link_rx_one_outcome_a``            Each flit has at most one outcome
``snz_link_rx_classified_a``             Each CRC-good flit with a legal slot count has exactly one class
``snz_link_rx_idle_not_duplicate_a``     An idle flit is never taken for a duplicate
``snz_link_rx_ahead_range_a``            A data flit taken as ahead is 1 to RETRY_DEPTH - 1 ahead
``snz_link_rx_nak_in_discard_a``         A NAK is requested only in discard state
``snz_link_rx_nak_held_a``               A NAK is held until it is sent or withdrawn
``snz_link_rx_nak_once_a``               A pending NAK is withdrawn in the clock after its sent flag
``snz_link_rx_nak_not_renewed_a``        No new NAK is requested while one is pending
``snz_link_rx_nak_first_error_a``        Entering discard state requests a NAK
``snz_link_rx_discard_end_a``            The expected flit ends discard state and withdraws the NAK
``snz_link_rx_retrain_clear_a``          Retrain clears discard state, NAK and timer and keeps the expected number
``snz_link_rx_no_nak_unsynced_a``        A bad flit before the first good one requests no NAK
``snz_link_rx_run_count_a``              A counted bad flit in ACTIVE adds one to the bad-flit count
``snz_link_rx_run_good_clear_a``         A CRC-good flit clears the count and the report flag
``snz_link_rx_run_active_only_a``        Outside ACTIVE the count is zero and no run is reported
``snz_link_rx_run_retrain_clear_a``      Retrain clears the count
``snz_link_rx_run_hold_a``               A clock without a checked flit leaves the count alone
``snz_link_rx_run_once_a``               A run is reported once
``snz_link_rx_run_reach_a``              A reported run reached a nonzero threshold on a bad flit
``snz_link_rx_run_due_a``                A bad flit that reaches the threshold reports the run
``snz_link_rx_run_synced_a``             A nonzero count implies a good flit since link-up
=======================================  ========================================================
