========================
11. Synthesis and timing
========================

The adapter is synthesized and timed with the stock OpenROAD flow on the ASAP7
PDK, at 600 MHz on ``i_clk``. One configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) serve the whole adapter and every
unit alone, and the unit is chosen by module name. Synthesis maps the RTL
with Yosys through the slang front end, and OpenSTA then times the netlist
at the slow corner before placement.

11.1 Running the flow
=====================

The make targets below are defined in ``syn/synth.mk``. Every output is
written under ``build/syn/<module>/``, which is cleared at the start of each
run.

=====================================  ===========================================================
Target                                 Action
=====================================  ===========================================================
``make synth-unit UNIT=<module>``      Synthesize one module alone at its default parameters and
                                       time it at the slow corner
``make synth``                         Synthesize and time ``snz_d2d_top`` in the large build
                                       (``SMALL = 0``)
=====================================  ===========================================================

The variables below can be set on the command line. ``UNIT_PARAMS`` applies to
``synth-unit`` only.

=====================  ======================  ==========================================================
Variable               Default                 Use
=====================  ======================  ==========================================================
``UNIT_PARAMS``        empty                   Top parameters as name and value pairs, for example
                                               ``"RETRY_DEPTH 32"``
``SYN_FILE_LIST``      ``rtl/snz_d2d.f``       Source list, one path per line relative to the repository
``FLOW_HOME``          ``/opt/orfs/flow``      OpenROAD flow scripts
=====================  ======================  ==========================================================

Each run leaves the files below in its folder.

=================  ====================================================================
File               Contents
=================  ====================================================================
``summary.txt``    Worst setup slack, total negative slack, the worst path of each kind
                   (register to register, input to register, register to output,
                   input to output), failing endpoints, cell, flip-flop and macro
                   counts, cell area, the five worst paths, run time in seconds and
                   a hash of the sources read
``timing.rpt``     The five worst paths in full, then the five worst
                   register-to-register paths, area and cell usage
``synth.log``      Flow log of synthesis
``sta.log``        Log of the timing run
=================  ====================================================================

A run fails, and the target stops with ``FAIL``, when synthesis or timing
fails or when no slack is reported.

Both targets synthesize hierarchically (``SYNTH_HIERARCHICAL=1``). Modules
above the platform's size threshold keep their own hierarchy through mapping,
so ABC maps each of them on its own and never sees the whole flat netlist.
The slang front end gives every instance its own module, so the four stream
buffers of the unpacker are still mapped four times, each at a quarter of
the size. Timing is run on the flattened netlist. A flat
run of ``snz_unpacker`` alone passed Yosys's coarse and fine passes in 17
minutes and then spent more than 17 minutes in ABC on 315,938 generic gates
before it was stopped.

11.2 Flow settings
==================

The flow settings that differ from the platform defaults are listed below.

==============================  ===========================  ==================================================
Setting                         Value                        Reason
==============================  ===========================  ==================================================
``SYNTH_HDL_FRONTEND``          ``slang``                    Same SystemVerilog front end as the lint and
                                                             elaboration targets
``SYNTH_ARGS``                  ``-noabc``                   Leaves technology mapping to the flow's own ABC
                                                             step, which is given the clock period
``ADDER_MAP_FILE``              empty                        Adders keep the flow's Kogge-Stone carry map
                                                             instead of the platform's full-adder cells
``CORNER``                      ``WC``                       Synthesis maps against the slow corner
``CORNERS``                     ``WC BC``                    Slow and fast corners for timing
``WC_LIB_FILES``                NLDM slow libraries and      The SRAM macros must be timed at both corners
                                the macros
``BC_LIB_FILES``                NLDM fast libraries and
                                the macros
``ADDITIONAL_LEFS``,            ``fakeram7_64x256``,         The macros that ``snz_ram_1p`` can instantiate
``ADDITIONAL_LIBS``             ``fakeram7_256x256``,
                                ``fakeram7_128x64``
``GDS_ALLOW_EMPTY``             ``fake.*``                   The macros have no layout
``MACRO_PLACE_HALO``            ``2 2``                      Halo around each macro, in micrometres
``CORE_UTILIZATION``            40                           Starting point for the layout flow
``PLACE_DENSITY``               0.60                         Starting point for the layout flow
==============================  ===========================  ==================================================

The flow refuses an inferred memory larger than 4,096 bits. Storage above
that size must go through ``snz_ram_1p``, which maps it to the macros when
``SYNTHESIS`` is defined, and smaller arrays must be written so that they are
not inferred as memories. ``TMPDIR`` is set to ``/tmp`` for every run because
Yosys's ABC can hang on a long temporary path.

11.3 Constraints
================

``i_clk`` is constrained at 1667 ps (600 MHz) and ``i_pclk`` at 10000 ps
(100 MHz). The APB port and ``i_presetn`` belong to ``i_pclk``, and every other
port, ``o_irq`` included, belongs to ``i_clk``. The constraint file reads the
design name from the flow, so one file serves the top level and every unit.

11.3.1 Chip boundary
--------------------

The ports of ``snz_d2d_top`` have the budgets below. A unit run gives the same
budgets to its ports that are pins of the adapter (the CXS pins, the PHY lanes
and sideband, ``o_irq`` and the APB port).

================  ================  ===============================================================
Delay             Value             Reason
================  ================  ===============================================================
Input maximum     30 % of period    Clock-to-output and wire of the driving block, which leaves
                  (500 ps on clk)   70 % of the period for the first stage inside
Input minimum     50 ps             Fastest clock-to-output of a driving register
Output maximum    30 % of period    Wire and setup time of the receiving block
                  (500 ps on clk)
Output minimum    -30 ps            Hold time of a receiving register
================  ================  ===============================================================

11.3.2 Unit boundaries
----------------------

Every signal between two units of the top level leaves its unit from a
register, so that each unit closes timing alone. A unit run checks this rule
with the budgets below, in which an input is valid one clock-to-output time
after the edge and an output must be valid by that same time. Any logic of
more than a few gates behind an output register therefore fails the run.

================  ================  ===============================================================
Delay             Value             Reason
================  ================  ===============================================================
Input maximum     250 ps            Clock-to-output of the register in the driving unit and its
                                    wire
Output maximum    1417 ps           Leaves 250 ps after the edge, the same clock-to-output time
Minimum delays    50 ps, -30 ps     As on the chip boundary
================  ================  ===============================================================

The paths below are the allowed exceptions. Each is combinational between two
units, and the output and the input of the same name with ``i_`` are both
constrained to the time after the clock edge given in the table.

======================  =======================  ======  ================================================================
Output                  Units                    Valid   Reason
                                                 by
======================  =======================  ======  ================================================================
``o_str_pop``           cxs_egress to unpacker   750 ps  The pop is the ready of the unpacker's registered head window,
                                                         which is reloaded at the popped position in the same clock. A
                                                         registered pop would show a stale window for one clock and cost
                                                         one clock of lane-to-egress latency.
``o_pay_ready``         link_tx to packer        667 ps  The ready goes only into the packer's output register and its
                                                         skid entry. A retry entry freed by an acknowledge is reused in
                                                         the clock the acknowledge arrives, which the 128-clock round
                                                         trip needs, and a starting replay blocks the take of its own
                                                         clock so that the one-port retry buffer can read.
``o_local_nak_sent``    link_tx to link_rx       417 ps  One gate from the registers of the flit tick, the link state and
                                                         the pending NAK. A registered copy would leave the NAK pending
                                                         for one more clock, so the large build would send it twice and
                                                         restart the far replay.
======================  =======================  ======  ================================================================

The top level keeps only the chip boundary budgets, and its unit boundaries are
timed as internal paths.

11.3.3 Other exceptions
-----------------------

The constraint file contains one more exception, which is listed below.

==========================================  =====================================================
Exception                                   Reason
==========================================  =====================================================
``set_clock_groups -asynchronous`` between  The clocks have no phase relation. Every crossing
``clk`` and ``pclk``                        must pass through ``snz_sync_bit`` or carry data held
                                            stable until a synchronized request is acknowledged.
==========================================  =====================================================

The timing run before placement also leaves out paths from ``i_rst_n`` and
``i_presetn``. The resets have no buffer tree until placement, and their paths
are timed by the layout flow after clock tree synthesis. This setting is in
``syn/sta.tcl`` and is not part of the constraint file.

11.4 Unit boundary audit
========================

The outputs of the eight units were read in the RTL against the rule of
section 11.3.2. The outputs that do not leave from a register are listed
below. Every other output of every unit is a register output.

=================  =============================================  ================================================
Unit               Output                                         State
=================  =============================================  ================================================
``cxs_ingress``    ``o_cxscrdgntchk``, ``o_cxsactiveackchk``,     Inverter behind the register of the signal, on
                   ``o_cxsdeacthintchk``                          adapter pins. Open.
``packer``         ``o_q_take``                                   Combinational from the run selection, the take
                                                                  loop into the ingress queue. Open, the loop is
                                                                  being redesigned.
``link_tx``        ``o_pay_ready``, ``o_local_nak_sent``          Listed exceptions (section 11.3.2).
``link_rx``        None
``unpacker``       None                                           ``o_str_slots``, ``o_str_count`` and
                                                                  ``o_str_group_ready`` are registered from the
                                                                  next head state.
``cxs_egress``     ``o_str_pop``                                  Listed exception (section 11.3.2).
``lane``           None                                           ``o_rx_aligned`` and ``o_rx_prbs_fail`` are
                                                                  registered from their next state.
``link_mgr``       ``o_link_up``, ``o_link_active``,              Decodes of the state register. Open.
                   ``o_retrain``
``link_mgr``       ``o_tx_mode``, ``o_rx_mode``                   Decode of the state and step registers. Open.
``link_mgr``       ``o_prdata``, ``o_pslverr``                    Gated by ``pready_r`` on APB pins. Open.
=================  =============================================  ================================================

The open items keep their present timing once each decode or check bit is
computed from the next state and registered, so none of them changes a
latency. The decodes of the link manager are small enough to meet the unit
budget, so the unit run does not flag them, but ``o_link_up`` drives the flush
of most of the adapter and is the one that matters for the top level.

11.5 Results
============

The results below are from synthesis at the slow corner (``WC``, 0.63 V,
100 C) at 600 MHz, before placement and with ideal clocks and no wire load.
Slack after placement and routing can be lower. The run time is the wall
time of synthesis and timing together on an 8-core machine shared with other
jobs.

Every unit was run at its default parameters, which are those of the large
build. The results are listed below. Worst slack covers every path with the
port delays of section 11.3, and register-to-register slack covers the paths
between registers alone. Every run except the first two read a source list
that added the unit's new files to ``rtl/snz_d2d.f``, which did not yet list
them (``SYN_FILE_LIST`` set on the command line).

=====================  ===========================================  ========  ========  ========  ========  =======  ======
Module                 Target                                       Worst     Reg. to   Failing   Cells     Macros   Time
                                                                    slack     reg.      ends                         (s)
                                                                    (ps)      (ps)
=====================  ===========================================  ========  ========  ========  ========  =======  ======
``snz_crc32``          ``make synth-unit UNIT=snz_crc32``              711.1    1396.3         0    16,654        0     138
``snz_link_tx``        ``make synth-unit UNIT=snz_link_tx``            312.4    1014.6         0    41,346        0     173
``snz_link_rx``        ``make synth-unit UNIT=snz_link_rx``            705.5    1148.1         0    43,717        0     213
``snz_cxs_egress``     ``make synth-unit UNIT=snz_cxs_egress``         231.1    1099.2         0     4,024        0      96
``snz_packer``         ``make synth-unit UNIT=snz_packer``            -506.6     349.2       473   120,289        0     845
``snz_lane``           ``make synth-unit UNIT=snz_lane``               162.8     558.3         0   217,160        0    1097
``snz_link_mgr``       ``make synth-unit UNIT=snz_link_mgr``           708.8     928.5         0     5,552        0      53
``snz_ram_1p``         ``make synth-unit UNIT=snz_ram_1p``             948.9      none         0         1        8      85
                       ``UNIT_PARAMS="DEPTH 128 WIDTH 1950"``
``snz_cxs_ingress``    ``make synth-unit UNIT=snz_cxs_ingress``        191.5     365.7         0   147,420        0    1464
                       ``SYNTH_MEMORY_MAX_BITS=20000``
=====================  ===========================================  ========  ========  ========  ========  =======  ======

``snz_cxs_ingress`` fails in the project's own setting, because its slot
store (``store_r`` in ``snz_cxs_ingress_queue``, 8 rows of 2,192 bits) is
inferred as a 17,536-bit memory and the flow refuses it. The figures in the
table come from a run with the memory limit raised, in which the store is
built from flip-flops, as the architecture intends. They stand for the unit
only once the store is written so that it is not inferred as a memory.

``snz_link_tx`` shows no macro because its retry buffer is removed by
synthesis. The read data of the buffer is not yet used, because replay is
not yet in the RTL. The wrapper alone at the size of that buffer (128 by
1,950 bits, the ``snz_ram_1p`` row) maps it to eight ``fakeram7_256x256``
macros, which the unit will contain once replay reads the buffer.


11.6 Failing paths
==================

Only ``snz_packer`` fails at the unit level. Its register-to-register paths
meet timing, and every failing path starts at the queue occupancy input
``i_q_count``. The worst path is listed below.

===============================  =========================================================
Item                             Value
===============================  =========================================================
Start                            ``i_q_count[18]`` (occupancy of port 1), 500 ps input delay
End                              ``o_q_take[4]`` (take of port 1), 500 ps output delay
Slack                            -506.6 ps
Logic                            23 cells, 1173 ps, from the queue occupancy through the run
                                 tables and the run selection to the take count
Other failing endpoints          473 in all, from ``i_q_count`` to the deficit and credit
                                 registers, ``in_group_r``, the selection stage registers
                                 and ``o_q_take``
===============================  =========================================================

The worst path from ``i_q_count`` to a register has a slack of -55.8 ps with
the 500 ps input delay. In the adapter ``i_q_count`` comes from a register in
the ingress queue, so that path is expected to meet timing at the top level,
but the path through the packer to ``o_q_take`` is not. The take count goes
back into the ingress queue, where the worst path from ``i_q_take`` to a
register of ``snz_cxs_ingress`` has 397.3 ps of slack with the 500 ps input
delay, which is about 760 ps of logic. Added to the 1173 ps in the packer and
the clock-to-output time of the queue register, the loop from the ingress
queue through the packer and back is longer than one period. This sum is an
estimate from two unit runs and must be confirmed by ``make synth``.

The path can be shortened in either unit. The ingress queue can compute its
next state for each of the 15 take counts ahead of the take, so that the take
count drives only the final selection. The packer can instead register the
take so that the queue pops one clock later, which requires it to offset the
queue head and count it sees by the slots of the take still in flight.


11.7 Not run
============

The items below were not run, and no figure in this section stands for them.

* ``make synth`` of the whole large build did not finish. It was started with
  the memory limit raised to 65,536 bits, because of the ingress store, and
  Yosys spent more than ten minutes in each of its ``CHECK`` passes on this
  design, as it did on ``snz_unpacker`` alone.
* ``snz_unpacker`` alone did not finish within the time given to it.
* The fast corner (``BC``) was not reported. Hold slack has no meaning
  before clock tree synthesis.
* No placement, clock tree synthesis or routing was run, so no figure
  includes wire delay, clock skew or the reset buffer tree.
* The small build (``SMALL = 1``) was not synthesized.
