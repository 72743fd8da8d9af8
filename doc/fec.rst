============
13. FEC mode
============

FEC mode is a link layer for links whose raw bit error rate is too high for
CRC and go-back-N alone. Every flit carries eight parity bytes of a
Reed-Solomon code that corrects one byte in each of four interleaved
codewords, and a flit that cannot be corrected is sent again alone, not with
every flit after it. The top parameter ``FEC`` builds FEC mode into the large
or the small build, and a build with ``FEC = 0`` is the released adapter. The
testbench runs FEC mode in four builds: ``large_fec`` and ``small_fec`` set
``FEC`` on both dies, and ``large_mix`` and ``small_mix`` on die A only
(section 12.1.1). The steps of FEC mode that have not been run yet are listed
in section 10.3.

13.1 Design
===========

Two units are added between the link layers and the lane unit, as shown
below.

.. code-block:: text

    packer   --> link_tx --> fec_enc --> lane (tx) ----> lanes out
    unpacker <-- link_rx <-- fec_dec <-- lane (rx) <---- lanes in
                             fec_dec --> corrected lanes --> link_mgr counters

``snz_fec_enc`` fills the parity bytes of every flit that ``snz_link_tx``
builds. The parity of all bytes but the CRC is computed beside the CRC
stages of ``snz_link_tx``, and the CRC's share is added in one more stage.
``snz_fec_dec`` computes the syndromes of every received flit in one stage,
locates and corrects in a second, and reports the logical lane of each
corrected symbol. ``snz_link_rx`` then checks the CRC of the corrected flit.

The link layers replace go-back-N with selective replay. Flits are numbered
modulo 512. The receiver keeps good data flits that arrive after a gap in a
receive replay buffer, delivers them in order once the gap is filled, and
requests each gap once. The transmitter sends again only the flits
requested, ahead of new flits. The packer fills at most 13 payload slots per
flit. The link manager carries the mode in the sideband handshake, keeps a
correction score per lane and holds the new registers.

The unpacker, the lane unit and the CXS ports are unchanged, and so are the
remote credit pools (section 4.2) and the training and retrain sequence
(section 5). The registers of section 6 keep their addresses. Section 13.10
gives the new registers and the counters that count differently. In FEC
builds the rules of this section replace the slot use of section 3.1, the
sequence and acknowledge rules of section 4.3, the NAK, replay and discard
rules of section 4.5, the replay counting of section 5.4 and the use of
flag bit 3 in section 5.5. Every other rule of sections 2 to 6 holds as
written.

13.2 Build parameter
====================

The top parameter ``FEC`` (default 0) selects the link layer. A build with
``FEC = 0`` is the released adapter bit for bit, with the flit format,
registers, latencies and figures of sections 2 to 12. A build with
``FEC = 1`` always runs FEC mode, and no register selects the mode. Both
adapters of a link must be built with the same ``FEC`` and ``SMALL`` values.
The top-level ports are those of section 2.3 in both cases.

The ``FEC = 0`` builds have been compared with the released RTL by structure
only. Yosys read each build with ``read_slang``, the macros as black boxes,
and ran ``proc``, ``opt -full``, ``flatten``, ``opt -full`` and ``stat``. Both
builds gave the same word-level cell count for every cell type as the released
RTL. This comparison is not a formal equivalence proof, and no make target
runs it.

The values that change with ``FEC`` are given below.

=========================  ==============  ==============  ==============
Value                      ``FEC = 0``     ``FEC = 1``     ``FEC = 1``
                                           large           small
=========================  ==============  ==============  ==============
Payload slots per flit     14              13              13
RETRY_DEPTH                128 or 32       256             64
Sequence numbers           modulo 256      modulo 512      modulo 512
Receive replay buffer      none            256 flits       64 flits
Replay queue               none            16 runs         16 runs
NAK send queue             none            4 runs          4 runs
Goodput bound              87.5%           81.25%          81.25%
=========================  ==============  ==============  ==============

A window of RETRY_DEPTH flits covers an acknowledgment round trip of up to
256 clocks in both FEC builds (256 flits of one clock, or 64 flits of four
clocks). The retry buffer keeps its macros: 256 rows in eight 256x256
macros in the large build and 64 rows in eight 64x256 macros in the small
build.

13.3 Flit format
================

13.3.1 Slots
------------

A flit in FEC mode uses its slots as given below.

=======  ============  ==============================
Slot     Flit bytes    Content
=======  ============  ==============================
0        0 to 15       Header bits 0 to 127
1 to 13  16 to 223     Payload slots 0 to 12
14       224 to 231    Header extension
14       232 to 239    FEC parity
15       240 to 251    Header bits 128 to 223
15       252 to 255    CRC
=======  ============  ==============================

Payload slot ``i`` is flit slot ``i + 1``, as in CRC mode. The header keeps
the bit positions of section 3.2, with the changes below:

* The slot count is 0 to 13. A good flit with a slot count above 13 is a
  fatal link error.
* Sequence bits 11:4 hold bits 7:0 of the sequence number, and
  acknowledge bits 19:12 hold bits 7:0 of the acknowledge number. Bit 8 of
  each is in the extension.
* The NAK bit (header bit 20) is sent as 0 and ignored on receipt.
* Slot map entry 13 (header bits 218:208) is sent as zero and ignored on
  receipt.

13.3.2 Header extension
-----------------------

Extension bit ``i`` is flit bit ``1792 + i``, that is bit ``i mod 8`` of
byte ``224 + i div 8``. The fields are given below.

=================  ==============  ==============  =================================================
Field              Extension bits  Flit bits       Meaning
=================  ==============  ==============  =================================================
Sequence bit 8     0               1792            Bit 8 of the sequence number
Acknowledge bit 8  1               1793            Bit 8 of the acknowledge number
NAK valid          2               1794            The header carries a selective NAK run
NAK first          11:3            1803:1795       First sequence number of the run
NAK count          20:12           1812:1804       Numbers in the run, 1 to RETRY_DEPTH
Reserved           63:21           1855:1813       Zero
=================  ==============  ==============  =================================================

When NAK valid is 0, NAK first and NAK count are 0. A receiver ignores the
reserved bits, and the NAK fields when NAK valid is 0. A run is a range of
consecutive sequence numbers modulo 512, from NAK first to NAK first + NAK
count - 1. The count reaches RETRY_DEPTH when an idle flit shows a whole
window of lost flits (section 13.6.2).

Slot count, sequence number (with its bit 8), slot map and slots are fixed
when a data flit is first built. Acknowledge (with its bit 8), the NAK
fields and the freed counts are written afresh every time a flit is sent,
replays included.

13.3.3 CRC
----------

The CRC is computed as in section 3.3 over bytes 0 to 251, with bytes 232 to
239 taken as zero. The transmitter computes it before the parity is placed,
and the receiver checks it on the corrected flit with those bytes set to
zero. The parity covers the CRC bytes.

13.4 Reed-Solomon code
======================

13.4.1 Field and codewords
--------------------------

The code works in GF(2^8) with the primitive polynomial
x^8 + x^4 + x^3 + x^2 + 1 (0x11D). Flit byte ``b`` is read as a field
element whose bit ``k`` (flit bit ``8*b + k``) is the coefficient of x^k.
Addition is exclusive OR. The primitive element is alpha = 0x02, and
``log(v)`` is the exponent ``i`` in 0 to 254 with alpha^i = v.

The flit holds four codewords. Codeword ``c`` (0 to 3) has the 64 symbols
``r_j = byte 4*j + c`` for ``j`` = 0 to 63. The symbols fall on the flit as
given below.

=========  ==============  ===============================
Symbol j   Flit bytes      Content
=========  ==============  ===============================
0 to 3     0 to 15         Header, slot 0
4 to 55    16 to 223       Payload slots 0 to 12
56, 57     224 to 231      Header extension
58         232 to 235      Parity P0 of codewords 0 to 3
59         236 to 239      Parity P1 of codewords 0 to 3
60 to 62   240 to 251      Header, slot 15
63         252 to 255      CRC
=========  ==============  ===============================

13.4.2 Parity
-------------

The parity symbols of each codeword are chosen so that both syndromes are
zero:

``S0 = sum of r_j`` and ``S1 = sum of r_j * alpha^j``, over ``j`` = 0 to 63.

With ``A`` and ``B`` the same sums over every symbol except ``j`` = 58 and
59, the parity of codeword ``c`` is

``r_58 = alpha^172 * B + alpha^231 * A = 0x7B * B + 0xF5 * A``, placed in byte ``232 + c``,

``r_59 = A + r_58``, placed in byte ``236 + c``.

13.4.3 Decoding
---------------

The receiver computes S0 and S1 of each codeword. When both are nonzero,
``j = (log(S1) - log(S0)) mod 255``. The codeword is then decoded as given
below.

=====================  ==================================================
Syndromes              Outcome
=====================  ==================================================
S0 = 0 and S1 = 0      Clean
Both nonzero, j < 64   Corrected: symbol ``r_j`` is replaced by r_j + S0
Both nonzero, j >= 64  Uncorrectable
Exactly one nonzero    Uncorrectable
=====================  ==================================================

Every single-symbol error is corrected, whichever symbol it hits. A
corrected parity, extension or CRC symbol counts as a correction like any
other. A two-symbol error in one codeword is uncorrectable, or its syndromes
point to some other symbol below 64 (about 64 in 255 of them) and that
symbol is wrongly corrected, which the CRC then catches.

13.4.4 Lane of a symbol
-----------------------

The lane striping of section 3.5 places the symbols as follows.

* Large build. Byte ``b`` is carried on logical lane ``b div 4``, so symbol
  ``j`` of every codeword is on logical lane ``j``. One lane word holds one
  symbol of each codeword, so a flit with one lane wholly corrupted is
  corrected.
* Small build. Byte ``b`` is carried in beat ``b div 64`` on logical lane
  ``(b mod 64) div 4``, so symbol ``j`` is on logical lane ``j mod 16`` in
  beat ``j div 16``. A lane carries four symbols of each codeword, and only
  an error within one beat of one lane is always corrected.

The corrected-symbol counters and the lane correction rule use these logical
lanes.

13.4.5 Example
--------------

The idle flit whose bytes 0 to 251 are all zero has the CRC 0xA66359F1, so
bytes 252 to 255 are F1 59 63 A6, and its parity bytes 232 to 239 are
6C C0 16 18 9D 99 75 BE. All four codewords then have S0 = S1 = 0.

With byte 77 changed by 0x5A, codewords 0, 2 and 3 stay clean and codeword 1
has S0 = 0x5A and S1 = 0x94. Their logs are 19 and 38, so symbol 19 (byte 77)
is corrected by adding 0x5A. The correction is counted on logical lane 19 in
the large build and on logical lane 3 (beat 1) in the small build.

With bit 0 of bytes 0 and 4 both flipped, codeword 0 has S0 = 0 and
S1 = 0x03, and the flit is uncorrectable.

13.5 Receive checks
===================

Every flit is decoded first, then each correctable codeword is corrected,
then the CRC is checked on the corrected flit, and only a good flit goes on
to the sequence rules. A flit is bad when one of its codewords is
uncorrectable or when its CRC fails after correction. The outcomes are given
below.

====================================  =====  =====  ==========================================
Codewords                             CRC    Flit   Counted in
====================================  =====  =====  ==========================================
All clean                             Good   Good   Nothing
None uncorrectable, some corrected    Good   Good   CORRECTED_FLITS
Some uncorrectable                    Any    Bad    UNCORRECTABLE_FLITS, CRC_ERRORS
None uncorrectable                    Bad    Bad    BAD_AFTER_CORRECTION, CRC_ERRORS
====================================  =====  =====  ==========================================

Every corrected symbol also adds one to CORRECTED_SYMBOLS of its logical
lane, whatever the outcome of its flit. As in CRC mode, flits are counted
only from the first good flit since the link came up or returned from
retrain, that flit included, because alignment markers can arrive before it.
A bad flit is counted and nothing else happens. Its acknowledge, NAK run and
freed counts are not taken, and what it lost shows up as missing numbers
when the next good flit arrives.

The bad flits of this section are the flits with a bad CRC of sections 4.6
and 5.4, and its good flits are those with a good CRC there, so a run of
``bad_flit_threshold`` consecutive bad flits starts a retrain as in CRC
mode, and ``crc_error`` is raised for each of them.

13.6 Selective replay
=====================

13.6.1 Sequence numbers
-----------------------

Data flits are numbered modulo 512 from 0 after the link comes up, and
every comparison below is modulo 512. An idle flit carries the next number
to be sent without consuming it. The acknowledge field is 511 until the
first flit is delivered.

The transmitter keeps at most RETRY_DEPTH data flits unacknowledged. With
``u`` the oldest unacknowledged number (far acknowledge + 1) and ``n`` the
next number, a new data flit is sent only if ``(n - u) mod 512`` is below
RETRY_DEPTH. A far acknowledge is taken only if it lies between the last one
taken and the last number sent, as in section 7.3.2.

The receiver's expected number ``e`` is the next number to deliver. For a
data flit with number ``s`` it uses ``d = (s - e) mod 512``:

* ``d = 0``: the expected flit.
* ``d`` = 1 to RETRY_DEPTH - 1: ahead, inside the window ``e`` to
  ``e + RETRY_DEPTH - 1``.
* ``d`` = RETRY_DEPTH to 511: behind, a duplicate.

A data flit on the link is never more than RETRY_DEPTH behind ``e`` or
RETRY_DEPTH - 1 ahead of it, because the transmitter keeps at most
RETRY_DEPTH flits unacknowledged and ``e`` never passes the transmitter's
next number. Modulo 512 therefore tells every case apart in both builds.
With numbers modulo 256 a timer replay more than 128 behind would look
ahead and be delivered twice.

13.6.2 Receiver
---------------

The receiver keeps the state below.

=======================  ============  =======================================================
State                    Link-up       Content
=======================  ============  =======================================================
Expected number ``e``    0             Next number to deliver
Next seen ``h``          0             Highest next number shown by the sender, ``e`` to
                                       ``e + RETRY_DEPTH``
Held set                 empty         Numbers held in the receive replay buffer
NAK send queue           empty         Runs waiting for an outgoing header (section 13.6.3)
NAK timer                0             Clocks since ``e`` last advanced while ``e`` is missing
=======================  ============  =======================================================

A number is missing when it lies from ``e`` to ``h - 1`` and is not held.
The acknowledge field of every flit sent carries ``e - 1``, the last number
delivered in order. The transmitter therefore frees only delivered flits,
and no held flit can be overwritten.

Every good flit is handled in the steps below, in this order.

1. Its acknowledge, NAK run and freed counts go to the transmitter and the
   packer, duplicates included.
2. It shows the sender's next number ``N``: its sequence number + 1 for a
   data flit, and its sequence number for an idle flit. If
   ``(N - e) mod 512`` is between 1 and RETRY_DEPTH and above
   ``(h - e) mod 512``, the numbers from the old ``h`` up to ``N - 1`` are
   newly shown and ``h`` becomes ``N``. Those of them that are missing (all
   but a data flit's own number) form one new run, which is counted in
   SEQ_ERRORS and requested as section 13.6.3 gives.
3. A data flit whose number is held is a duplicate, at ``d = 0`` as well.
   Otherwise a data flit with ``d = 0`` is delivered, and one with ``d``
   from 1 to RETRY_DEPTH - 1 is written into the receive replay buffer and
   held. Any other data flit is a duplicate. A duplicate is dropped and
   counted in DUPLICATES.

A good flit finds at most one new run, because every held number lies below
``h`` and the numbers it newly shows are consecutive.

The receiver delivers at most one flit per flit cycle. The arriving flit is
classified against ``e`` and the held set as they stand at the start of the
flit cycle. The arriving flit is then delivered if ``d = 0`` and ``e`` is not
held, and otherwise the held flit with number ``e`` is delivered if there is
one. When a copy of ``e`` arrives while ``e`` is held, the held copy is
therefore delivered in that flit cycle. Every delivery removes its number
from the held set, whichever copy is delivered, and advances ``e`` by one,
so a held number always lies from ``e`` to ``e + RETRY_DEPTH - 1``. After a
gap is filled the held flits that follow are delivered in order, one per
flit cycle, while later flits keep arriving and are held.

13.6.3 NAK requests
-------------------

Each newly found run is placed in the NAK send queue, except during a
retrain (below). The queue holds four runs in arrival order. Every flit
sent, data or idle, takes the run at the head of the queue into its header
extension, and the run leaves the queue (counted in SELECTIVE_NAKS_SENT). A
flit sent with the queue empty has NAK valid 0.

The NAK timer counts clocks while ``e`` is missing, the link is ACTIVE and
no retrain is in progress. It is cleared when ``e`` advances and when it
fires, and it is held at 0 outside ACTIVE and during a retrain. When it
reaches ``nak_timeout`` it fires and requests the run that starts at ``e``.
The run stops before the first held number after ``e``, which it does not
include, or ends at ``h - 1`` when no number after ``e`` is held. Its NAK
count is therefore ``(x - e) mod 512`` for the first held number ``x``, or
``(h - e) mod 512``, and lies from 1 to RETRY_DEPTH.

The timer run is formed from ``e``, ``h`` and the held set as they stand at
the start of the clock in which the timer fires. The search of the held set
may be pipelined, so the run is queued in that clock or up to 4 clocks
later, and timer runs are queued in the order in which the timer fired. A
timer run is dropped if ``e`` advances in the clock in which the timer fires
or in any later clock up to the one in which the run would be queued. A run
found in the clock in which a timer run is queued goes in after it.

Each flit sent takes one run, and each good flit received adds at most one
found run, so the queue fills only when the NAK timer adds runs faster than
that, with a ``nak_timeout`` of a few clocks. A run that finds the queue
full is dropped, and the NAK timer requests its numbers again once ``e``
reaches them. A run is requested once, so a run whose NAK or replay is lost
is requested again only by the NAK timer when ``e`` reaches it, or replayed
by the far replay timer when it is the oldest unacknowledged flit. In FEC
mode ``nak_timeout`` must be less than the far ``replay_timeout`` plus the
acknowledgment round trip, or a run whose NAK and replay are both lost is
recovered one flit per replay timeout.

Entering RETRAIN empties the NAK send queue, clears the NAK timer and drops
a timer run that is being formed. While the retrain lasts no run is queued.
A run found in that time is counted in SEQ_ERRORS and its numbers become
missing, but it is not requested, because the replay that follows the
retrain sends every unacknowledged flit.

13.6.4 Transmitter
------------------

A good flit with NAK valid is taken after its acknowledge has been applied
and is counted in SELECTIVE_NAKS_RECEIVED. Of its run, the transmitter
replays the numbers that are sent and still unacknowledged. With ``u`` the
oldest unacknowledged number, ``k = (n - u) mod 512`` the flits outstanding,
``f`` the run's first number and ``m`` its count:

* If ``(f - u) mod 512`` is below ``k``, the run from ``f`` with
  ``min(m, k - (f - u) mod 512)`` numbers is queued.
* Otherwise, if ``(u - f) mod 512`` is below ``m``, the run from ``u`` with
  ``min(m - (u - f) mod 512, k)`` numbers is queued.
* Otherwise nothing is queued.

A run with no numbers is not queued.

A queued run is counted in REPLAYS. The replay queue holds 16 runs in
arrival order. A run that finds it full is dropped and counted in
NAKS_DROPPED, and the receiver's NAK timer recovers it. Found runs alone
cannot fill the queue. Each covers at least one lost flit and arrives no
faster than those flits were lost, and no new data flit is sent while a run
is queued. The queue fills when the NAK timer requests the same run again
and again faster than it is replayed, with a ``nak_timeout`` well below the
round trip.

The transmitter chooses the flit of each flit cycle in the order below.

1. The timer replay, if one is due: the oldest unacknowledged flit.
2. The next number of the run at the head of the replay queue.
3. A new data flit, if the packer offers one and the window has room.
4. An idle flit.

A replay flit carries the slot count, sequence number, slot map and slots
with which it was first sent, and a fresh acknowledge, extension (with the
NAK run from the local receiver) and freed counts. Each replay flit is
counted in FLITS_REPLAYED. A number of a queued run is skipped, without
using a flit cycle, when it is already acknowledged in the clock in which
the retry buffer read for it would be issued, and a run left with no numbers
leaves the queue. A timer replay that is due while a run is being sent goes
between two of the run's flits, and the run then continues.

The retry buffer has one port. A new data flit is written in the clock in
which it is taken, and a replay flit is read in the clock before its flit
cycle. No new data flit is taken in a clock in which a replay becomes due or
a replay flit is read. When a replay becomes due while none is in progress,
the flit whose tick falls in that same clock is an idle flit, and the replay
flits follow on consecutive flit cycles from the next one. In the small
build this costs a flit only when the replay becomes due in a tick clock.

The replay timer counts clocks while data flits are outstanding, the link is
up and no retrain is in progress. Acknowledge progress clears it, and so
does every head replay (below), its own expiry included. It expires when it
reaches ``replay_timeout``. The expiry is counted in REPLAY_TIMEOUTS and in
REPLAYS, raises the replay_timeout interrupt, and makes a timer replay due.
A timer replay sends one flit, the oldest unacknowledged flit at the time it
is chosen, and none if nothing is outstanding by then. An expiry while a
timer replay is still due leaves one replay due.

13.6.5 Replays without progress
-------------------------------

Losses that are independent of one another each get their own run while the
acknowledge stands still, so in FEC mode only head replays count toward
``retrain_threshold``. A head replay is a replay that starts at the oldest
unacknowledged flit: a timer expiry, the replay after a retrain, or a
queued NAK run whose first number after the clipping of section 13.6.4 is
``u``, judged in the clock in which the run is received and clipped. Every
head replay is reported to the link manager as ``replay_start``, with
``no_progress`` when the acknowledge has not advanced since the previous
head replay. The first head replay after the link comes up and the replay
after a retrain are reported without ``no_progress``, so each starts a new
count at 1, and the count of section 5.4 works unchanged. A NAK run that
starts after ``u`` is not reported, and neither is a run dropped at a full
replay queue. A timer expiry and a head NAK run in the same clock give one
report. In different clocks they give two reports, and both count toward
``retrain_threshold``, even when both replay the same flit. With a
``retrain_threshold`` of 1 or 2 one lost head NAK can therefore start a
retrain, because the replay timer's expiry and the NAK timer's run of the
same flit then give two head replays with no acknowledge progress between
them.

13.6.6 Retrain and link down
----------------------------

On a retrain the receiver keeps ``e``, ``h``, its held flits and so its
missing numbers, and it goes on delivering held flits in order while the
retrain lasts. While the transmit link layer is stopped for the retrain
(section 5.4), the transmitter empties its replay queue, clears the replay
timer, drops a due timer replay and ignores arriving NAK runs, which are
still counted in SELECTIVE_NAKS_RECEIVED. When flits resume it replays every
unacknowledged flit in order, from ``u`` to ``n - 1``, as one run at the
head of the queue, if any flit is outstanding. The receiver delivers or
holds the flits it was missing and drops the others as duplicates. A copy
that arrives at ``e`` while ``e`` is held is one of them, and the held copy
is delivered in its place (section 13.6.2).

When the link goes down, the receiver returns ``e`` and ``h`` to 0 and its
acknowledge to 511, flushes every held flit and empties its NAK send queue,
and the transmitter returns ``n`` to 0 and its far acknowledge to 511,
empties its replay queue and drops its retry buffer contents. Held flits are
lost like every flit in flight at a link down (section 2.6).

13.6.7 Requests that meet
-------------------------

The outcome where two events meet in the link layers is given below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - A NAK run and a timer replay of the same flit
     - The flit is sent by the timer replay and again by the run, unless it
       is skipped as acknowledged (section 13.6.4). The receiver drops the
       later copy as a duplicate. Both copies count in FLITS_REPLAYED. Both
       are head replays when they start at ``u``, reported as section
       13.6.5 gives.
   * - A NAK run overlapping a run already queued
     - Queued as it is. The overlapping numbers are sent again unless they
       are skipped as acknowledged, and the receiver drops them as
       duplicates.
   * - A replay arriving during a backlog drain, of a flit already delivered
     - Duplicate, dropped and counted. The drain goes on, one flit per flit
       cycle.
   * - A replay arriving during a backlog drain, of a flit that is held
     - Duplicate, dropped and counted. The held copy is delivered in its
       turn.
   * - A copy arriving at ``d = 0`` while its number is held, after a
       retrain or during a drain
     - Duplicate, dropped and counted in DUPLICATES. The held copy is
       delivered in the same flit cycle and leaves the held set. Neither
       copy stays held, so the entry cannot stand for a later number.
   * - A replay arriving during a backlog drain, of a missing flit
     - Held, and delivered in its turn. A missing flit at ``e`` cannot
       arrive during a drain, because the drain stops at the first missing
       number.
   * - A retrain during a backlog
     - Held flits and missing numbers are kept and the drain goes on. The
       replay after the retrain sends every unacknowledged flit, and the
       receiver keeps only those it was missing. The copies of held flits
       are duplicates, and the held copies are delivered in order.
   * - A link down during a backlog
     - Held flits are flushed without a count, and their packets are lost
       with every packet in flight (section 2.6). The egress closes a packet
       that it had partly sent and counts it in EGR_CLOSED.
   * - An acknowledge that frees flits queued for replay
     - The freed flits are skipped without using a flit cycle. A run that is
       wholly freed leaves the queue unsent.
   * - A NAK run for numbers not yet sent or already acknowledged
     - Only the numbers that are sent and unacknowledged are queued. A run
       with none is counted in SELECTIVE_NAKS_RECEIVED and does nothing else.
   * - A run or a window that crosses 511
     - Numbers continue from 0. First 506 with count 10 is 506 to 511 and 0
       to 3.
   * - A timer replay more than 128 behind ``e`` (large build)
     - Behind by RETRY_DEPTH or less, so a duplicate, dropped and counted.
   * - A NAK run that finds the replay queue full
     - Dropped and counted in NAKS_DROPPED. Runs already queued and a due
       timer replay are unchanged.
   * - A found run or a timer run that finds the NAK send queue full
     - The run is dropped, and the NAK timer requests it once ``e`` reaches
       it.
   * - A run found in the clock in which a timer run is queued
     - The timer run is queued first.
   * - A bad flit during a backlog drain
     - Counted. The drain goes on.
   * - A read and a write of the same receive replay buffer entry in one
       clock
     - Never issued by the receiver, because a number is written only while
       it is missing and read only while it is held. The wrapper's
       simulation model returns unknown read data and its assertion fails
       (section 13.9.3).
   * - A lane correction run and a bad-flit run in the same clock
     - One retrain. Both runs are counted.

13.7 Lane health
================

FEC hides a dead lane in the large build. Every flit then gets one corrected
symbol per codeword, no flit is bad and no retrain starts, while the
codewords have no correction left for random errors. The receiver therefore
keeps, for each logical lane, a correction score that rises quickly with
flits corrected on that lane and falls slowly with flits that are not. The
scores follow the rules below.

* A flit counts toward the rule when it is counted by section 13.5 and the
  link is ACTIVE with no retrain in progress, whether it is good or bad.
* A counted flit with one or more corrected symbols on a lane adds 8 to that
  lane's score, and a counted flit with none subtracts 1, down to 0. A score
  has 16 bits and saturates at 65535.
* A lane's run starts when its score leaves 0 and ends when the score
  returns to 0 or a retrain clears it.
* A counted flit that leaves a lane's score at ``lane_correction_threshold``
  or above, where the threshold is not 0, reports one lane correction run
  unless the lane has already reported in its current run. The run is
  counted in LANE_CORRECTION_RUNS, raises the lane_correction_run interrupt
  and is a local retrain request handled as a bad-flit run (section 5.4).
  Lanes that reach the threshold in the same flit give one report.
* Entering RETRAIN clears every score, and the scores are zero in every
  state other than ACTIVE.
* A ``lane_correction_threshold`` of 0 turns the rule off.

The retrain's PRBS step marks the dead lane and maps a spare. The reset
value of the threshold is 256, which 32 counted flits in a row with a
correction on one lane reach. A lane with a correction in more than one
counted flit in 9 gains on average, so a dead lane is found under any mix of
data, idle and short flits that corrupts it that often. A lane corrected in
one counted flit in 9 or fewer, evenly spread, never reaches 256. Random
errors at 1e-5 per bit put a corrected symbol on a given lane in about
3.2e-4 of flits in the large build and 1.3e-3 in the small build. A score
then changes by about -1 per flit on average, and the chance that random
errors alone bring it to 256 is below 1e-80 per flit. A lane corrupted in
every data flit, with a data flit in every second flit cycle, reaches 256
with its 37th data flit, the 73rd counted flit from the first one.

A lane stuck at the value that a flit carries on it corrupts no symbol of
that flit, and the flit lowers the score. Idle flits have zero payload slots
and short flits zero unused slots (section 3.1), so a lane stuck at 0 that
carries only payload bytes is found only under traffic, as in CRC mode
(section 4.6), and only while more than one counted flit in 9 carries a
nonzero byte on it.

In the small build a lane carries four symbols of each codeword, so a dead
lane makes flits bad and the link retrains by the rules of CRC mode. Under
traffic at the reset thresholds the head replays without progress (section
13.6.5) reach ``retrain_threshold`` long before ``bad_flit_threshold``
flits in a row turn bad, so the bad-flit run of section 4.6 starts the
retrain only with a lower ``bad_flit_threshold`` or a higher
``retrain_threshold``.

13.8 Mode in the handshake
==========================

Bit 3 of the flags byte of every sideband message carries the mode. FEC
builds send 1 there. Released adapters and ``FEC = 0`` builds send it as 0
and ignore it, as section 5.5 gives for flag bits 7 to 3, and FEC builds
treat bits 7 to 4 in the same way.

A FEC build checks bit 3 of every HELLO that it receives in HANDSHAKE with a
good CRC-8, and no other message. A HELLO with bit 3 clear is a mode
mismatch. The HELLO is not taken (its tag is not latched), and the state
machine moves to LINK_DOWN in the next clock. The mismatch is counted in
MODE_MISMATCHES and LINK_DOWNS and raises the mode_mismatch interrupt. After
64 clocks in LINK_DOWN the FEC build starts a new handshake, and it goes
down again on the next HELLO for as long as the far adapter stays the same.
It never leaves HANDSHAKE toward PRBS and never reaches ACTIVE.

A released adapter on the other end never sees the done flag of the FEC
build's HELLO, because the FEC build latches no tag. It therefore waits in
HANDSHAKE, which has no timeout (section 5.3), counts no link down and
raises no interrupt. Only the FEC build reports the mismatch.

13.9 Unit interfaces
====================

The ports of the two FEC units and of the new RAM wrapper are given below,
because they have tests of their own. The other ports between units are not
part of this specification.

13.9.1 Encoder
--------------

``snz_fec_enc`` has no parameters. Its ports are listed below.

==================  =====  =====  ===================================================================
Port                Dir    Width  Description
==================  =====  =====  ===================================================================
``i_clk``           in     1      Clock
``i_rst_n``         in     1      Synchronous active-low reset
``i_cover_valid``   in     1      Covered bits valid, in the clock in which they enter the CRC stages
``i_cover``         in     2016   Flit bits 0 to 2015, with bytes 232 to 239 zero
``i_flit_valid``    in     1      Flit valid, exactly three clocks after its ``i_cover_valid``
``i_flit``          in     2048   The same flit with its CRC, bytes 232 to 239 zero
``o_flit_valid``    out    1      One clock after ``i_flit_valid``
``o_flit``          out    2048   The flit with its parity bytes (section 13.4.2)
==================  =====  =====  ===================================================================

13.9.2 Decoder
--------------

``snz_fec_dec`` has the parameter ``SMALL``, which selects the lane of a
symbol (section 13.4.4). Its ports are listed below.

=====================  =====  =======  ================================================================
Port                   Dir    Width    Description
=====================  =====  =======  ================================================================
``i_clk``              in     1        Clock
``i_rst_n``            in     1        Synchronous active-low reset
``i_valid``            in     1        Flit from the lane unit
``i_flit``             in     2048     Received flit
``o_valid``            out    1        Two clocks after ``i_valid``
``o_flit``             out    2048     The flit with every correctable codeword corrected and bytes
                                       232 to 239 set to zero. An uncorrectable codeword is unchanged
``o_corrected``        out    4        Codeword ``c`` had one symbol corrected
``o_uncorrectable``    out    4        Codeword ``c`` is uncorrectable
``o_symbol``           out    4 x 6    Index ``j`` of the corrected symbol of codeword ``c``
``o_lane``             out    4 x 6    Logical lane of that symbol
=====================  =====  =======  ================================================================

``o_symbol`` and ``o_lane`` of codeword ``c`` are zero unless
``o_corrected[c]`` is set. The outputs of both FEC units come from flops.

13.9.3 Receive replay buffer
----------------------------

The receive replay buffer holds RETRY_DEPTH entries, one per number modulo
RETRY_DEPTH, of 1811 bits: the 13 payload slots, the slot count and the 13
slot map entries. In the large build it must take one write and give one
read in the same clock while a backlog drains. One-port banks collide for
any bank count, because a replay can be written at a distance from the read
that is a multiple of the bank count. The buffer is therefore a two-port
RAM wrapper, ``snz_ram_2p``, with the ports below.

==============  =====  ==========  ==============================================================
Port            Dir    Width       Description
==============  =====  ==========  ==============================================================
``i_clk``       in     1           Clock of both ports
``i_we``        in     1           Write enable
``i_waddr``     in     ADDR_W      Write entry
``i_wdata``     in     WIDTH       Write data
``i_re``        in     1           Read enable
``i_raddr``     in     ADDR_W      Read entry
``o_rdata``     out    WIDTH       Data of the entry read, in the clock after ``i_re``, held until
                                   the next read
==============  =====  ==========  ==============================================================

A read of an entry written in an earlier clock returns the new data. A read
and a write of the same entry in one clock write the entry and return
unknown read data, and the wrapper's assertion ``snz_ram_2p_collision_a``
fails, so the link layer must never issue them. In synthesis the wrapper is
built from the platform's 1R1W register-file macros, 58 of 128 words by 64
bits in the large build (29 columns, 2 rows) and 29 of 64 words by 64 bits
in the small build. In simulation it uses its own model.

13.10 Registers
===============

The registers below exist in FEC builds only. In ``FEC = 0`` builds their
addresses are not listed and complete with PSLVERR with no effect, BUILD bit
1 and IRQ_STATUS and IRQ_ENABLE bits 7 and 28 read as zero, and every
register reads as in the released adapter (section 6).

13.10.1 Register map
--------------------

The table lists the new registers with the access types of section 6.3.

===============  ==============================  ======  =====
Address          Name                            Access  Reset
===============  ==============================  ======  =====
0x048            LANE_CORRECTION_THRESHOLD       RW      256
0x128            CORRECTED_FLITS                 WC      0
0x12C            UNCORRECTABLE_FLITS             WC      0
0x130            BAD_AFTER_CORRECTION            WC      0
0x134            SELECTIVE_NAKS_SENT             WC      0
0x138            SELECTIVE_NAKS_RECEIVED         WC      0
0x13C            NAKS_DROPPED                    WC      0
0x140            FLITS_REPLAYED                  WC      0
0x144            MODE_MISMATCHES                 WC      0
0x148            LANE_CORRECTION_RUNS            WC      0
0x500 + 4l       CORRECTED_SYMBOLS[l], l < 64    WC      0
===============  ==============================  ======  =====

13.10.2 Fields
--------------

The new fields of existing and new registers are given below.

==========================  =====  =========================  =======================================================
Register                    Bits   Field                      Meaning
==========================  =====  =========================  =======================================================
BUILD                       1      fec                        1 in FEC builds
LANE_CORRECTION_THRESHOLD   15:0   lane_correction_threshold  Lane correction score that starts a retrain (0 turns
                                                              the rule off)
IRQ_STATUS, IRQ_ENABLE      7      mode_mismatch              A HELLO with the other mode took the link down
IRQ_STATUS, IRQ_ENABLE      28     lane_correction_run        A lane correction run is counted in
                                                              LANE_CORRECTION_RUNS
==========================  =====  =========================  =======================================================

BUILD bits 23:0 read 0x044042 in the large FEC build and 0x011023 in the
small FEC build. Bits 31:24 hold the release number as section 6.2 gives, in
every build with or without FEC.

13.10.3 Counters
----------------

Every new counter is 32 bits wide, saturates at 0xFFFFFFFF and follows the
clear, read and timing rules of section 6.4. The counters count the events
below.

===========================  =======================================================================
Counter                      Counts
===========================  =======================================================================
CORRECTED_FLITS              Good flits with one or more corrected symbols
UNCORRECTABLE_FLITS          Flits with one or more uncorrectable codewords
BAD_AFTER_CORRECTION         Flits with no uncorrectable codeword whose CRC fails after correction
SELECTIVE_NAKS_SENT          Runs placed in an outgoing header, NAK timer runs included
SELECTIVE_NAKS_RECEIVED      Good flits with NAK valid set
NAKS_DROPPED                 NAK runs dropped at a full replay queue
FLITS_REPLAYED               Replay flits sent, timer replays and the replay after retrain included
MODE_MISMATCHES              HELLOs with the other mode received in HANDSHAKE
LANE_CORRECTION_RUNS         Lane correction runs reported (section 13.7)
CORRECTED_SYMBOLS[l]         Corrected symbols on logical lane ``l``, up to 4 per clock
===========================  =======================================================================

The first three counters and CORRECTED_SYMBOLS, like CRC_ERRORS, count only
the flits that section 13.5 counts. CORRECTED_SYMBOLS of lanes that the
small build does not have (16 to 63) read as zero.

The counters of section 6.4 count as follows in FEC builds.

==================  ==========================================================================
Counter             Counts in FEC builds
==================  ==========================================================================
CRC_ERRORS          Bad flits (UNCORRECTABLE_FLITS plus BAD_AFTER_CORRECTION)
SEQ_ERRORS          New runs of missing numbers found (section 13.6.2)
DUPLICATES          Duplicate data flits, behind the window or already held
NAKS_SENT           Stays 0, because the NAK bit is never sent
NAKS_RECEIVED       Stays 0, because the NAK bit is ignored
REPLAYS             Runs queued for replay, timer expiries, and replays after retrain with
                    flits outstanding
REPLAY_TIMEOUTS     Expiries of the replay timer
BAD_FLIT_RUNS       Bad-flit runs, with the bad flits of section 13.5
==================  ==========================================================================

REPLAYS rises by 2 in a clock in which a NAK run is queued together with a
timer expiry or with the replay after a retrain. Apart from REPLAYS and
CORRECTED_SYMBOLS, every counter of this section rises by at most 1 in a
clock. A write that clears a counter in the same clock as an increment
leaves the counter at that clock's increment (1 or 2 for REPLAYS, 1 to 4 for
CORRECTED_SYMBOLS), as in section 6.4.

13.11 Budgets
=============

The table gives the latency budget of FEC mode in the large build on an
idle link, in clocks, measured as in section 2.8.

=============================  ======  ============================================================
Path                           Budget  Stages
=============================  ======  ============================================================
CXS ingress to lane output     12      ingress 2, packer 2, link_tx 4 (header, CRC 3, with the
                                       parity of the other bytes beside the CRC), encoder 1 (the
                                       CRC's share of the parity), lane 2, 1 spare
Lane input to CXS egress       15      lane 3, decoder 2 (syndromes, locate and correct), link_rx 5
                                       (CRC 3, window, delivery), unpacker 2, egress 2, 1 spare
=============================  ======  ============================================================

Each syndrome bit is an exclusive OR of at most 267 flit bits, which fits
one stage. Locating (log table, subtraction modulo 255, compare) and
correcting fit the second stage. The delivery stage of ``snz_link_rx``
chooses between the arriving flit and the held flit read from the receive
replay buffer.

Goodput is bounded by 13 payload slots of 16, or 81.25% of raw lane
bandwidth, so target F1 needs a full flit on at least 99.1% of flit cycles.
The FEC stages add about six clocks to the acknowledgment round trip, which
is about 134 clocks with the testbench's PHY delay of CRC mode.

In the large build the receiver delivers at most one flit per clock, the
link rate. After a loss under saturation its backlog drains only while the
transmitter's window is full and it sends idle flits, so a bad flit can
still cost up to about one round trip of delivery. Only the lost flits are
sent again, and under lighter load the backlog drains in idle flit cycles
without loss of goodput. The remote credit loop grows by the backlog time,
and the pool sizes stay as in section 4.2.

The receive replay buffer holds about 57 KiB in the large build and about
14 KiB in the small build.

13.12 Targets
=============

The targets of FEC mode are given below. They are measured on FEC builds
with the testbench's PHY delay of CRC mode, so FEC mode covers the same PHY.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Target
     - Figure
   * - F1 Goodput, every port saturated with 64-byte packets, no errors
     - At least 80.5% of raw lane bandwidth, both builds
   * - F2 Random bit errors at 1e-5 per bit on every lane
     - No packet lost, duplicated or corrupted. Goodput at least 95% of the
       F1 figure. Both builds
   * - F3 Bad flits at a flit error rate of 1e-3 (two symbol errors in one
       codeword, or a corrupted flit)
     - No loss. At most 1.5 data flits replayed per bad data flit on
       average. Goodput at least 80% of the error-free figure under
       saturation. Both builds
   * - F4 Latency, large build, idle link
     - At most 12 clocks ingress to lane output and at most 15 lane input to
       egress
   * - Clock
     - 600 MHz for every unit in FEC mode, the FEC units laid out whole

The targets of sections 2.8 and 12.4 stay as they are and are measured on
``FEC = 0`` builds. Top-level tests fec_f1 to fec_f4 measure F1 to F4 in
``make top-large_fec`` and ``make top-small_fec``, and section 12.3.8 gives
the figures. Section 11.5 gives the unit synthesis timing of the FEC units,
section 11.6.1 that of the large FEC build, and section 11.9.4 the layouts of
the encoder and the decoder. Section 10.3 lists the layout runs of FEC mode
that have not been made.

13.13 Verification
==================

Selective replay was model-checked in Rumur before its RTL was written
(section 8.5). The model covers one direction of data over a lossy in-order
wire, the acknowledge and NAK runs back, the receive bitmap and buffer, the
replay queue and both timers, at the smallest window where runs collide. It
checks exactly-once in-order delivery, no buffer overrun and no deadlock, and
its counterexamples and cover points gave the directed tests of section 8.7.

The behavioral PHY and the lane monitor of the testbench place the faults
below in FEC builds (section 12.1.1).

* Random bit errors at a set rate, drawn as gaps between error bits.
* Symbol errors placed in chosen codewords and positions.
* One lane corrupted in one flit.
* A stuck lane.

The lane monitor checks the parity and CRC of every flit with its own
implementation of section 13.4, and reads the header extension. The
scoreboard is unchanged. ``make lint`` and ``make elab`` run the FEC builds of
both sizes, and ``make test-top`` runs the four FEC builds of section
12.1.1, so CI runs them all.

The top-level tests of FEC mode are listed below with the builds in which
they run. Sections 12.1.1 and 12.3.6 to 12.3.8 give their seeds and results.

.. list-table::
   :header-rows: 1
   :widths: 20 16 32 32

   * - Test
     - Builds
     - Stimulus
     - Expected
   * - bringup
     - large_fec, small_fec
     - The released test of section 12.3, unchanged.
     - As in CRC mode.
   * - fec_fault_smoke
     - large_fec, small_fec
     - Three symbol errors, a lane flit, a two-symbol error, a lost idle
       flit and a lost data flit each way under traffic.
     - CORRECTED_FLITS, UNCORRECTABLE_FLITS, BAD_AFTER_CORRECTION,
       CRC_ERRORS and every CORRECTED_SYMBOLS of the far die equal to the
       faults placed, no loss.
   * - fec_ber_smoke
     - large_fec, small_fec
     - Random bit errors at 1e-5 per bit under traffic.
     - Corrected symbols at each far die, no loss.
   * - fec_bringup
     - large_fec, small_fec
     - Training and traffic on every port.
     - Every packet delivered once and in order. BUILD bit 1 set, the new
       registers at their reset values. No counter of section 13.10.3 above
       zero on a clean link.
   * - fec_symbol_sweep
     - large_fec, small_fec
     - One symbol error in one flit at a time, for every codeword and every
       symbol position, with random values.
     - Each corrected, with no replay. CORRECTED_FLITS and the
       CORRECTED_SYMBOLS of the lane of section 13.4.4 each up by one per
       error.
   * - fec_two_symbols
     - large_fec, small_fec
     - Two symbol errors in one codeword of chosen data flits.
     - Each flit bad (UNCORRECTABLE_FLITS or BAD_AFTER_CORRECTION), replayed
       alone. FLITS_REPLAYED equals the bad data flits, no retrain.
   * - fec_losses_one_trip
     - large_fec, small_fec
     - Three single-flit losses within one round trip, repeated
       (finding 16).
     - Three runs, three replays, no retrain with ``retrain_threshold`` 3.
   * - fec_lost_head_replay
     - large_fec, small_fec
     - The replay of the oldest flit lost again and again with later flits
       held, then traffic for more than 512 further numbers with a flit lost
       512 above a number of the replay after the retrain (finding 19).
     - One retrain when the head replays reach ``retrain_threshold``. The
       later loss requested and replayed, no loss.
   * - fec_lost_nak, fec_lost_replay, fec_lost_idle
     - large_fec, small_fec
     - The flit carrying a NAK run lost, a replay flit lost, an idle flit
       lost, with ``retrain_threshold`` at its reset value.
     - Recovery by the NAK timer or the replay timer, no loss, no retrain.
       A lost idle flit with no NAK run causes no replay.
   * - fec_wrap
     - large_fec, small_fec
     - Losses at sequence 511 to 0, and at the window edge
       ``e + RETRY_DEPTH - 1``.
     - No loss, runs that cross 511 replayed whole.
   * - fec_timer_behind
     - large_fec
     - Far acknowledges delayed so that a timer replay is more than 128
       behind ``e`` at sequence wrap (finding 14).
     - The replay dropped as a duplicate, delivered once.
   * - fec_backlog_replay
     - large_fec, small_fec
     - A loss under saturation, then replays, duplicates and a second loss
       arriving during the backlog drain (finding 17).
     - No loss, no ``snz_ram_2p_collision_a`` or buffer assertion, delivery
       in order.
   * - fec_retrain_backlog
     - large_fec, small_fec
     - A register retrain with held flits waiting (for example 100 lost and
       101 to 355 held), then traffic for more than 512 further numbers
       with a flit lost 512 above a number of the replay after the retrain
       (613 in the example, finding 19).
     - Held flits kept, every unacknowledged flit replayed, the copies of
       held flits counted in DUPLICATES. The later loss requested and
       replayed, no loss.
   * - fec_link_down_backlog
     - large_fec, small_fec
     - A link down with held flits waiting.
     - Held flits flushed, losses within the loss event of section 12.2.
   * - fec_queue_full
     - large_fec, small_fec
     - 20 consecutive data flits lost at ``e``, with a ``nak_timeout`` of 2,
       a long ``replay_timeout`` and a ``retrain_threshold`` of 0, so that
       the NAK timer requests the run faster than it is replayed (finding
       21).
     - NAKS_DROPPED above zero, no loss, no retrain.
   * - fec_lane_flit
     - large_fec, small_fec
     - One lane wholly corrupted in one flit.
     - Large: corrected, counted on that lane. Small: a bad flit, replayed.
   * - fec_stuck_lane
     - large_fec
     - Logical lane 40 (bytes 160 to 163, in payload slot 9) stuck at 0 in
       mid-traffic, with an idle flit between data flits that fill all 13
       payload slots (findings 15 and 20).
     - One retrain, LANE_CORRECTION_RUNS 1, BAD_FLIT_RUNS unchanged, the
       spare mapped, no loss.
   * - fec_stuck_lane_small
     - small_fec
     - Logical lane 5 (bytes 20 to 23 of each beat, in payload slots 0, 4, 8
       and 12) stuck at 0 in mid-traffic of data flits that fill all 13
       payload slots, with no idle flit between them (section 13.7).
     - One retrain by the replays without progress, BAD_FLIT_RUNS and
       LANE_CORRECTION_RUNS unchanged, the spare mapped, no loss.
   * - fec_mode_mismatch
     - large_mix, small_mix
     - A FEC build (die A) against a ``FEC = 0`` build (die B, finding 18).
     - MODE_MISMATCHES and LINK_DOWNS rising and the mode_mismatch interrupt
       on the FEC side, the other side in HANDSHAKE, no ACTIVE on either.
   * - fec_core_reset
     - large_fec, small_fec
     - A core reset of one die under traffic with a backlog waiting, then an
       APB access in the first clock after the reset ends.
     - Link down and full training on both dies, losses within the loss
       event, traffic resumes from sequence 0.
   * - fec_registers
     - large_fec, small_fec, large, small
     - Every new register read and written, and the same addresses in a
       ``FEC = 0`` build.
     - Reset values and access types of section 13.10. PSLVERR at the new
       addresses in the ``FEC = 0`` build.
   * - fec_f1, fec_f2, fec_f3
     - large_fec, small_fec
     - The measurements of targets F1 to F3.
     - The figures of section 13.12.
   * - fec_f4
     - large_fec
     - The measurement of target F4.
     - The figures of section 13.12.

``snz_fec_enc`` and ``snz_fec_dec`` also have unit tests against an
implementation of section 13.4 written for the testbench (section 12.5.2).
They cover every single-symbol error position and value in every codeword,
two-symbol errors, and clean flits, and check the parity bytes, the corrected
flit and the reported symbols and lanes. The FEC link layers and the FEC part
of the link manager have unit testbenches of their own (sections 12.5.3 and
12.5.4).
