============
2. Interface
============

This section specifies what is seen at the ports of ``snz_d2d_top``. The link
format on the lanes is given in section 3 and the registers in section 6.

2.1 Parameters
==============

One RTL serves both builds, and the top parameter ``SMALL`` selects one. The
values that follow from it are given below.

=======================  ============  ============
Value                    Large         Small
=======================  ============  ============
``SMALL``                0             1
Streams (port pairs)     4             2
CXS data width           512 bits      256 bits
CXSCNTL width            36 bits       14 bits
Packets per CXS flit     4             2
Slots per CXS flit       4             2
Data lanes + spares      64 + 4        16 + 1
Clocks per flit          1             4
Retry buffer (FEC = 0)   128 flits     32 flits
Receive pool per stream  1024 slots    512 slots
Ingress queue per port   112 slots     80 slots
=======================  ============  ============

The parameter ``CXS_CHECK`` (default 1) enables the parity checks on the CXS
inputs. Check bits are driven on every output whatever its value.

The parameter ``FEC`` (default 0) builds FEC mode (section 13) into either
build. The ports are the same with either value. The values that change with
``FEC``, the retry buffer among them, are given in section 13.2. Both
adapters of a link must have the same ``FEC`` value. A FEC build whose far
adapter has ``FEC = 0`` takes the link down on each HELLO from it in
HANDSHAKE, counts each in MODE_MISMATCHES and LINK_DOWNS and raises the
mode_mismatch interrupt (IRQ_STATUS bit 7), and neither adapter reaches
ACTIVE (section 13.8). FEC builds add the registers and interrupt bits of
section 13.10, and BUILD bit 1 reads 1 in them.

2.2 Clocks and resets
=====================

``i_clk`` runs the CXS ports, the adapter, the PHY lane interface and the
sideband at 600 MHz. ``i_pclk`` runs the APB port and is asynchronous to
``i_clk``. ``i_pclk`` may be stopped while no APB access is in progress. Each
domain has its own synchronous active-low reset, ``i_rst_n`` and
``i_presetn``.

``i_rst_n`` is registered once at the top level, and every unit of the core
takes its reset from that register. The core therefore enters reset one
clock after ``i_rst_n`` is sampled low and leaves it one clock after
``i_rst_n`` is sampled high. ``i_rst_n`` alone may be asserted for any number
of clocks, one or more. A core reset takes the link down for the far
adapter.

In the first clock in which ``i_rst_n`` is low the core is not yet in reset.
Its ports take their inputs as in any other clock, and the reset clears what
they took. In the first clock in which ``i_rst_n`` is high again the core is
still in reset, and its ports ignore every input. No port accepts a transfer
while the logic behind it is in reset. An APB access that reaches the
register block while the core is in reset completes with PSLVERR and has no
effect (section 6.7).

The outputs of the ``i_clk`` domain are registered. Each of them shows the
state from before the reset in the first clock in which ``i_rst_n`` is low and
in the next clock, and the reset state from the clock after those two to the
second clock in which ``i_rst_n`` is high again. The top level holds
CXSCRDGNT, CXSACTIVEACK, CXSDEACTHINT, CXSVALID, CXSCRDRTN, CXSACTIVEREQ and
their check bits at their reset values already in the second of those clocks,
in which the units have not yet reset them. In the reset state every port is
in STOP, every ingress port grants nothing and asserts CXSDEACTHINT, and every
egress port drives no CXSVALID, CXSCRDRTN or CXSACTIVEREQ. Every port leaves
reset in STOP.

The CXS interfaces attached to the adapter must be held in reset whenever
``i_rst_n`` is low. An interface reset with ``i_rst_n`` therefore never sees a
handshake output from before the reset, also after a reset of one clock.

An APB reset alone leaves the core, its registers and the link running. An
access in progress when ``i_presetn`` falls is dropped. A write whose request
had already reached the ``i_clk`` domain takes effect, and one whose request
had not does not, so software must read back a write that was cut by an APB
reset.

2.3 Ports
=========

In the tables below ``P`` is the number of streams, ``D`` the CXS data width,
``C`` the CXSCNTL width and ``L`` the number of physical lanes (68 or 17).
Every CXS signal has a check signal named with the suffix ``chk``, one bit per
started byte of the signal.

The CXS ingress ports are listed below. The adapter is the CXS receiver on
them, and signal ``i_ing_cxsvalid[p]`` belongs to stream ``p``.

========================  =====  ===========  =================================
Port                      Dir    Width        Description
========================  =====  ===========  =================================
``i_ing_cxsvalid``        in     P            CXSVALID
``i_ing_cxsdata``         in     P x D        CXSDATA
``i_ing_cxscntl``         in     P x C        CXSCNTL
``i_ing_cxsprcltype``     in     P x 3        CXSPRCLTYPE
``i_ing_cxslast``         in     P            CXSLAST
``i_ing_cxscrdrtn``       in     P            CXSCRDRTN
``i_ing_cxsactivereq``    in     P            CXSACTIVEREQ, synchronized inside
``o_ing_cxscrdgnt``       out    P            CXSCRDGNT
``o_ing_cxsactiveack``    out    P            CXSACTIVEACK
``o_ing_cxsdeacthint``    out    P            CXSDEACTHINT
========================  =====  ===========  =================================

The CXS egress ports are listed below. The adapter is the CXS transmitter on
them.

========================  =====  ===========  =================================
Port                      Dir    Width        Description
========================  =====  ===========  =================================
``o_egr_cxsvalid``        out    P            CXSVALID
``o_egr_cxsdata``         out    P x D        CXSDATA
``o_egr_cxscntl``         out    P x C        CXSCNTL
``o_egr_cxsprcltype``     out    P x 3        CXSPRCLTYPE
``o_egr_cxslast``         out    P            CXSLAST
``o_egr_cxscrdrtn``       out    P            CXSCRDRTN
``o_egr_cxsactivereq``    out    P            CXSACTIVEREQ
``i_egr_cxscrdgnt``       in     P            CXSCRDGNT
``i_egr_cxsactiveack``    in     P            CXSACTIVEACK
``i_egr_cxsdeacthint``    in     P            CXSDEACTHINT
========================  =====  ===========  =================================

The PHY, sideband, APB and interrupt ports are listed below.

========================  =====  ===========  =========================================
Port                      Dir    Width        Description
========================  =====  ===========  =========================================
``o_phy_tx_lane``         out    L x 32       Transmit word of each physical lane
``i_phy_rx_lane``         in     L x 32       Receive word of each physical lane
``i_phy_ready``           in     1            PHY lanes are running
``o_phy_sb_tx_valid``     out    1            Sideband byte valid
``o_phy_sb_tx_data``      out    8            Sideband byte
``i_phy_sb_rx_valid``     in     1            Sideband byte valid
``i_phy_sb_rx_data``      in     8            Sideband byte
``i_psel``                in     1            APB4 select
``i_penable``             in     1            APB4 enable
``i_pwrite``              in     1            APB4 write
``i_paddr``               in     12           APB4 byte address
``i_pwdata``              in     32           APB4 write data
``i_pstrb``               in     4            APB4 write strobes
``i_pprot``               in     3            APB4 protection, ignored
``o_prdata``              out    32           APB4 read data
``o_pready``              out    1            APB4 ready
``o_pslverr``             out    1            APB4 error
``o_irq``                 out    1            Level interrupt
========================  =====  ===========  =========================================

2.4 CXS signalling
==================

2.4.1 Parity
------------

When parity is in use, each check bit makes its byte, or its single-bit
signal, together with itself hold an odd number of ones. A bus has one check
bit per 8 bits and the last check bit covers the remaining bits, so CXSCNTL
has 5 check bits in the large build (bit 4 covers CXSCNTL bits 35 to 32) and 2
in the small build. CXSPRCLTYPE has one check bit.

2.4.2 CXSCNTL
-------------

CXSCNTL carries the fields START, START PTR, END, ENDERROR and END PTR. The CXS
reference document shows their bit order only in a figure that is not
available, so this specification fixes the order below. It is the one item to
check against the full CXS specification.

With ``N`` packets per flit, the fields are packed from bit 0 upward in this
order: START (``N`` bits), the ``N`` start pointers (START0PTR lowest), END
(``N`` bits), ENDERROR (``N`` bits) and the ``N`` end pointers (END0PTR
lowest). The resulting bit positions are given below.

===============  ========================  ========================
Field            Large (36 bits)           Small (14 bits)
===============  ========================  ========================
START[n]         n (3:0)                   n (1:0)
STARTnPTR        4 + 2n, 2 bits (11:4)     2 + n, 1 bit (3:2)
END[n]           12 + n (15:12)            4 + n (5:4)
ENDERROR[n]      16 + n (19:16)            6 + n (7:6)
ENDnPTR          20 + 4n, 4 bits (35:20)   8 + 3n, 3 bits (13:8)
===============  ========================  ========================

Start pointers count 16-byte units and end pointers count 4-byte words from
the start of the CXS flit. START and END bits are used from bit 0 upward.
END0 belongs to the packet that continues from the previous flit if there is
one, and otherwise to the first packet that starts in the flit. ENDERROR[n]
qualifies END[n].

2.4.3 Placement
---------------

The adapter expects and produces the CXS placement rules. A packet starts on
the first 16-byte boundary after the flit start or after the end of the
previous packet, occupies the following bytes without a gap, and ends on a
4-byte boundary. A packet that is still open at the end of a flit continues
at byte 0 of the next flit, so a flit that ends with an open packet is full.
A packet is at least 4 bytes long. The used part of a CXS flit is therefore
always a whole number of leading 16-byte slots.

A violation at an ingress port closes the affected packet with end error and
is counted.

2.4.4 Groups
------------

A group is a run of packets that must stay together. CXSLAST on a CXS flit
closes the group at the last used slot of that flit. If that slot does not
end a packet, the group closes at the end of that packet instead.

A group must not exceed 32 slots (512 bytes of slots), and the upstream is
required to assert CXSLAST often enough to keep within this limit. When a
group reaches 32 slots without a group end, the ingress ends the group on its
32nd slot and counts a group-overflow error, and the data is passed on
unchanged. An upstream that does not use CXSLAST must tie it high, so that
every CXS flit is a group.

CXS cannot show a group end inside a packet. When the forced group end falls
inside a packet, the far egress ends that packet on the 32nd slot with
ENDERROR (END PTR on the last word of the slot, CXSLAST set), drops the rest
of the packet and counts it as a closed packet.

The adapter keeps each group together on the link. At the egress a CXS flit
is closed at a group end and carries CXSLAST. CXSLAST is low on every other
egress flit.

2.4.5 Ingress credits and activation
------------------------------------

The ingress grants at most one credit per clock with CXSCRDGNT. It grants
while its port is in RUN, the link is active, and its slot queue has room for
every outstanding credit plus the new one, and one slot more while a credit is
outstanding or a packet is open (section 7.1), and it never holds more than
CXS_MAX_CREDIT = 15 outstanding credits. No grant is made in STOP, ACTIVATE or
DEACTIVATE. A credit returned with CXSCRDRTN or consumed by a flit is never
granted twice.

CXSACTIVEREQ and its check bit each pass through a two-flop synchronizer.
Because the two can resolve a clock apart, their parity is checked only once
the synchronized pair has been unchanged for two clocks, and the handshake
acts only on a value with good parity. CXSACTIVEACK is raised only while the
link is active, but it falls as soon as every credit has come back in
DEACTIVATE, whatever the link state, because the transmitter cannot return to
STOP otherwise. Flits and credit returns are accepted in RUN and DEACTIVATE,
also while the link is down, and a flit that is dropped still frees its
credit. The port moves to STOP only when every credit has come back.

A credit granted with CXSCRDGNT in clock t backs a flit or a credit return
from clock t + 1 on. A flit or a credit return that finds no such credit
outstanding is ignored and counted as a control error. This covers every
flit or return in STOP and ACTIVATE. When a flit and a return arrive in one
clock with one credit left, the flit takes it. A flit that is ignored, or
dropped in quarantine, is dropped whole, and each START bit in it counts as
a dropped packet. At most one control error is counted per clock.

The ingress never leaves a packet or a group open behind a dropped flit. When
a flit is ignored or dropped for a placement violation, and on quarantine
entry or a quarantine clear, a packet that was being queued is ended by one
slot with end error and group end (its data undefined), and a group that is
open with no packet open gets its group end on its last queued slot. Queueing
resumes at the next packet start.

2.4.6 Egress credits and activation
-----------------------------------

The egress credit counter is zero after reset, adds one in every clock with
CXSCRDGNT, and subtracts one for every flit sent and every CXSCRDRTN. A grant
in the same clock as a send or a return leaves the count unchanged. Credits
that arrive in ACTIVATE are counted. In DEACTIVATE the egress returns every
credit it holds with CXSCRDRTN, grants that race in included. Credits are
returned only in DEACTIVATE, at most one per clock and never in a clock with
CXSVALID.

The egress raises CXSACTIVEREQ when the link becomes active and stays in RUN
until CXSDEACTHINT is asserted, software requests deactivation, or the link
goes down. A group in progress is finished before the port deactivates. After
a deactivation it requests activation again, from STOP only, when its stream
holds data, the link is up, and neither CXSDEACTHINT nor a software request
is asserted. A link down that meets the port in ACTIVATE holds CXSACTIVEREQ
until CXSACTIVEACK arrives, and the port then enters RUN and deactivates at
once without sending, because the handshake has no path from ACTIVATE back to
STOP.

The software request (``egr_deact_req``) is a level. The port stays out of
RUN for as long as it is set, and requests again when it is cleared and the
stream holds data. A quarantine clear resets the port to STOP, and the port
requests activation in the next clock if the link is up and neither request
is asserted, whether or not its stream holds data.

A group in progress is finished before the port deactivates. The far packer
sends a group only when all of it is in its queue, so the rest of the group
is already on the link. On a clean link the rest of the group reaches the
egress within three link flits, and it leaves at one CXS flit per clock that
holds a credit. Replays add their round trips, and a receiver that asserts
CXSDEACTHINT must keep granting credits while CXSACTIVEREQ is high, because
the port cannot leave RUN with a group open otherwise.

A grant in STOP, or one that would make more than CXS_MAX_CREDIT credits
held, is ignored and counted as a control error. The credit count therefore
saturates at 15.

2.4.7 Egress flit formation
---------------------------

The egress builds each CXS flit from consecutive slots of its stream, in
order, under these rules:

* A flit holds at most one CXS flit's worth of slots (4 or 2).
* A flit is closed after a slot that ends a group, and that flit carries
  CXSLAST.
* A slot that starts a packet whose CXSPRCLTYPE differs from that of the
  flit's first slot opens a new flit.
* A flit whose last slot does not end a packet must be full, so the egress
  waits for more slots rather than send it short.
* CXSPRCLTYPE is the prcltype of the flit's first slot.

Otherwise a flit is sent as soon as its slots are available and a credit is
held. Packet bytes past the end pointer of a packet's last word, and unused
slots, are driven as zero.

In continuous-data mode, a register bit per egress port that may be changed
only in STOP, a group is started only when the whole group is in the stream
buffer. It then leaves on consecutive clocks in which a credit is held. A
credit granted in clock t carries a flit in clock t + 3 at the earliest, so
the egress's CXS_MAX_CREDIT_LATENCY is 3 clocks. After a packet cut at a
forced group end (section 2.4.4), the next group is checked in the same way
before it starts.

2.4.8 Errors and port resets
----------------------------

Each error is contained as given below. Every error is counted in the
port's counters (section 6). Data parity and placement errors raise their
interrupt causes, and a control error raises the quarantine cause only when
it quarantines the port (section 6.5).

.. list-table::
   :header-rows: 1
   :widths: 40 42 18

   * - Error
     - Action
     - Counted as
   * - Ingress parity on CXSDATA, CXSCNTL, CXSPRCLTYPE or CXSLAST (flit with
       CXSVALID)
     - Every packet with a byte in that CXS flit ends with end error
     - data parity error
   * - Ingress parity on CXSVALID or CXSCRDRTN (any clock), or on the stable
       CXSACTIVEREQ pair
     - Quarantine, with the open packet and group closed as in section 2.4.5
     - control error
   * - Ingress placement violation
     - The open packet closes with end error, the rest of the flit is dropped
     - placement error, and dropped packets
   * - Ingress flit or return without a credit
     - Ignored
     - control error
   * - Ingress flit dropped (quarantine, STOP, ACTIVATE, link down)
     - Dropped whole
     - dropped packets
   * - Egress parity on CXSCRDGNT, CXSACTIVEACK or CXSDEACTHINT
     - Quarantine. Flits not yet on the pins are discarded with their slots
     - control error, and closed packets
   * - Egress grant in STOP or beyond 15 credits
     - Ignored
     - control error
   * - Egress link down with a packet open
     - Closing flit with ENDERROR
     - closed packet

The ingress checks data parity and placement, and counts their errors, only
on a flit that holds a credit in a port that is not quarantined. A flit
ignored for lack of a credit or dropped in quarantine is not checked, and a
credited flit that arrives while the link is down is checked before it is
dropped.

A quarantined port grants nothing (ingress) or sends nothing (egress),
asserts CXSDEACTHINT (ingress), and leaves RUN as the handshake allows. An
ingress port drops every flit that arrives. The packets lost in an egress
quarantine are counted once each: the packet left open on the pins, and
every packet that starts in a discarded flit. Their remaining slots are
dropped after the clear up to the next packet start.

A quarantine clear (``quarantine_clear``) is a port reset. In the clock in
which it is asserted the port takes no flit, return or grant, and in the
next clock it is in STOP with no credit and no quarantine. The CXS interface
attached to the port must be reset with it. A core reset acts on every port
in the same way, in each clock in which the core is in reset (section 2.2).
After either, no ingress packet is open, so the placement rules of section
2.4.3 apply to the first flit from its first slot. An error counted just
before a clear is still reported.

2.5 PHY interface
=================

The lane words are exchanged every clock, with no valid strobe, and their
content is given in section 3. ``i_phy_ready`` is high while the PHY lanes
run, and the link manager starts training when it is high and the link is
enabled.

The sideband carries one byte per clock while its valid is high. The PHY is
expected to deliver the bytes in order with a fixed delay and no loss. The
sideband messages are given in section 5.

2.6 Link down
=============

When the link goes down, every ingress port asserts CXSDEACTHINT, grants
nothing, keeps accepting credit returns, and drops its queued slots and every
flit that still arrives, counting the dropped packets. When the link is up
again each ingress queues from the next packet start only, so a packet tail
is never sent as a packet. Each egress port closes a packet that it had
partly sent with a final flit whose END carries ENDERROR, drops the rest of
its stream, and accepts slots again only from a packet start. An egress with
a group open but no packet open sends no further flit, and the receiver sees
that group continue with the first packet after the link returns. No packet
is cut, so nothing is lost. Packets in
flight at a link down are lost and counted. A retrain loses nothing.

2.7 Requests that meet
======================

The outcome where two requests meet on one resource is given below.

=================================================  ==================================================
Requests                                           Outcome
=================================================  ==================================================
Egress: CXSCRDGNT with a flit sent                 Credit count unchanged
Egress: CXSCRDGNT with CXSCRDRTN                   Credit count unchanged
Egress: CXSCRDGNT in ACTIVATE                      Counted
Egress: CXSCRDGNT in DEACTIVATE                    Returned with CXSCRDRTN
Ingress: flit arriving in DEACTIVATE               Accepted
Ingress: CXSCRDRTN with a flit in one clock        Both consume a credit
Ingress: link down with a flit arriving            Flit dropped and counted
Ingress: CXSCRDRTN and a flit with one credit      The flit takes it, the return is a control error
Ingress: flit in STOP or ACTIVATE                  Dropped, control error and dropped packets
Ingress: grant with CXSACTIVEACK rising            Allowed, the grant is in RUN
Ingress: return or flit in DEACTIVATE              Accepted, no grant in DEACTIVATE
Ingress: quarantine entry with a packet open       Packet closed by one end-error slot
Ingress: quarantine clear with a packet queued     Packet closed, queueing resumes at a start
Egress: CXSCRDGNT with 15 credits held             Ignored, control error
Egress: CXSCRDGNT in STOP                          Ignored, control error
Egress: quarantine with flits in the pipeline      Flits discarded, packets counted as closed
Egress: deactivation request with a packet cut     Not possible, a cut ends the packet
CXSDEACTHINT with a group in progress (egress)     The group in progress is finished first
Retrain request with link down                     Link down wins, the retrain is dropped
Counter clear with an event counted in that clock  Counter holds that clock's increment
Counter read with an event counted in that clock   The value before the event, the next read shows it
IRQ_STATUS read with its source in that clock      The value before the event, the next read shows it
IRQ_STATUS W1C with its source in that clock       The status bit stays set
APB access served or performed in core reset       PSLVERR, no effect
APB reset with an access in progress               Access dropped, a served write is carried out
=================================================  ==================================================

2.8 Latency
===========

On an idle link in the large build, with the egress port in RUN and holding
credit, the latency figures below apply to a packet whose group is one CXS
flit.

=============================  ======  ==========================================================
Path                           Clocks  Measured from, to
=============================  ======  ==========================================================
CXS ingress to lane output     10      Clock in which the ingress samples CXSVALID with the
                                       packet's first flit, to the clock in which the first
                                       lane word of the flit carrying its first slot is driven
Lane input to CXS egress       12      Clock in which the last lane word of the flit is on
                                       ``i_phy_rx_lane``, to the clock in which the egress
                                       drives CXSVALID with the packet's first flit
=============================  ======  ==========================================================

A group that spans CXS flits is held until it is whole, which adds its own
arrival time. These figures hold for ``FEC = 0``, and FEC builds have the
budget of section 13.11 (12 and 15 clocks).
