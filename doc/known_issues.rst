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
no_credit (large, small)                        A flit and a return in STOP are counted in ING_CTRL_PARITY as specified,
                                                but they also set the ing_quarantine bit of IRQ_STATUS although the port
                                                is not quarantined. Section 6.5 sets that bit on quarantine entry only,
                                                while section 2.4.8 raises a matching interrupt for every error, so the
                                                specification is ambiguous. Seen in the small build only.
parity_egr_ctrl (large, small)                  The mid-traffic case reset the egress monitor only after the quarantine
                                                clear, when the port could already be sending again, and then saw
                                                EGR_CLOSED rise by 1 with 2 packets lost. The test now resets the monitor
                                                before the clear and has not been run again, so the count is unconfirmed.
reg_reset (large, small)                        The reset table holds BAD_FLIT_THRESHOLD, BAD_FLIT_RUNS and interrupt bit
                                                6 of the link health feature, and PRBS_FAIL with one bit per lane of the
                                                build. Without the register block of that feature the first three end
                                                with PSLVERR or read 0.
reg_port_counters (large, small)                A flit in STOP, a control error without quarantine, sets ing_quarantine
                                                (IRQ_STATUS bit 8+p), which section 6.5 keeps for quarantine entry. The
                                                fix comes with the register block of the link health feature.
==============================================  ==========================================================================

10.2 Targets and sign-off
=========================

The targets and sign-off steps that are not met are listed below.

==============================================  ==========================================================================
Item                                            Reason
==============================================  ==========================================================================
600 MHz: ingress queue to packer take and back  The take path from the ingress queue count through the packer to the
                                                ingress pop logic misses the clock. The packer alone gives -506.6 ps worst
                                                slack with a 30 % input and output budget (make synth-unit
                                                UNIT=snz_packer), and the loop through both units is estimated at about
                                                2.0 ns. It has not been timed at the top level. One restructuring of the
                                                packer has been done (register to register now +349 ps).
Full-size synthesis                             make synth of the large build did not finish. It was stopped after 62
                                                minutes in the coarse synthesis passes, so there is no full-design cell
                                                count or slack. snz_unpacker alone had not finished ABC after 77 minutes.
Ingress group-length path                       The precomputed group-length search of the ingress queue has not been
                                                timed on ASAP7. Its generic-gate depth is 40.
make pnr, hold and the gate-level check         Not built or run. No fast-corner or hold figure, no placement or routing,
                                                and no Icarus run of a netlist from X.
Coverage and formal targets                     Not built. They are required now that every unit runs at the top level.
CI duration                                     The last full CI rehearsal took about 40 minutes on 8 cores, against an
                                                aim of ten. The Yosys check of the flattened design (18 minutes for the
                                                large build) and the top-level Verilator builds (about 10 minutes for the
                                                large build) dominate.
==============================================  ==========================================================================

10.3 Features and tests not yet built
=====================================

The missing features and tests are listed below.

==============================================  ==========================================================================
Item                                            Reason
==============================================  ==========================================================================
Credit error counter                            Flits, returns and grants beyond the credits held are counted on the
                                                control-error event (the parity_ctrl field), so they also raise the
                                                quarantine interrupt. A separate event field and counter are not built.
Lane checks in DATA mode                        A lane that fails while the link is active is found only through CRC
                                                errors, by a bad-flit run or by replays without progress, and the retrain
                                                that follows maps it out. A lane stuck at 0 that carries only payload bits
                                                is not seen on an idle link, because idle flits carry zero payload slots,
                                                so it is found only once traffic runs (test health_idle_stuck_zero).
Link manager testbench                          The link manager has no unit testbench in the repository. Its behaviour is
                                                covered by the top-level tests only.
Top-level port tests                            Parity errors on every CXS signal, quarantine and its clear, and the CXS
                                                corner cases that touch the ports (a credit in ACTIVATE, DEACTIVATE with
                                                flits in flight, a continuous-data packet over three flits with remote
                                                credits exhausted) are checked by the ingress and egress unit tests, not
                                                yet by top-level tests.
Top-level register tests                        The fatal interrupt cause (bit 3) is not raised at the top level, because
                                                the lanes cannot deliver a flit with a good CRC and a slot count above
                                                14. The counter maxima (0xFFFF and 0xFFFFFFFF) are not reached.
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
==============================================  ==========================================================================
