==============
7.5 CXS egress
==============

7.5.1 Design
============

The CXS egress (``snz_cxs_egress``, one per port) is the CXS transmitter of one
stream. It takes slots from the head of its stream buffer in the unpacker,
forms CXS flits with CXSCNTL, CXSPRCLTYPE and CXSLAST, holds the CXS credits of
the attached receiver and runs the transmit side of the activation handshake.

The datapath is a two-stage pipeline. In the formation stage the port looks at
the CXS_SLOTS head slots, decides how many of them make the next flit and pops
them in the same clock. The head slots are registered as shown, together with
the slots taken. The output stage then zeroes the unused slots and words,
encodes CXSCNTL, computes the check bits and drives every CXS pin from a flop.
The formation stage therefore holds only the run decision, which keeps the pop
short. A slot that is at the stream head in clock ``t`` is on CXSDATA with
CXSVALID in clock ``t + 2`` when the port is in RUN and holds a credit.

A credit is taken from the counter when a flit is formed, not when it leaves,
so the counter never promises a credit twice. The two flits that can be in the
pipeline and a return on the pins hold the rest of the credits that the
receiver has granted.

The build parameters are given in the table below.

=====================  ==========  ==========
Item                   Large       Small
=====================  ==========  ==========
CXSDATA                512 bits    256 bits
CXSCNTL                36 bits     14 bits
CXS_SLOTS              4           2
Packets per CXS flit   4           2
Credits held, at most  15          15
=====================  ==========  ==========

7.5.2 Ports
===========

The ports of one egress are listed in the table below. Every CXS pin has its
check pin (``*chk``), which is omitted from the table.

==========================  =========  ================================================
Port                        Direction  Meaning
==========================  =========  ================================================
``o_cxsvalid``              out        CXS flit on ``o_cxsdata`` and ``o_cxscntl``.
``o_cxsdata``               out        Slot ``i`` in bits ``[128*i +: 128]``.
``o_cxscntl``               out        START, START PTR, END, ENDERROR and END PTR fields.
``o_cxsprcltype``           out        Protocol type of the packets started in the flit.
``o_cxslast``               out        The flit closes a group.
``o_cxscrdrtn``             out        One credit returned.
``o_cxsactivereq``          out        High in ACTIVATE and RUN.
``i_cxscrdgnt``             in         One credit granted per cycle.
``i_cxsactiveack``          in         Activation acknowledge of the receiver.
``i_cxsdeacthint``          in         Receiver asks for deactivation.
``i_link_active``           in         Link active, its fall is a link down.
``i_cont_mode``             in         Continuous-data mode, sampled in STOP only.
``i_deact_req``             in         Register request to deactivate, a level.
``i_quarantine_clear``      in         Port reset after a quarantine.
``i_str_slots``             in         First CXS_SLOTS slots of the stream, slot 0 oldest.
``i_str_count``             in         Valid slots in ``i_str_slots``.
``i_str_group_ready``       in         A group-end slot is in the stream buffer.
``o_str_pop``               out        Slots taken from the head at the clock edge.
``o_state``                 out        Activation state.
``o_quarantined``           out        Port in quarantine.
``o_event``                 out        One-clock pulses ``parity_ctrl`` and ``closed_pkt``.
==========================  =========  ================================================

``o_str_pop`` is combinational from the head inputs and the port registers. It
never depends on a CXS input pin and never exceeds ``i_str_count``. It is the
one output of the unit that does not leave from a register, and its budget is
given in section 11.3.2. The head inputs come from registers in the unpacker.

The pop is the OR of two parts. The run part is the length of the run of the
flit formed in the clock, and each slot at which a legal run can end selects
its own length, so the run is decoded per slot and not as a chain. The drop
part is the whole head at a link down, or the slots ahead of the next packet
start while the port drops. It is zero whenever a flit can be formed, which an
assertion checks, so the two parts never overlap.

7.5.3 Flit formation
====================

7.5.3.1 Run of slots
--------------------

A flit takes consecutive head slots from slot 0 upward. The run stops at the
first of the following:

* the end of the valid head slots, or CXS_SLOTS slots,
* after a slot that carries a group end,
* before a packet start whose CXSPRCLTYPE differs from that of slot 0.

The run forms a flit only if its last slot ends a packet or a group, or the
run fills the flit, because a packet that is open at the end of a CXS flit must continue at
byte 0 of the next one. Otherwise the port waits for more slots. It sends as
soon as a legal run is present and a credit is held, even when the flit is not
full. CXSPRCLTYPE is the type of slot 0, and CXSLAST is the group-end bit of
the last slot. Unused slots, and the words after the end word of a packet, are
driven as zero.

A group end that the far ingress forced inside a packet (a group longer than
32 slots) cannot be shown on CXS. The run stops there, and the slot is sent
as the end of its packet with ENDERROR, END PTR on word 3 and CXSLAST. The
port then drops the rest of that packet up to the next packet start, as
after a link down, and counts the packet as closed. This keeps every flit
legal and makes the next group pass the continuous-data check below.

7.5.3.2 CXSCNTL encoding
------------------------

Packet starts and packet ends are numbered separately, in slot order, from 0.
START PTR ``n`` is the slot index of start ``n``, in 16-byte units. END PTR
``n`` is the 4-byte word of end ``n`` within the flit, ``4 x slot + end_ptr``.
END 0 therefore belongs to the packet continued from the previous flit when
there is one. ENDERROR ``n`` copies the end-error bit of the end slot. The field
positions are given in the table below.

=============  =====================  =====================
Field          Large                  Small
=============  =====================  =====================
START          [3:0]                  [1:0]
START PTR n    [4+2n +: 2]            [2+n]
END            [15:12]                [5:4]
ENDERROR       [19:16]                [7:6]
END PTR n      [20+4n +: 4]           [8+3n +: 3]
=============  =====================  =====================

The bit order of CXSCNTL is the one item of the CXS port that must be checked
against the full CXS specification, because the CXS reference document shows
it only in a figure.

7.5.3.3 Continuous-data mode
----------------------------

In continuous-data mode a group is started only while ``i_str_group_ready`` is
high, so all of it is in the stream buffer. After a cut the cut slot has been
popped, so the check refers to the group that the next packet start belongs
to. The unpacker then shows CXS_SLOTS
slots in every clock while that many are buffered, so the group leaves on
consecutive credited cycles. The mode bit is copied from ``i_cont_mode`` in
every clock that the port spends in STOP and is held otherwise.

7.5.4 Credits
=============

The counter is zero after reset and after a quarantine clear. The table below
gives its update in one clock.

======================================  ==========
Event in the clock                      Counter
======================================  ==========
Grant only                              +1
Flit formed or credit returned only     -1
Grant with a flit formed or a return    unchanged
Bad check bit with a flit in stage 1    +1 more
======================================  ==========

Grants are counted in ACTIVATE, RUN and DEACTIVATE, so a grant that meets
ACTIVATE or races into DEACTIVATE is kept. In DEACTIVATE one credit is
returned per clock on ``o_cxscrdrtn`` while the counter is not zero.

A grant in STOP, or one that would raise the counter plus the flit in stage 1
above 15, is dropped and pulses ``parity_ctrl`` (a control error) outside
quarantine. The credits held therefore never exceed 15, and the 4-bit counter
never wraps.

7.5.5 Activation
================

The port is the transmitter of the four-phase handshake. The transitions are
given in the table below.

=============  ==============  ========================================================
State          Next state      Condition
=============  ==============  ========================================================
STOP           ACTIVATE        Link active, no quarantine, ``i_deact_req`` and
                               CXSDEACTHINT low, CXSACTIVEACK low, and either a wake
                               (link rise, reset or quarantine clear) is pending or
                               the stream buffer shows a slot.
ACTIVATE       RUN             CXSACTIVEACK high.
RUN            DEACTIVATE      Deactivation reason present, the port at a boundary,
                               and no flit in stage 1 or being formed.
DEACTIVATE     STOP            CXSACTIVEACK low, counter zero, no grant in the clock.
=============  ==============  ========================================================

The reasons to leave RUN are CXSDEACTHINT, ``i_deact_req``, link down and
quarantine. The port does not leave RUN when it is idle, which keeps the
handshake out of the latency path. Once a hint or a register request is seen
the port starts no new group, and finishes the open group before it leaves.
The far packer sends a group only when all of it is queued, so the wait is
bounded by the link and by the receiver's credits, as the interface
specification states. A packet is never open at a group end, because a
forced group end cuts the packet (section 7.5.3.1). ``i_deact_req`` is a level,
and while it or CXSDEACTHINT is high in STOP the port does not request.
Flits are formed only in RUN, and the pipeline is empty when CXSACTIVEREQ
falls.

7.5.6 Link down
===============

When ``i_link_active`` falls the port pops every slot that the stream head
still shows in that clock. The unpacker is flushed at the same edge and shows
no slot afterwards. If a packet is open the port forms one more flit in RUN,
as soon as it holds a credit. The flit has zero data, END 0 and ENDERROR 0 set,
END PTR 0 equal to 0, CXSLAST set and the CXSPRCLTYPE of the open packet, and
it is counted as a closed packet. The port then leaves RUN. A link down with
a group open but no packet open sends nothing, and the group is simply
forgotten, so the next group after the link returns is checked afresh in
continuous-data mode.

From the link down on, the port drops every head slot up to the next packet
start, and forms flits again from that start. The same drop applies after
reset and after a quarantine clear. A dropped slot is popped, so its remote
credit is freed.

7.5.7 Quarantine
================

A check bit that does not give odd parity on CXSCRDGNT, CXSACTIVEACK or
CXSDEACTHINT quarantines the port when CXS_CHECK is 1. The flits in both
pipeline stages are discarded at the next edge and their credits go back to
the counter, so no flit is on the pins after the clock in which the error was
seen. The slots of a discarded flit are lost, and the lost packets are
counted as closed: the packet left open by the last flit on the pins, and
every packet that starts in a discarded flit. ``o_event.parity_ctrl`` pulses
once, and the port leaves RUN in the next clock and returns its credits. It
forms no flit until ``i_quarantine_clear`` and pops only the slots that a link
down drops, so the stream is otherwise held in the unpacker.

``i_quarantine_clear`` resets the port like ``i_rst_n``. The counter is zeroed,
the state returns to STOP and the port requests activation again in the next
clock, whatever its stream holds. The
attached receiver must be reset with it. The rest of a packet that was cut by
the quarantine is dropped, because the port resumes at the next packet start.

7.5.8 Parity
============

Every output has odd byte parity in every clock, with CXS_CHECK 0 as well. One
check bit covers each byte of a bus, and the last check bit of CXSCNTL covers
its remaining bits. The payload pins are reset to zero with their check bits
set, and they hold their value between flits.

7.5.9 Assertions
================

The concurrent assertions at the end of the module are listed in the table
below. They are not compiled when SYNTHESIS is defined.

=====================================  ================================================
Assertion                              Property
=====================================  ================================================
``snz_cxs_egress_credit_max_a``        Credits held never exceed 15.
``snz_cxs_egress_credit_pins_a``       A count kept from the pins equals the counter
                                       plus the flits in the pipeline and the return.
``snz_cxs_egress_valid_credit_a``      CXSVALID only with a credit held.
``snz_cxs_egress_return_credit_a``     CXSCRDRTN only with a credit, never with a flit.
``snz_cxs_egress_stop_empty_a``        STOP is entered with no credit held.
``snz_cxs_egress_valid_run_a``         CXSVALID only in RUN and outside quarantine.
``snz_cxs_egress_return_deact_a``      CXSCRDRTN only in DEACTIVATE.
``snz_cxs_egress_req_state_a``         CXSACTIVEREQ matches the state.
``snz_cxs_egress_reset_a``             In reset no valid, request or return, and STOP.
``snz_cxs_egress_clear_a``             After a clear STOP, no credit, no quarantine.
``snz_cxs_egress_reset_pop_a``         Nothing is popped during either reset.
``snz_cxs_egress_cut_closed_a``        A cut flit never leaves a packet open.
``snz_cxs_egress_parity_a``            Single-bit outputs and CXSPRCLTYPE have odd parity.
``snz_cxs_egress_bus_parity_a``        CXSDATA and CXSCNTL have odd byte parity.
``snz_cxs_egress_placement_a``         Every flit sent follows the CXS placement rules.
``snz_cxs_egress_pop_a``               A pop never exceeds the shown count.
``snz_cxs_egress_count_a``             The shown count never exceeds CXS_SLOTS.
``snz_cxs_egress_pop_split_a``         The drop part of the pop is zero when a flit
                                       can be formed.
``snz_cxs_egress_cont_flow_a``         A started continuous-data group is formed in
                                       every clock that has a credit.
``snz_cxs_egress_known_a``             Control outputs are never unknown.
=====================================  ================================================

The placement check decodes each CXSCNTL value on the pins together with the
packet left open by the previous flit. It requires START and END bits to be
used from bit 0 upward, ENDERROR only with END, the first start at slot 0 when
no packet is open, every other start in the slot after the previous end, every
end at or after its start slot, and no empty flit.

7.5.10 Closed-packet count
==========================

Closed packets come from link-down closes, cuts at forced group ends and
quarantine losses. A quarantine can lose several packets in one clock, so
they are added to a backlog register that drains one ``closed_pkt`` pulse per
clock. The backlog is reset by ``i_rst_n`` only, so a quarantine clear loses
no count.

7.5.11 Verification
===================

The unit testbench ``tb_cxs_egress`` (``dv/unit/cxs_egress``) runs both builds
with assertions on. The testbench plays the stream buffer and the CXS
receiver, decodes every flit on the pins from CXSCNTL alone and compares the
slots with those it expects from the rules of the interface specification.
It checks parity on every output in every clock and the receiver's credit
count on every flit and return. It covers grants in ACTIVATE before
CXSACTIVEACK, grants that meet sends, flit formation with type changes and
group ends, a forced group end inside a packet, deactivation with credits
held and three grants racing into DEACTIVATE, a register request in the
middle of a group, continuous-data mode with a group fed slowly and with a
cut, link down with a packet open and with only a group open, a parity error
on each of the three inputs in mid-traffic followed by a clear, grants beyond
15 and in STOP, and a core reset in mid-traffic.
