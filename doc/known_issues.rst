================
10. Known issues
================

The lists below give every failing test, missed target, unbuilt feature and
known weakness, each with its reason. Tests listed in
``dv/tests/known_failures.txt`` still run in ``make test`` and are reported as
known failures, which do not fail CI.

10.1 Failing tests
==================

The failing tests are listed below.

==============================================  ==========================================================================
Item                                            Reason
==============================================  ==========================================================================
review_retrain_sideband, both builds, seeds 3,  With the sideband of the die that asks for the retrain 60 clocks slower
4, 7 and 8                                      than the other way, the far die counts CRC errors (2 in the small build, 4
                                                in the large), 1 NAK and 1 bad-flit run while it is still ACTIVE. The
                                                asker's lanes stop carrying flits about one sideband delay before the far
                                                die's lanes do, while section 5.4 keeps the lanes in DATA until both sides
                                                agree. No packet is lost and no second retrain follows. Listed for both
                                                builds in dv/tests/known_failures.txt.
==============================================  ==========================================================================

10.2 Targets and sign-off
=========================

The targets and sign-off steps that are not met are listed below.

==============================================  ==========================================================================
Item                                            Reason
==============================================  ==========================================================================
600 MHz: packer                                 make synth-unit UNIT=snz_packer fails the clock by 102.5 ps (total
                                                -3,436.3 ps, 68 endpoints), timed by a short script because the flow's
                                                timing run was stopped unfinished. The worst path runs from a deficit
                                                register through the run selection to the slot count of the selection
                                                stage. Two further steps are named in section 11 and not yet made.
Full-size synthesis                             make synth of the large build has no timing result. A hierarchical run
                                                (SYNTH_HIERARCHICAL=1) of the RTL as it stood before the take-loop,
                                                boundary and link health changes finished synthesis in 4 h 22 min on a
                                                loaded machine: 1,784,808 cells including 80 macros (8 fakeram7_256x256,
                                                72 fakeram7_64x256) and 362,148 um2, of which the unpacker is 187,000 um2.
                                                Its timing run had not finished when this was written, and the present RTL
                                                has not been synthesized whole. snz_unpacker alone was stopped twice
                                                (flat: more than 17 minutes in ABC on 315,938 gates; hierarchical: one
                                                stream buffer still mapping after 42 minutes).
Unit cell counts                                Only snz_cxs_egress (both builds), snz_link_mgr, snz_link_tx and
                                                snz_link_rx have cell counts from the present RTL (section 11.5). The
                                                lane, unpacker, packer timing and ingress runs, and every other small-
                                                build run, are not done, so the layout plan of make pnr is open.
make pnr and hold                               make pnr has laid out only snz_cxs_egress, which meets every sign-off
                                                check at both corners. snz_link_mgr was stopped in detailed routing
                                                (2,712 violations left) because it could not finish in the time given,
                                                snz_link_rx and snz_link_tx (planned whole) were not run, and
                                                snz_cxs_ingress, snz_packer, snz_unpacker and snz_lane have no layout
                                                size under 40,000 cells and are not in the plan (section 11.9).
Gate-level netlist test                         make gate-test has not run to its end. The small-build netlist has 867,482
                                                cells, and Verilator's front end passed 6 GB on it within two minutes. It
                                                was stopped there because the 23 GB machine, shared with other jobs, was
                                                running out of memory. The reset check from X (make gate-reset) passed on
                                                the same netlist. The large-build netlist has not been simulated.
Coverage                                        make coverage has not run on the present tree in one piece. Its last full
                                                run and reruns of the changed tests give 98.1 % of lines, 98.0 % of
                                                branches and all 131 bins (section 12.7). CI now reports coverage from its
                                                own instrumented runs, and has not been run since that change.
Formal depth                                    The packer proof is bounded to 6 clocks, the unpacker order proof to 9 and
                                                the unpacker tail proof to 13 (make formal). The other five proofs are
                                                unbounded. The packer proof uses a model of the ingress queue views,
                                                because the real queues did not finish elaborating in 20 minutes.
==============================================  ==========================================================================

10.3 Features and tests not yet built
=====================================

The missing features and tests are listed below.

==============================================  ==========================================================================
Item                                            Reason
==============================================  ==========================================================================
Credit error counter                            Flits, returns and grants beyond the credits held are counted on the
                                                control-error event (the parity_ctrl field), together with the
                                                quarantines. A separate event field and counter are not built.
Lane checks in DATA mode                        A lane that fails while the link is active is found only through CRC
                                                errors, by a bad-flit run or by replays without progress, and the retrain
                                                that follows maps it out. A lane stuck at 0 that carries only payload bits
                                                is not seen on an idle link, because idle flits carry zero payload slots,
                                                so it is found only once traffic runs (test health_idle_stuck_zero).
Link manager testbench                          The link manager has no unit testbench in the repository. Its behaviour is
                                                covered by the top-level tests only. The link unit testbench leaves the
                                                bad-flit inputs of link_rx unconnected, so the bad-flit run is checked at
                                                the top level only.
Top-level port tests                            An ingress control error or quarantine with a packet open is not checked
                                                at the top level, because its closing slot carries undefined data that the
                                                reference model cannot compare.
Top-level register tests                        The fatal interrupt cause (bit 3) is not raised at the top level, because
                                                the lanes cannot deliver a flit with a good CRC and a slot count above 14.
                                                The counter maxima (0xFFFF and 0xFFFFFFFF) are not reached.
==============================================  ==========================================================================

10.4 Weaknesses
===============

The known weaknesses are listed below.

==============================================  ==========================================================================
Item                                            Reason
==============================================  ==========================================================================
Verible formatting                              The RTL has not been formatted with Verible, because the project's format
                                                settings are not chosen yet and the default settings rewrite the aligned
                                                port lists.
Undriven outputs in make elab                   The Yosys check does not report an undriven top-level output. Verilator's
                                                UNDRIVEN warning in make lint covers it.
Waived mutants                                  M22 (egress loss backlog width) and M26 (reset value of a lane deskew
                                                capture flag) survive and are waived in dv/mutants/waived.txt with their
                                                reasons. Neither is proved equivalent: the eqy sat strategy passed a
                                                partition that differs in a reset value, so it was not trusted for M26.
                                                M08 is recorded as equivalent because its line is outside the synthesized
                                                logic and the two netlists are identical.
Model limits                                    Rumur's liveness check shows only that completion stays reachable. The go-
                                                back-N model carries data in one direction, with a two-stage pipeline and
                                                no slot maps or freed counts.
Seeds and run lengths                           Most top-level tests run one seed, and the large build simulates at about
                                                2,300 clocks per second, so runs are short.
APB bridge assertions                           The assertions of the core half of the APB bridge are disabled during the
                                                core reset, because the bridge reset passes through a synchronizer and the
                                                state is unknown for the first clocks.
Power-up                                        Both resets must be held together for at least three clocks of each clock.
Testbench self-test                             tb_selftest checks the testbench's own monitors, runs by the command in
                                                section 12 and is not part of make test.
Unit testbenches                                The unit testbenches were written by the designers of their units, with
                                                expected values from their own models. Only the top-level testbench and
                                                its reference model were written from the specification alone.
Design review of this change                    The registered take between the ingress and the packer, and the retrain
                                                started by a bad-flit run, change the architecture but have not been
                                                through a design review. Their loop cases were reasoned through by their
                                                designers only.
Seeds                                           make regress ran every small-build test with seeds 1 to 10 (640 runs, all
                                                passed) but only five large-build tests with seed 1 (all passed) before
                                                its stop time, so 675 large-build runs were not made. The three review
                                                tests ran with seeds 1 to 10 in both builds (60 runs, the 8 failures of
                                                section 10.1).
Seed reach                                      apb_regs, reg_meet, reg_port_counters and reg_reset run the same sequence
                                                at every seed, and reg_link_down one of two, so their extra seeds repeat
                                                the same check with other data values at most. The PHY of direction A to
                                                B at seed n + 1 draws the same random bit errors as direction B to A at
                                                seed n, because both take the seed 2n + 3.
==============================================  ==========================================================================
