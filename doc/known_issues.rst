================
10. Known issues
================

The lists below give every failing test, missed target, unbuilt feature and
known weakness, each with its reason. Tests listed in
``dv/tests/known_failures.txt`` still run in ``make test`` and are reported as
known failures, which do not fail CI.

10.1 Failing tests
==================

No test of ``make test`` fails, and ``dv/tests/known_failures.txt`` lists
none. A test that fails is listed there and here, one row for each failing
seed, with its reason.

10.2 Targets and sign-off
=========================

The targets and sign-off steps that are not met are listed below. The layout
rows cover every unit, including those whose layout meets sign-off.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - make pnr, snz_cxs_egress
     - Met. make pnr laid out the present RTL (4,476 cells), and the layout
       meets every sign-off check at both corners.
   * - make pnr, snz_link_mgr
     - Met. make pnr laid out the present RTL (13,547 cells) with the bounded
       paths between the two clocks, and the layout meets every sign-off
       check at both corners.
   * - make pnr, snz_link_rx
     - Met. make pnr laid out the present RTL whole (43,652 cells), and the
       layout meets every sign-off check at both corners.
   * - make pnr, snz_lane
     - Met at the reduced size (DATA_LANES 2 SPARE_LANES 1 BEATS 32). make pnr
       laid out the present RTL (33,764 cells), and the layout meets every
       sign-off check at both corners.
   * - make pnr, snz_link_tx
     - Missed. The whole unit (50,028 cells and 8 macros) is not routed. Its
       second run finished global routing with no overflow and an estimated
       worst setup slack of -18.6 ps at the slow corner, and its detailed
       router then grew past the machine's 24 GB with 4 threads and again
       with 2, at 20 percent of its first pass (section 11.9.4). No routed
       figure exists. The unit's make synth-unit timing (+41.6 ps, section
       11.5) stands in.
   * - make pnr, snz_cxs_ingress
     - The unit is not laid out in this release. Its smallest size that the
       parameters allow, the small build, has 149,920 cells, above the 40,000
       cells that a layout here can route, and no machine here can route it
       whole. Its make synth-unit timing (section 11.5) stands in for layout.
   * - make pnr, snz_packer
     - The unit is not laid out in this release. Its smallest size that the
       parameters allow, the small build, has 114,332 cells, above the 40,000
       cells that a layout here can route, and no machine here can route it
       whole. Its make synth-unit timing (section 11.5) stands in for layout.
   * - make pnr, snz_unpacker
     - The unit is not laid out in this release. Its smallest size that the
       parameters allow, the small build, has 272,052 cells, above the 40,000
       cells that a layout here can route, and no machine here can route it
       whole. Its make synth-unit timing (section 11.5) stands in for layout.
   * - Gate-level simulation, large build
     - The large-build netlist has not been simulated.
   * - CI run time on two cores
     - Missed. .ci/run took 5,940 s on two cores, inside the limit of 120
       minutes but not well inside it, with the synthesis and gate-level
       runs on the other six cores of the machine. On eight cores it took
       1,394 s, inside the half hour it aims at (section 12.6.2).
   * - Formal depth, packer proof
     - The proof is bounded to 6 clocks (make formal). It uses a model of the
       ingress queue views, because the real queues did not finish elaborating
       in 20 minutes.
   * - Formal depth, unpacker order proof
     - The proof is bounded to 9 clocks (make formal).
   * - Formal depth, unpacker tail proof
     - The proof is bounded to 13 clocks (make formal).

The other seven proofs of make formal are unbounded. Its two cover runs of
the FEC receive window harness check goals within 36 clocks and within
clocks 512 to 518 (section 12.8.1).

The coverage of the FEC builds meets its targets (section 12.7.1).

10.3 Features and tests not yet built
=====================================

The missing features and tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Lane checks in DATA mode
     - A lane that fails while the link is active is found only through CRC
       errors, by a bad-flit run or by replays without progress, and the
       retrain that follows maps it out. A lane stuck at 0 that carries only
       payload bits is not seen on an idle link, because idle flits carry zero
       payload slots, so it is found only once traffic runs (test
       health_idle_stuck_zero).
   * - Link manager unit testbench
     - The link manager testbench checks FEC mode only (section 12.5.3). The
       behaviour of the link manager in CRC mode is covered by the top-level
       tests only.
   * - Link unit testbench, bad-flit inputs
     - The link unit testbench leaves the bad-flit inputs of link_rx
       unconnected, so the bad-flit run is checked at the top level only.
   * - Top-level register tests
     - The counter maxima (0xFFFF and 0xFFFFFFFF) are not reached.
   * - FEC mode closure
     - FEC mode is built and its top-level tests pass (section 12.3.8), and
       the steps below have not been made:

       * The FEC link layers ``snz_link_tx_fec`` and ``snz_link_rx_fec`` have
         no layout.
       * The seed regression (``make regress``) has not been run on the FEC
         builds, whose top-level tests run with seeds 1 and 2 at most.
       * No release that includes FEC mode has been named, and the BUILD
         register of the FEC builds reads release 1.0 (section 13.10.2).

10.4 Weaknesses
===============

The known weaknesses are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Gate-level test depth
     - make gate-test runs one short test (gate_smoke, 1,727 clocks). Replay,
       retrain, lane repair, the register paths and the error handling are
       not exercised at gate level, and no timing is checked.
   * - Undriven outputs in make elab
     - The Yosys check does not report an undriven top-level output. Verilator's
       UNDRIVEN warning in make lint covers it.
   * - FEC receive window proof, size
     - make formal proves the window at RETRY_DEPTH 32 and at the small FEC
       build's 64. The large FEC build's 256 is not part of make formal. One
       run of the same proof at 256, outside make formal, passed its
       k-induction in 1,069 s of wall-clock time, above the 900 s limit of
       each proof.
   * - FEC receive window proof, scope
     - The checker of the window proofs has no property of the NAK runs, so
       the NAK timer, the held-set search and the NAK send queue are checked
       by the window's own assertions in simulation only. The receive replay
       buffer and the flit data lie outside the window, so the proofs follow
       sequence numbers, not payloads. The transmitter is replaced by an
       abstract sender, and flits outside its input rules are not covered.
       The planted fault window_plus_one, which writes a flit RETRY_DEPTH
       ahead of e, passes the proof for that reason (section 12.8.1).
   * - FEC receive window properties in the RTL
     - The order, held_next, arriving and duplicate properties of
       snz_link_rx_fec_window_sva, and the parts of read, write and state that
       use the checker's record of written numbers, are not among the
       window's own assertions. They run in simulation through the checker,
       which the top-level and FEC link layer testbenches bind into the
       window.
   * - Mutant M22
     - M22 (egress loss backlog width) survives and is waived in
       dv/mutants/waived.txt with its reason. It is not proved equivalent.
   * - Mutant M26
     - M26 (reset value of a lane deskew capture flag) survives and is waived
       in dv/mutants/waived.txt with its reason. It is not proved equivalent.
       The eqy sat strategy passed a partition that differs in a reset value,
       so it was not trusted for M26.
   * - Mutant M08
     - M08 is recorded as equivalent because its line is outside the
       synthesized logic and the two netlists are identical.
   * - Model limits, liveness check
     - Rumur's liveness check shows only that completion stays reachable.
   * - Model limits, go-back-N model
     - The go-back-N model carries data in one direction, with a two-stage
       pipeline and no slot maps or freed counts.
   * - Model limits, selective replay model
     - The selective replay model carries six data flits in one direction at
       a window of 4 and sequence numbers modulo 8, with a NAK send queue of
       one run and a replay queue of two, without clock-level timing, the
       no-progress count or link down. It queues a NAK timer run in the step
       in which the timer fires (section 8.5.5).
   * - Top-level seeds
     - Most top-level tests run one seed.
   * - Large-build run lengths
     - The large build simulates at about 2,300 clocks per second, so runs are
       short.
   * - APB bridge assertions
     - The assertions of the core half of the APB bridge are disabled during
       the core reset, because the bridge reset passes through a synchronizer
       and the state is unknown for the first clocks.
   * - Power-up
     - Both resets must be held together for at least three clocks of each
       clock.
   * - Top-level gates on the CXS handshake outputs
     - CXSCRDGNT, CXSACTIVEACK, CXSDEACTHINT, CXSVALID, CXSCRDRTN,
       CXSACTIVEREQ and their check bits pass one gate of the top level after
       their unit register (interface section 2.2). The unit runs and unit
       layouts end at the unit pin, so that gate is timed only in the linked
       run of make synth, before placement.
   * - One unexplained data check after a short core reset
     - One scratch run outside the test lists, of 16 core resets of 1 to 4
       clocks in the large build on RTL without the held CXS handshake
       outputs, flagged one packet of stream A to B 2 ten clocks after the
       link came back from a 2-clock reset of die A (a group end missing
       inside the packet, and an END error expected but not seen). It was not
       investigated. short_core_reset passed with seeds 1 to 6 in the large
       build and 1 to 3 in the small build on the present RTL.
   * - Assertions at the first clock of power-up
     - The units are first reset at the second clock edge of power-up, so the
       top-level testbench switches every assertion on after that edge. The
       unit testbenches drive the unit reset directly.
   * - FEC reference code
     - The C code of the FEC reference and its SystemVerilog check in the
       self-test were written from the same reading of the code definition, so
       an error common to both (byte order, interleave or parity positions)
       would not be found by comparing them. The only outside values are
       those of the example of section 13.4.5, which the self-test checks.
       No published vectors exist for this code.
   * - FEC receive link layer, flit cycle of the small build
     - snz_link_rx_fec has no tick input. Its flit cycle follows the arriving
       flits and is continued by a four-clock count while none arrive, and the
       small build is told apart by its window of 64. When the arrivals change
       phase, as after a retrain, two deliveries can fall within four clocks
       once.
   * - FEC receive link layer, delivery at a link down
     - The delivery output is registered, as in snz_link_rx, so a flit
       delivered in the last clock with the link up is shown in the first
       clock with it down. The unpacker takes no flit while the link is down.
   * - FEC receive link layer, good flits during a retrain
     - A good flit that arrives during a retrain is counted by the rules of
       section 13.5 (for example in CORRECTED_FLITS), while a bad flit after
       the first clock of the retrain is not, as the first-good-flit rule of
       snz_link_rx gives. Section 13.7 leaves both out of the lane correction
       scores.
   * - Register-file macros
     - snz_ram_2p drives ``wen_in``, ``ren_in`` and ``wmask_in`` of the
       register-file macros active high and takes the read data to hold while
       ``ren_in`` is low. The macros' Liberty files state neither, and the
       platform's Verilog of these macros has the ports of a one-port RAM.
       The models in ``syn/models`` follow the same reading.
   * - Unit testbenches
     - The unit testbenches were written together with their units, and their
       expected values come from models written from the unit design. Only the
       top-level testbench and its reference model were written from the
       specification alone.
   * - Design review, registered take
     - The change was reviewed from the datasheet alone (section 9.3).
   * - Design review, link health rule
     - The change was reviewed from the datasheet alone (section 9.3).
   * - Design review, registered NAK-sent flag
     - The change was reviewed from the datasheet alone (section 9.3).
   * - Design review, deferred deficit update of the packer
     - The change was reviewed from the datasheet alone (section 9.5).
   * - Design review, flit drain of the retrain request step
     - The change was reviewed from the datasheet alone (section 9.5).
   * - Design review, BUILD release fields
     - The change was reviewed from the datasheet alone (section 9.5).
   * - Design review, section 9.5 review tests
     - The review tests of section 9.5 were run in the small build before CI,
       and CI found the deficit range failure described there in the large
       build.
   * - Credit error counts
     - Flits, returns and grants beyond the credits held are counted on the
       control-error event (the parity_ctrl field) together with the
       quarantines, as the interface specifies, so software cannot tell them
       apart from the counters alone.
   * - Seed reach, apb_regs
     - The test runs the same sequence at every seed, so its extra seeds repeat
       the same check with other data values at most.
   * - Seed reach, reg_meet
     - The test runs the same sequence at every seed, so its extra seeds repeat
       the same check with other data values at most.
   * - Seed reach, reg_port_counters
     - The test runs the same sequence at every seed, so its extra seeds repeat
       the same check with other data values at most.
   * - Seed reach, reg_reset
     - The test runs the same sequence at every seed, so its extra seeds repeat
       the same check with other data values at most.
   * - Seed reach, reg_link_down
     - At every seed the test runs one of two sequences, so its extra seeds
       repeat the same checks with other data values at most.
   * - Seed reach, PHY bit errors
     - The PHY of direction A to B at seed n + 1 draws the same random bit
       errors as direction B to A at seed n, because both take the seed 2n + 3.
   * - Top-level fairness at far quanta
     - With one packet per group, one port carries at most about 1.25 to 1.45
       slots per clock through its ingress at the top level of the small build,
       so quanta of 16 and 48 give slot shares of 0.36 and 0.64 there, as a
       work-conserving round robin must. Shares at quanta far apart under
       saturation are checked by the packer unit test only (section 9.5).
   * - Full-size synthesis, units mapped alone
     - make synth and make synth-fec map each unit with its own ports as the
       boundary and link the unit netlists, so no logic is optimized across
       units and the nets between units have no buffer tree before placement
       (section 11.6).
   * - Full-size synthesis, unit parameters
     - The parameters of the FEC build's unit runs are listed by hand in
       syn/synth.mk (section 11.6.1). A unit synthesized with other values
       than the top level gives it links without a message when its ports
       keep their widths, as they do for the packer's SLOT_LIMIT and the link
       manager's FEC. The list was checked against the parameters of the
       black box instances in the FEC shell, and nothing checks it when the
       top level changes.
   * - Unit port budgets in mapping
     - ABC maps each unit against the clock period alone, without the input
       and output delays of syn/constraint.sdc, so a combinational path
       between two ports is not mapped for its budget. Its slack moves with
       unrelated changes. In the small build, o_pay_ready of snz_link_tx_fec
       went from +63.7 ps to -38.7 ps when only the load enable of the header
       register was changed (section 11.5).
   * - Full-size synthesis, run conditions
     - The unit netlists of the large-build result were made on a machine
       shared with test builds, the packer netlist from RTL that differed from
       the present deficit file in comments only.
   * - Deficit fault seen by an assertion only
     - The fault of the packer deficit fixed in section 7.2.3.4, a fresh turn
       charged a quantum other than the one it was decided on, was caught by
       the RTL assertion snz_deficit_in_range_a only. The packer unit
       testbench's own checks of order, groups, credits and shares do not see
       it, because turn boundaries are not visible at the unit's ports.
   * - review_quantum_write and the deficit fault
     - The test checks every turn on the lanes against the quanta written over
       APB, and it fails a testbench model that applies a write one turn late
       or never. Run on the RTL before the deficit fix with seeds 1 to 3 in
       both builds, it passed with no disagreement and no assertion, so its
       stimulus did not reach that fault, and its pass alone does not show the
       fix. review_quantum_shares does reach it.
   * - review_retrain_replay_drain, replay at the request
     - The check that the asker started a replay is also met by the replay
       after the retrain, so the test does not show that a replay was running
       at the retrain request. That state and the changes of CRC_ERRORS,
       SEQ_ERRORS and NAKS_SENT are reported and not checked.
   * - review_retrain_first_active, request in ACTIVE
     - The test does not check that the last request of its series lands in
       ACTIVE. Its start and end against the return to ACTIVE are reported.
   * - review_quantum_shares, quanta far apart
     - At quanta far apart only port 0 is checked, and only against a lower
       bound of 0.9 times its quantum share.
   * - FEC transmit link layer, flits at a retrain
     - snz_link_tx_fec lets a flit that has entered its CRC stages leave them
       when a retrain starts, where snz_link_tx drops it, because the encoder
       needs every flit exactly three clocks after its covered bits (section
       13.9.1). Such a flit leaves up to three clocks into the retrain and the
       encoder adds one clock, which the lane drain of the retrain request step
       covers. This was found by reading the encoder. The top-level FEC tests
       with a retrain under traffic pass, but none of them is known to place
       a flit in the CRC stages at the start of a retrain.
   * - FEC transmit link layer, skipped numbers
     - Numbers of a queued run are skipped against the registered far
       acknowledge, so an acknowledge that arrives in the clock of the read is
       seen one clock late and its flit can still be replayed once. The
       receiver drops it as a duplicate.
   * - FEC transmit link layer, freed runs
     - The run behind the head is checked beside it, so a wholly acknowledged
       head run leaves without a flit cycle. When two runs in a row are freed,
       or the last queued run is freed, one flit cycle carries an idle flit.
   * - FEC transmit link layer, timer expiry stopped by an acknowledge
     - The timer replay row is read on the registered expiry compare. When an
       acknowledge that advances arrives in that clock, it clears the timer and
       no expiry is counted, but the read has already taken the retry buffer
       port, so that clock takes no new data flit and the row is discarded.
