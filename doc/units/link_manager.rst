===============
5. Link manager
===============

The link manager (``snz_link_mgr``) brings the link up, takes it down and
holds the register block. It talks to the far link manager over the PHY's
8-bit sideband and drives the lane modes, the applied lane maps and the link
state that the datapath follows.

5.1 Structure
=============

The link manager contains the submodules below.

========================  ============================================
Module                    Function
========================  ============================================
``snz_link_fsm``          Link state machine and message content
``snz_link_sideband``     Message framing and CRC-8
``snz_link_apb``          APB4 slave and clock-domain bridge
``snz_link_regs``         Registers in the ``i_clk`` domain
``snz_link_fec_regs``     Registers of FEC mode, inside ``snz_link_regs``
``snz_link_lane_health``  Lane correction scores of FEC mode
``snz_link_pkg``          Message layout and register map
========================  ============================================

The parameter ``FEC`` (default 0) of ``snz_link_mgr``, ``snz_link_fsm`` and
``snz_link_regs`` builds FEC mode (section 5.9). The two FEC modules exist
only when it is 1.

5.2 Link states
===============

The state machine starts training when ``i_phy_ready`` and the link enable
bit are both set. Either one falling sends it to DISABLED from any state.
The states and their lane modes are listed below.

==============  ===========  ===========================================
State           Lane modes   Leaves when
==============  ===========  ===========================================
DISABLED        OFF          Enabled and PHY ready
HANDSHAKE       OFF          Both sides have seen each other's tag
PRBS            PRBS         Own PRBS time is over on both sides
MAP_XCHG        PRBS, OFF    Both sides hold the other's failing map
ALIGN           ALIGN        Both receivers report alignment
CREDIT_INIT     DATA         Both sides hold the other's pool sizes
ACTIVE          DATA         Retrain, link down or disable
RETRAIN         see 5.4      Retrain alignment done on both sides
LINK_DOWN       OFF          64 clocks have passed
==============  ===========  ===========================================

Where two lane modes are given, the first is the transmit mode and the
second the receive mode. ``o_link_up`` is high in CREDIT_INIT, ACTIVE and
RETRAIN. ``o_link_active``
is high in ACTIVE and RETRAIN, and ``o_retrain`` in RETRAIN. ``o_tx_retrain``
stops the transmit link layer during the part of RETRAIN given in section
5.4. ``o_credit_init``
is a one-clock pulse in the first clock of ACTIVE after CREDIT_INIT, with the
far pool sizes on ``o_far_pool``. It never follows RETRAIN.

Every step follows one rule. A side sends the message of its step, with the
done flag set once its own part of the step is complete. It moves on when
its own part is done, when it has received the far side's message of that
step (or a later one) with the done flag set, and when the far side reports
in its acknowledge field that it has received the same from this side. Each
side repeats its message until it moves on, so in training a lost or
corrupted message only delays the step. Because a side in CREDIT_INIT has
its receiver in DATA mode, a side enters ACTIVE only after the far receiver
is up.

The PRBS step lasts at least ``prbs_clocks`` clocks and never less than 64,
which leaves every lane checker time to lock. The failing map of the local
receiver (``i_rx_prbs_fail``) is latched when PRBS ends and is sent in
LANE_MAP. The receiver stops checking in MAP_XCHG, while the transmitter
keeps sending PRBS because the far receiver may still be in its PRBS step.
Neither side leaves MAP_XCHG before the other has its map, so no PRBS step
ever sees the far transmitter change mode. On leaving MAP_XCHG the far map is
applied to the transmitter (``o_tx_fail_map``) and the local map to the
receiver (``o_rx_fail_map``), so both ends of each direction use the map of
its receiver. The maps change at no other time apart from being cleared on a
new handshake. More failing lanes than spares in either map takes the link
down three clocks into ALIGN, on both sides, because both hold both maps.

In ACTIVE a side sends CREDIT_ACK until it has received a CREDIT_ACK of the
same round, has received an acknowledge of its own CREDIT_ACK, and has sent
at least one message whose acknowledge field covers the far CREDIT_ACK. The
third condition stops a side from falling silent while the far side still
waits for that acknowledge, so both sides always end with the far side seen
in ACTIVE. A side that has fallen silent does not answer a repeated
CREDIT_ACK. When every message it sent whose acknowledge field covers the
far CREDIT_ACK is lost, which can be a single message, the far side sends
CREDIT_ACK for the rest of ACTIVE, with no other effect.

5.3 Link down
=============

The table lists the events that take the link down. Each one moves the state
machine to LINK_DOWN in the next clock, whatever retrain request is pending.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - States
   * - ``train_timeout`` clocks in state
     - PRBS, MAP_XCHG, ALIGN, CREDIT_INIT, and each step of RETRAIN
   * - More failing lanes than spares
     - ALIGN and the alignment step of RETRAIN
   * - Fatal link error (``fatal`` of the receive link layer event, or
       ``i_unp_fatal``)
     - CREDIT_INIT, ACTIVE, RETRAIN
   * - HELLO received
     - CREDIT_INIT, ACTIVE, RETRAIN
   * - HELLO with a new tag, or with an echo other than the local tag,
       received
     - PRBS, MAP_XCHG, ALIGN

A HELLO shows that the far adapter started over, after a core reset or its own
link down. In PRBS, MAP_XCHG and ALIGN the far side can still be sending the
HELLO of the same handshake, which carries the latched far tag and echoes the
local tag, so there only a HELLO that differs in either field takes the link
down. A side that started over echoes 0 until it has latched the far tag
again, which shows its restart even when a core reset has given it the tag of
the session before. While ``o_link_up`` is low the link layers and the
unpacker clear their sequence and credit state. After 64 clocks in LINK_DOWN
the state machine starts a new handshake with the next session tag and clears
the maps. The far side then receives the new HELLO and goes down as well, so
both sides run a full training with credit initialization. HANDSHAKE has no
timeout, and a side waits there until the far side is enabled and out of
reset. A failed training is therefore retried from the handshake without a
limit, 64 clocks after each link down.

5.4 Retrain
===========

RETRAIN is entered from ACTIVE for one of the reasons below.

* The retrain request bit of LINK_CTRL is written with 1.
* The no-progress count reaches ``retrain_threshold``.
* The receive link layer reports a bad-flit run (``i_rx_bad_run``), that is
  ``bad_flit_threshold`` consecutive flits with a bad CRC (section 4.6).
* No flit with a good CRC has arrived (``i_rx_synced`` low) for
  ``train_timeout`` clocks since the state machine entered ACTIVE.
* A RETRAIN message of the next round arrives from the far side.

The no-progress count follows the ``replay_start`` and ``no_progress``
events of the transmit link layer as the table shows. It counts only in
ACTIVE and is zero in every other state. A ``retrain_threshold`` of 0 turns
this trigger off.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - No-progress count
   * - ``replay_start`` with ``no_progress``
     - Increased by 1, saturating at the threshold
   * - ``replay_start`` alone
     - Set to 1
   * - Entering RETRAIN, or any state other than ACTIVE
     - Cleared

A local request (register, count, bad-flit run or missing good flit) is kept
while ACTIVE lasts and acts only once the far side has been seen in ACTIVE,
so a RETRAIN message never reaches a far side that is still in CREDIT_INIT. A
request that meets an event of section 5.3 is dropped, and a register request
or a bad-flit run outside ACTIVE has no effect. The receive link layer counts
bad flits only in ACTIVE, and a run that it reports in the first clock of
RETRAIN is counted in BAD_FLIT_RUNS but starts nothing.

A retrain started by the receiver cannot repeat on its own. Entering RETRAIN
clears the bad-flit count, the count stays zero until the link is ACTIVE
again, and it restarts only after the first good flit. The retrain's PRBS
step maps out the failing lanes, so the flits that follow are good. With more
failing lanes than spares the retrain ends in LINK_DOWN at its alignment step
(section 5.3), and the link then retries full training every 64 clocks plus
the training time until the lanes recover. Only a lane fault that passes the
PRBS check and still corrupts a full run of flits can start one retrain per
run, and each of those is counted in RETRAINS and BAD_FLIT_RUNS.

The retrain runs four steps: the request, which keeps the lanes in DATA until
both sides agree, then PRBS, map exchange and alignment with the lane modes
of the matching training states. It returns to ACTIVE without credit
initialization. Sequence numbers, the retry buffer and the credits are kept,
because ``o_link_up`` stays high. ``o_retrain`` stops the NAK timer of the
receive link layer and clears the pending NAK and the discard state.
``o_tx_retrain`` stops the flits and the replay timer of the transmit link
layer. The replay that follows the retrain is reported as a replay without a
no-progress flag, so it starts a new count at 1. Each retrain toggles a
round bit that both sides carry in their messages, so messages from an
earlier round are ignored. When both sides request a retrain at once, both
move to the same round and each accepts the other's messages.

A receiver counts bad flits until its own side enters RETRAIN, so the far
transmitter must keep sending flits until then. A side that enters RETRAIN by
its own request raises ``o_retrain`` at once but keeps its transmit link layer
running. It raises ``o_tx_retrain`` two clocks after it receives a RETRAIN
message of the new round. A side that enters RETRAIN on the far side's message
raises both in the same clock. Once ``o_tx_retrain`` is high, the transmit
link layer drops the flits in its pipeline (section 7.3.2). In FEC builds a
flit that has entered the CRC stages still leaves, up to three clocks into
the retrain, and the encoder adds one more clock (section 13.9.1). The lanes
stay in DATA for at least 16 more clocks, so that such a flit and a flit
already in the lane gearbox leave whole. A data flit dropped there has not
reached the far side, so it is still unacknowledged and the replay that
follows the retrain sends it. The side's own part of the request step (the
done flag of its RETRAIN message) is complete after these 16 clocks, and the
step then ends by the rule of section 5.2. Each receiver is therefore in
RETRAIN before the far lanes stop carrying flits, and the flits sent in the
request step are accepted as usual or sent again by the replay that follows
the retrain.

5.5 Sideband messages
=====================

Every message has 15 bytes, sent one byte per clock from byte 0, and is
followed by at least one idle clock. The receiver restarts framing on every
idle clock and accepts a message only if its CRC-8 checks. The CRC uses the
polynomial x^8 + x^2 + x + 1 (0x07), an initial value of 0xFF, most
significant bit first and no final inversion, over bytes 0 to 13. Byte 14
holds the CRC. The layout is given below.

======  ===========  ====================================================
Byte    Field        Content
======  ===========  ====================================================
0       Kind         Message kind, see the next table
1       Flags        Bit 0 done, bit 1 full training, bit 2 round, bits
                     7 to 3 sent as 0 and ignored on receipt
2       Tag          Session tag of the sender, never 0
3       Echo         Last tag received from the far side, 0 if none
4       Acknowledge  Highest level received from the far side
5-13    Payload      Kind-specific, least significant byte first
14      CRC          CRC-8 of bytes 0 to 13
======  ===========  ====================================================

The message kinds are listed below. The level of a message is its rank
times two plus its done flag, and the acknowledge field carries the highest
level received in the current session and retrain round. Entering a retrain
round restarts both the highest level and the highest acknowledge received,
at zero, or at the level and acknowledge of the far RETRAIN message when the
side enters the round on one.

======  ============  ====  ============================================
Kind    Name          Rank  Payload
======  ============  ====  ============================================
0x01    HELLO         1     None
0x02    PRBS          2     None
0x03    LANE_MAP      3     Failing map of the sender's receiver, bit 0
                            for physical lane 0. Done is always set.
0x04    ALIGN         4     None. Done means the receiver is aligned.
0x05    CREDIT        5     Pool size in slots for streams 0 to 3, one
                            16-bit field each, 0 for absent streams.
                            Done is always set.
0x06    CREDIT_ACK    6     None. Done is always set. Sent in ACTIVE, see
                            section 5.2.
0x07    RETRAIN       1     None. Starts a retrain round. Done means
                            the sender's flits have stopped and drained.
======  ============  ====  ============================================

A side takes the next session tag at each handshake, counting from 1 to 255
and then from 1 again, and a core reset restarts the count at 1. The echo is 0
from the start of each handshake until the side has latched the far tag from a
HELLO, and the round bit is 0 at the start of every handshake. A HELLO is
accepted in HANDSHAKE from any tag, and a new tag restarts the far progress. A
HELLO raises the far level only when its echo is the receiver's own tag and
its full-training flag is set. Every other message is accepted only if its tag
is the latched far tag, its echo is the local tag, and its full-training flag
and round bit match the local ones. The full-training flag is set in every
training that starts from HANDSHAKE and clear in retrain rounds, so both sides
always agree on whether credit initialization runs.

5.6 Timers
==========

The table lists the timers of the state machine.

===================  =================  ===================================
Timer                Value              Use
===================  =================  ===================================
Training timeout     ``train_timeout``  Per state, and per retrain step
PRBS time            ``prbs_clocks``    Own part of the PRBS step, at
                                        least 64 clocks
Link-down hold       64 clocks          Time in LINK_DOWN
Map check            3 clocks           Start of the map check in ALIGN
Flit drain           16 clocks          Lanes kept in DATA after the flits
                                        stop, in the retrain request step
===================  =================  ===================================

5.7 Register bridge
===================

The APB4 slave runs on ``i_pclk`` and passes each access to the register
block in the ``i_clk`` domain by a four-phase request and acknowledge, each
through a ``snz_sync_bit`` synchronizer. The APB side has three one-hot
phases (idle, request and drain) and completes every access with one clock
of PREADY. Section 6.7 gives how an access meets a core reset or an APB
reset. ``o_irq`` is the registered interrupt of section 6.5.

5.8 Verification
================

The testbench of the link manager in the repository checks FEC mode only
(section 12.5.3). For CRC mode, a scratch harness outside the repository connected two link managers and two lane units back
to back through a behavioral PHY with a random delay of 1 to 9 whole clocks
plus a random bit offset per lane, stuck lanes per direction, and a 7-clock
sideband delay. Each side sent numbered flits on every tick in DATA mode, and
the far side checked that they arrived in order and that no flit other than
the training pattern was garbled. The harness ran both builds and checked,
in order:

* a lane stuck at 0 in one direction and at 1 in the other at training, with
  each receive map and the far transmit map equal to the stuck lanes, one
  credit initialization per side and traffic in both directions;
* more stuck lanes than spares, with repeated link downs on both sides, no
  ACTIVE state and no credit initialization for 5,000 clocks, then link up
  with empty maps once the fault was removed;
* a register retrain after a lane had failed in ACTIVE, with the new map in
  use afterwards, the link active throughout and no credit initialization;
* the no-progress count, with no retrain after three replays in a row or
  after a replay with progress, a retrain on the fourth replay in a row, and
  a fresh count after the retrain;
* a fatal error in the clock in which the count reached the threshold,
  which took the link down instead of retraining it;
* a core reset of one side alone, with one link down on the other side and
  full training with credit initialization on both.

Expected maps, counts and states were taken from the rules of this section.

5.9 FEC mode
============

With ``FEC = 1`` the link manager implements sections 13.7, 13.8 and 13.10.
It gains the ports below, which the top level ties to zero when ``FEC = 0``.

==================  =====  ===================  =============================================
Port                Dir    Type                 Description
==================  =====  ===================  =============================================
``i_fec_tx_event``  in     ``fec_tx_event_t``   Event pulses of the transmit link layer
``i_fec_rx_event``  in     ``fec_rx_event_t``   Event pulses of the receive link layer, with
                                                the logical lanes of the corrected symbols
==================  =====  ===================  =============================================

With ``FEC = 0`` the new logic is not generated and the new ports are
unused, so the link manager keeps the logic of release 1.0. The sideband
flags keep bits 7 to 3 as one field, and bit 3 is addressed inside it,
because a new field would split the message flops of ``snz_link_sideband``
into more cells.

The state machine sets flag bit 3 of every message and checks it in every
HELLO received in HANDSHAKE. A HELLO with the bit clear is not latched, and
the state machine moves to LINK_DOWN in the next clock and restarts its
timer, so a new handshake starts 64 clocks later. The mismatch is a
one-clock pulse to the registers.

``snz_link_lane_health`` keeps one 16-bit score per data lane in three
register stages. The first registers the receive event and the threshold,
together with the threshold less 8. The second updates every score and
compares the score from before the update with the threshold, so the
16-bit compare and the addition run side by side. The third ORs the lanes
that reached the threshold and have not yet reported into the report flop.
A flit is scored when the state is ACTIVE in the clock of the update, and
every score is cleared in any other state. The report reaches the state
machine three clocks after the event arrives, and the state machine enters
RETRAIN one clock later, so the two flit cycles after the reporting flit
are still scored. A run that they report is counted in
LANE_CORRECTION_RUNS but starts no retrain of its own, as a bad-flit run in
the first clock of RETRAIN does. The report is ORed with ``i_rx_bad_run``
into the retrain request of the state machine, and the register block
counts the two separately.

``snz_link_fec_regs`` holds LANE_CORRECTION_THRESHOLD, the nine counters
from 0x128 and CORRECTED_SYMBOLS. It registers every event once, as the
rest of the register block does, so its counters follow the timing of
section 6.4. The corrected symbols are sorted by lane before that register,
so each lane counter adds a registered increment of 0 to 4. Only the
symbols of flits marked ``counted`` are counted. The block also registers
the REPLAYS increment of 0 to 2, which replaces ``replay_start`` for
REPLAYS in FEC builds, and the two new interrupt sources. A write to the
threshold reaches the scores one clock after the write.
