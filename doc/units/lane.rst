=============
7.6 Lane unit
=============

The lane unit (``snz_lane``) moves flits between the link layers and the
PHY's parallel lane interface. Every physical lane carries 32 bits per clock,
and bit 0 of a lane word is the earliest bit in time. The large build has 64
data lanes and 4 spares and carries one flit per clock. The small build has
16 data lanes and 1 spare and carries a flit as four 512-bit beats.

7.6.1 Structure
===============

The unit contains the submodules below.

=======================  ===============================================
Module                   Function
=======================  ===============================================
``snz_lane_tx``          Striping, beat gearbox, training patterns, map
``snz_lane_rx``          Deskew control, inverse map, beat gearbox
``snz_lane_align``       Word alignment and deskew FIFO of one lane
``snz_lane_shift``       Shift-repair selects from a fail map
``snz_lane_prbs_check``  PRBS-31 checker and error counter of one lane
``snz_lane_pkg``         Marker, PRBS, FIFO depth and alignment states
=======================  ===============================================

7.6.2 Lane modes
================

The link manager sets the transmit and receive modes separately. The table
lists what each mode does.

=========  ==================================  ==================================
Mode       Transmit                            Receive
=========  ==================================  ==================================
OFF        All zeros                           Alignment cleared, checkers hold
PRBS       PRBS-31 on every physical lane      Alignment cleared, checkers run
ALIGN      Alignment pattern on used lanes     Word lock and deskew
DATA       Flits on used lanes                 Flits, once aligned
=========  ==================================  ==================================

Unused physical lanes (failing lanes and left-over spares) send zeros in
every mode except PRBS.

7.6.3 Transmit
==============

A free-running 5-bit marker counter sets the phase of every lane. In ALIGN
mode every used lane sends the marker ``32'hB4E1_7C2D`` at phase 0 and zero
words at phases 1 to 31. In DATA mode logical lane ``l`` carries flit bits
``[32*l +: 32]`` in the large build. In the small build beat ``k`` (flit bits
``[512*k +: 512]``) is sent at a phase equal to ``k`` modulo 4, so beat 0 is
always on a multiple of 4 of the marker counter.

``o_tick`` is high every clock in the large build. In the small build it is
high in the clock before a phase that is 0 modulo 4. A flit is held until the
next such phase and is then sent over four clocks, so the link layer may
present flits at any fixed latency from the tick, provided they arrive
exactly four clocks apart.

Logical lane ``i`` is sent on the ``i``-th physical lane, in ascending order,
whose bit in ``i_tx_fail_map`` is 0. The select of each physical lane is a
one-hot choice among ``SPARE_LANES + 1`` logical lanes. It is computed by a
parallel prefix count of the failing lanes below each lane and is registered.
The selects follow the fail map in every mode except DATA and are frozen in
DATA.

In PRBS mode every physical lane sends the PRBS-31 pattern of the link
format specification (section 3.6), which bypasses the lane map. Each lane
has a 32-bit register that holds its last word. The next word is computed
from the upper 31 bits of that register by an XOR network of depth two,
because a new bit depends on bits 28 and 31 places earlier, and those are
either old bits or new bits that depend only on old ones. Outside PRBS mode
the register is loaded with the seed of its lane, so every PRBS step starts
the pattern again.

In the large build a flit presented at ``i_tx_flit`` in clock ``t`` is on
``o_phy_tx_lane`` in clock ``t + 2``. A mode change reaches the lanes after
the same two clocks.

7.6.4 Receive
=============

Each physical lane keeps its previous word and forms a 64-bit window with the
current one. The aligned word is taken at a bit offset of 1 to 32 within the
window, so a lane word is used in the clock in which its last bit arrives.

In ALIGN mode a lane searches for the marker. Because the marker has bits 0
and 31 set and is framed by zero words, the window that holds it is the one
whose lowest set bit lies at positions 1 to 32 and whose highest set bit is
exactly 31 above it. Two 64-bit priority encoders find this candidate in one
clock. The lane then takes the candidate offset and locks only if the marker
appears again at that offset exactly 32 clocks later, with no marker in
between. Until the lanes are deskewed, a locked lane that misses a marker
returns to the search.

Deskew starts when every used lane is locked and no marker has been seen on a
used lane for 16 clocks, so the measurement always begins ahead of the first
marker of a period. Each lane then counts the clocks since its own marker.
When the marker of the last lane arrives, that count becomes the delay of the
lane, and the last lane gets a delay of zero. The receiver decides this
capture from the registered flags of the lanes, and every lane registers the
decision before it loads its delay, so no net drives the delay registers of
all lanes. The delays are therefore loaded one clock after the last marker,
when each count has advanced by one, and the count is loaded less one. A
measurement in which a lane has waited more than 9 clocks is abandoned and
repeated. The unit accepts lane delays that differ by up to 8 whole clocks
plus any bit offset, which can make the words of one lane complete up to 9
clocks after those of another.

Each lane writes its aligned word and a marker flag into a 9-entry flop FIFO
at a shared write pointer and reads it ``delay`` entries behind. A delay of
zero bypasses the FIFO. Once the deskewed markers of every used lane appear
in the same clock, ``o_rx_aligned`` is asserted in the next clock. This check
ignores the deskewed words of the two clocks after the capture, which still
used the old delays. The markers it waits for are those of the next marker
period, 32 clocks after the capture, so the late delay load does not defer
``o_rx_aligned``. It stays asserted while the receive mode is ALIGN or DATA
and is cleared by any other mode. It is registered from the next state of the
deskew control, as ``o_rx_prbs_fail`` is from the next lock and count of its
checker, so every output of the unit leaves from a register.

The deskewed words pass through the inverse map, where logical lane ``i``
takes the physical lane selected for it by ``i_rx_fail_map``. In the small
build the beat phase is counted from the deskewed markers in ALIGN mode, and
each beat is written into its quarter of the output flit.

``o_rx_flit_valid`` is asserted once per flit (every clock in the large
build, every fourth clock in the small build) while the receive mode is DATA
and the lanes are aligned. Flits received before the far transmitter sends
data carry the alignment pattern or zeros and are left to the receive link
layer, which ignores flits without a good CRC until the first good one.

7.6.5 Latency
=============

The table gives the latency of the large build in clocks.

=============================================  =======
Path                                           Clocks
=============================================  =======
``i_tx_flit`` to ``o_phy_tx_lane``             2
Last lane word at ``i_phy_rx_lane`` to valid   3
=============================================  =======

The receive stages are the aligned word, the deskewed word and the output
flit. The small build adds the wait for beat 0 on transmit.

7.6.6 Lane test
===============

Every physical lane has a self-synchronizing PRBS-31 checker on its raw
receive word, ahead of word alignment. The previous word predicts the
current one by the rule of section 3.6 at any bit offset, so the checker
needs no alignment and no seed. A word is good when it equals the
prediction and is not zero. The zero rule is needed because an all-zero
stream satisfies the recurrence, and it catches a lane stuck at 0. A lane
stuck at 1 breaks the recurrence in every word.

The checkers run while the receive mode is PRBS. Entering PRBS mode clears
every lock and count. A checker locks after 8 good words in a row, and from
then on counts every bad word in its 8-bit saturating error counter
(``o_lane_errors``). A single bit error at word bit ``k`` breaks the words
holding bits ``k``, ``k + 28`` and ``k + 31``, which is one word for
``k = 0`` and two words otherwise. In other modes the checkers hold their
state, so ``o_lane_errors`` and ``o_rx_prbs_fail`` keep the result of the
last PRBS step.

The table gives the rule for the failing-lane map. Words that arrive before
a lane locks are not counted, so the zeros or data that precede the far
pattern do no harm.

=====================  ======================================================
Output                 Rule
=====================  ======================================================
``o_rx_prbs_fail[p]``  Lane ``p`` has not locked, or has counted more than 7
                       bad words, since PRBS mode was entered
``o_lane_errors[p]``   Bad words of lane ``p`` since it locked, saturating at
                       255
=====================  ======================================================

Before the first PRBS step after reset no lane has locked, and every bit of
``o_rx_prbs_fail`` reads 1. The map is not applied by the lane unit itself.
The link manager latches it at the end of the PRBS step, exchanges it with
the far side and returns it on ``i_rx_fail_map``, while the far transmitter
applies the same map on its ``i_tx_fail_map``.

7.6.7 Verification
==================

The unit testbench (``dv/unit/lane``, top ``tb_lane``) loops the lane
transmitter back into the receiver through a behavioral PHY. Each run draws
up to ``SPARE_LANES`` broken lanes, which carry random words or are stuck at
0 or 1, and a delay per lane of 1 to 9 whole clocks plus a random bit offset.
One run uses zero offsets and two runs place exactly 8 clocks of skew between
two lanes.

Every run starts with a PRBS step. A bit-serial model of section 3.6 checks
every transmitted word of every physical lane. In odd runs the PHY flips 1
to 6 bits of one good lane after it has locked, and the expected count
follows from the rule of section 7.6.6. At the end of the step the testbench
checks ``o_rx_prbs_fail`` against the broken lanes plus that lane when its
count exceeds 7, and checks every error counter, also after the data phase.
The run then applies the map found by PRBS to both directions and aligns.

A monitor decodes the transmitted lanes by the striping, map and alignment
rules above and checks each flit against the testbench's own copy of what
it sent. The receive checker compares every received flit with that copy, in
order, and checks the valid cadence and, in the large build, the latencies
of section 7.6.5. It also checks that ``o_rx_aligned`` rises exactly
``3 * 32 + A + 3`` clocks after the first marker on the wire, where ``A`` is
the latest arrival of a used lane (its whole clocks, plus one with a bit
offset). The first marker is the candidate, the second confirms the lock,
the third is measured and the deskewed markers of the fourth complete the
alignment. Eight runs are made per seed in both builds.
