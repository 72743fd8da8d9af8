================
9. Design review
================

The architecture was reviewed before design work began, a second set of cases
was raised against the plan later, and two sets of three later changes to the
architecture were reviewed in the same way. The plan of FEC mode (section 13)
was reviewed before its design began, and its specification before any of
its RTL was written. Each row gives the failing case,
its severity, the fix or the reason for none, and the test or run that covers
it. Section 10 lists what is still open.

9.1 Architecture review
=======================

The findings of the review of the architecture are listed below.

====  ============================================  ========  ==================================================  ========================================
No.   Failing case                                  Severity  Fix                                                 Test or run
====  ============================================  ========  ==================================================  ========================================
1     CXSACTIVEREQ and its check bit resolve a      High      Parity checked only after the synchronized pair is  Ingress unit test (test_skew,
      clock apart, so a legal activation is                   stable for two clocks, and the handshake acts only  test_mismatch)
      quarantined                                             on a value with good parity
2     After a link down the ingress resumes in      High      No grants while down, arriving flits dropped,       Top test link_down_midpacket, ingress
      mid-packet and a packet tail is sent as a               queueing resumes at a packet start, receive side    unit test (test_link_down)
      packet                                                  flushed with the egress
3     A continuous-data group leaves the egress     Medium    A group starts only when it is whole in the stream  Top test cont_mode, egress unit test
      with a gap when it spans link flits                     buffer                                              (test_cont_mode)
4     Retrain repeats forever because the no-       High      Entering retrain clears the count, timers, pending  Top tests stuck_lane_midreplay,
      progress count and timers survive it                    NAK and discard state                               retrain_replay
5     Credit initialization is skipped after a      High      Credit initialization on every training from reset  Top tests train_timeout, far_reset,
      link down or a far reset                                or link down, full-training flag in the handshake   core_reset
6     The packer's run selection cannot close at    High      Available-credit register per stream, run tables    make synth-unit UNIT=snz_packer:
      1.667 ns                                                one stage ahead, thermometer sums in the loop       met at the slow corner (section 11.5)
7     The stream buffer needs 1.125 SRAM accesses   High      Head refill beats row writes, flop tail, and the    Unpacker unit test (burst, replay), top
      per clock in the large build                            banking of 9.2 case 1                               test cont_replay
8     A 64-slot ingress queue cannot back 15        Medium    Queue of 112 slots (large) and 80 (small)           Top tests one_port_mix, target1
      credits and a whole group
9     The latency budget leaves out the wait for a  Medium    None. A group is held by design, and target 3 is    Top test target3, which also reports
      whole group                                             stated for one-flit groups                          multi-flit groups
10    Idle deactivation puts an activation          Medium    The egress leaves RUN only on CXSDEACTHINT, a       Top test latency_idle
      handshake in the latency path                           register request or link down
11    Discard state ends only on a data flit, so    Medium    A CRC-good idle flit with the expected sequence     Go-back-N model, top tests idle_errors,
      an idle link with one bad flit retrains                 ends discard, a NAK with nothing to replay starts   idle_window_ahead
      forever                                                 none
12    Groups longer than 512 bytes were treated as  Medium    Superseded by 9.2 case 2: groups are limited to 32  Top test group_overflow, ingress unit
      protocol errors                                         slots by the interface, and an over-long group is   test (test_group_limit)
                                                              cut with a counted error
13    The retry window has no slack against the     Medium    Round trip defined from the retry write to the      Top test target1 with a 128-clock loop
      128-clock round trip                                    freeing acknowledge, same-clock reuse of the entry
====  ============================================  ========  ==================================================  ========================================

9.2 Second review
=================

The cases raised against the plan in the second review are listed below.

====  ============================================  ========  ==================================================  ========================================
No.   Failing case                                  Severity  Fix                                                 Test or run
====  ============================================  ========  ==================================================  ========================================
1     A long replay into one stream overflows the   High      Each stream SRAM is two one-port banks by row       Unpacker unit test (replay: 73 full
      unpacker's tail and loses accepted slots                parity, so a write and a refill, or two writes, go  flits back to back into one stream), top
                                                              in one clock                                        test cont_replay
2     A group longer than 32 slots holds the        High      Groups limited to 32 slots, eligible only whole     Top test group_credit_deadlock, packer
      packer without credits and deadlocks every              and with credits for every slot                     unit test
      stream
3     Clearing a quarantine joins two packets into  Medium    Entering quarantine closes the open packet with     Ingress unit tests
      one that looks good                                     end error, queueing resumes at a packet start       (test_quarantine_open_packet,
                                                                                                                  test_clear_mid_traffic)
4     A parity error on CXSVALID leaves the credit  Medium    A quarantine clear is a port reset, credits zeroed  Ingress and egress unit tests
      counts apart and the port never deactivates             and back to STOP, with the attached interface       (test_clear_mid_traffic,
                                                              reset                                               test_reset_mid_traffic)
5     A core reset alone leaves the attached CXS    Medium    The attached CXS interfaces must be held in reset   Top test core_reset
      receiver in DEACTIVATE                                  with i_rst_n, and every port starts from STOP
                                                              (assertions)
====  ============================================  ========  ==================================================  ========================================

9.3 Third review
================

Three later changes to the architecture were reviewed against the requirements
and this datasheet alone. They are the registered take between the ingress
queues and the packer, the link health rule of section 4.6 with the quarantine
interrupt rule of section 6.5, and a registered NAK-sent indication between the
link layers in place of the combinational one of section 11.3.2, with the NAK
bit of the next header masked while the indication is set. The cases below were
worked through clock by clock and showed no fault:

* a take in flight at a link down, which the ingress ignores while it empties
  its queue and which the packer clears in the same clock
* credit initialization, which comes only in the first clock of ACTIVE after
  CREDIT_INIT, when no take can be in flight
* a group that spills across the take in flight, which continues from the
  group length given for the in-flight offset
* 15 credits, a 32-slot group and a 14-slot take against 112 and 80 slots, and
  one port at full rate with 32-slot groups, which peaks at about 36 slots
* a retrain with a NAK pending, or with the flit that carries the NAK dropped
  from the transmit pipeline
* a bad-flit run across writes of BAD_FLIT_THRESHOLD, lowered below the count
  or raised from 0 with the count already past it (top test
  health_lane_errors_active covers the second)
* a quarantine entry in the first clock after a clear, which still shows as a
  rising edge of the quarantined bit
* the registered NAK-sent indication in the small build, where it falls
  between two ticks

The acknowledgment round trip is unchanged, because none of the three changes
adds a clock between the retry write and the freeing acknowledge. The faults
found are listed below.

====  ============================================  ========  ==================================================  ========================================
No.   Failing case                                  Severity  Fix                                                 Test or run
====  ============================================  ========  ==================================================  ========================================
1     Large build, packer taking nothing because    Low       None in the logic. ``credits`` is the registered    Ingress unit test (test_fill: a flit in
      the remote pool is empty. Clock n: 52 slots             count, which still holds the credit of the flit in  every credited clock with no take, the
      queued, 15 credits out, a flit is sampled.              the check stage, and that flit's slots enter        queue full at exactly QUEUE_SLOTS), with
      Clock n+1: if its credit were retired before            ``o_q_count`` at the same edge as its credit        snz_ing_queue_room_a checked in every
      its 4 slots are counted, 52 + (14 + 1) x 4 =            leaves, so the room test is conservative by one     clock
      112 would pass the room test of section                 flit in that clock. Section 7.1.5.3 now says so
      7.1.5.3 and the queue would be committed to
      116 slots at n+2. The datasheet did not say
      when the credit leaves the count
2     Clock c-1: the packer takes 14 slots of port  Low       Sentence added to section 7.1.6.2: the clear keeps  Ingress unit test
      p, ending inside a spilled group (in_group_r            the slot queue and applies the take of its own      (test_clear_spilled_take), top test
      set). Clock c: o_q_take is 14 and                       clock, as the logic already does (the queue is      review_quarantine_queued
      quarantine_clear reaches the port. Section              emptied only at a link down)
      7.1.6.2 says the clear resets the port, but
      not whether the slot queue is kept and the
      take applied. If the queue is reset, the
      take pops slots queued after the clear and
      the packer, which selected past the take, is
      14 slots out of step. Missing sentence: a
      quarantine clear keeps the slot queue and
      applies i_q_take in the clear clock
3     Clock r: die A enters RETRAIN and clears      Low       Already so in the logic: while i_retrain is high    Top test review_retrain_sideband
      synced_r. Clocks r+1 to about r+80: die B               the first-good-flit flag is held at 0 and the       (sideband one way 60 clocks,
      stays ACTIVE until A's RETRAIN message                  discard state, pending NAK and bad-flit count are   BAD_FLIT_THRESHOLD 2, seeds 1 to 4 in
      arrives, and its flits already on the lanes             cleared, so markers sent after the return are not   make test), which also found that the
      reach A, whose lanes stay in DATA in the                counted before the next good flit. Section 7.3.3    asker stopped its flits before the far
      request step, so a good one sets synced_r               now says so                                         side entered RETRAIN; the request step
      again (a bad one can enter discard and                                                                      now keeps flits flowing until then
      request a NAK). Clock a: A returns to ACTIVE                                                                (section 5.4)
      with synced_r set, while B, which can leave
      up to one sideband message later, still
      sends alignment markers. From a+1 A counts
      every marker as crc_error, sends a NAK and
      adds it to the bad-flit count, and a
      BAD_FLIT_THRESHOLD below the number of
      markers starts another retrain. Missing
      sentence: synced_r, discard_r and nak_r are
      held at 0 while i_retrain is high
4     Small build, one direction dead under         Low       Section 4.6 reworded: the large build finds a dead  Top test review_dead_direction
      traffic from clock g. The 512th bad flit                link sooner by the bad-flit run, and in the small
      arrives at about g + 2,048, because a flit              build either rule can start the retrain of a busy
      takes four clocks. The NAK timer resends the            link
      NAK every 512 clocks, so the fourth replay
      without progress retrains at about g +
      1,600, before any bad-flit run, and
      BAD_FLIT_RUNS does not rise. Section 4.6
      says the run is found sooner than the four
      replays of 512 clocks, which holds only in
      the large build (512 clocks)
5     Registered NAK-sent indication, large build.  Low       Sections 7.3.2 and 7.3.4 state the rules: the flag  Link unit test (a NAK requested in the
      Clock t-1: a corrupted idle flit enters                 is set only by a tick whose header carried the NAK  clock of the sent flag, both builds),
      discard and requests a NAK. Clock t: the                and lasts one clock, a NAK requested in the clock   and the assertions
      header carries it (acknowledge e-1), the                of the delayed clear wins over it, and the masked   snz_link_tx_nak_once_a,
      expected data flit e ends discard and                   header never sets it again. Assertions changed to   snz_link_tx_nak_masked_a and
      withdraws the NAK, and the registered                   match                                               snz_link_rx_nak_once_a in every test
      indication is set. Clock t+1: flit e+1 has a
      bad CRC and requests a new NAK in the clock
      in which the indication clears the old one,
      and no rule says which wins. Nor does any
      rule say whether a tick with a pending but
      masked NAK (clock t+1 of a single error)
      sets the indication again, which would count
      two NAKs in NAKS_SENT and mask the header of
      t+2. The small build has no such meeting,
      because the indication falls between ticks
      and received flits are four clocks apart.
      The missing sentences are in the fix column
====  ============================================  ========  ==================================================  ========================================

9.4 Protocol models
===================

The two protocol models changed the specification in two places, and both
changes are covered by tests. A single split of the sequence space at half
its size cannot tell an idle flit a whole window ahead from a duplicate a
whole window behind, so the receiver classifies data and idle flits
separately (top test idle_window_ahead). An idle flit sent ahead of the first
flit of a replay causes a needless NAK, so the retry buffer read fills the
first replay flit cycle (top test replay_no_idle).

9.5 Fourth review
=================

Three later changes were reviewed against the requirements and this datasheet
alone. They are the deferred deficit update of the packer (section 7.2.3.4),
the flit drain of the retrain request step (section 5.4) and the release
fields of the BUILD register (section 6.2) with the C header. The cases below
were worked through clock by clock and showed no fault:

* a deficit that reaches 0 or goes negative in the clock in which its turn
  ends, with the port reached again in the next flit, where the level plus one
  quantum (plus two after a fresh turn, the quantum alone after a forfeit) is
  shifted by the take still pending, so no take is lost or applied twice
* the range of the deficit, from -31 (a 32-slot group started at 1) to 255 (a
  fresh turn at the largest quantum), because a positive deficit never
  outlives its turn, which stays inside the 11-bit level and the plus or minus
  256 of snz_deficit_in_range_a
* a link down in the clock of a take, which clears the level while the
  ingress ignores the take, and a quarantine or its clear, which changes the
  queue view and no deficit
* QUANTUM written 40 times at random clocks under saturated traffic with the
  packer assertions on, and a quantum of 0 written in mid-turn, after which
  the port finishes the turn in progress (21 to 76 slots in the small build,
  counted on the lanes) and then sends nothing
* slot shares at unequal quanta with 64-byte, 112-byte and 4 to 512-byte
  packets, which match quantum / sum of the quanta to within 0.1 percent in
  the small build while every port can carry its share (the 112-byte case
  ends every run on a group boundary at the end of a flit with the deficit
  still positive). At quanta 16 and 48 the port of quantum 48 gets no more
  than about 1.25 to 1.45 slots per clock through its ingress at the top
  level, so it is not saturated, and the port of quantum 16 takes the rest
  (36 and 38 percent with 64 and 112-byte packets, 26 percent with 4 to 512
  bytes, against a quantum share of 25), as a work-conserving round robin
  must. Quanta far
  apart under saturation are left to the fairness scenario of the packer unit
  test, which gives shares of 0.2502 and 0.7498 at quanta 16 and 48 in the
  small build (seed 1)
* both dies requesting a retrain in the same clock or up to 24 clocks apart,
  where each raises ``o_tx_retrain`` only after the RETRAIN message of the
  other, so each receiver is in RETRAIN before the far lanes stop
* a retrain request while a replay runs, with NAKs, a bad-flit run on the far
  die and bad flits both ways in the request step. The asker keeps replaying
  until ``o_tx_retrain``, replays outside ACTIVE do not count towards
  ``retrain_threshold``, and the replay after the retrain sends every
  unacknowledged flit
* the drain against the round trip. The far die can leave the request step
  about 45 clocks after the asker stops, before the asker's last flits have
  crossed 47 to 51 clocks of lanes (71 to 75 in seed 3 of
  review_retrain_both, with a one-clock sideband). Those flits are lost on the
  lanes while the far receiver is in RETRAIN, so nothing is counted, and they
  are unacknowledged, so the replay sends them again. No flit is cut short
  and no counter rises on a clean link
* retrain requests written back to back through RETRAIN, so that one lands
  in the first clocks of ACTIVE after the retrain (the last write started 0,
  18 and 30 clocks before the return and took 42 clocks), which retrain the
  link exactly once more
* the BUILD fields against the register table, ``scripts/gen_regs.csv`` and
  the header, which the generator reproduces byte for byte

The tests named here were run in the small build with seeds 1 to 3, and the
large build was not run. CI later ran them in the large build, where
review_quantum_shares failed with seeds 2 and 3 on snz_deficit_in_range_a
while random quanta were written. The range case above did not hold when the
quantum changed between the clock that builds a fresh turn's thermometers and
the clock of the turn. The deficit now charges a fresh turn the quantum its
thermometers were built with (section 7.2.3.4), review_quantum_shares passes
seeds 1 to 10 in both builds, and review_quantum_write checks every turn on
the lanes against the quanta written over APB (section 6.2). The faults that
the review found are listed below.

====  ============================================  ========  ==================================================  ========================================
No.   Failing case                                  Severity  Fix                                                 Test or run
====  ============================================  ========  ==================================================  ========================================
1     Clock c: o_tx_retrain rises with data flits   Low       None in the logic. Section 5.4 now says that the    Top tests review_retrain_both (seeds 1
      n-3 to n in the four stages of the transmit             transmit pipeline is dropped, that the drain        to 3, no flit cut short, CRC_ERRORS,
      pipeline. Section 5.4 said the 16-clock                 covers the lane gearbox, and that a dropped data    SEQ_ERRORS and NAKS_SENT unchanged),
      drain lets the flits already in the link                flit is still unacknowledged and is sent by the     retrain_traffic, and the assertion in
      layer pipeline leave whole, so a checker                replay                                              every test
      expects n-3 to n on the lanes before the
      lanes leave DATA. Sections 4.5 and 7.3.2
      clear the pipeline valid bits, so no flit
      leaves after clock c + 1
      (snz_link_tx_retrain_drop_a), and n-3 to n
      reach the far side only in the replay after
      the retrain
2     Small build, seeds 1 to 3, the asker called   Low       None in the logic, because the flits are replayed   Top test review_retrain_replay_drain
      A. A asks at r with a replay running and                and the count is diagnostic. Section 7.3.3 now      (seeds 1 to 3, counts reported as
      keeps sending until B's RETRAIN message                 says that every ahead flit raises seq_error while   MEASURE lines)
      returns. A burst of 16 of A's flits is                  i_retrain is high
      corrupted around r, and 3 of B's flits soon
      after. B counts the first bad flits in
      ACTIVE (one bad-flit run at threshold 2),
      enters RETRAIN on A's message and drops the
      rest without crc_error, because its first-
      good-flit flag and discard state are held at
      0. Every good flit of A that follows until A
      stops is then ahead and raises seq_error,
      and SEQ_ERRORS at B rose by 7. A counted +8
      to +9 for the 3 flits of B with CRC_ERRORS
      +0. In ACTIVE those flits arrive in discard
      state and raise nothing. The datasheet gave
      no rule for this count, and the drain keeps
      the asker's flits flowing into the far
      RETRAIN for about 33 clocks plus two
      sideband delays longer than before
3     BUILD bits 31:24 now hold the release number  Low       The table row now reads FF0FFFF1, a change to the   Top test reg_reset (seeds 1 to 3), which
      (1.0 reads 0x10044040 in the large build and            test input and not to the datasheet, the header or  compares BUILD with the value of the
      0x10011021 in the small build), but the                 the logic. The header regenerated from the          parameter table and release 1.0
      reset table of the register test, typed from            register table is identical to the one committed
      section 6.2, still gives the BUILD field
      mask as 000FFFF1. The mask of a read-only
      register is not used today, so no check
      fails, but a check of defined bits against
      that table would call the release fields
      undefined
====  ============================================  ========  ==================================================  ========================================

9.6 FEC mode review
===================

The plan of FEC mode was reviewed against the requirements and the
architecture alone, before any of its design work. The findings continue the
numbering of section 9.1 and are listed below. Section 13 holds each fix.
The tests named here ran with seed 1 unless other seeds are given, in
``make top-large_fec``, ``make top-small_fec``, ``make top-large_mix`` and
``make top-small_mix`` (section 12.3.8).

====  ============================================  ========  ==================================================  ========================================
No.   Failing case                                  Severity  Fix                                                 Test or run
====  ============================================  ========  ==================================================  ========================================
14    Large build, saturated, no errors, PHY delay  High      FEC builds number flits modulo 512, with bit 8 of   Top tests fec_f1 (large_fec and
      of CRC mode. The FEC stages add about six               sequence and acknowledge in the header extension,   small_fec: 81.25% of raw lane bandwidth,
      clocks to the acknowledgment loop, so the               and RETRY_DEPTH is 256 (large) and 64 (small).      no idle flit) and fec_timer_behind
      window of 128 fills 6 to 8 clocks before                Section 13.6.1                                      (large_fec, seeds 1 and 2: the timer
      each acknowledge and goodput falls to about                                                                 replay dropped as a duplicate), both
      76.5% of raw, below F1. A window above 128                                                                  passed
      is unsafe with 8-bit numbers, because a
      timer replay of e - 136 is 120 ahead modulo
      256 and is delivered twice
15    Large build, one lane stuck. Every flit has   High      Per logical lane, a count of consecutive flits      Top test fec_stuck_lane (large_fec, seed
      one bad byte per codeword and all are                   with a corrected symbol on that lane requests a     1: one retrain, LANE_CORRECTION_RUNS 1,
      corrected, so no flit is bad and no retrain             retrain at LANE_CORRECTION_THRESHOLD, and the       the spare mapped), passed
      rule fires. The codewords have no correction            retrain's PRBS step maps the spare. Section 13.7,
      left, and at 1e-5 per bit about 2% of flits             where finding 20 replaces the count by a score
      become bad, which leaves goodput near 28% of
      error-free
16    Flits 10, 40 and 90 are lost within one       Medium    Only a head replay, one that starts at the oldest   Top tests fec_losses_one_trip (large_fec
      round trip. Each is requested as its own run            unacknowledged flit, counts toward                  and small_fec, seeds 1 and 2: no
      while the acknowledge stays at 9, so three              retrain_threshold, and it counts without progress   retrain) and fec_lost_head_replay
      replays count without progress and a                    only with no acknowledge progress since the         (large_fec and small_fec: one retrain at
      retrain_threshold of 3 retrains the link                previous head replay. Section 13.6.5                the reset retrain_threshold of 4), both
                                                                                                                  passed
17    The receive replay buffer in two one-port     Low       The buffer is built from 1R1W register-file macros  Top test fec_backlog_replay (large_fec
      banks by sequence parity. Flit 13 is read               behind the two-port wrapper snz_ram_2p. Section     and small_fec: a second loss and
      for delivery while the replay of 21 arrives             13.9.3                                              duplicates during the drain, no
      and must be written to the same bank. Any                                                                   assertion), passed. make synth-unit of
      bank count collides for a write at a                                                                        snz_link_rx_fec with 58 and 29 macros
      distance from the read that is a multiple of                                                                (+95.7 ps and +126.3 ps) and make
      the bank count                                                                                              synth-fec (+91.9 ps), passed
18    A FEC build linked to a released adapter      Low       Only FEC builds check the mode, in flag bit 3 of    Top test fec_mode_mismatch (large_mix
      sees mode 0 and takes the link down with the            the HELLO, which released adapters ignore. The FEC  and small_mix: MODE_MISMATCHES 44 then
      new cause. The released adapter has no mode             build goes down on every HELLO of the other mode    90 and LINK_DOWNS 45 then 90 on the FEC
      field, so it cannot report the mismatch                 and never latches its tag, so the released adapter  die 3,000 clocks apart, the other die in
                                                              waits in HANDSHAKE, which has no timeout, and       HANDSHAKE), passed
                                                              neither side reaches ACTIVE. Section 13.8
====  ============================================  ========  ==================================================  ========================================

9.7 FEC specification review
============================

Section 13 was reviewed before any RTL of FEC mode was written. The findings
continue the numbering of section 9.6 and are listed below, and section 13
holds each fix. The tests named here ran with seed 1 in the targets of
section 9.6.

====  ============================================  ========  ==================================================  ========================================
No.   Failing case                                  Severity  Fix                                                 Test or run
====  ============================================  ========  ==================================================  ========================================
19    e = 100 with 101 to 355 held after 100 was    High      Every delivery removes its number from the held     Top tests fec_retrain_backlog
      lost. After a retrain the transmitter                   set, whichever copy is delivered. A copy that       (large_fec: 255 flits held behind flit
      replays 100 to 355. 100 is delivered, then              arrives at d = 0 while its number is held is a      100, 256 replayed after the retrain, 255
      the copy of 101 arrives at d = 0 and is                 duplicate, dropped and counted in DUPLICATES, and   duplicates, flit 613 requested and
      delivered, but only a delivery from the                 the held copy is delivered in the same flit cycle.  replayed, and small_fec with 63, 64 and
      buffer left the held set, so 101 to 355 stay            Sections 13.6.2, 13.6.6 and 13.6.7                  63) and fec_lost_head_replay (large_fec
      held. One lap (512 numbers) later a lost 613                                                                and small_fec), both passed
      is not seen as missing, because its entry is
      held. No run is requested, the stale flit is
      delivered in its place, and e can pass the
      transmitter's next number
20    Large build, logical lane 40 (bytes 160 to    Medium    A score per logical lane replaces the count. A      Top test fec_stuck_lane (large_fec, seed
      163, payload slot 9) stuck at 0, with an                counted flit with a correction on the lane adds 8,  1: lane 40 stuck at 0, retrain after 68
      idle flit in every second flit cycle. Idle              one without subtracts 1 down to 0, and a score at   data flits and 28 idle flits), passed
      flits carry no payload, so nothing is                   LANE_CORRECTION_THRESHOLD (reset 256) reports one
      corrupted there and the consecutive count of            lane correction run. A dead lane is found whenever
      finding 15 clears. It runs 1, 0, 1, 0 and               more than one counted flit in 9 is corrected on
      never reaches 32, while every data flit that            it, and the lane of this case reaches 256 on the
      crosses the lane has spent all four                     73rd counted flit. Section 13.7
      corrections, and about 2% of them become bad
      at 1e-5 per bit against about 5e-5 with a
      healthy lane. Short flits and zero bytes
      clear the count in the same way
21    Top test fec_queue_full as first written,     Low       None in the rules. The test now loses 20 data       Top test fec_queue_full (large_fec and
      with more than 16 separate losses in one                flits in a row at e with a nak_timeout of 2 and a   small_fec: NAKS_DROPPED 23 and 24, no
      round trip and long replay timeouts, cannot             retrain_threshold of 0, so the NAK timer fills the  loss, no retrain), passed
      raise NAKS_DROPPED. Each found run covers at            replay queue. Section 13.6.4 now says which runs
      least one lost flit and reaches the                     fill the queue
      transmitter no faster than the flits were
      lost, and no new data flit is sent while the
      replay queue holds a run, so the queue
      drains as fast as it fills. Only the NAK
      timer, requesting a run again faster than it
      is replayed, overfills it
====  ============================================  ========  ==================================================  ========================================

The review also found rules that the specification left open. Each is now
stated in the section given:

* the reports of a timer replay and a head NAK run of the same flit in
  different clocks (section 13.6.5)
* the clock in which a NAK run's first number is compared with the oldest
  unacknowledged number (section 13.6.5)
* the end of the NAK timer's run, its count and the clocks in which it is
  formed (section 13.6.3)
* the clock in which a queued replay number counts as acknowledged (section
  13.6.4)
* the clear of REPLAYS in a clock in which it rises by 2 (section 13.10.3)
* the release fields of BUILD in FEC builds (section 13.10.2)
* runs found during a retrain, which are counted and not requested (section
  13.6.3)
* the flag bits 7 to 3 of the sideband messages, which are sent as 0 and
  ignored (section 5.5)
* slot map entry 13, which a FEC receiver ignores (section 13.3.1)
