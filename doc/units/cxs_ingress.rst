===============
7.1 CXS ingress
===============

7.1.1 Design
============

The CXS ingress (``snz_cxs_ingress``, one instance per port) is the CXS
receiver of the adapter. Every CXS input is registered in the clock in which
it is sampled. In the next clock the registered flit is checked for parity,
its CXSCNTL is decoded into tagged 16-byte slots, and the used slots are
written into the port's slot queue. The slots are visible on ``o_q_*`` two
clocks after the clock in which CXSVALID was sampled. The activation
handshake and the credit grant run beside this path.

The unit contains the submodules below.

==================================  =============================================
Module                              Function
==================================  =============================================
``snz_cxs_ingress``                 Input registers, parity, quarantine, events
``snz_cxs_ingress_decode``          CXSCNTL decode, placement checks, groups
``snz_cxs_ingress_queue``           Banked flop slot queue and head window
``snz_cxs_ingress_activation``      Request synchronizers, states, credits
==================================  =============================================

7.1.2 Ports
===========

The build-dependent parameters are listed below. ``COUNT_W`` is derived from
the queue size.

=================  ==========  ==========  ==================================
Parameter          Large       Small       Meaning
=================  ==========  ==========  ==================================
``CXS_DATA_W``     512         256         CXSDATA width in bits
``CXS_CNTL_W``     36          14          CXSCNTL width in bits
``QUEUE_SLOTS``    112         80          Slot queue size, a multiple of 16
``CXS_CHECK``      1           1           Parity checks enabled
=================  ==========  ==========  ==================================

The ports other than the CXS pins are listed below. The CXS pins follow the
CXS signal names with an ``i_``/``o_`` prefix.

=========================  ====  ========================================================
Port                       Dir   Meaning
=========================  ====  ========================================================
``i_link_active``          in    Link active, low means link down
``i_quarantine_clear``     in    Leaves quarantine and resets the port while asserted
``o_q_slots``              out   First 28 slots of the queue, index 0 oldest
``o_q_count``              out   Slots in the queue
``o_q_avail``              out   Count thermometer, bit v set when at least v slots are queued
``o_q_grp_valid[k]``       out   The group holding slot k has its end in the queue (k = 0 to 14)
``o_q_grp_len[k]``         out   Slots left in the group holding slot k, 1 to 32
``i_q_take``               in    Slots popped at this clock edge, 0 to 14
``o_state``                out   Activation state
``o_quarantined``          out   Port quarantined
``o_event``                out   One-clock event pulses (section 7.1.6.3)
=========================  ====  ========================================================

7.1.3 Slot decode
=================

7.1.3.1 CXSCNTL fields
----------------------

CXSCNTL is read with the field order of the interface specification. The bit
positions for both builds are listed below, with ``n`` counting packets from 0.

=============  =================  ==============  ==================================
Field          Large              Small           Unit
=============  =================  ==============  ==================================
START          [3:0]              [1:0]           One bit per packet, used from bit 0
STARTnPTR      [4+2n +: 2]        [2+n]           16-byte slot
END            [15:12]            [5:4]           One bit per packet, used from bit 0
ENDERROR       [19:16]            [7:6]           Qualifies END[n]
ENDnPTR        [20+4n +: 4]       [8+3n +: 3]     4-byte word
=============  =================  ==============  ==================================

The packets of a flit are taken in order. The packet continuing from the
previous flit comes first if there is one, followed by the packets started
in the flit. The i-th END belongs to the i-th packet in that order.

7.1.3.2 Slot tags
-----------------

Every used slot of a flit becomes one queue entry with the tags below.

==============  =================================================================
Tag             Value
==============  =================================================================
``pkt_start``   The slot is named by a STARTnPTR
``pkt_end``     The slot holds the last word of a packet
``end_ptr``     Word of the last packet word within its slot (ENDnPTR bits 1:0)
``end_error``   ENDERROR of that END, or a data parity error in a flit of the packet
``prcltype``    CXSPRCLTYPE of the flit in which the packet started
``group_end``   Last slot of a group (section 7.1.3.3)
==============  =================================================================

7.1.3.3 Groups
--------------

CXSLAST sets ``group_end`` on the last used slot of its flit when that slot
ends a packet. When the flit ends with an open packet, the group end is
placed on the end slot of that packet in a later flit. A group that reaches
32 slots without a group end gets ``group_end`` on its 32nd slot, and a
group-overflow event is raised. The slot data is not changed.

7.1.3.4 Placement checks
------------------------

A flit violates placement when any of these holds:

* START or END bits are not used from bit 0 upward.
* A first START with no open packet is not at slot 0.
* A START is not at the slot that follows the end slot of the previous
  packet, or the previous packet has no END in the flit (START while open).
* An END lies before the start of its own packet.
* The flit has more ENDs than packets (END while no packet open).

A violation raises a placement event. If a packet that is being queued is
open at the start of the flit, one slot is pushed that ends it with
``end_error`` and ``group_end`` set, and its data is undefined. If no packet
is open but the queued group is, the group is sealed (section 7.1.4). The rest of
the flit is dropped, and its packet starts are counted as dropped packets.

After a violation, an ignored flit or a quarantine entry the decoder has
lost track of the stream. It then infers the open packet from each flit
itself, because a first START beyond slot 0, or an END with no START, can
only follow an open packet. Slots of a packet whose start was not queued are
dropped without an event, and the decoder is back in step at the first flit
with a START or an END that passes the checks. Reset and a quarantine clear
leave the decoder in step with no packet open, because the transmitter is
reset with the port, so the checks above apply to the first flit after
either.

7.1.4 Slot queue
================

The queue holds ``QUEUE_SLOTS`` slots in flops arranged as 16 banks of
``QUEUE_SLOTS/16`` rows, and slot address ``a`` lies in bank ``a mod 16``.
Up to one CXS flit of slots (4 or 2) is written per clock, one per bank. A
registered head window holds a copy of the first 28 slots and drives
``o_q_slots``. Every output towards the packer is a flop.

The packer chooses its take from the outputs of one clock and drives it from
a register in the next, so in every clock one take is in flight. The outputs
therefore cover the queue past any take in flight of 0 to 14 slots: 28 slots,
a thermometer of the count up to 59 (``o_q_avail``), and the group length for
each of the 15 possible takes in flight (``o_q_grp_valid[k]``,
``o_q_grp_len[k]``). The packer selects with its own registered take and
subtracts it, and the queue applies ``i_q_take`` at the end of the clock.

The next head window is selected by ``i_q_take`` from a 43-slot vector built
from registered state only. The vector holds the head window, the 14 slots
that follow it, and the slots pushed in the same clock. The 14 following
slots are read at a registered pointer 28 slots past the head, which needs a
row select per bank and one 16-way rotation. The count thermometer is formed
from the next count.

The group lengths come from a registered copy of the group-end bits of the 61
slots from the head (``gend_r``), kept up to date like the head window, with
the 15 bits behind it read at a second registered pointer. A lowest-set
search over ``gend_r`` is made from each of the 30 offsets that this clock's
take and the next one can reach together, from flops alone. For a group that
ends in this clock's pushes or seal, the length is precomputed for every
offset and every push position, so the late inputs (the pushed group-end
bits and the seal) drive small selects only, and ``i_q_take`` selects 15 of
the 30 results.

A seal (``i_seal``) sets ``group_end`` on the last queued slot, in the store
and in the head copies. It is used when a group is abandoned with no packet
open. The packer moves whole groups only, so every slot of an open group is
still in the queue. A seal never meets a push.

The store is a packed array so that synthesis builds it from flops.

The queue rules that the packer must keep are these:

* ``i_q_take`` never exceeds 14, nor the ``o_q_count`` of the clock before
  less the ``i_q_take`` of that clock.
* Slots pushed in a clock are in ``o_q_slots`` and ``o_q_count`` in the next
  clock, also when the queue was empty.
* While ``i_link_active`` is low the queue is emptied every clock and
  ``i_q_take`` is ignored.

7.1.5 Activation and credits
============================

7.1.5.1 Request qualification
-----------------------------

CXSACTIVEREQ and CXSACTIVEREQCHK each pass through ``snz_sync_bit``. Because
the two bits can resolve a clock apart, the synchronized pair is used only
once it has been unchanged over two clock edges. A stable pair with good
parity updates the qualified request. A stable pair with bad parity is a
control parity error. A one-clock skew between the two bits in either order
therefore activates the port without an error.

7.1.5.2 States
--------------

The states and their transitions are listed below.

==============  ==================================================  ===========
State           Leaves when                                         Next
==============  ==================================================  ===========
STOP            Qualified request high                              ACTIVATE
ACTIVATE        Request low                                         STOP
ACTIVATE        Link active and port not quarantined                RUN
RUN             Request low                                         DEACTIVATE
DEACTIVATE      Every credit is back                                STOP
==============  ==================================================  ===========

CXSACTIVEACK is high in RUN and DEACTIVATE. Flits and credit returns are
accepted in RUN and DEACTIVATE against the credits granted on the pins before
the clock in which they were sampled, and a flit takes the last credit ahead
of a return. A grant backs no flit or return of its own clock. The check is
made one clock after the pins, so its count (``usable_r``) leaves out the
grant on the pins in the check clock and the grant of the clock before. A
flit or return without such a credit, which includes every one in STOP and
ACTIVATE, is ignored and raises the ``parity_ctrl`` event (a control error)
unless the port is quarantined. An ignored flit is not decoded, and its grant
stays a credit of the transmitter. ``i_quarantine_clear`` and reset put the
port in STOP with no credits.

7.1.5.3 Credit grant
--------------------

A credit is granted in a clock when the port will be in RUN, the link is
active, the port is not quarantined, no closing slot is pending, no flit
without a credit is being checked (its closing slot is not yet counted),
fewer than 15 credits remain outstanding after this clock's uses, and the
queue has room for every outstanding credit plus this one:

``o_q_count + (credits + 1) * slots_per_flit + spare <= QUEUE_SLOTS``

``credits`` is the registered count of credits outstanding at the pins, the
grant on the pins included, so at most 15 are ever outstanding. A flit in the
check stage still holds its credit in that count, and its slots enter
``o_q_count`` at the same clock edge at which its credit leaves, so the test
never undercounts the queue. ``spare`` is 1 while a credit is outstanding or
a packet is open. It keeps an entry for the closing slot of a packet cut by a
flit without a credit, which can arrive while grants that the transmitter
cannot yet use are still counted.

The grant is registered and is only ever driven in RUN. The check bits of
CXSCRDGNT, CXSACTIVEACK and CXSDEACTHINT have their own flops beside them. With 15 credits of
4 slots the large queue keeps 52 slots for a whole 32-slot group and a
14-slot take.

7.1.6 Errors and link down
==========================

7.1.6.1 Parity
--------------

Odd byte parity is generated on CXSCRDGNT, CXSACTIVEACK and CXSDEACTHINT. The
checks below apply when ``CXS_CHECK`` is 1.

=============================================  ================================================
Check                                          Action
=============================================  ================================================
CXSDATA, CXSCNTL, CXSPRCLTYPE, CXSLAST         Every packet with a byte in the flit ends with
(while CXSVALID)                               ``end_error``. Parity event.
CXSVALID, CXSCRDRTN (every clock)              Quarantine
CXSACTIVEREQ pair (once stable)                Quarantine
=============================================  ================================================

7.1.6.2 Quarantine
------------------

A quarantined port grants nothing, asserts CXSDEACTHINT and drops every
arriving flit, including the flit registered in the clock of the error. The
decoder treats quarantine entry, a quarantine clear, an ignored flit and a
placement violation alike. An open packet that is being queued is closed by
one pushed slot with ``end_error``, ``group_end`` and ``end_ptr`` 3, with
undefined data. For a flit ignored for want of a credit the slot is pushed
in the clock of the check if the queue has a free entry, so a flit on a later
credit in the next clock is never held up. Otherwise the slot is pushed as
soon as the queue has a free entry, and no credit is granted before it is
pushed. When no packet is open but the
queued group is, the group is sealed on its last queued slot.
``i_quarantine_clear`` resets the port in the clock it is asserted. The
decoder is then in step with no packet open, as after reset, and slots are
queued again from the next packet start. The clear keeps the slot
queue, which still drains to the packer, and applies ``i_q_take`` in its own
clock. Only a link down empties the queue.

7.1.6.3 Link down and events
----------------------------

While ``i_link_active`` is low the port asserts CXSDEACTHINT, grants nothing,
takes credit returns and flits against its credits, empties its queue and
drops every arriving flit. The packet that was open at the link down is
dropped up to its end, and queueing resumes at the next packet start.

The event pulses are listed below. They are registered.

======================  ==============================================================
Event                   Raised for
======================  ==============================================================
``parity_data``         A flit with a data-side parity error
``parity_ctrl``         Entry into quarantine, or a flit or return without a credit
``placement``           A flit with a placement violation
``group_overflow``      A group end forced at 32 slots
``dropped_pkts``        Packets dropped at ingress, up to 7 per clock
======================  ==============================================================

A dropped packet is one whose start slot the ingress discards. These are
the starts in the queue when the link goes down, and the START bits of every
flit that is dropped: while the link is down, with a placement violation, in
quarantine, or without a credit. A link down can drop a whole queue of
packets in one clock, so the count is kept in a backlog register and reported
at most 7 per clock.

7.1.7 Assertions
================

The concurrent assertions are listed below. They are compiled when
``SYNTHESIS`` is not defined.

=====================================  ==========================================================
Assertion                              Property
=====================================  ==========================================================
``snz_act_credit_max_a``               Credits outstanding at the pins never exceed 15
``snz_act_usable_a``                   The check count leaves out the grants of the check and sample clocks
``snz_act_use_within_usable_a``        Flits and returns accepted never exceed the check count
``snz_ing_flit_credit_a``              A flit is taken only on a credit granted before its sample clock
``snz_act_credit_conservation_a``      Credits change by grants on the pin minus accepted uses
``snz_act_grant_in_run_a``             No grant outside RUN
``snz_act_stop_no_credit_a``           No credit outstanding in STOP
``snz_act_reset_stop_a``               The port leaves reset in STOP with no grant or ACK
``snz_act_port_reset_stop_a``          A quarantine clear leaves the port in STOP, no credit
``snz_act_no_credit_outside_run_a``    No credit outstanding in STOP or ACTIVATE
``snz_ing_clear_stop_a``               The port is in STOP, unquarantined, after a clear
``snz_ing_no_parse_in_reset_a``        No flit is decoded while a clear is asserted
``snz_ing_queue_room_a``               Queue plus outstanding credits fit the queue
``snz_ing_no_grant_quarantined_a``     No grant while quarantined
``snz_queue_no_overflow_a``            No push beyond the queue size
``snz_queue_take_within_count_a``      The take never exceeds the slots queued
``snz_queue_take_seen_a``              The take never exceeds the count of the clock before less the take then
``snz_queue_avail_a``                  The count thermometer matches the count
``snz_act_check_bits_a``               Every output check bit is the inverse of its signal
``snz_queue_group_len_a``              Each valid group length is 1 to 32 and within the queue
``snz_decode_inject_alone_a``          A closing slot is never pushed with a flit
``snz_decode_seal_alone_a``            A seal never meets a push
``snz_decode_abandon_closes_a``        No group is left open behind an abandoned stream
``snz_queue_gend_window_a``            The group-end copy shows no bit beyond the queue
``snz_queue_seal_a``                   A seal finds a slot queued and no push
=====================================  ==========================================================

7.1.8 Verification
==================

The unit testbench ``tb_cxs_ingress`` (``dv/unit/cxs_ingress``) runs with
assertions on in both builds with parity checks on, and in the large build
with ``CXS_CHECK`` = 0 (parameters ``SMALL`` and ``CHECK``). Its expected
slots are written by hand from the CXS placement rules and the rules of the
interface specification. It covers the CXSACTIVEREQ/CHK skew in both orders,
a held mismatch, decode of a few flits into two groups, the two-clock
latency, four kinds of placement violation, data parity errors, the 32-slot
group limit, link down with resynchronization, a full queue drained across
the pointer wrap at 14 slots per clock with a take in flight in every clock,
a flit arriving in DEACTIVATE with the returns after it, CXSVALID and
CXSCRDRTN parity errors with a packet or a group open, flits dropped and
counted in quarantine, a violation that seals a group, a flit and a return in
STOP, a flit and a return in the clock of a grant and in the clock before
one, each followed by legal flits that spend every credit granted (one with a
packet open), a quarantine clear in mid-traffic with a request in the first clock
after it, a 14-slot take that ends inside a spilled group in the clock of a
quarantine clear (all three runs), and checks that are ignored with
``CXS_CHECK`` = 0. The testbench
takes as the packer does, one clock after the view it chose from. In every
clock it checks the count thermometer against the count, and the group length
for every take in flight against the group ends in the 28-slot view. A group
that ends past the view must be longer than the view shows, at most 32
slots, and known once 32 of its slots are queued.
