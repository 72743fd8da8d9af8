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
                       the loss restarts.
Scoreboard             Matches every egress packet with the prediction of its stream.
Lane monitor           One per direction, on the transmitting adapter. Rebuilds every flit
                       from the striping and lane map of section 3 and checks it, and
                       checks the PRBS-31 training pattern of section 3.6 on every
                       physical lane.
Link watch             Takes a link down of a die from CXSDEACTHINT rising on every
                       ingress port of that die after it has sent flits. It starts a new
                       session in both lane monitors and opens a loss event in the tests
                       that cause a link down. In every other test a link down fails.
Behavioral PHY         Per-lane delay in bits, bit errors at a set rate, stuck lanes, a
                       sideband with its own delay, and ``i_phy_ready``. The lane monitor can
                       have chosen flits corrupted on their way: a data flit by sequence
                       number and transmission, every n-th idle flit, or every flit for a
                       time.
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
runs. The tests are listed below.

===============  ===================================================================  ============
Test             Stimulus and purpose                                                 Builds
===============  ===================================================================  ============
bringup          Link training to data flits in both directions, identity lane map,   large, small
                 then single packets of 4, 16, 64, 100 and 512 bytes on an idle link
                 on every port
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
cases of the protocol models (section 8.6). The tests that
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
                       section 8.6.1)
replay_no_idle         Burst from one port with its first flit corrupted, one        large, small
                       replay of the whole burst, one NAK (section 8.6.2)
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

The tests run through ``scripts/run_top.sh``, which builds once per build
and runs every entry of ``dv/tests/top_tests.txt``. The testbench is built once per build in its own folder, from the RTL file
list and ``dv/tb/files.f``:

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
CRC-32, an upstream driver looped back to a downstream responder with its
packets decoded by a CXS monitor, the PRBS check of the lane monitor against
a bit-serial PRBS-31 generator and the first word of lane 0 given in section
3.6, and a behavioral flit transmitter with one failing lane feeding both
lane monitors. Each part also applies a fault (a misplaced start pointer, a
broken PRBS word, a PRBS run of 100 clocks, a corrupted flit, acknowledges
and freed counts held back) and checks that it is flagged.

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -CFLAGS -O1 -GSMALL=1 +incdir+dv/tb +incdir+dv/tests dv/tb/snz_tb_if.sv \
     dv/tb/snz_tb_pkg.sv dv/tb/tb_selftest.sv dv/tb/snz_tb_crc.c \
     --top-module tb_selftest -LDFLAGS -lz -Mdir build/verif/self_small -o tb_selftest
   build/verif/self_small/tb_selftest +SEED=1

12.6 Not yet covered
====================

The points below are not covered at the top level:

* Link down by a fatal link error, which the lanes cannot cause without a
  flit with a good CRC and a broken slot map.
* Parity errors and port quarantine.
* A continuous-data packet spanning three flits with remote credits
  exhausted.
* A link down is taken from CXSDEACTHINT on every ingress port, so a design
  that went down without asserting it would show as lost packets and
  session errors on the lanes rather than as a link down.
* A link that is idle when every lane fails stays active, because no data
  flit is outstanding to replay and nothing else starts a retrain. The link
  down tests therefore break the lanes under traffic or with a retrain
  request.
* CXSDEACTHINT and deactivation with flits still in flight, beyond the random
  hints of ``act_races``.
* The no-progress count of the replay series is not visible at the ports, so
  the tests check its effect (retrains seen on the lanes) instead.
* The loss window of a core reset ends when the lanes carry flits both ways
  and every egress port is in RUN again, which is later than the rise of the
  link. A packet that starts in between and is lost is counted, not failed.
* After a link down the interface does not say whether the ingress restarts
  its 32-slot group count, so the model restarts it on both dies.

12.7 Formal proofs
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
of clocks from reset only.

=================  ==================================================  ====================================  ===================
Proof              Properties                                          Size                                  Engine
=================  ==================================================  ====================================  ===================
cxs_egress         Credits held never exceed CXS_MAX_CREDIT, no flit   256-bit CXS data                      PDR, unbounded
                   or return without a credit, none held in STOP, a
                   grant beyond 15 or in STOP is ignored
cxs_ingress        Credits outstanding never exceed CXS_MAX_CREDIT,    256-bit CXS data, 80-slot queue       PDR, unbounded
                   each flit or return uses one credit at most once,
                   none outstanding in STOP or ACTIVATE, grants only
                   in RUN
cxs_ingress_queue  The slot queue never holds more than QUEUE_SLOTS,   256-bit CXS data, 80-slot queue       PDR, unbounded
                   a take never exceeds the count, the count equals
                   pushes less takes
packer             Slots taken since credit initialization less the    2 ports, pools up to 1024 slots,      BMC, 6 clocks
                   far freed count never exceed the pool, a take       queues of up to 48 slots
                   never exceeds the queue count
link_tx            At most RETRY_DEPTH flits unacknowledged, no new    RETRY_DEPTH 4                         k-induction, depth
                   flit taken into a full window, every flit sent is                                         8, unbounded
                   one of the last RETRY_DEPTH written or the idle
                   number
link_rx            The n-th accepted data flit carries sequence        RETRY_DEPTH 4                         k-induction, depth
                   number n - 1 and its own payload                                                          8, unbounded
unpacker_order     Every slot reaches the head once and in order,      32-slot pool, 2 CXS slots, 8-bit      BMC, 9 clocks
                   nothing is shown that did not arrive                slot data
unpacker_tail      The tail holds at most its 8 rows, the pool is      512-slot pool, 2 CXS slots, 8-bit     BMC, 13 clocks
                   never overfilled                                    slot data, RAM rows free
=================  ==================================================  ====================================  ===================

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
