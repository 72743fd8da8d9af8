================
12. Verification
================

12.1 Top-level testbench
========================

The top-level testbench (``tb_top``) connects two adapters of the same build
back to back through a behavioral PHY. Die A transmits to die B on one set of
lanes and die B to die A on the other, and stream ``p`` runs from ingress
``p`` of one die to egress ``p`` of the other. The testbench is written in
class-based SystemVerilog without UVM and runs under Verilator 5.052 with
assertions on. Its expected values come from its own reference model and its
own flit and CXSCNTL codecs, which follow sections 2 and 3 and use no function
of the RTL package.

.. code-block:: text

    upstream drivers --> die A ingress            die B egress --> downstream responders
                         die A lanes --> PHY A->B --> die B lanes
    downstream responders <-- die A egress        die B ingress <-- upstream drivers
                         die A lanes <-- PHY B->A <-- die B lanes
    ingress monitors --> reference model --> expected packets --> scoreboard <-- egress monitors
    lane monitors on each o_phy_tx_lane --> CRC (zlib), retry window, pool credits, packets

The components are listed below.

=====================  ======================================================================
Component              Function
=====================  ======================================================================
Upstream driver        One per ingress port. Drives CXS flits under the placement rules with
                       packet lengths of 4 to 512 bytes in 4-byte steps, groups of at most 32
                       slots closed with CXSLAST, CXSPRCLTYPE and ENDERROR, and random gaps.
                       Can also build groups of an exact slot count, and groups of 33 to 80
                       slots that break the interface limit on purpose. Counts credits,
                       returns credits explicitly, honors CXSDEACTHINT, runs the activation
                       handshake and can skew CXSACTIVEREQ against its check bit by one
                       clock. Drives odd byte parity on every signal. In core reset it
                       clears its port state and drops the packet it was sending. Can
                       stop sending once a packet is partly sent.
Downstream responder   One per egress port. Grants up to a set number of credits (1 to 15)
                       at a set rate, raises CXSACTIVEACK after a random delay, can grant in
                       the clock it enters DEACTIVATE, pulses CXSDEACTHINT, and keeps the
                       credit account of the port. It can withhold every grant until another
                       egress port has delivered a set number of packets, or while its
                       port has a packet open.
CXS monitor            One per port. Checks parity, decodes CXSCNTL and rebuilds packets. At
                       the egress it also checks the flit formation rules of section 2.4.7.
Reference model        Predicts, for every ingress packet, the packet at the far egress with
                       the same bytes, CXSPRCLTYPE, ENDERROR and group end, in order. It
                       ends a group on its 32nd slot as the ingress must, cuts a packet
                       whose forced group end falls inside it, and marks the packets that
                       a link down or core reset may take (section 12.2). A packet that
                       started before a loss event is left out of the group count that
                       the loss restarts. At a quarantine entry or clear it ends a packet
                       open at the ingress with one end-error slot and CXSLAST, whose 16
                       bytes it does not compare, and otherwise gives an open group its
                       group end on its last packet (section 2.4.5).
Scoreboard             Matches every egress packet with the prediction of its stream.
Lane monitor           One per direction, on the transmitting adapter. Rebuilds every flit
                       from the striping and lane map of section 3 and checks it, and
                       checks the PRBS-31 training pattern of section 3.6 on every
                       physical lane. In FEC builds it checks the flit format of section
                       13.3 and places the faults of section 12.1.1.
Link watch             Takes a link down of a die from CXSDEACTHINT rising on every
                       ingress port of that die after it has sent flits. It starts a new
                       session in both lane monitors and opens a loss event in the tests
                       that cause a link down. In every other test a link down fails.
Behavioral PHY         Per-lane delay in bits, bit errors at a set rate per clock or per
                       bit, stuck lanes, a sideband with its own delay, and
                       ``i_phy_ready``. The lane monitor can have chosen flits corrupted on
                       their way: a data flit by sequence number and transmission, every
                       n-th idle flit, or every flit for a time. Each request inverts the
                       bits of a mask in one lane word.
APB agent              One per die on ``i_pclk``.
Watchdog               Fails a test that delivers no packet for 30,000 clocks while packets
                       are outstanding, and any test that runs past its clock limit.
=====================  ======================================================================

The PHY delays every lane by a number of bits, so the word received in clock
``t`` at bit ``j`` is transmitted bit ``32*t + j - delay`` of that lane. A
lane delay is a base delay plus a skew of 0 to 8 clocks plus an offset of 0 to
31 bits. The base delay is 51 clocks each way in the large build and 47 in the
small build, and ``+PHY_DELAY=n`` overrides it. These values set the
acknowledgment round trip to 128 clocks, as section 12.4 explains.

12.1.1 FEC builds
-----------------

The parameters ``FEC`` and ``FEC_FAR`` of ``tb_top`` set the ``FEC``
parameter of die A and of die B, and ``FEC_FAR`` defaults to ``FEC``. The
released builds leave the adapter's parameter at its default, so they
instantiate it exactly as before. The builds of ``scripts/run_top.sh`` are
given below.

=============  =========  ===========  ===========
Build          ``SMALL``  FEC, die A   FEC, die B
=============  =========  ===========  ===========
``large``      0          0            0
``small``      1          0            0
``large_fec``  0          1            1
``small_fec``  1          1            1
``large_mix``  0          1            0
``small_mix``  1          1            0
=============  =========  ===========  ===========

In the FEC builds the testbench configuration holds a retry depth of 256
flits (large) or 64 flits (small), 13 payload slots and sequence numbers
modulo 512. ``env.phy_ber(rate)`` adds random single-bit errors at a rate per
bit on every lane of the build in both directions. The PHY draws the gap to
the next error bit from a geometric distribution with its own generator and
counts the errors in ``errors_injected``, and a rate of 0 stops them.

The lane monitor of a FEC transmitter places faults on chosen flits on their
way through the PHY. Each request waits for the next flit of its kind:
``FLIT_ANY``, ``FLIT_DATA`` (a new data flit), ``FLIT_REPLAY``, ``FLIT_IDLE``
or ``FLIT_NAK`` (NAK valid set). The requests are listed below.

==========================================  ==========================================================
Request                                     Fault
==========================================  ==========================================================
``lose_data(seq, send)``                    Data flit ``seq`` (9 bits) made bad at its transmission
                                            ``send``, 0 for the first
``lose_next(kind, count)``                  The next ``count`` flits of the kind made bad
``lose_rate(ppm, data_only)``               Each flit, or each data flit, made bad with the given
                                            probability in parts per million
``symbol_error(cw, symbol, value, kind)``   ``value`` added to one symbol of codeword ``cw``, which
                                            the far decoder must correct
``two_symbols(cw, a, b, kind)``             Random nonzero errors in symbols ``a`` and ``b`` of
                                            codeword ``cw``
``lane_flit(lane, kind)``                   Every bit of a logical lane inverted, in every beat
==========================================  ==========================================================

A bad flit carries two symbol errors in one codeword. The monitor checks
every fault with the testbench's Reed-Solomon decoder before it places it,
and a flit that a loss request names must come out uncorrectable or fail the
CRC after correction. Every loss request that matches a flit is taken by it,
and a flit that stays good takes the oldest matching symbol request only. A
request with a position outside the flit, or one still waiting when the test
ends, fails the test. The monitor does not know of the random errors of
``phy_ber``, so one that falls into a flit with a placed symbol error can
make that flit bad.

The monitor counts what it placed, as predicted by the testbench's decoder.
The counts are listed below.

==============================  ================================================================
Count                           Flits or symbols
==============================  ================================================================
``fec_bad_data``,               Data and idle flits made bad, and of them new data flits,
``fec_bad_idle``,               replays and flits with a NAK run
``fec_bad_new``,
``fec_bad_replay``,
``fec_bad_nak``
``fec_bad_uncorrectable``       Bad flits with an uncorrectable codeword
``fec_bad_after_correction``    Bad flits whose CRC fails after correction
``fec_corrected_flits``         Flits with a placed correction that stay good
``fec_corrected_inj``           Corrected symbols in those flits
``fec_corrected_lane[l]``       Corrected symbols on logical lane ``l`` in every corrupted flit,
                                including a two-symbol error that the decoder corrects wrongly
``data_new``, ``replays``       New data flits and replay flits on the lanes
``nak_runs``                    NAK runs seen, with their first number, count and clock
==============================  ================================================================

The tests below check the faults against the adapter. They are listed in
``dv/tests/fec_infra_tests.txt`` and run with seed 1, and
``dv/tests/fec_reuse_tests.txt`` runs the released ``bringup`` in both FEC
builds with seed 1. Section 12.3.8 gives their results.

===================  ===============================================================  =====================
Test                 Stimulus and purpose                                             Builds
===================  ===============================================================  =====================
fec_fault_smoke      Three symbol errors, a lane flit, a two-symbol error, a lost     large_fec, small_fec
                     idle flit and a lost data flit in each direction under
                     traffic. CORRECTED_FLITS, UNCORRECTABLE_FLITS,
                     BAD_AFTER_CORRECTION, CRC_ERRORS and every CORRECTED_SYMBOLS
                     of the far die equal the monitor's counts, nothing is lost
fec_ber_smoke        Random bit errors at 1e-5 per bit under traffic. The error       large_fec, small_fec
                     count of each direction within five standard deviations of
                     the rate, corrected symbols at each far die and no more of
                     them than bit errors, nothing is lost
===================  ===============================================================  =====================

12.2 Checks
===========

Every check counts as passed or failed, and every test ends with the line
``N passed, M failed``. A test with a failed check ends with ``$fatal``. The
checks are listed below.

=========================  =================================================================
Checked in                 Checks
=========================  =================================================================
Scoreboard                 Every packet arrives exactly once, in order per stream, byte for
                           byte, with its CXSPRCLTYPE, ENDERROR and group end. A packet that
                           is missing is reported with the number of packets lost. A
                           packet with a group end that the ingress forced inside it must
                           arrive cut after that slot, with ENDERROR and CXSLAST
                           (section 2.4.4).
Lane monitor               CRC of every flit against zlib ``crc32`` through DPI-C. Header
                           reserved bits, slot count, zero unused slots, absent streams.
                           Sequence numbers of data and idle flits, replays equal to the
                           original flit. No new data flit beyond the retry window of the
                           acknowledges sent in the other direction. Acknowledges only of
                           flits sent, never moving back. Freed counts never moving back and
                           never above the slots sent. Slots in use in each far pool never
                           above the pool size, and equal to zero at rest. One run per
                           stream per flit, no slot of another stream inside an open group,
                           and the packets on the lanes equal to the prediction, with a
                           group end inside a packet only where the model forced one. A
                           replay runs on consecutive flit cycles up to the newest flit, with
                           no idle or new data flit inside it. The retry window is taken
                           from the acknowledges in flits that the PHY did not corrupt.
                           PRBS runs start from the seed of section 3.6 on every
                           physical lane in the same clock, follow the pattern and end
                           on every lane together after at least ``PRBS_CLOCKS`` clocks.
                           No CRC-good flit follows alignment markers on fewer lanes
                           than the data lanes. A small-build flit whose last beat is
                           all zero was cut by a mode change and must belong to a link
                           down within 200 clocks.
Lane monitor, FEC builds   The CRC with bytes 232 to 239 taken as zero and the parity bytes,
                           both from the testbench's code of section 12.5.1. Header reserved
                           bits, slot count at most 13, zero unused slots and slot map entry
                           13, the header NAK bit 0, extension reserved bits zero, NAK first
                           and count zero without NAK valid and a count of 1 to RETRY_DEPTH
                           with it. New data flits numbered in order modulo 512 and never
                           beyond the retry window, and acknowledges as in CRC mode modulo
                           512. Every replay is a flit sent within RETRY_DEPTH numbers, equal
                           to its first send, and not acknowledged in a flit that reached the
                           far adapter more than 96 clocks earlier. An acknowledge is not
                           counted when it reaches a die whose own data stream has
                           already broken for a retrain, because that die's receiver
                           may be realigning and drop it. Freed
                           counts, pools and packets as in CRC mode.
Upstream driver            Parity of CXSCRDGNT, CXSACTIVEACK and CXSDEACTHINT. No grant
                           without CXSACTIVEACK, at most 15 credits, CXSACTIVEACK not falling
                           in RUN or with credits out.
Downstream responder       Parity of CXSACTIVEREQ and CXSCRDRTN. CXSVALID and CXSCRDRTN only
                           with a credit, CXSVALID only in RUN, the handshake order, no
                           CXSVALID or CXSACTIVEREQ in reset, and (continuous-data tests) no
                           gap inside a started group while a credit is held. Because a flit
                           is formed two clocks before it is on the pins (section 7.5.1),
                           a missing flit is a gap when the credits counted three
                           clocks earlier exceed the flits seen since.
CXS monitor                Parity of the data path signals. START and END from bit 0 upward,
                           ENDERROR only with END, each start on the first free 16-byte
                           boundary, no start after an open packet. At the egress: CXSLAST
                           only where a packet ends, CXSPRCLTYPE of a continuing packet, and
                           zero bytes outside every packet.
RTL                        The concurrent assertions of the units, with ``--assert``.
=========================  =================================================================

A link down or a core reset opens a loss event. Every packet not yet
delivered at that moment, and every packet whose first CXS flit reaches an
ingress before the link is up again, may then be lost or may arrive closed
with ENDERROR as a prefix of its bytes followed by the four zero bytes of the
closing flit. Such packets are counted and printed on a ``MEASURE losses``
line. Any other missing packet, and any partial packet without ENDERROR,
fails. Because the egress closes an open packet a few clocks after the link
goes down, a packet closed in that way up to 64 clocks before the loss
event is accepted, and one with no loss event within 64 clocks fails.

The link down tests also read the port counters after the final drain.
``EGR_CLOSED[p]`` must equal the packets that the scoreboard saw closed with
ENDERROR at that egress, and ``ING_DROPPED[p]`` must not exceed the packets
of that stream that were lost.

12.3 Tests
==========

A test is selected with ``+TEST=name`` and seeded with ``+SEED=n``. The file
``dv/tests/top_tests.txt`` lists the builds and seeds that the test target
runs, and the other ``*_tests.txt`` lists in ``dv/tests`` name the tests of
sections 12.1.1, 12.3.1 to 12.3.7 and 12.7 in the same way. The tests are
listed below.

===============  ===================================================================  ============
Test             Stimulus and purpose                                                 Builds
===============  ===================================================================  ============
bringup          Link training to data flits in both directions, identity lane map,   large, small
                 then single packets of 4, 16, 64, 100 and 512 bytes on an idle link
                 on every port
gate_smoke       Link training, then three packets of 4 to 512 bytes at once on       large, small
                 every stream of both dies. The test of the gate-level netlist
saturate64       Every stream saturated with 64-byte packets, both directions         large, small
mixed_len        Lengths 4 to 512, groups of up to two packets, random gaps           large, small
groups           Groups of up to eight packets and 32 slots, some closed with
                 CXSLAST on a flit that ends inside a packet, spilling across flits   large, small
prcltype         Random CXSPRCLTYPE and 25% ENDERROR                                  large, small
egress_bp        Egress credits of 1 to 15 granted at 5 to 60% of clocks              large, small
credit_exhaust   Slow egress until every far pool is full, then full-rate drain       large, small
lane_skew        Lane skew of 0 to 8 clocks and bit offsets of 0 to 31                large, small
act_races        Idle deactivation, CXSACTIVEREQ skewed against its check bit,
                 explicit credit returns, grants in DEACTIVATE, CXSDEACTHINT pulses   large, small
target1          Goodput and slot fill under saturation, section 12.4                 large, small
target3          Idle-link latency, section 12.4                                      large
apb_regs         Read in core reset ends with PSLVERR, then the registers of          large, small
                 ``dv/tests/cases/registers.txt``. After link up IRQ_STATUS holds
                 link_up alone, IRQ_ENABLE keeps only the implemented bits and
                 ``o_irq`` follows IRQ_STATUS AND IRQ_ENABLE. Every n-th idle flit
                 is corrupted one way at a time, so crc_error is set and ``o_irq``
                 raised on the receiving die only, and CRC_ERRORS, NAKS_SENT and
                 NAKS_RECEIVED equal the lane monitor counts. Writes of other
                 registers with their own values leave IRQ_STATUS unchanged, W1C
                 clears only the bits written in selected bytes, PSTRB 0 changes no
                 RW or W1C register, and a counter write with PSTRB 0 clears that
                 counter alone
===============  ===================================================================  ============

The tests below cover the design review findings, resets and the go-back-N
cases of the protocol models (section 8.7). The tests that
need replay or lane repair fail until those features are complete.

=====================  ============================================================  ============
Test                   Stimulus and purpose                                          Builds
=====================  ============================================================  ============
cont_mode              Continuous-data mode set in PORT_CTRL with the PHY held not   large, small
                       ready, groups of up to 32 slots spanning CXS and link flits,
                       full credit and then egress backpressure, no gap inside a
                       group (finding 3)
one_port_mix           Target 1's lengths on ingress 0 of die A alone, at least      large, small
                       0.95 CXS flits per clock taken and 0.95 of the bytes
                       delivered in the same window (finding 8)
latency_idle           Idle periods of 20,000 and 4,000 clocks, every egress port    large, small
                       in RUN throughout, then the latency of section 2.8 (limits
                       checked in the large build only) (finding 10)
group_overflow         Groups of 33 to 80 slots on port 0 both ways, half with a     large, small
                       packet end on the 32nd slot, other ports saturated. Data
                       exact and in order, a packet cut at a forced end inside it,
                       no other stream inside a group (finding 12, second review
                       case 2)
group_credit_deadlock  Egress 0 of die B grants nothing until egress 1 has           large, small
                       delivered a packet, stream 0 sends 32-slot groups until its
                       far pool is full, then stream 1 starts. No hang
core_reset             Core reset of die B with its CXS agents in mid-traffic,       large, small
                       STOP on every port, APB read in the first PCLK cycle after,
                       losses counted, traffic afterwards exact (second review 5)
apb_reset              APB read in the first PCLK cycle after core reset, APB reset  large, small
                       of die A in mid-traffic cutting a write, read in the first
                       PCLK cycle after it, link and registers unchanged
flit_errors_1e3        Flit error rate 1e-3 both ways, mixed traffic, no loss or     large, small
                       duplicate, NAKs and replays seen
flit_errors_1e2        As above at 1e-2                                              large, small
idle_window_ahead      Data flits 0 to RETRY_DEPTH - 1 corrupted, PHY delay 80       large, small
                       clocks, window full, one NAK with acknowledge 255 (models
                       section 8.7.1)
replay_no_idle         Burst from one port with its first flit corrupted, one        large, small
                       replay of the whole burst, one NAK (section 8.7.2)
idle_errors            Every 1000th idle flit corrupted both ways for 100,000        large, small
                       clocks (200,000 small), one NAK per error, nothing
                       replayed, no retrain (G1, finding 11)
stuck_lane_midreplay   A lane stuck during a replay, one retrain, the lane mapped    large, small
                       out, every packet delivered (G2, finding 4)
window_full            Every flit from die B corrupted for 300 clocks, the window    large, small
                       of die A fills and only idle flits leave it (G3)
dup_window_behind      REPLAY_TIMEOUT 64 below the round trip, bursts, duplicates    large, small
                       dropped with no NAK (G4)
nak_in_replay_wrap     Flit 250 and the replay of flit 2 corrupted, PHY delay 20     large, small
                       clocks so a full window outlasts the round trip, the replay
                       restarts at 2 (G5)
nak_pipeline           Five single data flits corrupted each way under saturation,   large, small
                       delivery exact (G6)
retrain_replay         Retrain requested in LINK_CTRL under saturation, one retrain  large, small
                       each way, replay afterwards, nothing lost (G7)
target2                Goodput at flit error rate 1e-3 against error-free, section   large, small
                       14.4
=====================  ============================================================  ============

The tests below cover training, lane repair, retrain and link down. Each
test that takes the link down then checks that credit initialization ran
again: the far egress ports grant nothing, and every stream must fill its
far pool to within 31 slots of its size, as seen in the slot maps and freed
counts on the lanes.

=====================  ============================================================  ============
Test                   Stimulus and purpose                                          Builds
=====================  ============================================================  ============
cont_replay            Continuous-data mode on every egress (PORT_CTRL), 32-slot     large, small
                       groups at full rate on stream 0 and light traffic on the
                       others, flit error rate 1e-2. No gap inside a group, a
                       replayed flit of 14 slots of one stream seen (finding 7)
stuck_lane_training    One data lane stuck at 0 in A->B and one at 1 in B->A before  large, small
                       training. Lane maps on the wire by the shift repair rule,
                       TX_FAIL_MAP, RX_FAIL_MAP, PRBS_FAIL and LANE_ERRORS, then
                       traffic with no retrain
too_many_failures      One stuck lane more than the spares in A->B before training:  large, small
                       no flit, grant, acknowledge or egress request for 20,000
                       clocks, training retried, LINK_DOWNS counted, then link up
                       with an empty map and the waiting packets delivered. Then
                       the same fault in mid-traffic: link down, 20,000 clocks with
                       no grant and CXSDEACTHINT on every ingress, link up again
                       after the fault is removed, losses counted
link_down_midpacket    Packets of 2 to 8 CXS flits, every upstream held inside a     large, small
                       packet and every downstream stopped with a packet open, then
                       every lane stuck and a retrain requested, so the link goes
                       down on the map check. Exactly one packet closed with
                       ENDERROR at each egress, ING_DROPPED at least 1 at each
                       ingress, the held packet tails dropped, far pools full again
                       (finding 2)
train_timeout          TRAIN_TIMEOUT set to 3,000, one lane moved 12 clocks late in  large, small
                       mid-traffic, so the retrain that the replays start cannot
                       deskew. The link goes down 3,000 clocks (within 40) after
                       alignment starts, then traffic on every stream with far
                       pools full again (finding 5)
far_reset              Core reset of die B and then of die A in mid-traffic. The     large, small
                       other die takes the link down, far pools full again, traffic
                       on every stream (finding 5)
retrain_traffic        LINK_CTRL retrain_req under saturation from die A, from die   large, small
                       B and from both in the same PCLK cycle. One retrain each,
                       RETRAINS 3, LINK_DOWNS 0, lane maps unchanged, nothing lost
=====================  ============================================================  ============

The activation tests A1 to A8 of the protocol models are written for unit
testbenches of the ingress and egress and are not part of this suite.

12.3.1 CXS port tests
---------------------

The tests below exercise the CXS ports at the top level and are listed in
``dv/tests/ports_tests.txt``. For them the upstream driver can invert any
check bit on one flit or one clock, hold the CXSACTIVEREQ check bit wrong,
send raw flits that break placement, with or without CXSLAST, stay in RUN
under CXSDEACTHINT, leave RUN inside a packet and send on in DEACTIVATE, and
drive its pins in core reset. The responder can invert the check bit of each
of its outputs, grant in ACTIVATE ahead of CXSACTIVEACK, hold CXSDEACTHINT and
give one grant outside its credit account. An ingress monitor with parity
actions set gives ENDERROR to every packet with a byte in a flit with a
data-side parity error, so the reference model expects it on the lanes and at
the egress. Counter changes are checked against values read before the
stimulus.

=====================  ============================================================  ============
Test                   Stimulus and purpose                                          Builds
=====================  ============================================================  ============
parity_data            Every check bit of CXSDATA, CXSCNTL, CXSPRCLTYPE and CXSLAST  large, small
                       inverted on one flit, on both dies, spread over the ports,
                       under traffic. The packets of those flits arrive with
                       ENDERROR, ING_DATA_PARITY counts each flit, no quarantine,
                       ing_data_parity raised and ``o_irq`` follows it. Data-side
                       check bits inverted in clocks without CXSVALID count nothing
parity_ing_ctrl        CXSVALIDCHK and CXSCRDRTNCHK inverted for one clock and       large, small
                       CXSACTIVEREQCHK held wrong, each on an idle port while the
                       others carry traffic. CXSDEACTHINT, no grant, flits sent
                       with the credits held are dropped and counted in
                       ING_DROPPED, nothing reaches the far egress, STOP once the
                       credits are back, ING_CTRL_PARITY 1, ing_quarantine raised.
                       Then quarantine_clear and traffic both ways
parity_egr_ctrl        CXSCRDGNTCHK, CXSACTIVEACKCHK and CXSDEACTHINTCHK inverted    large, small
                       for one clock on an idle egress. The port leaves RUN with
                       every credit back, does not request or send while its
                       stream fills, EGR_CTRL_PARITY 1, egr_quarantine raised.
                       After the clear the held packets are delivered exactly.
                       Then CXSCRDGNTCHK inverted with a packet open on the pins:
                       EGR_CLOSED rises by the packets lost, traffic resumes
quarantine_open        A quarantine entry by CXSVALIDCHK and by CXSCRDRTNCHK in a    large, small
                       clock without a flit, and a clear after the upstream left
                       RUN, each with a packet open after its first CXS flit and
                       with a whole packet sent without CXSLAST. The open packet
                       arrives as that flit and one end-error slot with CXSLAST,
                       and the open group ends on the whole packet.
                       ING_CTRL_PARITY 1 and ing_quarantine at an entry, no count
                       at a clear, then 30 packets exact each way
req_skew               CXSACTIVEREQ and its check bit a clock apart on every edge,   large, small
                       both orders seen on every port, idle deactivation. No
                       control error, no quarantine, delivery exact
credit_activate        Every egress held in STOP by egr_deact_req while one-flit     large, small
                       packets wait, then released with 1 to 15 grants in ACTIVATE
                       and none after CXSACTIVEACK. Each egress sends exactly as
                       many flits as it was granted in ACTIVATE
deact_inflight         Upstream leaves RUN inside packets, sends on in DEACTIVATE    large, small
                       and returns its credits slowly. Flits in DEACTIVATE seen on
                       every port, CXSACTIVEACK never falls with credits out, no
                       control error or drop, delivery exact
egr_deact              egr_deact_req and then a held CXSDEACTHINT on every egress    large, small
                       of one die at a time under group traffic, a grant racing
                       into every DEACTIVATE. No group open when CXSACTIVEREQ
                       falls, STOP with every credit back within 2,000 clocks, no
                       request while held, no control error
placement              Raw flits on an idle port: first START at slot 1, START bits  large, small
                       not from bit 0, END with no packet open, each dropped with
                       ING_PLACEMENT 1 and its starts in ING_DROPPED. Then a START
                       inside an open packet of three CXS flits: the packet
                       arrives as its first flit and one end-error slot with
                       CXSLAST. ing_placement raised each time, traffic exact after
clear_placement        One packet of at most 16 bytes per CXS flit. A quarantine     large, small
                       by CXSVALIDCHK or by CXSCRDRTNCHK, or a stop with no error,
                       then quarantine_clear, and a raw first flit: a first START
                       at slot 1 with CXSLAST, or an END alone. Dropped with
                       ING_PLACEMENT 1 and its start in ING_DROPPED,
                       ing_placement raised, the next 30 packets exact at the far
                       egress
no_credit              A raw flit with two packets and then a CXSCRDRTN sent in      large, small
                       STOP on one ingress of each die. ING_CTRL_PARITY 2 and
                       ING_DROPPED 2, no quarantine, CXSDEACTHINT low, nothing at
                       the far egress, traffic exact afterwards
credit_race            With the transmitter holding no credit, one whole marked      large, small
                       packet (or one CXSCRDRTN) sent in the clock of a grant and
                       in the clock before one. Each counted once in
                       ING_CTRL_PARITY, the flit's start in ING_DROPPED, no marked
                       packet at the far egress, at most 15 credits outstanding
                       at the pins and exactly 15 while the transmitter keeps
                       them, every later legal flit taken, traffic exact after
cont_exhaust           Continuous-data mode, packets of three CXS flits with every   large, small
                       far pool full, then groups of up to six packets spanning
                       link flits under egress backpressure. No gap inside a group
core_reset_ports       Core reset of die B in mid-traffic with its CXS agents        large, small
                       driving requests, flits, returns, grants and CXSACTIVEACK.
                       No grant, acknowledge, flit, request or return from die B,
                       an APB write ends with PSLVERR and has no effect. In the
                       first clock after the core leaves reset, one after the
                       pin, a grant on every egress (one EGR_CTRL_PARITY count,
                       credit not used). CXSACTIVEREQ on every ingress from the
                       first clock after the pin (no acknowledge before the link
                       is up), and a read in the first PCLK cycle gives the
                       reset value
apb_reset_ports        APB reset of die A in mid-traffic with an access held         large, small
                       through it: no PREADY in the reset, flits keep moving on
                       every port, a read in the first PCLK cycle after gives the
                       register value, the link stays in data mode
=====================  ============================================================  ============

12.3.2 Register, counter and interrupt tests
--------------------------------------------

The register tests are listed in ``dv/tests/regs_tests.txt``. Their expected
values come from the register map of section 6, whose reset values and
access types are typed into ``dv/tests/cases/registers.txt``, and from the
lane monitors, which count on the wire the flits, NAKs, replays and corrupted
flits that each counter sees. The port counters are predicted from the flits
that the test drives itself on the ingress pins of die A, with one fault per
flit, while the CXS driver, monitor and scoreboard of that stream stand
aside. Where the specification does not fix a count, the test checks the
bound it gives, as noted in the table.

=====================  ============================================================  ============
Test                   Stimulus and purpose                                          Builds
=====================  ============================================================  ============
reg_reset              Every register after reset with the PHY not ready, against    large, small
                       the reset table. Every RO register written (PSLVERR, value
                       kept), every RW register written with all ones, zero and
                       four random values under random PSTRB (fields not listed
                       read zero), W1C and counter writes. 24 unmapped and
                       misaligned addresses read and written (PSLVERR, no
                       register changed). Reads and writes in a core reset
                       (PSLVERR, no effect), an access in the first PCLK cycle
                       after a core reset and after an APB reset (no PSLVERR,
                       write takes effect, core registers kept)
reg_link_counters      Idle flits corrupted each way, then three single data flits   large, small
                       each way under saturation, a register retrain, and a second
                       retrain after which every flit A->B is corrupted until data
                       has been sent. CRC_ERRORS, NAKS_SENT, NAKS_RECEIVED and
                       REPLAYS equal the lane monitor counts, SEQ_ERRORS is 0 and
                       then exactly 1 (the first good flit after the retrain is an
                       idle flit ahead), corrupted flits before that first good
                       flit are not counted, RETRAINS 1 and 2, LINK_DOWNS and
                       REPLAY_TIMEOUTS 0. DUPLICATES is 0 before the first retrain
                       and at most the flits replayed after it. crc_error and
                       retrain causes, W1C, and every counter cleared by one write
reg_replay_timeout     REPLAY_TIMEOUT of die A set to 64 clocks, bursts from A.      large, small
                       REPLAY_TIMEOUTS equals REPLAYS equals the replays on the
                       lanes, DUPLICATES of B equals the flits replayed, no NAK,
                       no CRC or sequence error, replay_timeout cause on A only
reg_link_down          LINK_CTRL link_enable cleared on die A in ACTIVE: state       large, small
                       DISABLED, link_down cause but LINK_DOWNS 0, then link_up
                       again. Core reset of die B: LINK_DOWNS of A is 1 and
                       crc_error set on A exactly when its CRC_ERRORS counted
                       flits cut by the reset, die B's counters 0 and its
                       IRQ_STATUS holds link_up alone
reg_lane_errors        One to six receive words broken on six random lanes each      large, small
                       way during the first PRBS step (spares included), and nine
                       on one data lane A->B. LANE_ERRORS per lane equal the words
                       broken, the lane over 7 is in PRBS_FAIL, RX_FAIL_MAP and the
                       far TX_FAIL_MAP and is not used. Counts kept through traffic
                       and cleared with the maps by a clean retrain
reg_port_counters      On every ingress port of die A in turn: a flit in STOP (two   large, small
                       packets dropped, one control error in ING_CTRL_PARITY),
                       parity errors on CXSDATA, CXSCNTL, CXSPRCLTYPE and CXSLAST,
                       a packet placed in slot 1, a group ended at 32 slots on a
                       packet end and one inside a 40-slot packet (cut and closed
                       at the far egress), CXSVALID parity (quarantine, a flit
                       dropped in it, quarantine_clear, PORT_STATUS), and CXSCRDGNT
                       parity at the far egress. Every port counter of both dies
                       after each step, so a count on the wrong port fails, each
                       port cause with o_irq, IRQ_ENABLE and W1C
reg_meet               A W1C of ing_data_parity with its source moved from two       large, small
                       clocks before to two after the clearing clock, placed by the
                       delays of o_irq, which follows both registers by one clock.
                       The bit must stay set from the clearing clock on, with no
                       dip of o_irq in that clock. A clear and a read of
                       ING_DATA_PARITY swept against the event: one step each, and
                       the last event offset that a read shows is the last one
                       that a clear removes
=====================  ============================================================  ============

The clock in which a counter takes an event is not visible at the pins, so
reg_meet ties a counter clear to a counter read of the same PCLK phase rather
than to the event itself. A trial whose PCLK phase moves between the probe
accesses before and after it is not judged. A read in the clock of an event
returns the value before it (section 6.4), so a clear that lost the event of
its own clock would leave one offset that neither the read shows nor the
clear keeps.

12.3.3 Link health
------------------

The link health tests of section 4.6 are listed in
``dv/tests/health_tests.txt``. A burst of bad flits is made by inverting bit 0
of the first word of a flit on the first used lane in the PHY, on flit
boundaries taken from the lane monitor, so the length of every burst is
exact. A failing lane is stuck at 1, because a lane stuck at 0 leaves most
idle flits intact. Every test ends with traffic on every stream and the
scoreboard checks.

==========================  =======================================================  ============
Test                        Stimulus and purpose                                     Builds
==========================  =======================================================  ============
health_idle_stuck_lane      One used lane stuck on an idle link. One retrain, the    large, small
                            spare in the lane maps on the wire and in TX_FAIL_MAP,
                            RX_FAIL_MAP and PRBS_FAIL, BAD_FLIT_RUNS 1 at the
                            receiver only, RETRAINS 1 and LINK_DOWNS 0 on both
                            dies, bad_flit_run raising ``o_irq``, no further
                            retrain, then traffic with no loss
health_idle_all_lanes       Every lane of one direction stuck on an idle link. One   large, small
                            retrain, then link down and training retried with no
                            grant or flit for 20,000 clocks, BAD_FLIT_RUNS 1,
                            link_down raising ``o_irq``. The link comes back with
                            empty maps and full far pools when the lanes recover
health_idle_stuck_zero      A lane that carries only payload slots stuck at 0 on an  large, small
                            idle link. Idle flits pass, so no CRC error and no
                            retrain in 2,048 flit cycles. Traffic then starts one
                            retrain through the replays, the spare is mapped and
                            nothing is lost
health_burst_short          A burst one flit short of the threshold each way, at     large, small
                            the reset value A to B and a random written value
                            (2 to 40) B to A. No retrain, link ACTIVE, RETRAINS and
                            BAD_FLIT_RUNS unchanged, CRC_ERRORS counts the burst
health_burst_good_flit      Two such bursts with one good flit between them, so      large, small
                            the count restarts. No retrain
health_burst_boundary       A burst exactly at the threshold each way. One retrain,  large, small
                            BAD_FLIT_RUNS 1 at the receiver, maps unchanged
health_lane_errors_active   Three bad PRBS words on one lane in training, then bit   large, small
                            errors under traffic and a lane stuck with the rule off
                            (threshold 0). LANE_ERRORS and PRBS_FAIL keep the
                            training result in ACTIVE. Writing the threshold back
                            starts one retrain, after which they show the stuck
                            lane
health_no_good_flit         TRAIN_TIMEOUT 6,000, a lane stuck from the first flit,   large, small
                            so no bad flit is counted. Retrain 6,000 clocks into
                            ACTIVE, CRC_ERRORS and BAD_FLIT_RUNS 0, spare mapped
==========================  =======================================================  ============

12.3.4 Design review cases
--------------------------

The tests below check cases of the third and fourth design reviews (sections
9.3 and 9.5) at the top level and are listed in ``dv/tests/review_tests.txt``.
The seed chooses the die, port or direction of each case.

===========================  =======================================================  ============
Test                         Stimulus and purpose                                     Builds
===========================  =======================================================  ============
review_quarantine_queued     The far egress of one stream withholds every grant, so   large, small
                             its far pool fills and 64-byte packets wait in the
                             ingress queue (8 to 80 slots). A CXSVALIDCHK error with
                             no packet open quarantines the port, the upstream
                             leaves RUN and the port is cleared, with the far pool
                             released 0 to 300 clocks into the clear write. Every
                             queued packet arrives once and in order, and
                             ING_CTRL_PARITY rises by one (section 7.1.6.2)
review_retrain_sideband      Sideband delay of 60 clocks one way and 6 the other,     large, small
                             BAD_FLIT_THRESHOLD 2 on both dies, a register retrain
                             on one die under traffic. One retrain per die, and
                             CRC_ERRORS, NAKS_SENT and BAD_FLIT_RUNS unchanged, so
                             no window of the die that is later in or out of
                             RETRAIN is counted as a bad flit. Seeds 1 to 4 cover
                             the four combinations of asking die and slow direction
review_dead_direction        Every lane of one direction stuck at 1 under traffic     large, small
                             until the retrain shows on the lanes, from either the
                             bad-flit run or the replays without progress. Exactly
                             one retrain, RETRAINS up by one, no link down, empty
                             lane maps, BAD_FLIT_RUNS up by at most one at the
                             receiver, and nothing lost or duplicated
review_retrain_both          Both dies request a retrain over LINK_CTRL under         large, small
                             traffic of 4 to 512-byte packets, the second write
                             starting 0 to 24 clocks after the first. A seed that is
                             a multiple of 3 lengthens the lanes by 24 clocks each
                             way and sets the sideband delay to one clock. One break
                             in data per direction, and 3,000 clocks later each die
                             is ACTIVE with RETRAINS up by one, LINK_DOWNS,
                             BAD_FLIT_RUNS, CRC_ERRORS, SEQ_ERRORS and NAKS_SENT
                             unchanged and the lanes on the wire mapped as with no
                             failing lane. No flit is cut short and every packet
                             arrives once and in order (section 9.5)
review_retrain_replay_drain  BAD_FLIT_THRESHOLD 2 on both dies and 64-byte packets,   large, small
                             one per group. One data flit of the asker is corrupted,
                             and 70 to 180 clocks later a burst of the asker's flits
                             (16 small, 60 large) and 3 of the far die's flits are
                             corrupted around a register retrain request of the
                             asker, written about 40 clocks after its burst starts.
                             One break in data per direction, and 3,000 clocks later
                             each die is ACTIVE with RETRAINS up by one, LINK_DOWNS
                             unchanged and the lanes mapped as with no failing lane.
                             BAD_FLIT_RUNS is unchanged at the asker and up by at
                             most one at the far die, and every packet is delivered
                             once. The asker must have started a replay on the
                             lanes, but the replay after the retrain also counts, so
                             this does not show a replay running at the request.
                             Whether one was, and the changes of CRC_ERRORS,
                             SEQ_ERRORS and NAKS_SENT, are only reported
review_retrain_first_active  A register retrain request on one die under traffic of   large, small
                             4 to 512-byte packets, which must bring it to RETRAIN
                             within 2,000 clocks. From 0 to 47 clocks after that,
                             requests are written back to back until the die is
                             ACTIVE, and one more request follows in ACTIVE. 3,000
                             clocks after the second retrain there are exactly two
                             breaks in data per direction, and each die is ACTIVE
                             with RETRAINS up by two, LINK_DOWNS, BAD_FLIT_RUNS,
                             CRC_ERRORS, SEQ_ERRORS and NAKS_SENT unchanged and the
                             lanes mapped as with no failing lane. Every packet is
                             delivered once. Whether the last request of the series
                             lands in ACTIVE is not checked. Its start and end
                             against the return to ACTIVE are only reported
review_quantum_shares        Die A sends one packet per group on every port without   large, small
                             gaps, of 64 bytes (seed 1), 112 bytes (seed 2) or 4 to
                             512 bytes (seed 3), with the lane delay doubled. The
                             share of each stream in the new data slots on the lanes
                             over 8,000 clocks (large) or 20,000 (small) must lie
                             between 0.9 and 1.1 times quantum / sum of the quanta.
                             This is checked at unequal quanta of 16 to 32 slots set
                             by the seed, again after 40 QUANTUM writes of random
                             values 0 to 40 clocks apart and a write back to those
                             quanta, and after port 0 is set to quantum 0 and
                             restored. At quantum 0 only stream 0 is checked, and it
                             must send no slot in a window that starts 2,000 clocks
                             after the write. At quanta 16 and 48 (and 32 and 96 on
                             ports 2 and 3 of the large build) only port 0 is
                             checked, and only against a lower bound of 0.9 times
                             its quantum share. During the random writes only the
                             packer assertions check the deficit
review_quantum_write         One-flit groups (4 slots large, 2 small) on every port   large, small
                             under saturation, quanta of 44 to 64 (large) or 24 to
                             48 slots (small), and 60 QUANTUM writes at random
                             clocks that move each quantum by at least 8 slots.
                             Every run of one stream on the lanes is held to the
                             deficit rules of section 7.2.3.1 with a quantum that
                             section 6.2 allows for the clock in which its turn
                             began, and the deficit is carried between turns, so
                             no turn is sized by one quantum and charged with
                             another. The turn start is bracketed from the lane
                             times of its flit and of the third flit before it,
                             and a run counts as one turn ending on its deficit
                             when the ingress arrivals and the far freed counts
                             show that its port could have gone on and another
                             port could have taken the next turn. At least 90
                             percent of the turns must be of this kind
===========================  =======================================================  ============

12.3.5 Seed regression
----------------------

``make regress`` (``scripts/run_regress.sh``) runs every test of the lists
with seeds 1 to 10, by default the small build first and then the large
build (``BUILDS`` sets the order). It is not
part of ``make test``. The seed reaches the stimulus as the ``+SEED`` value,
which seeds the random generators of the drivers, responders, PHY and tests,
and as ``+verilator+seed``, which seeds ``$urandom`` and the random initial
register values. Every run ends with a ``stimulus`` line that gives the number
and bytes of the ingress packets, a hash of their bytes and the first packet,
so two seeds of a test can be compared. A run passes only when it exits with
status 0 within 900 s, prints ``N passed, 0 failed`` and prints no
``%Error``, ``%Fatal`` or failed assertion. A run that leaves no verdict
fails. Runs go seed by seed, and ``STOP_AT`` starts no run after a given
time, so a stopped regression has run every test of a build on its lowest
seeds. A run that was not started is reported and fails the target.

The regression of the present RTL was run with ``BUILDS="large small"``,
six runs at a time on six cores of an eight-core machine whose other two
cores carried a CI run, with a small-build synthesis beside it for part of
the time. It was stopped by ``STOP_AT`` during seed 8 of the small build,
and the 181 runs that were not started (23 of seed 8, and seeds 9 and 10)
were then made by the same script with ``REUSE=1`` on the same build. The
share windows of review_quantum_shares were then halved and gate_smoke was
added, and these two tests were run again with seeds 1 to 10 in both builds
(``scripts/run_regress.sh`` with the two test names, 40 runs, 40 passed).
Every run used the RTL of one tree, which came before the Verible
formatting of section 12.6.1 and before FEC mode was added. The table below
counts the runs of the tests of that tree, the 40 later runs in place of the
20 earlier runs of review_quantum_shares.

=============  =====  ========  =====  ======  ======
Build          Tests  Seeds     Runs   Passed  Failed
=============  =====  ========  =====  ======  ======
Large          81     1 to 10   810    810     0
Small          80     1 to 10   800    800     0
=============  =====  ========  =====  ======  ======

Every run passed. The first part of the regression took 18,592 s of run time
(53 minutes of wall time) in the large build and 8,697 s (about 28 minutes)
in the small build. Its slowest runs took 146 s (latency_idle, seed 4) in the
large build and 115 s in the small build. The later 40 runs took 1,652 s in
all, with review_quantum_shares between 47 s and 112 s and gate_smoke at most
3 s. The large build has one test more than the small build, target3, which
is specified for the large build only. The wall times do not include the
builds, about 4 minutes for the large build and 2 minutes for the small
build. In the later runs, no share checked by review_quantum_shares differed
from its quantum share by more than 0.18 percent, against the 10 percent
allowed.

Earlier regressions of older trees are superseded by this one. Their
failures were of review_retrain_sideband before its fix, of parity_egr_ctrl
with a reference model that did not expect the group end of a quarantine
clear, and one time-out of reg_port_counters on a loaded machine.

Over seeds 1 to 10 every test that sends packets through the ingress
monitors printed ten different ``stimulus`` lines. The register tests
apb_regs, reg_meet, reg_port_counters and reg_reset printed the same line at
all ten seeds, and reg_link_down one line in the large build and two in the
small build, because they drive fixed sequences. In them the seed changes at most the written values, the data of
the flits that the test drives itself and the register values before reset.

12.3.6 FEC mode, correction and replay
--------------------------------------

The tests below cover the correction and selective replay rules of section
13, as the tests of section 13.13 of the same names ask. They run in the
builds given, with the seeds of ``dv/tests/fec_tests.txt``. Each places its
faults through the lane monitor of section 12.1.1 and reads the counters of
section 13.10 over APB before and after each step. The expected increments
come from the rules of section 13 and from the testbench's own decoder, and
the scoreboard checks every packet.

=====================  ============================================================  ==============
Test                   Stimulus and checks                                           Builds, seeds
=====================  ============================================================  ==============
fec_bringup            Registers read with the PHY held not ready, then training     large_fec,
                       and traffic on every port. BUILD, LANE_CORRECTION_THRESHOLD   small_fec,
                       and every counter at their reset values, no counter of        seeds 1 and 2
                       section 13.10.3 above zero on the clean link, IRQ_STATUS
                       link_up alone
fec_symbol_sweep       One symbol error at a time each way, every codeword and       large_fec,
                       symbol in a seed-shuffled order with random values. Each      small_fec,
                       raises CORRECTED_FLITS and CORRECTED_SYMBOLS of the lane of   seed 1
                       section 13.4.4 by one, no other counter moves, no replay
fec_two_symbols        Two symbol errors in one codeword of 12 data flits each way.  large_fec,
                       UNCORRECTABLE_FLITS and BAD_AFTER_CORRECTION as the           small_fec,
                       testbench's decoder gives, one run, NAK and replay flit per   seeds 1 and 2
                       bad flit, no timer expiry, no retrain
fec_losses_one_trip    Three data flits lost within 13 flit cycles, five times each  large_fec,
                       way, ``retrain_threshold`` 3. Three runs, NAK runs and        small_fec,
                       replays each time, no retrain (finding 16)                    seeds 1 and 2
fec_lost_nak           A lost data flit and the flit carrying its NAK run, three     large_fec,
                       times. Recovery by the NAK timer or a replay timer expiry,    small_fec,
                       copies beyond the first dropped as duplicates, no retrain     seeds 1 and 2
fec_lost_replay        A lost data flit and its first replay, three times. As        large_fec,
                       fec_lost_nak                                                  small_fec,
                                                                                     seeds 1 and 2
fec_lost_idle          Two idle flits lost each way, three times, under light        large_fec,
                       traffic. CRC_ERRORS only, no run, NAK or replay               small_fec,
                                                                                     seeds 1 and 2
fec_wrap               A run from 509 to 1 A->B and from 511 to 0 B->A, each one     large_fec,
                       NAK run replayed whole. Then a loss at the window edge        small_fec,
                       ``e + RETRY_DEPTH - 1`` with the window full, ``e`` held      seeds 1 and 2
                       back by a lost flit and its lost replay
fec_timer_behind       B->A flits lost for 400 flit cycles under saturation, with    large_fec,
                       ``replay_timeout`` 200. The timer replay, a whole window      seeds 1 and 2
                       behind ``e`` across 511, is counted as a duplicate alone
                       (finding 14)
fec_lane_flit          Every bit of one logical lane inverted in one data flit,      large_fec,
                       eight flits each way. Large: corrected, four symbols on that  small_fec,
                       lane. Small: uncorrectable and replayed                       seeds 1 and 2
fec_stuck_lane         Logical lane 40 A->B stuck at 0 under 13-slot data flits      large_fec,
                       with idle flits between them. One retrain on each die,        seed 1
                       LANE_CORRECTION_RUNS 1 and the interrupt on die B,
                       BAD_FLIT_RUNS unchanged, the spare mapped (findings 15
                       and 20)
fec_stuck_lane_small   Logical lane 5 A->B stuck at 0 under 13-slot data flits       small_fec,
                       with no idle flit between them. The lane carries four         seed 1
                       symbols of each codeword, so data flits turn bad. One
                       retrain on each die by the replays without progress,
                       BAD_FLIT_RUNS and LANE_CORRECTION_RUNS unchanged, the
                       spare mapped
=====================  ============================================================  ==============

12.3.7 FEC mode, backlog, resets, registers and targets
-------------------------------------------------------

The tests below cover the receive backlog, link down, core reset, the mode
check, the registers of section 13.10 and targets F1 to F4. They are listed
in ``dv/tests/fec2_tests.txt`` and run with seed 1. The backlog tests lose
flit 100 first, as in the example of section 13.13, and a timer that a test
holds off is set to 65,535 clocks. Counters are read over APB before and
after each step and compared as in section 12.3.6, and the scoreboard checks
every packet.

=====================  ============================================================  ==============
Test                   Stimulus and checks                                           Builds
=====================  ============================================================  ==============
fec_lost_head_replay   Die B's NAK timer held off. Flit 100 A->B lost at its first   large_fec,
                       send, in its found-run replay and in its first two timer      small_fec
                       replays, so the third replay timer expiry is the fourth head
                       replay without progress and reaches the reset
                       retrain_threshold of 4. After the retrain, flit 613 (number
                       101 one lap on) lost at its first send. One retrain on each
                       die, REPLAY_TIMEOUTS 3 on die A, SEQ_ERRORS 2 on die B, a
                       NAK run for 613 and its replay on the lanes (finding 19)
fec_backlog_replay     Both directions saturated, retrain_threshold 0 on both dies   large_fec,
                       and nak_timeout 40 on die B, so die B asks for the lost head  small_fec
                       again before its replay arrives. Flit 100 A->B lost, and
                       once its replay is on the lanes, a later new data flit lost
                       during the backlog drain. SEQ_ERRORS 2 and DUPLICATES above
                       zero on die B, FLITS_REPLAYED at least 3 on die A, the
                       second loss requested and replayed, no retrain, and no
                       assertion of the receive replay buffer (finding 17)
fec_retrain_backlog    Die A's replay timer and die B's NAK timer held off. Flit     large_fec,
                       100 A->B lost at its first send and in its found-run replay,  small_fec
                       data one way until the window is full (flits 100 to 99 +
                       RETRY_DEPTH sent, the later ones held), then a retrain
                       written to LINK_CTRL of die A. After the retrain, flit 613
                       lost at its first send. Every unacknowledged flit replayed
                       after the retrain, DUPLICATES of die B equal to the flits
                       held, SEQ_ERRORS 2, REPLAYS 3 and FLITS_REPLAYED RETRY_DEPTH
                       + 2 on die A, one retrain on each die, 613 requested and
                       replayed (finding 19)
fec_link_down_backlog  As fec_retrain_backlog up to the full window, then every      large_fec,
                       lane of both directions stuck and a retrain written, so the   small_fec
                       PRBS step finds more failing lanes than spares and the link
                       goes down. The lanes then recover, and the new session runs
                       past every number that was held. LINK_DOWNS up on both dies,
                       DUPLICATES 0, so no held flit outlives the link down,
                       SEQ_ERRORS 1 on die B, losses within the loss event, and the
                       port counters checked as in section 12.2
fec_queue_full         nak_timeout 2 on die B, die A's replay timer held off and     large_fec,
                       retrain_threshold 0 on both dies. 20 consecutive data flits   small_fec
                       A->B lost from flit 100, so the NAK timer requests the run
                       faster than it is replayed. NAKS_DROPPED above zero on die
                       A, no retrain, no loss (finding 21)
fec_mode_mismatch      Die A a FEC build and die B a FEC = 0 build, from reset. On   large_mix,
                       die A, MODE_MISMATCHES and LINK_DOWNS above zero, rising      small_mix
                       between reads 3,000 clocks apart and within one of each
                       other, and IRQ_STATUS with mode_mismatch and without
                       link_up. Die B in HANDSHAKE with LINK_DOWNS 0 and IRQ_STATUS
                       0. No PRBS run and no flit on either lanes (finding 18)
fec_core_reset         Mixed traffic both ways, die A's replay timer and die B's     large_fec,
                       NAK timer held off, and flit 100 A->B lost twice, so die B    small_fec
                       holds a backlog. Core reset of die B for 200 clocks once
                       half a window has been sent past flit 100, and BUILD of die
                       B read in the first PCLK cycle after (PSLVERR, or the value
                       of section 13.10.2). PRBS again on both lanes, each new
                       session numbered from 0, LINK_DOWNS up on die A, losses
                       within the loss event
fec_registers          FEC builds, link held down: BUILD, LANE_CORRECTION_THRESHOLD  large_fec,
                       and every new counter at reset, byte-strobe writes of the     small_fec,
                       threshold, counters cleared by any write, IRQ_ENABLE bits 7   large, small
                       and 28 implemented, PSLVERR at 0x04C, 0x14C, 0x600 and on a
                       BUILD write. Link up: no counter above zero on the clean
                       link. Three symbol errors in idle flits raise
                       CORRECTED_FLITS by 3 and CORRECTED_SYMBOLS on the lanes of
                       section 13.4.4. One lost data flit and one bad idle flit
                       give CRC_ERRORS 2, UNCORRECTABLE_FLITS and
                       BAD_AFTER_CORRECTION as the testbench's decoder gives, and
                       SEQ_ERRORS, SELECTIVE_NAKS_SENT, SELECTIVE_NAKS_RECEIVED,
                       REPLAYS and FLITS_REPLAYED 1, with NAKS_SENT and
                       NAKS_RECEIVED 0. A threshold of 8 and one corrected flit
                       give one lane correction run, one retrain and the
                       lane_correction_run interrupt on o_irq, cleared by W1C.
                       Builds large and small: PSLVERR at every new address before
                       and after link up, BUILD and IRQ_ENABLE as in section 6
fec_f1                 Target F1 as section 12.4 defines it, and the acknowledgment  large_fec,
                       loop seen from the lanes                                      small_fec
fec_f2                 Target F2 as section 12.4 defines it. At least one bit error  large_fec,
                       placed each way, no loss                                      small_fec
fec_f3                 Target F3 as section 12.4 defines it. At least one bad data   large_fec,
                       flit each way, no loss                                        small_fec
fec_f4                 Target F4 as section 12.4 defines it, with multi-flit groups  large_fec
                       reported without a limit
=====================  ============================================================  ==============

12.3.8 FEC mode results
-----------------------

The FEC tests of sections 12.1.1, 12.3.6 and 12.3.7 were run on the present
tree by ``scripts/run_top.sh``, the script of ``make top-large_fec``, ``make
top-small_fec``, ``make top-large_mix`` and ``make top-small_mix``, with
``JOBS=2``. fec_registers was also run alone in the ``large`` and ``small``
builds. Every run passed: 34 in ``large_fec``, 30 in ``small_fec``, one in
each mix build and one in each ``FEC = 0`` build. The table gives the figures
that the runs print on their ``MEASURE`` and ``TARGET`` lines, A->B first
where a figure is given for each direction. A test listed as passed prints
no figure. The CI run of section 12.6.2 passed every run of the
FEC builds, 35 in ``large_fec`` and 32 in ``small_fec`` with
``cov_fec_timer_max`` and ``fec_stuck_lane_small``, and gave the same F1 to
F4 figures. ``fec_stuck_lane_small`` was added after the runs of the table
and gave the figures in its row in a run of its own.

An earlier run of the same lists failed fec_stuck_lane with "replayed flit
434 was acknowledged (444) more than 96 clocks before". The fault was in the
lane monitor, which settled acknowledges that reached a die after its own
data stream had broken for the retrain, while its receiver was realigning
and dropped them. The monitor now leaves them out (section 12.2), and every
other result of that run equals the one below.

=====================  ==========================================  ==========================================
Test                   Large                                       Small
=====================  ==========================================  ==========================================
bringup                Passed                                      Passed
fec_fault_smoke        4 corrected flits, 2 uncorrectable, 1 bad   3 corrected flits, 3 uncorrectable, 1 bad
                       after correction and 2 replay flits each    after correction and 3 replay flits each
                       way                                         way
fec_ber_smoke          30 and 33 bit errors in 1,792 clocks        4 and 4 bit errors against 9.7 expected, 3
                       against 39.0 expected, 26 and 31 corrected  and 4 corrected symbols
                       symbols
fec_bringup            Passed, seeds 1 and 2                       Passed, seeds 1 and 2
fec_symbol_sweep       Passed                                      Passed
fec_two_symbols        12 bad data flits and 12 flits replayed     As in the large build
                       each way, of the bad flits 11 and 9
                       uncorrectable (seed 1), 11 and 8 (seed 2),
                       the others bad after correction
fec_losses_one_trip    Passed, seeds 1 and 2                       Passed, seeds 1 and 2
fec_lost_nak           2 flits replayed, 1 replay timer expiry     As in the large build
                       and 2 NAK runs from die B in each of the 3
                       rounds, seeds 1 and 2
fec_lost_replay        3 flits replayed, 1 replay timer expiry     As in the large build
                       and 2 NAK runs from die B in each of the 3
                       rounds, seeds 1 and 2
fec_lost_idle          Passed, seeds 1 and 2                       Passed, seeds 1 and 2
fec_wrap               Window edge at 347, 1,563 idle flits at a   Window edge at 471, 386 idle flits at a
                       full window, 4 flits replayed, seeds 1 and  full window, 4 flits replayed, seeds 1 and
                       2                                           2
fec_timer_behind       1 replay timer expiry, 1 flit replayed, at  Not run
                       most 256 behind the far expected number,
                       seeds 1 and 2
fec_lane_flit          Passed, seeds 1 and 2                       Passed, seeds 1 and 2
fec_stuck_lane         Retrain after 68 data flits (884 slots)     Not run
                       and 28 idle flits with the lane stuck
fec_stuck_lane_small   Not run                                     One retrain, REPLAYS 5 on die A, 193
                                                                   uncorrectable flits on die B, BAD_FLIT_RUNS
                                                                   unchanged
fec_lost_head_replay   REPLAY_TIMEOUTS 3, RETRAINS 1 and           REPLAY_TIMEOUTS 3, RETRAINS 1 and
                       FLITS_REPLAYED 66 on die A, DUPLICATES 61   FLITS_REPLAYED 21 on die A, DUPLICATES 16
                       on die B                                    on die B
fec_backlog_replay     2 data flits made bad, 5 replay flits,      As in the large build
                       DUPLICATES 3 on die B
fec_retrain_backlog    255 flits held behind flit 100, 256         63 flits held, 64 replayed after the
                       replayed after the retrain, DUPLICATES      retrain, DUPLICATES 63, FLITS_REPLAYED 66
                       255, FLITS_REPLAYED 258
fec_link_down_backlog  255 flits held at the link down, 953        63 flits held, 258 packets A->B lost and 1
                       packets A->B lost in the loss event, none   closed with ENDERROR, none B->A,
                       B->A, DUPLICATES 0                          DUPLICATES 0
fec_queue_full         20 data flits made bad, 156 replay flits,   20 data flits made bad, 55 replay flits,
                       NAKS_DROPPED 23                             NAKS_DROPPED 24
fec_mode_mismatch      large_mix: MODE_MISMATCHES 44 then 90 and   small_mix: MODE_MISMATCHES 44 then 90 and
                       LINK_DOWNS 45 then 90 on die A, 3,000       LINK_DOWNS 45 then 90
                       clocks apart
fec_core_reset         130 flits held at the reset, 262 packets    32 flits held, 79 packets A->B and 13 B->A
                       A->B and 26 B->A lost in the loss event,    lost, new sessions from 0
                       new sessions from 0
fec_registers          Passed in large_fec and in large            Passed in small_fec and in small
fec_f1                 81.25% and 81.25% of raw lane bandwidth,    81.25% and 81.25%, no idle flit, loop 125
                       no idle flit, acknowledgment loop seen      clocks
                       from the lanes 119 clocks
fec_f2                 99.54% and 99.54% of the error-free         99.67% and 99.75%, with 329 and 327 bit
                       0.8125, with 639 bit errors each way        errors
fec_f3                 98.37% and 98.03% of the error-free         98.81% and 97.39%, 1.000 and 1.040 (18 and
                       0.8125, 1.000 and 0.977 data flits          25 bad)
                       replayed per bad data flit (34 and 43 bad)
fec_f4                 11 clocks ingress to lane output and 14     Not run
                       lane input to egress (one-flit groups,
                       every sample), 14 and 14 for multi-flit
                       groups
=====================  ==========================================  ==========================================

12.3.9 Core reset tests
-----------------------

The tests below reset one adapter alone and are listed in
``dv/tests/reset_tests.txt``, each run with seed 1. Both hold the CXS agents
of the reset die in reset with the pin.

=====================  ============================================================  ============
Test                   Stimulus and purpose                                          Builds
=====================  ============================================================  ============
short_core_reset       Core resets of 1, 2, 3 and 4 clocks on each die in turn,      large,
                       once on an idle link and once in mid-traffic, with            small,
                       assertions on. The far die goes down once, the link is back   large_fec,
                       within 100,000 clocks, packets started after it are exact,    small_fec
                       an access hit by the reset completes, and a write in the
                       first PCLK clock after it completes and is kept
reset_in_training      A core reset of 5 to 20 clocks of one die while the other     large,
                       is in PRBS, MAP_XCHG and ALIGN of the first session after     small,
                       power-up, with train_timeout at its reset value. The link     large_fec,
                       is active again within twice the undisturbed training time    small_fec
                       of the same run plus 1,000 clocks, and traffic is exact
=====================  ============================================================  ============

12.4 Measurements
=================

Lines that begin with ``MEASURE`` or ``TARGET`` give measured figures. The
figures are defined as follows:

* Goodput (target 1) is the number of packet bytes delivered at the egress
  ports of the receiving die in a window of 4,000 clocks (8,000 in the small
  build) after 3,000 clocks of saturation, divided by the raw lane bandwidth
  of the data lanes in that window. It must be at least 0.87.
* Payload slot fill (target 1) is the number of packet bytes in new data
  flits divided by 224 bytes per flit cycle in the window, with packet
  lengths of 4 to 512 bytes. It must be at least 0.95. The fill of the slots
  actually used is printed as well.
* Goodput at errors (target 2) is measured like target 1 with 64-byte packets
  in windows of 30,000 clocks (60,000 in the small build), once error-free and
  once with random single-bit errors at a flit error rate of 1e-3 in both
  directions, at the default PHY delay. The second must be at least 0.80 of
  the first.
* Latency (target 3) follows section 2.8. The ingress time is the clock in
  which the ingress monitor samples the packet's first CXS flit, the lane time
  is the clock of the first beat of the flit that carries the first slot, the
  lane input time is that clock plus the PHY delay of the slowest used lane,
  and the egress time is the clock in which the egress monitor samples the
  first CXS flit. Multi-flit groups are reported without a limit.
* Target F1 of FEC mode (section 13.12) is measured like the goodput of
  target 1 with 64-byte packets in a FEC build, and it must be at least
  0.805. The payload slot fill is printed over 13 slots per flit cycle.
* Target F2 is measured like target 2 in a FEC build, with random bit errors
  at 1e-5 per bit on every lane in both directions from the PHY (section
  12.1.1). The second window must carry at least 0.95 of the first. The
  error-free window of the same run stands for the F1 figure.
* Target F3 is measured in the same way with every flit, data or idle, made
  bad by the lane monitor with a probability of 1e-3 in both directions. The
  second window must carry at least 0.80 of the first, and the replay flits
  on the lanes in that window, divided by the data flits made bad in it,
  must be at most 1.5.
* Target F4 is measured like target 3 in the large FEC build, with packets
  of 64 and 16 bytes. It must be at most 12 clocks from ingress to lane
  output and at most 15 clocks from lane input to egress.
* The acknowledgment loop seen from the lanes runs from the first beat of a
  data flit to the clock in which the first acknowledge of it reaches this
  adapter's lane input. It leaves out the retry buffer write and the receive
  pipeline of the sending adapter, which are not visible at the ports.
* The full acknowledgment round trip of section 4.4 is found from the retry
  window. Under saturation with 64-byte packets a round trip of ``L`` clocks
  above 128 leaves a fraction ``128 / L`` of flit cycles with data, so ``L``
  follows from the idle flits counted at several PHY delays above the point
  where the window starts to stall. The default PHY delays are the largest
  at which no idle flit is sent, which puts the round trip at 128 clocks.

12.5 Running
============

The tests run through ``scripts/run_top.sh`` (``make top-<build>`` for one
build of section 12.1.1), which builds once per build and runs every entry of
the lists ``dv/tests/*_tests.txt`` that names the build. The testbench is
built once per build in its own folder, from the RTL file list and
``dv/tb/files.f``:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -CFLAGS -O1 -j $(nproc) -GSMALL=1 -f rtl/snz_d2d.f -f dv/tb/files.f \
     --top-module tb_top -LDFLAGS -lz -Mdir build/verif/small -o tb_top
   build/verif/small/tb_top +TEST=mixed_len +SEED=1 \
     +verilator+seed+1 +verilator+rand+reset+2

``dv/tb/files.f`` also turns on ``--x-assign unique`` and ``--x-initial
unique``, so that ``+verilator+rand+reset+2`` starts every register from a
random value. ``-GSMALL=0`` builds the large build.

The components are checked without the adapter by ``tb_selftest``: the CRC
path against the zlib check value of ``123456789`` and against a bitwise
CRC-32, the FEC reference code of section 12.5.1, an upstream driver looped
back to a downstream responder with its packets decoded by a CXS monitor, the
PRBS check of the lane monitor against a bit-serial PRBS-31 generator and the
first word of lane 0 given in section 3.6, and a behavioral flit transmitter
with one failing lane feeding both lane monitors. Each part also applies a
fault (a misplaced start pointer, a broken PRBS word, a PRBS run of 100
clocks, a corrupted flit, acknowledges and freed counts held back) and checks
that it is flagged.

The FEC part runs the transmitter in FEC mode through two behavioral PHYs
whose lanes have bit offsets of 0 to 31, with a decoder of the testbench on
each far side. It sends more than 512
data flits each way with replays and a NAK run, places 24 symbol errors,
two-symbol errors, losses by number, transmission and kind (idle, new data,
replay and NAK flits), lane flits and a flit error rate, and checks that the far decoder finds each correction at the symbol
requested and the same bad flits and corrected lanes that the monitor
counted. It checks the random bit error count against its expected value
within five standard deviations. It then spoils one field at a time (a
parity byte, the CRC, a reserved extension bit, the NAK fields, the header
NAK bit, slot map entry 13, a replay's content, a replay of a flit
acknowledged long before, the retry window and a skipped number) and checks
that the monitor flags it.

``make test`` builds and runs the self-test in both builds as the unit
``selftest`` of ``scripts/run_unit.sh``, from the file list
``dv/unit/selftest/files.f`` with seed 1, and it is counted with the unit
results. ``+TEST=crc``, ``fec``, ``loop``, ``prbs``, ``lanes`` or ``fec_lanes``
runs one part.

.. code-block:: sh

   make unit-selftest-small JOBS=3
   build/unit_selftest_small/obj/tb_selftest +SEED=1 +TEST=fec

12.5.1 FEC reference code
-------------------------

``dv/tb/snz_tb_fec.c`` implements the Reed-Solomon code of FEC mode
(section 13.4) from its definition, for the lane monitor of that mode and
for the FEC unit testbench of section 12.5.2.

The C code builds log and antilog tables from the polynomial at its first
call. Its DPI-C functions are imported in ``snz_tb_pkg`` and are listed below.

========================  ==================================================================
Function                  Result
========================  ==================================================================
``snz_tb_fec_encode``     The flit with CRC and parity filled in. Input bytes 232 to 239
                          and 252 to 255 are ignored.
``snz_tb_fec_syndromes``  S0 of codeword ``c`` in byte ``2c`` and S1 in byte ``2c+1`` of a
                          64-bit value
``snz_tb_fec_decode``     The corrected flit, the status of codeword ``c`` in bits
                          ``2c+1:2c`` (``FEC_CLEAN`` 0, ``FEC_CORRECTED`` 1,
                          ``FEC_UNCORRECTABLE`` 2) and its corrected symbol ``j`` in bits
                          ``6c+5:6c``, zero unless corrected
========================  ==================================================================

A correction is reported as codeword and symbol only. The logical lane of a
symbol (section 13.4.4) is left to the lane monitor.

The self-test checks the C code against a second implementation in
``tb_selftest`` that shares no table with it. It multiplies in GF(2^8) by
shift and add, forms S0 as a direct sum and S1 by Horner's rule, solves the
two parity equations in closed form and takes the CRC from the bitwise CRC-32
of the testbench instead of zlib. With A and B the syndromes of a codeword
whose parity is zero, the parity is p59 = (A + B alpha^-58) / (1 + alpha) and
p58 = A + p59. The checks are listed below.

===============  ========================================================  ==========
Part             Checks                                                    Cases
===============  ========================================================  ==========
Field            alpha^8 equals 0x1D and alpha has order 255               2
Example          The flit, syndromes and outcomes of the example of        6
                 section 13.4.5
Encoder          Random flits encoded by the C code keep their data        200 flits
                 bytes, carry the bitwise CRC taken with zero parity and
                 the closed-form parity, have zero syndromes in both
                 implementations and decode clean
Decode rule      Random 2048-bit values give the same syndromes in both    200 values
                 implementations, and the C status, position and
                 corrected flit equal the rule applied in SystemVerilog
Single errors    Every codeword, symbol and error value is corrected to    65,280
                 the original flit and reported at its codeword and
                 symbol, with the other codewords clean
Double errors    Every pair of symbols of every codeword, with random      8,064
                 nonzero errors that are equal in about a tenth of the
                 cases, is never decoded clean, and its outcome equals
                 the rule
Word errors      Every 32-bit word, inverted and with three random         256
                 nonzero errors in each of its bytes, is corrected in
                 every codeword at that word's index
===============  ========================================================  ==========

With seed 1 the FEC part made 85,272 checks in each build, and the whole
self-test 331,081 in the small build (``make unit-selftest-small``) and
594,372 in the large build (``make unit-selftest-large``), and none failed. Of the
double errors, 6,289 were uncorrectable and 1,775 were corrected at a wrong
symbol, as the rule gives for them. A clean build and run took 54 s (small)
and 51 s (large) of wall time at ``JOBS=3`` on an eight-core machine shared
with other work.

A scratch copy of ``snz_tb_fec.c`` with the polynomial 0x12D, which is also
primitive, was run once and failed the self-test with 75,890 of its FEC
checks failed, from the parity and the syndromes of the first encoded flit
on.

12.5.2 FEC unit testbench
-------------------------

``tb_fec`` (``dv/unit/fec``) drives ``snz_fec_enc`` and ``snz_fec_dec``
through the ports of section 13.9 and checks them against the reference code
of section 12.5.1. It is the unit ``fec`` of ``scripts/run_unit.sh`` and runs
in both builds with seed 1. The decoder takes ``SMALL`` from the build, so the
large build checks the lane mapping ``j`` and the small build the mapping
``j mod 16`` of section 13.4.4. The encoder has no parameter and is run
the same way in both builds.

Every flit is made from random data by ``snz_tb_fec_encode``, and its CRC is
compared with the testbench's own CRC-32 of bytes 0 to 251 taken with bytes
232 to 239 zero. The encoder gets the covered bits and, exactly three clocks
later, the flit with its CRC, both with bytes 232 to 239 zero. The inputs
carry random values while their valid is low. Results go into a scoreboard
queue with the clock in which they are due, so back-to-back traffic is
checked clock by clock and a missing, late or unexpected valid fails. Each
encoder flit is checked for ``o_flit_valid`` one clock after
``i_flit_valid``, ``o_flit`` equal to the reference flit, every byte other
than 232 to 239 equal to the input, and zero syndromes. Each decoder flit is
checked for ``o_valid`` two clocks after ``i_valid`` and for ``o_flit``,
``o_corrected``, ``o_uncorrectable``, ``o_symbol`` and ``o_lane``. For clean
flits, single errors, lane words and the loop the expected results are formed
in the testbench from sections 13.4.3 and 13.4.4. For the other tests they
are the reference decoder's, with bytes 232 to 239 set to zero and the lane
taken from the reported symbol.

The tests are listed below.

=================  ============================================================  ============
Test               Stimulus                                                      Flits
=================  ============================================================  ============
Example            The flits of section 13.4.5, with the parity and CRC bytes    3
                   of the idle flit compared with the values given there
Encoder patterns   All-zero and all-ones data, the two alternating every         322
                   clock, and each byte set alone
Encoder random     Every clock, with 40% of the clocks idle, and one flit in     7,000
                   four clocks
Encoder reset      Reset for two clocks in a stream, eight quiet clocks, then    480
                   a stream, and a one-clock reset followed at once by a
                   stream
Clean              Encoded flits, among them all-zero and all-ones data          1,002
Single errors      Every codeword, symbol and nonzero error value, every         65,280
                   clock
Symbol pairs       Every pair of symbols, once with equal and once with          4,032
                   different errors, the codeword in turn
Double errors      Random pairs in one codeword with random errors, equal in     4,000
                   about a tenth of the cases
Random values      Random 2048-bit values, with 30% of the clocks idle           2,000
Several codewords  One error in each of a random set of codewords, and in 30%    2,000
                   of the flits a second error in some of them
Lane words         Every 32-bit word inverted, and with three random errors in   256
                   each of its bytes
Decoder reset      As for the encoder, with single errors and several            about 380
                   codewords after the reset
Loop               Encoder output fed straight into the decoder, half of the     2,500
                   flits with one symbol error on the way, every clock and
                   one flit in four clocks
=================  ============================================================  ============

With seed 1 each build made 618,457 checks on 10,297 encoder and 81,452
decoder flits, and none failed (``make unit-fec-large`` and ``make
unit-fec-small``). A clean build and run of both builds took 123 s of wall
time at ``JOBS=3`` on an eight-core machine shared with other work, of which
the two simulations took about 4 s each.

Two scratch copies of the testbench, each with one wrong expectation, were
run once in the large build against the units. One expected the small
build's lane ``j mod 16`` in the large build and failed 54,133 checks. One
was the lane of the example of section 13.4.5 and the others were on
``o_lane``, among them the 48,960 single errors at symbols 16 to 63. The other expected the encoder output to equal its input, parity
included, and failed 10,297 checks, one for each encoder flit. Both ended
with the failure count and a nonzero exit status.

12.5.3 Link manager testbench
-----------------------------

``tb_link_mgr`` (``dv/unit/link_mgr``) checks FEC mode of the link manager.
It is the unit ``link_mgr`` of ``scripts/run_unit.sh`` and runs in both
builds with seed 1. Four link managers with the parameters of the build are
connected in pairs by their sideband. Sides 0 and 1 are FEC builds, side 2
is a FEC build and side 3 a ``FEC = 0`` build. The lane unit is replaced by
a receiver that reports alignment as soon as its mode is ALIGN, and no lane
fails the PRBS check. Registers are read and written through the APB port
of each side.

Only side 0 gets FEC events. The testbench drives them on random clocks and
counts them in its own model, which also keeps the lane scores of section
13.7 per counted flit. A report of the model is a lane correction run, and
the link must then enter RETRAIN within 20 clocks and return to ACTIVE. The
link manager takes a report into its state machine two clocks after its
flit is scored, so the two flit cycles after a reporting flit are still
scored by the model and their runs counted without a retrain (section
5.9). After a retrain the testbench waits until the sideband of the link is
quiet, because a local retrain request waits until the far side has been
seen in ACTIVE. At the checkpoints of the table the score of every lane is
compared with the model through a hierarchical reference.

The tests are listed below.

=======================  =====================================================================
Test                     Stimulus and checks
=======================  =====================================================================
Reset values             BUILD of every side, the new registers at reset, IRQ_ENABLE bits 7
                         and 28, and PSLVERR at the new addresses of the ``FEC = 0`` side
                         and next to them on side 0
Threshold register       Byte writes of LANE_CORRECTION_THRESHOLD
Mode mismatch            Sides 0 and 1 reach ACTIVE. Side 2 counts MODE_MISMATCHES equal to
                         LINK_DOWNS and raises interrupt bit 7, side 3 counts no link down,
                         and neither leaves the handshake. Flag bit 3 of every sideband
                         message, read from the sideband bytes
Scores                   Scattered corrections with no run, one lane in about one counted
                         flit in 9, a lane in every flit and in 60% of the flits, two lanes
                         reaching 256 in one flit, thresholds 1 to 12, flits during a
                         register retrain, threshold 0 with a score saturated at 65535,
                         then threshold 65535
Runs counted             LANE_CORRECTION_RUNS and RETRAINS against the model, BAD_FLIT_RUNS
                         0, interrupt bit 28 set and cleared
Counters                 The FEC counters, REPLAYS and CORRECTED_SYMBOLS of all 64 lanes
                         against the model, NAKS_SENT and NAKS_RECEIVED 0, and clears
Clear under traffic      Four rounds of clears of a lane counter, FLITS_REPLAYED and REPLAYS
                         while events arrive in most clocks. Each value read lies between
                         the events that the model counted after the write ended and those
                         after it began, and the register assertions check each clear clock
State timers             Every stay in PRBS lasts at least the own PRBS time of section 5.6
                         (256 clocks, the reset value of PRBS_CLOCKS), and every stay in
                         LINK_DOWN lasts 64 to 66 clocks. Both sides of the FEC link must
                         have left PRBS, and side 2 must have left LINK_DOWN at least twice
Counter maxima           The seven FEC event counters, REPLAYS and every CORRECTED_SYMBOLS
                         counter forced for one clock to 0 to 6 below 0xFFFFFFFF, with the
                         assertions off for that clock and the next. Four symbols on one lane
                         in one flit, then 40 random flits. Each counter reads the model's
                         count capped at 0xFFFFFFFF
=======================  =====================================================================

With seed 1 the large build made 788 checks, with 122 lane correction runs
and 58 retrains in the model, and the small build 713 checks, with 135 runs
and 65 retrains, and none failed (``make unit-link_mgr-large`` and ``make
unit-link_mgr-small``). In both builds the PRBS step of sides 0 and 1 lasted
323 clocks, and each of the 73 stays in LINK_DOWN lasted 65 clocks.

Five scratch copies of the link manager, each with one fault, were run once
in the large build. Built as above, every copy failed. Four stopped at an
assertion of the link manager, and the copy that capped the REPLAYS
increment at 1 failed the REPLAYS check of the testbench. Built again with
``SYNTHESIS`` defined, so without the assertions, the copies gave the
results below.

==========================================================  ===============
Fault                                                       Failed checks
==========================================================  ===============
A falling score compared with ``>=`` instead of ``>``        2
Reported lanes not cleared at the end of a run              24
At most one corrected symbol counted per lane and flit      8
The HELLO latched on a mode mismatch                        None
==========================================================  ===============

The first fault failed only once the threshold boundary test was added,
which was written for it. The last is seen only by the assertion
``snz_fsm_mode_mismatch_no_tag``, because the link goes down in either
case and the latched tag is cleared before the next handshake.

The testbench reaches the counter maxima only from a forced value, and it
does not cover the link manager in CRC mode.

12.5.4 FEC link layer unit testbench
------------------------------------

``tb_link_fec`` (``dv/unit/link_fec``) connects two FEC link layer pairs back
to back. On each side ``snz_link_tx_fec`` feeds ``snz_fec_enc``, a channel of
55 clocks, ``snz_fec_dec`` and the ``snz_link_rx_fec`` of the other side. Each
receiver's acknowledge, NAK send queue and far fields go to its own side's
transmitter as the top level wires them. The testbench drives the link
state, the timeouts and the bad-flit threshold, and plays the link manager's
retrain rules (a no-progress count of 4 and the bad-flit run). A retrain
starts on one side, reaches the other side 30 clocks later, stops the asker's
flits 32 clocks after that, and loses every flit in the channel 16 clocks
later. Ticks come every clock in the large build, and every fourth clock in
the small build with the two sides two clocks apart. It is the unit
``link_fec`` of ``scripts/run_unit.sh`` and runs five seeds in each build.

Expected values come from the specification and from the testbench's own
code. The channel makes a flit bad with two symbol errors in one codeword,
places single symbol errors and inverts a lane, and every received flit is
judged by the reference code of section 12.5.1. A mirror of the receiver
keeps the timing-free state of section 13.6.2 (numbers received, ``h``, runs
found, duplicates) and the counting of section 13.5. The checks are listed
below.

==========================  =================================================================
Check                       Condition
==========================  =================================================================
Scoreboard                  Every payload taken by a transmitter is delivered by the far
                            receiver exactly once and in order, while the link stays up
Lanes                       Parity and CRC of every flit, reserved bits, header NAK bit and
                            map entry 13 zero, slot count at most 13, NAK fields zero
                            without NAK valid and count 1 to RETRY_DEPTH with it
Numbers                     New data flits in order modulo 512 and inside the window, idle
                            flits carrying the next number, replays a copy of the first
                            send of a number not acknowledged before its read
Replays                     Each replay requested by a received run, a timer expiry or the
                            replay after a retrain
NAK runs                    Each run on the lanes is the run taken with ``o_nak_take``. Each
                            run the mirror finds is sent once, in order, and every other
                            run starts at ``e``, covers no number held for 30 clocks and
                            ends by ``h``. No run waits while flits are sent, and none is
                            queued during a retrain
Acknowledge and header      ``o_local_ack`` 511 after link-up and one step per delivery, the
                            acknowledge and freed counts on the lanes recent local values
Far fields                  ``o_far`` of every good flit, in order, within the receive
                            latency
Counted flits               Outcome and lanes of every corrected or bad flit in order, none
                            counted before the first good flit, ``o_synced``
Timing                      A flit 4 clocks after every tick and its covered bits 3 clocks
                            ahead, delivery 5 clocks after ``i_flit_valid`` on an idle link,
                            at most one delivery per flit cycle, the replay timer and NAK
                            timer values
Counters                    Event totals against the lanes and the mirror: duplicates, runs
                            found, bad, uncorrectable and bad-after-correction flits,
                            corrected flits and symbols per lane, SELECTIVE_NAKS_SENT and
                            _RECEIVED, FLITS_REPLAYED, data flits, bad-flit runs, REPLAYS
                            between its bounds
==========================  =================================================================

The tests are the directed cases S1 to S9 of section 8.7.6 and the case of
section 8.7.5, a whole window lost (a run of RETRY_DEPTH), losses at the
window edge across the wrap, lost NAK runs, replays and idle flits, bad flits
before the first good flit, three losses per round trip, the head replay
lost until a retrain, a link down with held flits, a symbol sweep over every
codeword and symbol, one inverted lane, a bad-flit run, a good flit with slot
count 14, and random traffic with gaps, saturation, symbol errors and bad
flits at 1e-3, 1e-2 and 5e-2 per flit, and with retrains. ``+TEST=`` runs
the tests whose task name contains the text given, and ``+DEBUG`` lists every
data and replay flit on the lanes.

.. code-block:: sh

   make unit-link_fec-large unit-link_fec-small JOBS=2
   build/unit_link_fec_small/obj/tb_link_fec +SEED=1 +TEST=test_s8

The large build passed all five seeds, each with 1,026 checks and about 5.6
million monitor comparisons. The small build failed all five seeds in an
earlier run, because its transmitter replayed numbers acknowledged three
clocks before the tick of the flit cycle, which section 13.6.4 requires it to
skip. After the fix in the FEC transmit link layer, ``make
unit-link_fec-small`` on the present tree passed all five seeds, each with
1,029 checks and 3.07 to 3.19 million monitor comparisons.

The checks were themselves checked against a behavioural stand-in of the two
link layers, ``dv/unit/link_fec/standin``, which is not part of the product.
``dv/unit/link_fec/standin/run_planted.sh large build`` runs the testbench
against the stand-in and then against each of its planted faults, which
``+PLANT=`` selects. The clean stand-in passes, and each fault must fail a
check. The faults are a window one too wide, no skip of acknowledged numbers,
go-back-N replay of a run, no replay after a retrain, idle flits one number
ahead, the acknowledge taken from ``h``, runs queued during a retrain,
counting before the first good flit, a wrong lane, found runs starting at
``e``, the arriving copy delivered at a held ``e``, a timer run that takes
the first held number, and duplicates not counted.

12.6 Continuous integration
===========================

``.ci/run`` installs zlib if it is missing, checks for Verilator 5.052,
slang, Yosys and ``verible-verilog-format``, and then runs ``make -k
-j$JOBS`` on lint, elaboration, the unit tests with the testbench self-test,
the top-level tests of the six builds of section 12.1.1 and the proofs,
followed by ``make mutants`` and ``make coverage-report COV_DIR=build``. It
sets ``COVERAGE=1``, so the unit and top-level testbenches are built
instrumented once and the coverage report is read from the data files of the
same test runs. The top-level mutants start from these builds and are
instrumented too. ``JOBS`` defaults to the number of cores and is passed down to every script.
Each step uses it as follows:

=========================  ==================================================================
Step                       Parallel work
=========================  ==================================================================
``make lint``              One Verible format check of every RTL file (section 12.6.1), then one
                           Verilator and one slang run per build, the two FEC builds included.
``make elab``              One Yosys run per build, the two FEC builds included. The hierarchy
                           is kept, and each distinct module netlist is checked once
                           (identical instances, such as the four receive streams of the large
                           build, share one check). A
                           Verilator run of the RTL alone then fails on a combinational loop
                           across module ports (``UNOPTFLAT``), which the per-module checks
                           cannot see.
``scripts/run_top.sh``     Builds the top-level testbench once per build with ``-j $JOBS`` and
                           runs its tests ``JOBS`` at a time. Verilator writes into a fresh
                           folder, and only the generated files that differ are copied into
                           the object folder, so make recompiles only what changed. Generated
                           functions are split at 1,000 statements, so that the compile is
                           shared among the make jobs.
``scripts/run_unit.sh``    Builds each unit testbench with ``-j $JOBS``, with the same fresh
                           folder, split and compiler flags as the top-level build.
``make coverage-report``   One job, which merges the data files of the test runs and reads
                           them.
``make mutants``           ``JOBS`` mutants at a time, one compile job each, the top-level
                           ones first. A mutant starts from the object folder of
                           the product's own top or unit build, so a one-line change
                           recompiles only the few C++ files that it touches.
=========================  ==================================================================

The FEC builds are linted and elaborated by ``lint-large_fec``,
``lint-small_fec``, ``elab-large_fec`` and ``elab-small_fec``, which pass
``FEC=1`` to the top level (``-GFEC=1`` to Verilator, ``-G FEC=1`` to slang
and ``FEC=1`` to ``syn/elab.tcl``). ``make lint`` and ``make elab`` include
them, so CI runs them.

The elaboration checks were shown to fail on planted faults in a scratch
copy of the RTL of the small build: a latch (``always_latch``), a loop inside
one module, a net with two drivers, and a loop through the ports of two
modules. Each one stops ``make elab-small``.

The top-level testbench is built with ``--output-split-cfuncs 1000``. With
coverage on, Verilator registers every coverage point of a module in one
start-up function, which in the large build holds about 15,500 calls, and g++
at ``-O1`` takes time that grows faster than the length of a function.
Verilator's default limit of 20,000 statements leaves that function whole.
The lower limit also splits the long evaluation functions of the design.
Seven runs of the large build (``bringup`` seeds 1 and 2, ``target1``,
``target3``, ``mixed_len``, ``lane_skew`` and ``flit_errors_1e3``) and four of
the small build (``bringup``, ``target1``, ``apb_regs`` and ``mixed_len`` seed
2) gave the same logs, apart from run times, and byte-identical coverage data
with the split and the compiler flags below as with Verilator's default split
and ``-O1`` throughout.

The C++ of the top-level testbench is compiled with ``-O1``, except for the
files that Verilator marks as run once at start-up (the ``Slow`` files), which
are compiled with ``-O0``, the default of Verilator's makefile. The flags are
passed to make as ``OPT_FAST``, ``OPT_SLOW`` and ``OPT_GLOBAL``, because a
flag given with ``-CFLAGS`` would override them. One of the largest split
files took 12 s of CPU time at ``-O0``, 20 s at ``-O1`` and 38 s at ``-O2``.

The unit testbenches are built the same way, with the same split and flags.
Their C++ was also compiled at ``-O0`` throughout, and the large packer unit
then took 339 s of CPU time to build and run against 182 s, because its
simulation slowed more than its compile sped up. ``-O2`` for the top-level
testbench cut the run time of review_quantum_shares in the small build by 5
to 10 percent, and its compile took about 40 percent more CPU time. Neither
was taken.

12.6.1 RTL format
-----------------

Every file under ``rtl/`` is formatted with ``verible-verilog-format`` and the
settings in ``rtl/lint/verible_format.flags``. The settings keep the hand
alignment of the RTL as written and fix indentation and spacing. They are
listed below.

=============================================  ======================================================
Setting                                        Effect
=============================================  ======================================================
``--column_limit=100``                         Most of the RTL was written within 100 columns. A line
                                               over the limit keeps its own breaks
                                               (``--try_wrap_long_lines=false``).
``--indentation_spaces=2``                     Two spaces a level.
``--wrap_spaces=4``                            Four spaces for a wrapped line.
``--*_indentation=indent``                     Port, parameter and connection lists are indented by
                                               one level (ports, formal parameters, named ports and
                                               named parameters).
``--*_alignment=preserve``                     Column alignment is kept as written in port and
                                               parameter lists, declarations, assignments, named
                                               connections, case items, enums and structs.
``--compact_indexing_and_selections=false``    Operators inside an index keep their spaces when
                                               Verible wraps a line.
``--failsafe_success=false``                   A file that does not parse is an error.
=============================================  ======================================================

``make lint``, ``make lint-large`` and ``make lint-small`` first
run ``scripts/check_format.sh``. It formats every ``.sv`` file under ``rtl/``
to a scratch file and fails on any difference, on a file that the formatter
cannot format and on a missing formatter. The output is compared rather than
using ``--verify``, because ``--verify`` exits with 0 on a file that does not
parse. CI runs both lint targets, so unformatted RTL fails CI. A scratch copy
of the tree with one line of ``snz_link_rx.sv`` indented by three extra
spaces failed ``make lint`` with the diff of that line.

Verible leaves a block between ``// verilog_format: off`` and
``// verilog_format: on`` as written. The RTL holds 34 such regions, each
with its reason on the ``off`` line. They are listed below.

====================================================  =======  =============================================
Reason on the ``off`` line                            Regions  Blocks
====================================================  =======  =============================================
Verible does not align localparam values              18       Aligned localparam blocks in 17 files, two
                                                               of them in ``snz_link_pkg.sv``
Verible splits the calls in long assertions apart     16       The concurrent assertions of 16 modules,
                                                               where a long property holding ``$past`` or
                                                               another call would be broken into one line
                                                               per argument
====================================================  =======  =============================================

Localparam values have no Verible alignment setting, so outside a region
they are written with one space before ``=``. The generated CRC-32 table
(``snz_crc32_table_pkg.sv``) needs no region, because
``scripts/gen_crc32_table.py`` writes it in the formatted layout. A few
assertions outside the regions (in ``snz_packer_credit.sv`` and
``snz_cxs_egress.sv``) were already in Verible's layout, with a call argument
on lines of its own, and were left so. The format of a line can
differ between Verible versions. The RTL was formatted with a Verible
build that reports version ``head`` and a commit timestamp of 2026-06-09.

The formatting changed whitespace and line breaks only. With the whitespace
outside string literals and the format markers removed, every RTL file is
identical to its form before formatting, and Yosys (``read_slang``, ``proc``
and ``stat``) gives the same cell statistics for both builds before and
after. The synthesis, layout and gate-level runs of sections 11 and 12.9
that name the present RTL were run on its form before formatting, except
the transmit link layer runs of section 11.9.4, which used the formatted RTL.

12.6.2 Run time
---------------

CI must take about half an hour on eight cores and finish well inside its
limit of 120 minutes on two. The runs of ``.ci/run`` below were made in a
fresh clone with an empty home folder and ``CI=true``. The two-core runs were
restricted with ``taskset -c 0,1``, so ``JOBS=2``. Times are wall times.

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 14 12 22

   * - Tree
     - Cores
     - Lint, elaboration, tests and proofs
     - Mutants and coverage report
     - In all
     - Other load on the machine
   * - Present
     - 8
     - 1,219 s
     - 175 s
     - 1,394 s
     - None
   * - Present
     - 2
     - 5,061 s
     - 879 s
     - 5,940 s
     - Small-build synthesis, the gate-level checks and the two whole-build
       syntheses, one after the other on the other six cores
   * - Before the ingress decoder was kept in step after a quarantine clear
       and the test clear_placement
     - 8
     - 1,937 s
     - 256 s
     - 2,193 s
     - None
   * - Before the ingress decoder was kept in step after a quarantine clear
       and the test clear_placement
     - 2
     - 5,196 s
     - 1,162 s
     - 6,358 s
     - None
   * - Before the core reset tests, the credit race test and the registered
       core reset
     - 8
     - 1,117 s
     - 146 s
     - 1,263 s
     - None
   * - Before the small-build stuck lane test
     - 6 of 8, ``JOBS=6``
     - 1,338 s
     - 218 s
     - 1,556 s
     - The timing step of ``make synth-fec`` in the first eight minutes
   * - Before the FEC window proofs, the FEC cover points and the last
       mutant check
     - 2
     - 3,296 s
     - 779 s, stopped at the mutant that survived
     - 4,075 s, without the coverage report
     - A layout on five threads, unit synthesis runs and testbench builds on
       the other six cores
   * - Before FEC mode was wired into the top level
     - 8
     - 518 s
     - 138 s
     - 656 s
     - None
   * - Before the FEC units and their unit testbench
     - 8
     - 979 s
     - 165 s
     - 1,144 s
     - Rumur model checks at four threads for part of the run, and the
       synthesis step of a layout in its last four minutes
   * - Before the testbench self-test and the format check
     - 8
     - 989 s
     - 248 s
     - 1,237 s
     - None
   * - Before the testbench self-test and the format check
     - 2
     - 3,040 s
     - 974 s
     - 4,014 s
     - The gate-level reset check and an egress layout on the other six
       cores in its first half hour
   * - Before mutants ran one compile job each
     - 2
     - 3,532 s
     - 1,588 s
     - 5,120 s
     - A small-build synthesis, a unit synthesis and the gate-level build on
       the other six cores
   * - Before the unit build change and the shorter share windows
     - 2
     - 4,222 s
     - 2,427 s
     - 6,649 s
     - The seed regression and a synthesis run on the other six cores
   * - An earlier instrumented tree
     - 8, ``JOBS=6``
     - 2,298 s
     - 705 s
     - 3,003 s
     - A layout router and a unit build
   * - An earlier tree, builds not instrumented
     - 8
     - 867 s
     - 595 s
     - 1,462 s
     - One synthesis run
   * - The same tree, builds not instrumented
     - 2
     - 2,406 s
     - 1,773 s
     - 4,179 s
     - One synthesis run on the other six cores

The present runs were made on the tree before its documentation took the
figures of the runs of this section and of sections 11 and 12.9, which
changed no other file. The eight-core run passed with 342 passed and 0
failed, 12 of 12 proofs, 44 mutants killed, 1 equivalent and 2 waived, and
coverage of 1,738 of 1,765 lines (98.5 %), 959 of 972 branches (98.7 %) and
148 of 148 bins, in 1,394 s, within the half hour. The two-core run passed
with the same results in 5,940 s, inside the limit of 120 minutes but not
well inside it (section 10.2). The run before them passed with 340 runs and
the same proofs, mutants and coverage in 2,193 s on eight cores and in
6,358 s on two. The two runs of clear_placement added since then took 14 s of
CPU time together in the eight-core run, and the 799 s by which that run is
faster was not explained. The
run before those passed with 330 runs and the same proofs and mutants in
1,263 s. The two-core run before it was made on the tree with every FEC test of
``make test`` but before the FEC window proofs, the FEC cover points, the
counter maxima and state timer checks of the link manager testbench and
``cov_fec_timer_max``. It stopped after the mutants, because M45 survived its
test then, so its coverage report, about a minute, did not run. Its 327 runs
passed and 10 of 10 proofs. The run before FEC mode was wired into the top
level passed with 244 passed, 8 of 8 proofs, 28 mutants killed, 1
equivalent and 2 waived, and coverage of 1,434 of 1,465 lines and 699 of 712
branches. The run before the FEC units had 242 passed and coverage of 1,388
of 1,419 lines and 669 of 682 branches, and the two runs before the
self-test and the format check had 240 passed. Runs on a machine with other
work on it are only a rough guide. The CI service ran the tree before the
unit build change in 1,690 s.

Three changes took the two-core run from 6,649 s to 4,014 s. Each unit
mutant now starts from the object folder of the product's unit build and
compiles only the files its change touches. The packer mutant M01 took 32 s
of wall time in this way, where a full build of the unit testbench takes
about two minutes. Mutants now run ``JOBS`` at a time with one compile job
each, because a mutant spends most of its time in Verilator and in its test,
which use one core. The mutants took 2,413 s, then 1,574 s after the first
change and 960 s after the second. The share windows of review_quantum_shares
were halved to 8,000 clocks in the large build and 20,000 in the small build,
which took its six runs from about 970 s to 450 s of CPU time. In the CI runs
at the former windows no checked share differed from its quantum share by as
much as 1 percent, and at the new windows none by more than 0.18 percent over
seeds 1 to 10 (section 12.3.5). Lint, elaboration, tests and proofs remain bound by
CPU time on two cores: the top-level runs alone took 4,397 s of CPU time,
3,199 s of it in the large build.

The cost of the instrumentation was measured on an older tree with
``JOBS=2`` on a shared machine. Ten small top-level tests (``bringup``,
``saturate64``, ``mixed_len``, ``flit_errors_1e3``, ``parity_data``,
``reg_reset``, ``health_lane_errors_active``, ``target1``, ``egr_deact`` and
``far_reset``, seed 1) took 142.6 s of CPU time instrumented and 131.8 s
plain, 8 % more, and the instrumented C++ of the small testbench is 21 %
larger (67.3 MB against 55.5 MB).

12.6.3 Mutant table
-------------------

The mutants are deliberate one-line test bugs, which show that a test can
fail. Each row of ``dv/mutants/mutants.tsv`` names a line of the RTL, its
text, the faulty text and the unit or top-level test that must catch it.
``make mutants`` (``scripts/run_mutants.sh``) copies ``rtl``, ``dv`` and
``scripts`` into ``BUILD/mutants``, one folder per row, changes the line in
the copy and runs the named test there, starting from the object folder of
the product's own build. The product never carries a fault. A row runs only
when the product passes its test in the results of the same ``BUILD``.

A mutant is killed when its test fails a check or an assertion, or when the
testbench's cycle watchdog stops it. A build error, a line that no longer
reads as the old text and a run stopped by the wall-clock limit (exit code
124) are no kill, and such a row is reported as broken. ``make mutants``
fails on any survivor or broken row.

Rows are drawn by ``scripts/draw_mutants.py`` with ``shuf`` and committed
before they are run. A row leaves the table only if it does not build or its
line is gone, and a later draw only adds rows. A survivor gets a new or
stronger test, or an equivalence proof in ``dv/mutants/eqy`` that
``dv/mutants/equivalent.txt`` names. At most two rows may be waived, each
with its reason in ``dv/mutants/waived.txt``. M08 is proved equivalent, and
M22 and M26 are waived (section 10.4). Rows M03 and M20 were removed because
their lines are gone.

Rows M34 to M49 were drawn over the lines that FEC mode added or changed,
half of them in control logic. They were first run one by one with
``scripts/run_mutants.sh --one`` on uninstrumented builds, two at a time,
which took 408 s. Fifteen were killed and M45 survived.

M45 stops the state machine's timer from restarting when HANDSHAKE ends,
unless a mode mismatch and a completed step meet in one clock. The PRBS step
then counts the time spent in HANDSHAKE as its own, and the link-down hold
after a mode mismatch is cut by the time spent waiting for the HELLO. No
check of the link manager testbench measured either stay, so the testbench
now checks every stay in PRBS and LINK_DOWN against the timers of section
5.6 (section 12.5.3). The product passes in both builds. With the mutant,
sides 0 and 1 leave PRBS after 238 clocks instead of at least 256, and 73 of
the 77 stays in LINK_DOWN last 47 to 63 clocks, so the test fails on both
checks. The line is shared by every build, so the mutant shortens the PRBS
step of the released build as well.

The other fifteen new rows were run once more with a copy of the script that
keeps the folders of killed rows, and all were killed again. Ten of them
(M34 to M37, M41, M43, M44, M46, M48 and M49) stopped first at a concurrent
assertion of the RTL in every seed but one, where M35 failed the scoreboard
of case S4. In the FEC link layer testbench M39 failed the NAK run check of
case S7 in every seed, and M42 the scoreboard in four seeds and an RTL
assertion in the fifth. M38 and M40 stopped at the NAK send queue assertion
in four seeds and failed the NAK counter checks in the fifth. M47 failed the
BUILD reset value check. To see whether the testbench checks catch the ten
alone, they were built again with ``--no-assert`` in place of ``--assert``,
outside ``make mutants``, where the product passed the link_fec, link_mgr
and packer FEC unit tests. Each of the ten then failed checks of its
testbench: the scoreboard, replay, retrain, NAK run and counter checks for
the FEC link layer rows, the score, run, counter and sideband checks for the
link manager rows, and the random and quantum write tests of the packer
testbench for M44. M35 passed one of its five seeds in that build and failed
the other four.

The table below gives every row with the result of the run of the whole
table described next.

.. list-table::
   :header-rows: 1
   :widths: 6 20 27 27 12 8

   * - Row
     - Line
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``snz_packer.sv`` 325
     - ``take_onehot[p][0] = 1'b1;``
     - ``take_onehot[p][0] = 1'b0;``
     - unit packer large
     - Killed
   * - M02
     - ``snz_packer.sv`` 471
     - ``if (out_valid_r && !pop) begin``
     - ``if (out_valid_r || !pop) begin``
     - unit packer large
     - Killed
   * - M04
     - ``snz_packer_credit.sv`` 160
     - ``th[v] = value >= FREED_W'(v);``
     - ``th[v] = value > FREED_W'(v);``
     - unit packer large
     - Killed
   * - M05
     - ``snz_link_tx.sv`` 367
     - ``if (!timer_armed || far_ack_advance || replay_start) begin``
     - ``if (!timer_armed && far_ack_advance || replay_start) begin``
     - unit link large
     - Killed
   * - M06
     - ``snz_link_tx.sv`` 182
     - ``assign oldest_now      = (far_ack_taken ? i_far.ack : far_ack_r) + 1'b1;``
     - ``assign oldest_now      = (far_ack_taken ? i_far.ack : far_ack_r) + 1'b0;``
     - unit link large
     - Killed
   * - M07
     - ``snz_link_tx.sv`` 370
     - ``timer_nxt = timer_r + 1'b1;``
     - ``timer_nxt = timer_r + 1'b0;``
     - unit link large
     - Killed
   * - M08
     - ``snz_link_tx.sv`` 576
     - ``read_done_r <= retry_ce && !retry_we;``
     - ``read_done_r <= retry_ce || !retry_we;``
     - unit link large
     - Equivalent, not run
   * - M09
     - ``snz_link_rx.sv`` 250
     - ``assign nak_timer_fire  = nak_timer_armed && !discard_end && (nak_timer_r >= i_nak_timeout);``
     - ``assign nak_timer_fire  = nak_timer_armed || !discard_end && (nak_timer_r >= i_nak_timeout);``
     - unit link large
     - Killed
   * - M10
     - ``snz_link_rx.sv`` 180
     - ``assign seq_distance   = rx_hdr.seq - expected_r;``
     - ``assign seq_distance   = rx_hdr.seq + expected_r;``
     - unit link large
     - Killed
   * - M11
     - ``snz_link_rx.sv`` 193
     - ``assign crc_error = crc_bad && synced_r;``
     - ``assign crc_error = crc_bad || synced_r;``
     - unit link large
     - Killed
   * - M12
     - ``snz_link_rx.sv`` 192
     - ``assign crc_bad   = check && !crc_good;``
     - ``assign crc_bad   = check || !crc_good;``
     - unit link large
     - Killed
   * - M13
     - ``snz_unpacker_stream.sv`` 282
     - ``head_write[h*ROW_SLOTS+p]    = 1'b1;``
     - ``head_write[h*ROW_SLOTS-p]    = 1'b1;``
     - unit unpacker large
     - Killed
   * - M14
     - ``snz_unpacker.sv`` 70
     - ``if (slot_used[i] && (int'(i_acc.slot_map[i].stream) >= NUM_PORTS)) begin``
     - ``if (slot_used[i] || (int'(i_acc.slot_map[i].stream) >= NUM_PORTS)) begin``
     - unit unpacker large
     - Killed
   * - M15
     - ``snz_unpacker_stream.sv`` 384
     - ``read_pending_r[b] <= alloc_read && (alloc_bank == b[0]);``
     - ``read_pending_r[b] <= alloc_read && (alloc_bank != b[0]);``
     - unit unpacker large
     - Killed
   * - M16
     - ``snz_unpacker_stream.sv`` 233
     - ``bypass_mask[p] = !bypass_ahead[PTR_W-1] && (bypass_ahead > ptr_t'(p));``
     - ``bypass_mask[p] = !bypass_ahead[PTR_W-1] || (bypass_ahead > ptr_t'(p));``
     - unit unpacker large
     - Killed
   * - M17
     - ``snz_cxs_ingress_queue.sv`` 147
     - ``store_r[r][b].tag.group_end <= 1'b1;``
     - ``store_r[r][b].tag.group_end <= 1'b0;``
     - unit cxs_ingress large
     - Killed
   * - M18
     - ``snz_cxs_ingress.sv`` 228
     - ``assign accept = parse && i_link_active;``
     - ``assign accept = parse || i_link_active;``
     - unit cxs_ingress large
     - Killed
   * - M19
     - ``snz_cxs_ingress_activation.sv`` 144
     - ``used         = 2'(flit_ok) + 2'(return_ok);``
     - ``used         = 2'(flit_ok) - 2'(return_ok);``
     - unit cxs_ingress large
     - Killed
   * - M21
     - ``snz_cxs_egress.sv`` 524
     - ``assign credit_sub    = (form && !check_error) || return_nxt;``
     - ``assign credit_sub    = (form || !check_error) || return_nxt;``
     - unit cxs_egress large
     - Killed
   * - M22
     - ``snz_cxs_egress.sv`` 633
     - ``backlog_sum = (BACKLOG_W + 1)'(backlog_r) + (BACKLOG_W + 1)'(lost)``
     - ``backlog_sum = (BACKLOG_W - 1)'(backlog_r) + (BACKLOG_W + 1)'(lost)``
     - unit cxs_egress large
     - Waived, not run
   * - M23
     - ``snz_cxs_egress.sv`` 96
     - ``assign check_error = CXS_CHECK && !port_reset && !quarantine_r``
     - ``assign check_error = CXS_CHECK || !port_reset && !quarantine_r``
     - unit cxs_egress large
     - Killed
   * - M24
     - ``snz_cxs_egress.sv`` 410
     - ``&& !(flit_end[i] && (END_PTR_W'(w) > s1_slot_r[i].tag.end_ptr)))``
     - ``|| !(flit_end[i] && (END_PTR_W'(w) > s1_slot_r[i].tag.end_ptr)))``
     - unit cxs_egress large
     - Killed
   * - M25
     - ``snz_lane_align.sv`` 190
     - ``end else if (aligned_marker_r && !seen_r) begin``
     - ``end else if (aligned_marker_r || !seen_r) begin``
     - unit lane large
     - Killed
   * - M26
     - ``snz_lane_rx.sv`` 161
     - ``capture_r <= 1'b0;``
     - ``capture_r <= 1'b1;``
     - unit lane large
     - Waived, not run
   * - M27
     - ``snz_lane_align.sv`` 194
     - ``skew_r <= skew_r + 1'b1;``
     - ``skew_r <= skew_r + 1'b0;``
     - unit lane large
     - Killed
   * - M28
     - ``snz_link_apb.sv`` 215
     - ``perform_r <= 1'b0;``
     - ``perform_r <= 1'b1;``
     - top small apb_regs
     - Killed
   * - M29
     - ``snz_link_regs.sv`` 514
     - ``assign refuse = !known || (i_write && !writable);``
     - ``assign refuse = !known || (i_write || !writable);``
     - top small apb_regs
     - Killed
   * - M30
     - ``snz_link_regs.sv`` 606
     - ``assign irq_clear      = (write && (i_addr == REG_IRQ_STATUS)) ? (i_wdata & strb_mask(i_strb)) : '0;``
     - ``assign irq_clear      = (write && (i_addr != REG_IRQ_STATUS)) ? (i_wdata & strb_mask(i_strb)) : '0;``
     - top small apb_regs
     - Killed
   * - M31
     - ``snz_cxs_ingress_decode.sv`` 344
     - ``last_pending_nxt = i_accept && i_last;``
     - ``last_pending_nxt = i_accept || i_last;``
     - unit cxs_ingress large
     - Killed
   * - M32
     - ``snz_packer_table.sv`` 71
     - ``credit_ahead[j] = |(end_credit >> j);``
     - ``credit_ahead[j] = &(end_credit >> j);``
     - unit packer large
     - Killed
   * - M33
     - ``snz_packer_deficit.sv`` 56
     - ``above[v] = |(spent & base_above[v+:PAYLOAD_SLOTS+1]);``
     - ``above[v] = |(spent | base_above[v+:PAYLOAD_SLOTS+1]);``
     - unit packer large
     - Killed
   * - M34
     - ``snz_link_tx_fec.sv`` 316
     - ``assign timer_armed  = active && (outstanding_r != '0);``
     - ``assign timer_armed  = active && (outstanding_r == '0);``
     - unit link_fec large
     - Killed
   * - M35
     - ``snz_link_tx_fec_replay.sv`` 267
     - ``if (queue_out == 2'd2 && i + 2 < QUEUE_RUNS) begin``
     - ``if (queue_out != 2'd2 && i + 2 < QUEUE_RUNS) begin``
     - unit link_fec large
     - Killed
   * - M36
     - ``snz_link_tx_fec.sv`` 377
     - ``&& ((timer_pending_r && !timer_sent) || timer_near);``
     - ``|| ((timer_pending_r && !timer_sent) || timer_near);``
     - unit link_fec large
     - Killed
   * - M37
     - ``snz_link_tx_fec.sv`` 406
     - ``assign clear_nxt = !loaded_nxt && !timer_pending_nxt && !run_busy_nxt``
     - ``assign clear_nxt = !loaded_nxt || !timer_pending_nxt && !run_busy_nxt``
     - unit link_fec large
     - Killed
   * - M38
     - ``snz_link_rx_fec_window.sv`` 283
     - ``found_valid_r <= found && i_link_up && !i_retrain;``
     - ``found_valid_r <= found || i_link_up && !i_retrain;``
     - unit link_fec large
     - Killed
   * - M39
     - ``snz_link_rx_fec_window.sv`` 312
     - ``queue_count_nxt                     = queue_count_nxt + 1'b1;``
     - ``queue_count_nxt                     = queue_count_nxt + 1'b0;``
     - unit link_fec large
     - Killed
   * - M40
     - ``snz_link_rx_fec_window.sv`` 296
     - ``assign push_found = found_valid_r && !queue_stop;``
     - ``assign push_found = found_valid_r || !queue_stop;``
     - unit link_fec large
     - Killed
   * - M41
     - ``snz_link_rx_fec_window.sv`` 186
     - ``after_nxt    = after_r + 1'b1;``
     - ``after_nxt    = after_r + 1'b0;``
     - unit link_fec large
     - Killed
   * - M42
     - ``snz_link_rx_fec.sv`` 332
     - ``deliver_held_r <= deliver_held && i_link_up;``
     - ``deliver_held_r <= deliver_held || i_link_up;``
     - unit link_fec large
     - Killed
   * - M43
     - ``snz_ram_2p.sv`` 121
     - ``if (i_we && (i_waddr == i_raddr)) begin``
     - ``if (i_we && (i_waddr != i_raddr)) begin``
     - unit link_fec large
     - Killed
   * - M44
     - ``snz_packer.sv`` 393
     - ``flight_r        <= {NUM_PORTS{(FULL + 1)'(1)}};``
     - ``flight_r        <= {NUM_PORTS{(FULL - 1)'(1)}};``
     - unit packer fec
     - Killed
   * - M45
     - ``snz_link_fsm.sv`` 472
     - ``if (step_complete || mode_mismatch) begin``
     - ``if (step_complete && mode_mismatch) begin``
     - unit link_mgr large
     - Killed
   * - M46
     - ``snz_link_lane_health.sv`` 128
     - ``run_r      <= 1'b0;``
     - ``run_r      <= 1'b1;``
     - unit link_mgr large
     - Killed
   * - M47
     - ``snz_link_fec_regs.sv`` 118
     - ``assign hit_threshold = (i_addr == REG_LANE_THRESH);``
     - ``assign hit_threshold = (i_addr != REG_LANE_THRESH);``
     - unit link_mgr large
     - Killed
   * - M48
     - ``snz_link_lane_health.sv`` 131
     - ``run_r      <= (reach != '0);``
     - ``run_r      <= (reach == '0);``
     - unit link_mgr large
     - Killed
   * - M49
     - ``snz_link_lane_health.sv`` 96
     - ``score_nxt[l]        = (score_r[l] != '0) ? score_r[l] - 1'b1 : '0;``
     - ``score_nxt[l]        = (score_r[l] == '0) ? score_r[l] - 1'b1 : '0;``
     - unit link_mgr large
     - Killed

The whole table was run as ``.ci/run`` runs it, with ``COVERAGE=1 make
mutants BUILD=build/mut/ci JOBS=2``, after instrumented builds of the unit
testbenches that the rows name and of the small top-level testbench, whose
``apb_regs`` run passed. The 44 rows that ran were killed, none survived and
none was broken. The run took 1,983 s of wall time while the machine also
carried a layout run and other builds. The folder of every row was listed
every 2 s. The rows took 3,930 s in all, and rows M34 to M49 1,475 s of it,
about 740 s of the run at two jobs. The ten rows of the FEC link layer cost
most (77 to 187 s each), because their test runs five seeds. The new rows
add about 60 percent to the time of the 28 earlier rows that run. On eight
cores, where the mutants and the coverage report took 138 s in the CI run of
section 12.6.2, that is an estimate of under two more minutes, and
``.ci/run`` has not been run with the new rows.

12.7 Coverage
=============

``make coverage`` runs every test of ``make test`` on builds instrumented
with ``--coverage-line`` (unit and top level) and ``--coverage-user`` (top
level) in ``build/coverage``, and then ``make coverage-report``. The report
target merges the data files that the unit and top-level runs left in
``COV_DIR`` with ``verilator_coverage``, writes annotated sources to
``COV_DIR/annotated`` and reads the merged file with
``scripts/coverage_report.py``. It fails when the RTL's lines or branches are
below 90 %, when a cover point bin is never hit, when a line of the data file
cannot be read, or when an exclusion matches nothing. Every exclusion is a
line of ``dv/coverage/exclusions.txt`` with its file, its lines and its
reason. The exclusions are listed in section 12.7.1. CI runs its unit and top-level
tests with ``COVERAGE=1`` and reads their data files with ``make
coverage-report COV_DIR=build``, so each testbench is built once (section
12.6).

The covergroups are in ``dv/tb/snz_tb_cov.svh`` and run when the testbench
is given ``+COVER``. They sample the CXS interfaces, the lane monitors, the
ingress packets on their way to the reference model, the PHY impairments,
and the inputs of the register block (link state, port states, cont_mode and
the counter events), which are the values that LINK_STATUS, PORT_STATUS and
the counters show. A core reset returns the link and every port to their
first state without a transition, so the states taken before it are
forgotten. The cover points are listed below.

===================  ==================================================================
Covergroup           Bins
===================  ==================================================================
``cg_corner``        A credit arriving in ACTIVATE (CXSCRDGNT at an egress port in
                     ACTIVATE), a NAK while the far transmitter replays a range that
                     crosses sequence number 255 to 0, a lane stuck while its
                     direction replays, a packet open over three or more link flits
                     while its far pool is full and the far egress is in
                     continuous-data mode, and DEACTIVATE with flits in flight (a CXS
                     flit at an ingress port in DEACTIVATE, or an egress port entering
                     DEACTIVATE with slots of its stream still on the link).
``cg_link``          Each of the nine link states, and the transitions of training,
                     retrain, link down and disable.
``cg_port``          Each activation state and each of the four transitions, for
                     ingress and egress ports.
``cg_race``          The requests that meet on a port, from section 2.7: grants in
                     ACTIVATE and DEACTIVATE, grants with a flit or a return, a port
                     reset of an ingress in ACTIVATE, a grant with CXSACTIVEACK
                     rising, a flit in DEACTIVATE, and a return with a flit.
``cg_error``         Each counter event of the receive and transmit link layers, the
                     ingress and egress ports, and the fatal error.
``cg_parity``        A check bit in error on each checked DUT input.
``cg_packet``        Packet lengths from 4 to 512 bytes in eight bins, each CXSPRCLTYPE
                     value, and ENDERROR.
``cg_group``         Packets per group (1, 2, 3 or more) and slots per group up to 32.
``cg_flit``          Slots used in a new data flit (1, 2 to 7, 8 to 13, 14).
``cg_slot``          Slot map start and end combinations and the end pointer of an end.
``cg_replay``        Flits replayed in one replay, from one to the full window.
``cg_fec``           FEC builds, per die with FEC: a correction in each codeword and in
                     all four codewords of one flit, an uncorrectable codeword of each
                     index, NAK runs of one flit and of several flits as a flit takes
                     them, two or more runs in the replay queue, a full replay queue
                     (16 runs), a timer replay flit sent, RETRAIN or a link down entered
                     with held flits waiting, and a lane correction run followed by the
                     retrain that it requests.
===================  ==================================================================

The FEC bins read the link layers of the die through hierarchical
references in ``tb_top``: the codeword outcomes of the flits that
``snz_link_rx_fec`` counts, the NAK run taken by the transmitter, the head
and queued runs of ``snz_link_tx_fec_replay``, the timer replay sent, the
held set of the receive window, and the lane correction run of the link
manager.

Two bins were reshaped because the specification cannot reach them as
first written. A stream stops short of its far pool by less than one
32-slot group (section 12.3), so a far pool counts as full within 31 slots
of its size. The handshake has no path from ACTIVATE back to STOP (section
2.4.6), so the ingress takes that step only by a port reset, and the bin
that was a request withdrawn in ACTIVATE is the port reset of an ingress in
ACTIVATE.

The tests below reach the bins that no other test reached. They are listed
in ``dv/tests/cov_tests.txt`` and run in ``make test`` like every other
top-level test.

=====================  ============================================================  ============
Test                   Stimulus and purpose                                          Builds
=====================  ============================================================  ============
cov_replay_len         A 16-byte packet and then four 64-byte packets on an idle     large, small
                       link, the first data flit of each burst corrupted, so the
                       whole burst is replayed once. Then every flit from die B
                       corrupted under saturation from A with REPLAY_TIMEOUT 300,
                       until the replay timer sends the whole window of
                       RETRY_DEPTH flits. REPLAY_TIMEOUTS equals the replays seen
cov_prbs_down          PRBS_CLOCKS 6,000 and TRAIN_TIMEOUT 3,000 on die A, so the    large, small
                       PRBS step ends in LINK_DOWN 3,000 clocks (within 40) after
                       it starts and LINK_DOWNS counts it. Then the reset values,
                       link up and traffic
cov_act_reset          An upstream requests while the PHY is not ready, the port     large, small
                       waits in ACTIVATE, and a quarantine_clear resets it with its
                       upstream. STOP afterwards, then link up and traffic
cov_fatal              Every lane A->B delayed by a bit offset, so that the PHY      large, small
                       flip of a received word lands on a chosen bit. A data flit
                       of 14 slots gets slot count 15 and a good CRC (the other
                       flipped bits solved over zlib's CRC). Die B takes the link
                       down, sets the fatal cause in IRQ_STATUS (die A does not)
                       and counts LINK_DOWNS. Link up again, traffic, losses
                       counted
cov_cont_full          Continuous-data mode, 512-byte packets, every far egress      large, small
                       granting nothing until each far pool is within 31 slots of
                       full, then full grants. No gap inside a group
cov_return_flit        Eight flits of die A ingress 0 sent with a CXSCRDRTN while    large, small
                       the upstream holds another credit. No control error, and
                       the port reaches STOP with every credit back
cov_fec_timer_max      REPLAY_TIMEOUT of die A and NAK_TIMEOUT of die B at 65535.    large_fec,
                       A data flit A->B is lost, and so are the two flits of B       small_fec
                       that carry its found run and its NAK timer run. The first
                       replay comes 65,535 to 66,535 clocks after the loss, with
                       REPLAY_TIMEOUTS, REPLAYS and FLITS_REPLAYED 1 on A, two NAK
                       runs sent by B and none received, no duplicate and no
                       retrain
=====================  ============================================================  ============

``make coverage JOBS=2`` was run once in full, in 4,244 s on the shared
eight-core machine. It built the unit testbenches and the large top-level
testbench before the coverage tests and the two reshaped bins were added,
and the small top-level testbench after, so the coverage tests ran in the
small build only. Of its 184 runs 182 passed. ``cov_act_reset`` and
``cov_return_flit`` failed on faults of their own stimulus (an upstream that
obeyed CXSDEACTHINT and never requested, and one that never held a spare
credit). Both were fixed, and the six coverage tests were run again with
their seeds in an instrumented small build of the fixed tree, where they
passed. ``make coverage-report`` over the data of the full run, with those
six reruns in place of its own coverage-test runs, gives the second column
below. The large top-level testbench was then built again from the fixed
tree, instrumented, and all 85 of its runs were made, all of which passed.
The third column is ``make coverage-report`` over the unit runs of the full
run, the large runs of that rerun and the small runs of the second column.

==================================  ================  ================  ================  =========
Figure                              make coverage     Small reruns      Large rerun       Target
==================================  ================  ================  ================  =========
RTL lines                           1,307 of 1,332    1,307 of 1,332    1,307 of 1,332    90 %
                                    (98.1 %)          (98.1 %)          (98.1 %)
RTL branches                        650 of 664        650 of 664        651 of 664        90 %
                                    (97.9 %)          (97.9 %)          (98.0 %)
Cover point bins hit                128 of 132        131 of 132        131 of 131        every bin
==================================  ================  ================  ================  =========

The first two columns count 132 bin names because the large data of the
full run still carry ``ing_request_withdrawn``, the name of the ACTIVATE bin
before it was reshaped, which no run hit. The full run also missed the
packet over three link flits with the far pool full, the port reset in
ACTIVATE and the return with a flit, which the reruns reached. Both fatal
errors and the link down from PRBS were reached only by the coverage tests.
The coverage tests add no RTL line to those of the other tests. The runs of
the third column come from three states of the testbench, which differ only
in the changes above (the small runs other than the coverage tests counted a
far pool as full only at its last slot), and ``make coverage`` has not yet
run on the present tree in one piece.

CI then ran every test of ``make test`` on instrumented builds and read the
coverage from those runs (``.ci/run``, which calls ``make coverage-report
COV_DIR=build``). On the present tree that report passed with 1,434 of 1,465
RTL lines (97.9 %), 699 of 712 branches (98.2 %) and all 131 cover point
bins, with no exclusion. The FEC units (section 12.5.2) add 46 lines and 30
branches, all covered by their unit testbench. The 31 uncovered lines are in ``snz_link_fsm`` (14),
``snz_link_tx`` (6), ``snz_lane_rx`` (4), ``snz_cxs_egress`` (2),
``snz_lane_align`` (2), ``snz_link_regs`` (2) and
``snz_cxs_ingress_activation`` (1). They have not been examined.

12.7.1 FEC mode
---------------

The coverage of the FEC builds was measured before and after the FEC cover
points, the counter maxima test, ``cov_fec_timer_max`` and the exclusions
were added. The ``before`` column is ``make coverage-report`` over a folder
that links the data files of ``make coverage BUILD=build/cov JOBS=2`` on the
tree before the change (unit, ``large`` and ``small`` runs) with instrumented
runs of the four FEC builds, without ``cov_fec_timer_max``, the new link
manager checks and the exclusions. Those FEC runs were made before the lane
monitor fix of section 12.2, so fec_stuck_lane failed in them and left no
data. The changed testbench only reads the design, and eight ``large_fec``
tests run with both testbenches gave the same count for every RTL coverage
point and every bin of the earlier covergroups. The ``after`` column is the
coverage report of the present CI run (``.ci/run``, section 12.6.2), in
which all 330 runs passed. ``cov_fec_timer_max`` sent its first replay
65,680 clocks after the loss in both builds.

The figures are given below.

==============================  ===================  ===================  ==========
Figure                          Before               After                Target
==============================  ===================  ===================  ==========
RTL lines                       1,728 of 1,770       1,732 of 1,761       90 %
                                (97.6 %)             (98.4 %)
RTL branches                    960 of 976           957 of 970           90 %
                                (98.4 %)             (98.7 %)
Cover point bins hit            131 of 131           148 of 148           every bin
==============================  ===================  ===================  ==========

The FEC files are listed below, as lines and then branches covered. The
packages and the top level hold no coverage point of their own.

===================================  ===================  ===================
File                                 Before               After
===================================  ===================  ===================
``snz_fec_enc``                      18/18, 10/10         18/18, 10/10
``snz_fec_dec``                      28/28, 20/20         28/28, 20/20
``snz_link_tx_fec``                  58/67, 69/70         58/58, 68/68
``snz_link_tx_fec_replay``           31/31, 42/42         31/31, 42/42
``snz_link_rx_fec``                  41/41, 44/44         41/41, 44/44
``snz_link_rx_fec_window``           26/26, 38/38         26/26, 38/38
``snz_link_rx_fec_search``           32/32, 21/22         32/32, 20/20
``snz_ram_2p``                       2/2, 5/6             2/2, 4/4
``snz_link_fec_regs``                50/52, 20/20         52/52, 20/20
``snz_link_lane_health``             22/22, 20/20         22/22, 20/20
``snz_link_regs``                    199/203, 32/32       201/203, 32/32
===================================  ===================  ===================

The counter saturation of ``snz_link_fec_regs`` and of REPLAYS in
``snz_link_regs`` is reached by the counter maxima test of the link manager
testbench (section 12.5.3), and the replay timer at 65535 by
``cov_fec_timer_max``. The exclusions below cover the remaining FEC lines
and branches.

=================================  =======  ===============================================
File                               Lines    Reason
=================================  =======  ===============================================
``snz_link_tx_fec``                66-74    ``payload_cover`` is the constant function of
                                            a localparam and runs at elaboration only
``snz_ram_2p``                     121      The read and write of one entry in a clock,
                                            which the receive window never issues (its
                                            proof and ``snz_link_rx_fec_no_collision_a``)
``snz_link_rx_fec_search``         106      The arm of a parameter test for a held set
                                            of one group, which no build has
=================================  =======  ===============================================

Every bin of ``cg_fec`` is hit by tests that existed before it, in the
data of the ``before`` column. There the lane correction retrain was hit
only by ``fec_registers``, in both FEC builds, because fec_stuck_lane had
failed. The ``before`` branch count of ``snz_link_tx_fec`` is of the RTL
before its covered bits were registered (section 11.5), which removed two
branches.
Two or more runs in the replay queue and a full queue are hit by
``fec_queue_full`` only, and a link down with held flits by
``fec_link_down_backlog`` only.

The 29 RTL lines still uncovered are outside the FEC files: default arms of
state machines in ``snz_cxs_egress``, ``snz_cxs_ingress_activation``,
``snz_lane_align``, ``snz_lane_rx`` and ``snz_link_fsm`` (11), the function
``legal_move`` of an assertion in ``snz_link_fsm`` (10), the saturation of
the 16-bit port counters in ``snz_link_regs`` (2) and the constant function
``payload_cover`` of ``snz_link_tx`` (6). They are not excluded.

12.8 Formal proofs
==================

The invariants that random simulation reaches least easily are proved with
SymbiYosys on small builds of single units. Each property is written once as
a checker module in ``dv/formal/sva/``, which models the rule from the ports
of the unit and is attached to it with ``bind``. In simulation the checker
holds concurrent assertions, so the same properties run in every unit test
and top-level test. For a proof it is compiled with ``FORMAL`` defined and
holds immediate assertions of one expression each, because the Yosys
front end takes no implication or sequence operators. A harness per proof in
``dv/formal/proofs/`` instantiates the unit, assumes the input rules of the
interface and resets it in the first clock. The RTL is read with
``read_slang`` and ``SYNTHESIS`` defined.

Data order is proved with a tracked slot: an arbitrary constant slot number
is chosen, the slot that arrives with that number is recorded, and it must
be at the head exactly when its number is next. In simulation the next
arriving slot is tracked each time the last one has left.

The proofs are listed below with their sizes and engines. An unbounded proof
holds for every reachable state. A bounded proof holds for the stated number
of clocks from reset only. A cover run shows that goals of its harness are
reached, and it fails if one is not.

========================  ==================================================  ====================================  ===================
Proof                     Properties                                          Size                                  Engine
========================  ==================================================  ====================================  ===================
cxs_egress                Credits held never exceed CXS_MAX_CREDIT, no flit   256-bit CXS data                      PDR, unbounded
                          or return without a credit, none held in STOP, a
                          grant beyond 15 or in STOP is ignored
cxs_ingress               Credits outstanding never exceed CXS_MAX_CREDIT,    256-bit CXS data, 80-slot queue       PDR, unbounded
                          each flit or return uses one credit at most once,
                          none outstanding in STOP or ACTIVATE, grants only
                          in RUN
cxs_ingress_queue         The slot queue never holds more than QUEUE_SLOTS,   256-bit CXS data, 80-slot queue       PDR, unbounded
                          a take never exceeds the count, the count equals
                          pushes less takes
packer                    Slots taken since credit initialization less the    2 ports, pools up to 1024 slots,      BMC, 6 clocks
                          far freed count never exceed the pool, a take       queues of up to 48 slots
                          never exceeds the queue count
link_tx                   At most RETRY_DEPTH flits unacknowledged, no new    RETRY_DEPTH 4                         k-induction, depth
                          flit taken into a full window, every flit sent is                                         8, unbounded
                          one of the last RETRY_DEPTH written or the idle
                          number
link_rx                   The n-th accepted data flit carries sequence        RETRY_DEPTH 4                         k-induction, depth
                          number n - 1 and its own payload                                                          8, unbounded
link_rx_fec_window        FEC receive window: every data flit is delivered    RETRY_DEPTH 32, numbers modulo 512    k-induction, depth
                          once and in order, and the receive replay buffer                                          8, unbounded
                          is never overrun (section 12.8.1)
link_rx_fec_window_small  The same properties                                 RETRY_DEPTH 64 (small FEC build),     k-induction, depth
                                                                              numbers modulo 512                    8, unbounded
link_rx_fec_window_reach  Cover goals of the window harness: gaps, held       RETRY_DEPTH 32                        BMC cover, 36
                          deliveries, a full window, duplicates, the                                                clocks
                          buffer entry wrap
link_rx_fec_window_wrap   Cover goals of the sequence number wrap             RETRY_DEPTH 32                        BMC cover, clocks
                                                                                                                    512 to 518
unpacker_order            Every slot reaches the head once and in order,      32-slot pool, 2 CXS slots, 8-bit      BMC, 9 clocks
                          nothing is shown that did not arrive                slot data
unpacker_tail             The tail holds at most its 8 rows, the pool is      512-slot pool, 2 CXS slots, 8-bit     BMC, 13 clocks
                          never overfilled                                    slot data, RAM rows free
========================  ==================================================  ====================================  ===================

``make formal BUILD=build/formal`` with ``FORMAL_JOBS=2`` gave the results
below on the present tree. The times are wall-clock times of single proofs,
measured while other jobs shared the machine's eight cores, and the whole run
took about 4.5 minutes. Every proof has its own limit of 900 s.

========================  =====  ========  =============  ======  =====
Proof                     Mode   Engine    Depth          Result  Time
========================  =====  ========  =============  ======  =====
cxs_egress                prove  abc pdr   unbounded      PASS    1 s
cxs_ingress               prove  abc pdr   unbounded      PASS    5 s
cxs_ingress_queue         prove  abc pdr   unbounded      PASS    12 s
packer                    bmc    abc bmc3  6              PASS    48 s
link_tx                   prove  yices     8 (induction)  PASS    6 s
link_rx                   prove  yices     8 (induction)  PASS    12 s
link_rx_fec_window        prove  bitwuzla  8 (induction)  PASS    23 s
link_rx_fec_window_small  prove  bitwuzla  8 (induction)  PASS    69 s
link_rx_fec_window_reach  cover  bitwuzla  36             PASS    258 s
link_rx_fec_window_wrap   cover  yices     512 to 518     PASS    41 s
unpacker_order            bmc    abc bmc3  9              PASS    20 s
unpacker_tail             bmc    abc bmc3  13             PASS    29 s
========================  =====  ========  =============  ======  =====

The input rules assumed are: good check bits on CXSCRDGNT (egress) and on
CXSVALID and CXSCRDRTN (ingress), with the other check bits free, so ports
can quarantine; takes by the packer within the queue count; runs inside the
14 payload slots and pops within the head count (unpacker); far freed counts
that never pass the slots sent, pools of at most 1024 slots, credit
initialization only while the link is not active, and queues in which every
group closes within 32 slots and one CXS flit of slots arrives per clock at
most (packer). Everything else is free, including flits sent without a
credit, acknowledges and NAKs of any value, retrains, link loss and CRC
errors.
The input rules of the FEC receive window proofs are given in section
12.8.1.

The packer and the unpacker are proved with reduced sizes because their
proofs grow fastest. The unpacker reads the slot layout with 8 data bits per
slot instead of 128, since no decision in it depends on slot data, and the
32-slot pool is below the 512 slots that its freed count needs (that output
is not checked). Memories above the macro limit are replaced by a model with
free read data in the proofs that do not depend on stored rows (link_tx,
unpacker_tail).

``make formal`` runs every proof, two at a time, and fails on any result other
than a pass: a counterexample, an undecided proof, a time-out or an error.
A proof that fails on the current design stays in the suite and is listed in
``dv/formal/known_failures.txt`` with its reason. It is reported as a known
failure and must still fail with a counterexample.

12.8.1 FEC receive window
-------------------------

The window proofs check ``snz_link_rx_fec_window``, which keeps ``e``, ``h``
and the held set and decides the outcome of every good flit (section
13.6.2). The NAK timer, the held-set search and the NAK send queue are part
of the module and are included, but no property of the checker concerns the
NAK runs. The flit data path and the receive replay buffer itself lie outside
the module, so flits are checked by their sequence numbers.

The checker ``snz_link_rx_fec_window_sva`` counts the flits delivered since
the link came up and keeps its own record of the number written into each
entry of the receive replay buffer. A flit delivered from the buffer is known
by the number that was written into the entry read, not by the address, and
an arriving flit by its own number. Every delivered number must equal the
count of flits delivered before it, which gives delivery of each number
exactly once and in order. The outcome of each flit is worked out from the
record and compared with the window's outputs. The properties are listed
below.

==============  ================================================================
Property        Condition
==============  ================================================================
order           Every delivered flit carries the number that equals the count of
                earlier deliveries
held_next       A held flit is delivered in every flit cycle in which its number
                is ``e``, and no other flit is delivered from the buffer
arriving        An arriving flit is delivered exactly when it carries ``e`` and
                ``e`` is not held
read            The buffer is read exactly for a held delivery, at an entry that
                holds a flit
write           A flit is written exactly when it lies 1 to RETRY_DEPTH - 1 ahead
                of ``e`` and is not held, into an entry that holds no flit
collision       No entry is written and read in the same clock
duplicate       A flit is a duplicate exactly when it is held or lies outside
                ``e`` to ``e + RETRY_DEPTH - 1``
range           Every held number lies from ``e`` to ``e + RETRY_DEPTH - 1``
state           ``e`` equals the delivery count, ``e - 1`` and ``e + 1`` agree
                with it, the held set equals the entries written and not yet
                read, and every recorded number lies in its own entry
shown           ``h - e`` is kept exactly, is at most RETRY_DEPTH, and every held
                number lies below ``h``
==============  ================================================================

The first eight properties are the rule. The last two hold the window's
registers to the checker's record, and k-induction needs them, together with
three invariants of the harness's sender: at most RETRY_DEPTH numbers from
``u`` to ``n - 1``, ``e`` from ``u`` to ``n``, and ``h - e`` at most
``n - e``. In simulation the checker is bound into the window in the
top-level testbench and in the FEC link layer unit testbench (section
12.5.4), so its concurrent assertions run in every FEC build.

The harness ``snz_link_rx_fec_window_fv`` replaces the transmitter and the
link with an abstract sender, which keeps its next number ``n`` and its
oldest unacknowledged number ``u``. The link is taken to keep order, so the
sender is placed at the clock in which the arriving flit was sent. The input
rules are as follows.

* Reset in the first clock, and good flits only while the link is up and in
  a flit cycle.
* A data flit is new, carrying ``n`` while ``n - u`` is below RETRY_DEPTH,
  or a replay of a number from ``u`` to ``n - 1``. An idle flit carries
  ``n``.
* A new data flit may be lost on the link. It still moves ``n`` on, under
  the same limit, and takes the flit cycle. Other lost flits are not
  offered.
* The acknowledge moves ``u`` on to any number up to ``e``.
* A NAK run is taken only while one is offered.

Retrains, link loss, the NAK timeout and the flit cycles are otherwise free.
The harness runs at RETRY_DEPTH 32, and ``link_rx_fec_window_small`` at the
small FEC build's 64. Sequence numbers keep their 9 bits in both, because
FEC_SEQ_W is a constant of the package. The large FEC build's 256 is not
part of ``make formal`` (section 10.4).

The two cover runs show that the properties are met by traces with gaps,
held flits and full windows, not only by in-order traffic. The goals and the
clock at which each was reached are given below.

=========================  ========================================================  =====
Run                        Goal                                                      Clock
=========================  ========================================================  =====
link_rx_fec_window_reach   A flit written while a held flit is delivered             4
link_rx_fec_window_reach   A copy of a held ``e`` arrives and is dropped while the   4
                           held flit is delivered
link_rx_fec_window_reach   Three flits delivered from the buffer                     7
link_rx_fec_window_reach   A flit written at ``e + RETRY_DEPTH - 1``                 32
link_rx_fec_window_reach   A replay RETRY_DEPTH behind ``e`` dropped as a duplicate  33
link_rx_fec_window_reach   The sender's window full while ``e`` is 5 past ``u``      33
link_rx_fec_window_reach   A flit written into an entry below that of ``e``          33
link_rx_fec_window_wrap    A flit written whose number has passed 511 while ``e``    513
                           has not
link_rx_fec_window_wrap    Number 0 delivered from the buffer after the wrap         515
=========================  ========================================================  =====

The wrap goals lie beyond clock 512, so ``link_rx_fec_window_wrap`` checks
only clocks 512 to 518, and it assumes in-order traffic on a link that stays
up until ``e`` first reaches 500. That assumption narrows the traces the
solver searches and cannot make an unreachable goal reachable.

``make formal-planted`` applies each fault of ``dv/formal/planted.tsv`` to a
copy of the window and runs ``link_rx_fec_window`` against it. Every fault
must end with the listed result, and a counterexample from reset is the only
kill. The results below were measured by that target.

=================  ==============================================  ==============================
Fault              Change                                          Result
=================  ==============================================  ==============================
held_no_advance    ``e`` does not move on a delivery from the      Counterexample at clock 5
                   buffer, so its number can be delivered again
skip_one           ``e`` moves on by two at every delivery         Counterexample at clock 2
overwrite_held     A copy of a held number is written again over   Counterexample at clock 3
                   its entry
held_not_cleared   A delivered number stays in the held set        Counterexample at clock 5
window_plus_one    A flit RETRY_DEPTH ahead of ``e`` is written    Proof passes, as listed
=================  ==============================================  ==============================

The last fault is listed to pass. It changes the handling of a flit
RETRY_DEPTH ahead of ``e`` only, and the input rules never send one,
because ``n - u`` stays below RETRY_DEPTH and ``u`` never passes ``e``
(section 13.6.1).

12.9 Gate-level simulation
==========================

The small build is synthesized whole by ``make synth-small``, into
``build/syn/snz_d2d_top_small``, and its netlist is simulated by ``make gate``,
which is not part of CI. Synthesis keeps the hierarchy of its larger modules
and writes the netlist to ``1_2_yosys.v``, and the flow links this file flat
into its database (``1_synth.odb``). ``make gate-netlist`` writes two forms
of the same netlist into ``build/gate``:

* ``netlist.v``, written flat by OpenROAD from the database, with the top
  module renamed ``snz_d2d_top_netlist``. The reset check reads it.
* ``modules``, one file per module of ``1_2_yosys.v``, with plain module
  names and the same top. A module whose text equals that of another but for
  its name (most of the lane aligners, for example) is written once and
  instantiated in each place. The netlist test reads these files.

OpenROAD then links the module files flat and writes them out again, and the
step fails unless the result is identical to ``netlist.v``, byte for byte. The
netlist test therefore simulates exactly the cells and connections of the
database. The ASAP7 cells are simulated with the platform's own models, the
``*RVT*.v`` files and ``empty.v`` in ``platforms/asap7/verilog/stdcell`` of the
OpenROAD flow, which are read where they lie. Verilator takes the flip-flops
from ``dv/gate/asap7_flops.v`` instead (section 12.9.1). The SRAM macros use
the models in ``syn/models``. Simulation has zero delay, so no timing is
checked.

The targets are listed below.

=====================  ==================================================================
Target                 Action
=====================  ==================================================================
``make gate-netlist``  Write both forms of the small build's netlist and check that they
                       are the same
``make gate-test``     One top-level test with both adapters as netlists, in Verilator
``make gate-reset``    Reset from unknown state, in Icarus Verilog 13
``make gate``          Both checks
=====================  ==================================================================

Each step fails when a tool, the database, the netlist or a model is missing.
The reset check also refuses Icarus versions before 13, which do not drive
the delayed clock of the cell models' timing checks, so every flop stays X.
``GATE_TEST`` and ``GATE_SEED`` select the test of ``make gate-test`` (by
default ``gate_smoke`` with seed 1), and ``GATE_SYN_DIR`` the synthesis folder.

12.9.1 Netlist test
-------------------

The top-level testbench of section 12.1 is built with ``dv/gate/snz_d2d_top.sv``
in place of the RTL top, so both adapters are netlists. This wrapper has the
ports and the ``SMALL`` parameter of ``snz_d2d_top``, stops unless ``SMALL`` is
1, and instantiates the netlist. The bind checkers listed in ``dv/tb/files.f``
are left out because they name RTL internals. The register block signals that
the coverage collector reads through the hierarchy do not exist in the
netlist, so the wrapper holds them at zero and refuses a run with ``+COVER``.
The reference model, the scoreboard, the lane monitors and every other check
run as in the RTL tests, and the test passes on the same line
(``N passed, 0 failed``) as in ``make test``. Every flop starts from a random
value (``+verilator+rand+reset+2``).

Verilator cannot hold the whole netlist in one front-end run within the
9 GB that each of its runs is allowed here, so the netlist is compiled in
blocks. Every module of at least 10,000 cells (``GATE_BLOCK_CELLS``) is a
block, and so is the top. A smaller module is compiled into the block above
it. Each block is compiled on its own with ``--lib-create`` into a library and
a Verilog wrapper, the blocks below it first, and the testbench is built with
the top block's wrapper in place of the netlist. Both adapters share the
libraries. This is the scheme of Verilator's ``--hierarchical`` option, but
that option's first pass reads the whole design and ran out of memory at 9 GB
on this netlist. A block is compiled again only when its sources, the cell
models, the Verilator version or the options change, as shown by a hash kept
with the library. Every Verilator run and C++ compile is limited to 9 GB of
virtual memory (``GATE_MEMORY_KB``, in kB). Verilator runs apart from the C++
compile of its block, so that its memory is freed first, and the C++ is
compiled with ``-O0`` to keep the compile time down.

The platform builds each flip-flop model from two UDPs behind the delayed
signals of its timing checks. Verilator 5.052 updates such a flop at once on
the clock edge, so a flop that feeds another flop passes its new value
through in the same edge. Three of these flops in a chain followed their
input together, where Icarus Verilog shifted it by one clock per flop.
``dv/gate/asap7_flops.v`` therefore holds models of the ASAP7 D flip-flops
with nonblocking updates and the functions of the liberty files, and the
Verilator build reads it in place of the platform's sequential file. The test
step fails if the netlist holds a sequential cell that this file does not
model. The netlists of the small build use ``DFFHQx4_ASAP7_75t_R`` only.

12.9.2 Reset from unknown state
-------------------------------

``tb_gate_reset`` instantiates the netlist in Icarus, where every flop and
every macro word starts at X. Both resets are held for 16 clocks of
``i_pclk`` (about 96 clocks of ``i_clk``) and then released, ``i_presetn``
first. Every input stays quiet with odd parity on each check bit, the PHY is
not ready and no APB access is made. In each of the 512 ``i_clk`` clocks
after the release, the outputs below must carry no X or Z bit, or the run
fails.

==================================================  ===============================================
Output                                              Kind
==================================================  ===============================================
``o_ing_cxscrdgnt``, ``o_ing_cxsactiveack``,        CXS ingress control, in STOP after reset
``o_ing_cxsdeacthint`` and their check bits         (section 2.2)
``o_egr_cxsvalid``, ``o_egr_cxscrdrtn``,            CXS egress control, in STOP after reset
``o_egr_cxsactivereq`` and their check bits         (section 2.2)
``o_phy_tx_lane``                                   Lane words, all zero in lane mode OFF
                                                    (section 7.6.2)
``o_phy_sb_tx_valid``                               Sideband valid
``o_pready``, ``o_pslverr``                         APB response
``o_irq``                                           Interrupt
==================================================  ===============================================

The CXS flit fields of the egress ports (data, CXSCNTL, CXSPRCLTYPE, CXSLAST
and their check bits), ``o_phy_sb_tx_data`` and ``o_prdata`` carry meaning only
with their valid or ready. Their unknown bits at the end of the run are
reported but not checked.

12.9.3 Results
--------------

The runs below were made on the netlist of ``make synth-small`` of the present
RTL (section 11.5), one after the other, on the six cores of an eight-core
machine whose other two cores carried a CI run. Each run time is the wall
time of the step, and ``make gate-test`` and ``make gate-reset`` each write
the netlist again first, which is the rest of their run time.

=====================  ==================================  ==================  ==========  ===========================================
Target                 Build and check                     Tool                Run time    Result
=====================  ==================================  ==================  ==========  ===========================================
``make gate-netlist``  Small build, 883,031 cells and 28   OpenROAD            part of     Written, and the module files link to the
                       macros                                                  each step   same netlist as the database
                                                                               below
``make gate-test``     Small build, ``gate_smoke``,        Verilator 5.052     1,828 s:    Passed: 76,364 checks, none failed. Link
                       seed 1                                                  1,720 s     up after 823 clocks, 3 packets delivered
                                                                               build,      on each of the 4 streams, end at clock
                                                                               37 s run    1,727
``make gate-reset``    Small build, reset from X,          Icarus Verilog 13   411 s:      Passed: 8,704 output checks, none unknown,
                       512 clocks                                              335 s run   and no unknown bit on the unchecked outputs
=====================  ==================================  ==================  ==========  ===========================================

The netlist test gave the same log as the RTL run of ``gate_smoke`` with
seed 1 in the small build, made by the two-core ``.ci/run`` of the same
tree, with the same stimulus line, the same flit
counts and the same 76,364 checks. It built all 11 blocks and the testbench
in 1,720 s at three jobs. The two ingress queue blocks (151,316 and 152,343
cells) took 286 s and 287 s, and the two unpacker stream blocks 293 s and
321 s. The simulation ran at about 46 clocks per second. The memory of these
runs was not measured.

The earlier netlist test, of an older small build with the platform's
flip-flop models, failed at clock 816 with CXSACTIVEREQ falling in ACTIVATE
on three egress ports, the fault that section 12.9.1 describes. A copy of the
reset testbench with ``o_irq`` forced to X was run once on an earlier netlist
and failed in each of the 512 clocks. Verilator's own ``--hierarchical``
build of an earlier netlist ran out of memory at the 9 GB limit after about
two minutes in its first pass.

The gate-level test is one short test. It checks that the netlist carries
packets on every stream in both directions and trains the link, and it does
not exercise replay, retrain, lane repair, the register paths or the error
handling at gate level. Simulation has zero delay, so the test checks no
timing. The large-build netlist has not been simulated.

12.10 Not yet covered
=====================

The points below are not covered at the top level:

* Link down by a fatal link error, which the lanes cannot cause without a
  flit with a good CRC and a broken slot map.
* A link down is taken from CXSDEACTHINT on every ingress port, so a design
  that went down without asserting it would show as lost packets and
  session errors on the lanes rather than as a link down.
* The no-progress count of the replay series is not visible at the ports, so
  the tests check its effect (retrains seen on the lanes) instead.
* The loss window of a core reset ends when the lanes carry flits both ways
  and every egress port is in RUN again, which is later than the rise of the
  link. A packet that starts in between and is lost is counted, not failed.
* After a link down the interface does not say whether the ingress restarts
  its 32-slot group count, so the model restarts it on both dies.
