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
written under ``build/syn/<module>/`` (``build/syn/large/`` for ``make
synth`` and ``build/syn/large_fec/`` for ``make synth-fec``), which is cleared
at the start of each run.

=====================================  ===========================================================
Target                                 Action
=====================================  ===========================================================
``make synth-unit UNIT=<module>``      Synthesize one module alone at its default parameters and
                                       time it at the slow corner
``make synth``                         Synthesize every distinct unit of the large build alone
                                       and in parallel, link their netlists under the top level
                                       and time the whole build at the slow corner
``make synth-fec``                     Synthesize and time the large FEC build (``SMALL = 0``,
                                       ``FEC = 1``) unit by unit as ``make synth`` does
``make synth-small``                   Synthesize and time ``snz_d2d_top`` in the small build
                                       (``SMALL = 1``) as one design
``make synth-ports UNIT=<module>``     Time the database of the last ``make synth-unit`` run of
                                       the module again and report the worst path to each output
                                       and from each input named in ``PORTS``
=====================================  ===========================================================

The variables below can be set on the command line. ``UNIT_PARAMS`` applies to
``synth-unit`` only.

=====================  ======================  ==========================================================
Variable               Default                 Use
=====================  ======================  ==========================================================
``UNIT_PARAMS``        empty                   Top parameters as name and value pairs, for example
                                               ``"RETRY_DEPTH 32"``
``PORTS``              empty                   Port names for ``synth-ports``, for example
                                               ``"o_pay_ready o_nak_take"``
``SNZ_STA_KINDS``      1                       0 leaves out the worst path of each kind, which
                                               searches the netlist once per kind
``SYN_JOBS``           8                       Units synthesized at a time by ``make synth``
``SYN_BUILD``          ``large``               Build of ``make synth``, ``large`` or ``large_fec``
                                               (``make synth-fec`` sets ``large_fec``)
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
``ports.txt``      Worst path through each port named to ``make synth-ports``, with
                   the full paths in ``ports.rpt``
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

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - Same SystemVerilog front end as the lint and elaboration targets
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Leaves technology mapping to the flow's own ABC step, which is given
       the clock period
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders keep the flow's Kogge-Stone carry map instead of the platform's
       full-adder cells
   * - ``CORNER``
     - ``WC``
     - Synthesis maps against the slow corner
   * - ``CORNERS``
     - ``WC BC``
     - Slow and fast corners for timing
   * - ``WC_LIB_FILES``
     - NLDM slow libraries and the macros
     - The SRAM macros must be timed at both corners
   * - ``BC_LIB_FILES``
     - NLDM fast libraries and the macros
     - The SRAM macros must be timed at both corners
   * - ``ADDITIONAL_LEFS``
     - ``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeram7_128x64``,
       ``fakeregfile_128x64``, ``fakeregfile_64x64``
     - The macros that ``snz_ram_1p`` and ``snz_ram_2p`` can instantiate
   * - ``ADDITIONAL_LIBS``
     - ``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeram7_128x64``,
       ``fakeregfile_128x64``, ``fakeregfile_64x64``
     - The macros that ``snz_ram_1p`` and ``snz_ram_2p`` can instantiate
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no layout
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - Halo around each macro, in micrometres
   * - ``CORE_UTILIZATION``
     - 40
     - Starting point for the layout flow
   * - ``PLACE_DENSITY``
     - 0.60
     - Starting point for the layout flow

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
                                                         one clock of lane-to-egress latency. The egress decodes its run
                                                         per slot, and each possible run end selects its own pop count,
                                                         so only the type compare, the run decode and two levels of
                                                         selection lie behind the head inputs.
``o_pay_ready``         link_tx to packer        667 ps  The ready goes only into the packer's output register and its
                                                         skid entry. A retry entry freed by an acknowledge is reused in
                                                         the clock the acknowledge arrives, which the 128-clock round
                                                         trip needs, and a starting replay blocks the take of its own
                                                         clock so that the one-port retry buffer can read. The terms
                                                         that need no acknowledge are registered, so only compares of
                                                         the acknowledge against the registered window bounds and a
                                                         few gates lie behind it. ``snz_link_tx_fec`` forms its ready
                                                         in the same way and has the same budget.
``o_nak_take``          link_tx_fec to           500 ps  The take pops the head run of the receive layer's NAK send
                        link_rx_fec                      queue in the clock in which the transmit header carries it, so
                                                         the flit of the next clock carries the next run. The large
                                                         build sends a flit in every clock, so a registered take would
                                                         send the head run twice. The take is the tick and the link
                                                         state combined with the registered queue valid
                                                         (``o_nak_valid``), and in the receive layer it reaches only the
                                                         queue registers.
======================  =======================  ======  ================================================================

The top level keeps only the chip boundary budgets, and its unit boundaries are
timed as internal paths.

11.3.3 Other exceptions
-----------------------

The constraint file contains the exceptions below between the two clocks.

==========================================  =====================================================
Exception                                   Reason
==========================================  =====================================================
``set_max_delay -ignore_clock_latency``     The clocks have no phase relation. Every crossing
of 1667 ps from ``clk`` to ``pclk`` and     passes through ``snz_sync_bit`` or carries a word
from ``pclk`` to ``clk``                    held stable while a synchronized request or
                                            acknowledge is up. The register bridge copies its
                                            held command (``cmd_*_r``, 49 bits) into
                                            ``core_*_r`` and its held response (``resp_*_r``,
                                            33 bits) into ``prdata_r`` and ``pslverr_r`` once
                                            the synchronized handshake shows them, about one
                                            ``i_clk`` period after the launch, so every path
                                            between the clocks is bounded to one ``i_clk``
                                            period of data path.
``set_false_path -hold`` between ``clk``    Hold has no meaning between clocks with no phase
and ``pclk``, both ways                     relation.
==========================================  =====================================================

The core reset pin ``i_rst_n`` loads one register, ``rst_n_r``, in
``snz_d2d_top``, and every unit takes its ``i_rst_n`` from that register
(interface section 2.2). The pin is therefore timed with the chip budget into
that register, and a unit run gives its ``i_rst_n`` the unit input budget of
section 11.3.2, which is the budget of that register's output. The layout of
a unit times its reset tree from that budget after clock tree synthesis. The
top level is not laid out, so the wire of ``rst_n_r`` between the units has
the unit budget like every other signal between units.

The timing runs before placement leave out the paths through ``rst_n_r``, or
from ``i_rst_n`` in a unit run, and the paths from ``i_presetn``, because
these resets have no buffer tree until placement. This setting is in
``syn/resets.tcl``, which ``syn/sta.tcl`` and ``syn/ports.tcl`` read, and is
not part of the constraint file.

11.4 Unit boundary audit
========================

The outputs of the eight units and of the four FEC units were read in the
RTL against the rule of section 11.3.2. The outputs that do not leave from a
register are listed below. Every other output of every unit is a register
output.

=================  =============================================  ================================================
Unit               Output                                         State
=================  =============================================  ================================================
``cxs_ingress``    ``o_cxscrdgntchk``, ``o_cxsactiveackchk``,     Registered next to their signals.
                   ``o_cxsdeacthintchk``
``packer``         ``o_q_take``                                   Registered. The packer selects past the take in
                                                                  flight (packer chapter).
``link_tx``        ``o_pay_ready``                                Listed exception (section 11.3.2).
                                                                  ``o_local_nak_sent`` is registered.
``link_rx``        None                                           The pending NAK is cleared by the registered
                                                                  ``i_local_nak_sent``.
``unpacker``       None                                           ``o_str_slots``, ``o_str_count`` and
                                                                  ``o_str_group_ready`` are registered from the
                                                                  next head state.
``cxs_egress``     ``o_str_pop``                                  Listed exception (section 11.3.2).
``lane``           None                                           ``o_rx_aligned`` and ``o_rx_prbs_fail`` are
                                                                  registered from their next state.
``link_mgr``       ``o_link_up``, ``o_link_active``,              Registered from the next state.
                   ``o_retrain``, ``o_tx_retrain``
``link_mgr``       ``o_tx_mode``, ``o_rx_mode``                   Registered from the next state and step.
``link_mgr``       ``o_prdata``, ``o_pslverr``                    Loaded into their registers when the access
                                                                  ends.
``link_tx_fec``    ``o_pay_ready``, ``o_nak_take``                Listed exceptions (section 11.3.2).
                                                                  ``o_cover`` leaves the header register, which
                                                                  clears the payload of an idle flit as it loads.
``link_rx_fec``    None                                           ``o_nak_valid`` and ``o_nak`` are the queue
                                                                  valid register and the head entry.
``fec_enc``        None
``fec_dec``        None
=================  =============================================  ================================================

Each of these outputs keeps its former timing, because it is computed from
the next state and registered, so no latency changed. The NAK-sent flag of
link_tx is the exception. It follows the header that carried the NAK by one
clock, and the header built in that clock leaves the NAK out, so the NAK is
still sent once and a NAK requested in that clock is kept (section 7.3.4).

11.5 Results
============

The results below are from synthesis at the slow corner (``WC``, 0.63 V,
100 C) at 600 MHz, before placement and with ideal clocks and no wire load,
with the constraints of section 11.3. Slack after placement and routing can be
lower. The run time is the wall time of synthesis and timing together on an
8-core machine that was shared with other jobs at a load average near 100, so
run times are not comparable between rows. The two ingress rows were run one
after the other beside the small-build synthesis, at a load average near 3.

The table lists the runs of the present RTL of each unit. The encoder, the
decoder, the FEC link layers and the packer rows with ``SLOT_LIMIT 13`` are
the units of FEC mode (section 13), with the parameters that the top level
gives them when ``FEC`` is 1: a retry depth of 256 (large) or 64 (small) in
both link layers and a slot limit of 13 in the packer. These rows were run
one at a time beside a layout run, at a load average near 18. The encoder
has no build parameter, and the decoder's ``SMALL`` changes only its lane
output. The encoder and the decoder meet 600 MHz with their registered
outputs against the 250 ps unit budget as their worst paths. One row is of
older RTL: the small link manager run was made before its transmit retrain
output was added. The small build's parameters were given with
``UNIT_PARAMS``, for example ``UNIT_PARAMS="CXS_DATA_W 256 CXS_CNTL_W 14"``
for the egress. The flat
egress row was run by hand with the flow call of ``make synth-unit`` and
``SYNTH_HIERARCHICAL=0``, into its own folder, because no target runs a unit
flat. The flat and the hierarchical flow run different Yosys passes before
mapping, and on the former egress RTL their results on one path were 54.7 ps
apart (see below).

===================  =====  ==========================================  ========  ==========  ========  =======  ========  ======  =====
Module               Build  Target                                      Worst     Total        Cells    Flops    Area      Macros  Time
                                                                        slack     negative                       (um2)             (s)
                                                                        (ps)      (ps)
===================  =====  ==========================================  ========  ==========  ========  =======  ========  ======  =====
``snz_cxs_ingress``  Large  ``make synth-unit UNIT=snz_cxs_ingress``        91.9         0.0   178,530   20,122   22421.3       0    475
``snz_cxs_ingress``  Small  ``make synth-unit UNIT=snz_cxs_ingress``       107.4         0.0   149,920   15,425   18602.0       0    466
                            ``UNIT_PARAMS="CXS_DATA_W 256
                            CXS_CNTL_W 14 QUEUE_SLOTS 80"``
``snz_cxs_egress``   Large  ``make synth-unit UNIT=snz_cxs_egress``        143.2         0.0     4,476    1,200     780.0       0     88
                            (hierarchical)
``snz_cxs_egress``   Large  Flow of ``make synth-unit                      143.2         0.0     4,476    1,200     780.0       0     69
                            UNIT=snz_cxs_egress``, flat
                            (``SYNTH_HIERARCHICAL=0``)
``snz_cxs_egress``   Small  ``make synth-unit UNIT=snz_cxs_egress``        143.3         0.0     2,537      616     413.5       0     68
                            with the small parameters (hierarchical)
``snz_packer``       Large  ``make synth-unit UNIT=snz_packer              25.8         0.0   208,697   13,150   26008.1       0   1554
                            SNZ_STA_KINDS=0``
``snz_packer``       Small  ``make synth-unit UNIT=snz_packer``            141.9         0.0   114,332    8,527   14633.2       0    625
                            ``UNIT_PARAMS="NUM_PORTS 2
                            QUEUE_SLOTS 80" SNZ_STA_KINDS=0``
``snz_unpacker``     Large  ``make synth-unit UNIT=snz_unpacker``           92.1         0.0   646,178   72,361  193482.8      72   8691
``snz_unpacker``     Small  ``make synth-unit UNIT=snz_unpacker``          142.7         0.0   272,052   29,275   65275.3      20   2749
                            ``UNIT_PARAMS="NUM_PORTS 2 POOL_SLOTS
                            512 CXS_SLOTS 2"``
``snz_link_tx``      Large  ``make synth-unit UNIT=snz_link_tx``            41.6         0.0    50,020    8,472   30196.8       8    357
``snz_link_tx``      Small  ``make synth-unit UNIT=snz_link_tx``            44.7         0.0    50,048    8,472   20304.5       8    306
                            ``UNIT_PARAMS="RETRY_DEPTH 32"``
``snz_link_rx``      Large  ``make synth-unit UNIT=snz_link_rx``           147.9         0.0    43,400    8,531    7295.2       0    387
``snz_link_rx``      Small  ``make synth-unit UNIT=snz_link_rx``           148.3         0.0    43,723    8,549    7317.9       0    686
                            ``UNIT_PARAMS="RETRY_DEPTH 32"``
``snz_lane``         Large  ``make synth-unit UNIT=snz_lane``              128.0         0.0   247,833   40,736   35108.7       0   3118
``snz_lane``         Small  ``make synth-unit UNIT=snz_lane``              128.0         0.0    78,684   15,233   11469.5       0    519
                            ``UNIT_PARAMS="DATA_LANES 16
                            SPARE_LANES 1 BEATS 4"``
``snz_link_mgr``     Large  ``make synth-unit UNIT=snz_link_mgr``          122.3         0.0    13,547    2,088    1868.3       0     72
``snz_link_mgr``     Small  ``make synth-unit UNIT=snz_link_mgr``          122.9         0.0     9,101    1,556    1294.0       0    248
                            ``UNIT_PARAMS="NUM_PORTS 2 PHYS_LANES
                            17 SPARE_LANES 1 POOL_SLOTS 512 SMALL 1"``
``snz_fec_enc``      Both   ``make synth-unit UNIT=snz_fec_enc``           150.7         0.0    12,072    2,243    2041.0       0    150
``snz_fec_dec``      Large  ``make synth-unit UNIT=snz_fec_dec``           128.0         0.0    27,861    4,066    4139.4       0    185
                            ``UNIT_PARAMS="SMALL 0"``
``snz_fec_dec``      Small  ``make synth-unit UNIT=snz_fec_dec``           128.0         0.0    27,854    4,066    4116.4       0    215
                            ``UNIT_PARAMS="SMALL 1"``
``snz_link_tx_fec``  Large  ``make synth-unit UNIT=snz_link_tx_fec``        60.2         0.0    44,321    8,347   29857.9       8    146
                            ``UNIT_PARAMS="RETRY_DEPTH 256"``
``snz_link_tx_fec``  Small  ``make synth-unit UNIT=snz_link_tx_fec``        52.8         0.0    43,905    8,347   19921.3       8    143
                            ``UNIT_PARAMS="RETRY_DEPTH 64"``
``snz_link_rx_fec``  Large  ``make synth-unit UNIT=snz_link_rx_fec``        95.7         0.0    64,436   10,627   25996.8      58    279
                            ``UNIT_PARAMS="RETRY_DEPTH 256"``
``snz_link_rx_fec``  Small  ``make synth-unit UNIT=snz_link_rx_fec``       126.3         0.0    56,969   10,313   15705.8      29    176
                            ``UNIT_PARAMS="RETRY_DEPTH 64"``
``snz_packer``       Large  ``make synth-unit UNIT=snz_packer               9.3         0.0   182,322   12,585   22930.8       0   1559
                            UNIT_PARAMS="SLOT_LIMIT 13"
                            SNZ_STA_KINDS=0``
``snz_packer``       Small  ``make synth-unit UNIT=snz_packer``            150.7         0.0    99,093    8,244   12866.4       0    337
                            ``UNIT_PARAMS="NUM_PORTS 2
                            QUEUE_SLOTS 80 SLOT_LIMIT 13"
                            SNZ_STA_KINDS=0``
``snz_d2d_top``      Small  ``make synth-small``                           282.3         0.0   883,031  103,701  158654.6      28   2462
===================  =====  ==========================================  ========  ==========  ========  =======  ========  ======  =====

The full small build meets 600 MHz with the chip boundary budgets, and its
unit boundaries are timed as internal paths. Its worst path (282.3 ps) runs
from the registered flit valid of ingress port 1 (``in_valid_r``) to the slot
registers of its queue, and its worst input and output paths have 346.6 ps and
1033.4 ps. The run took 2,462 s, and Yosys peaked at 3.3 GB. It ran beside the
two ingress unit runs in its first 16 minutes and beside a two-core CI run in
its last 11 minutes. The 28 macros are ``fakeram7_64x256``: the retry buffer
and the two stream buffers of the unpacker.

The ingress meets the clock in both builds. In the large build its worst
path runs from the registered CXSCNTL through the decode to the queue's slot
registers (91.9 ps), and every output leaves from a register (101.1 ps
against the 250 ps unit budget). In the small build the worst path is the
registered queue count output (``o_q_count``, 107.4 ps against the same
budget), and register to register it has 278.2 ps. The queue of 112 slots in
flip-flops and its 28-slot view make up most of its 178,530 cells, and the
large build has four of them.

The unpacker meets the clock in the large build with 92.1 ps, from the
accepted flit input to the window valid registers of a stream buffer.
Register to register it has 251.6 ps, from the head end register to the
address of a bank macro. Its 72 macros are ``fakeram7_64x256``, 18 per stream
in two banks.

The lane unit meets the clock in both builds with 128.0 ps, on the
registered PRBS fail outputs (``o_rx_prbs_fail``) against the 250 ps unit
budget. The receiver decides the deskew capture from the registered flags of
the lanes, and every aligner registers the decision (``load_r``) before it
loads its delay registers a clock later, which delays neither the data nor
``o_rx_aligned`` (section 7.6.4). The decision arrives after the
68-lane reduction at 543.2 ps and reaches the 68 aligner registers through
one inverter in 233.5 ps, with 779.0 ps of slack. The hierarchical run maps
the receiver and each aligner separately and puts no buffer tree on the nets
between them, and the slowest of these nets is the shared lock check (fan-out
135). Register to register the unit has 365.6 ps, from the deskew state
through that net to the lock register of an aligner, and input to register
332.3 ps, from ``i_rx_mode`` on the same path. Timing took 29 of the
52 minutes of the run, and the short script described for the packer below
gave the same figures on the same netlist.

Two earlier forms of the lane unit failed in the large build. With the
capture decision driving the delay registers of all 68 lanes directly, one
net of fan-out 275 took 1.2 ns and the unit failed by 226.7 ps (total
-57,079.4 ps, 272 endpoints, 249,029 cells, 5024 s). Computing the capture a
clock ahead from the next-state flags of every lane, with a capture register
per aligner, removed that net but failed by 319.7 ps (total -21,773.1 ps, 69
endpoints, 248,602 cells), because the lane input words and the fail map then
passed through the lock logic and the 68-lane reduction in one clock.

The link manager meets every unit budget with its outputs registered. Its
worst path runs from the link enable register to the configuration output
(122.3 ps), register to register it has 854.6 ps and input to register
705.5 ps. Its worst path between the two clocks, from the held command to the
core copy of the register bridge, has 1,497.9 ps against the bound of section
11.3.3. The small-build run was made on older RTL, before the transmit
retrain output (``o_tx_retrain``) was added.

The transmit link layer meets the clock in both builds. ``o_local_nak_sent``
leaves from a register with 150.6 ps of slack against the 250 ps unit budget.
The worst path of each build is the listed exception from ``i_far`` through
the compares of the acknowledge to ``o_pay_ready``, with 41.6 ps (large) and
44.7 ps (small) of slack against its 667 ps budget. Register to register the
large build has 711.8 ps (far acknowledge to the retry buffer address) and
input to register 562.8 ps, and the small build 663.3 ps and 495.3 ps. The
eight macros are the retry buffer (``fakeram7_256x256`` in the large build,
``fakeram7_64x256`` in the small build).

Three other forms of the transmit link layer were synthesized in the large
build and not kept. Compares alone, with the exact NAK rule, gave 56.5 ps in
the large build but -15.9 ps in the small build. With the registered ready
terms added the large build gave 11.6 ps, and with the idle payload also
cleared in the header stage -9.8 ps. The form kept blocks the take on every
NAK, which removes two compares from the path (link layer chapter).

The FEC transmit link layer meets the clock in both builds, and its worst
paths are its two listed exceptions. In the large build the ready from
``i_far`` to ``o_pay_ready`` has 60.2 ps of slack against its 667 ps budget
and the NAK take from ``i_retrain`` to ``o_nak_take`` 86.3 ps against its
500 ps budget. In the small build the take from ``i_link_up`` has 52.8 ps and
the ready 63.7 ps. The covered bits leave the header register with at least
136.6 ps against the 250 ps unit budget. Register to register the large build has
427.8 ps and the small build 410.7 ps, both into the retry buffer macros,
and input to register 397.3 ps and 460.7 ps.

The previous form of the FEC transmit layer cleared the payload of an idle flit
behind the header register, as ``snz_link_tx`` does, and gave ``o_cover`` and
the encoder's ``i_cover`` a 350 ps budget. The data flag reached the AND
gates of the payload bits through three buffers, so the bits arrived 296.6 ps
after the edge, 46.6 ps past the 250 ps unit budget. That form had 51,519
cells in the large build, with 62.9 ps on the ready and 56.8 ps on the NAK
take, and 53,323 cells in the small build, with 10.5 ps on the ready and
19.0 ps on the take. The ready figure of the large build is from ``make
synth-ports`` on that run's database. The present form clears the payload
bits as the register loads, so the take drives their D inputs late in the
clock, and in the large build every path into a register keeps at least
397.3 ps. This removed the budget pair and 7,198 cells in the large build.
A form that loaded the header register at every tick instead of every sent
flit, to keep the link state off the load enables, gave -38.7 ps on the
ready in the small build and was not kept.

The receiving ends of the two budgets meet them. The FEC receive link layer
takes ``i_nak_take`` at 500 ps only into its NAK send queue, with 704.2 ps of
slack in the large build and 707.4 ps in the small build (``make
synth-ports UNIT=snz_link_rx_fec PORTS=i_nak_take`` after each run). The
packer with ``SLOT_LIMIT 13`` takes ``i_pay_ready`` at 667 ps into its skid
and output registers, with 693.1 ps of slack in the large build and
697.8 ps in the small build (``make synth-ports UNIT=snz_packer
PORTS=i_pay_ready``). The encoder now takes ``i_cover`` at the 250 ps unit
budget, with 983.7 ps of slack into its first stage.

The FEC receive link layer meets the clock in both builds. In the large build
its worst path runs from the expected number of the window (``expected_r``)
to the read enables of the 58 register-file macros of the receive replay
buffer, with 95.7 ps. In the small build its worst path is the registered
NAK output (``o_nak``) with 126.3 ps against the 250 ps unit budget, and it
has 452.6 ps register to register.

The egress meets the clock in both builds. Its worst paths are register
outputs against the 250 ps unit budget (``o_state`` with 143.2 ps in the large
build, ``o_quarantined`` with 143.3 ps in the small build). The listed
exception from the head inputs through the run decode to ``o_str_pop`` has
187.1 ps of slack against its 750 ps budget in the large build, in the
hierarchical and the flat run alike, from ``i_str_slots`` (a CXSPRCLTYPE bit
of slot 0). In the small build it has 244.2 ps from ``i_str_count``. Register
to register the egress has 888.3 ps (large) and 1040.7 ps (small). The two
large runs gave the same netlist, apart from the hierarchy attribute of the
top module, and so did the two small runs.

The former egress encoded the flit in the formation stage, so its run length
and send decision also gated the data and CXSCNTL into the stage register, and
its run was decoded as a chain over the slots. It met the exception by 47.8 ps
in the flat run and missed it by 6.9 ps in the hierarchical run (5,534 and
5,532 cells). In the hierarchical run the path had 12 cells, five of them
buffers. The present form registers the head slots as shown, gates and
encodes them in the output stage, decodes the run per slot and ORs the pop of
the run with the pop of dropped slots (section 7.5.2). Its pop path has 7
cells, and only the first, on the input, is a buffer. The pins and the pop
are the same as before in every clock.

The packer meets the clock in the large build with 25.8 ps. Its run leaves
out the worst path of each kind (``SNZ_STA_KINDS=0``), because those queries
do not finish in reasonable time on this netlist. The five worst paths start
at the queue view inputs (``i_q_avail``), which arrive 250 ps after the edge,
pass the run limit, the position network and the forfeit check of a port, and
end in the select flags of its deficit (``keep_level_r`` and its inverted
copy, 25.8 to 47.6 ps). The registered quantum of the deficit (section
7.2.3.4) added a thermometer per port and one 9-bit adder beside the deficit
subtraction, and the large run before it gave 55.5 ps with 204,166 cells.

The small-build packer meets the clock with the registered quantum. Its worst
path is the valid output ``o_pay_valid``, which leaves from a register with
141.9 ps against its 250 ps budget, as before the change. The run took 625 s
and 0.9 GB.

With the slot limit of FEC mode (``SLOT_LIMIT 13``) the packer meets the
clock in both builds. In the large build it has 9.3 ps, from the queue group
flags (``i_q_grp_valid``) through the selection to the select flags of a
port's deficit (``keep_level_n_r`` and ``keep_level_r``), the same kind of
path as the 25.8 ps of the run without the limit. Its five worst endpoints
lie between 9.3 ps and 15.8 ps. In the small build the worst path is the
registered payload output (``o_pay``) with 150.7 ps against the 250 ps unit
budget. Both runs leave out the worst path of each kind
(``SNZ_STA_KINDS=0``).

11.6 Full large build
=====================

``make synth`` synthesizes each distinct unit of the large build once, with
the flow call of ``make synth-unit`` and the unit's default parameters, which
are those of the large build. The four ingress and the four egress ports share
one netlist each. The units run in parallel, eight at a time. The top level
is then read with every unit as a black box (``SYNTH_BLACKBOXES``), which
gives the wiring between the units, each unit netlist is flattened into one
module with Yosys, and the linked netlist is loaded by the flow and timed at
the slow corner by ``syn/sta.tcl`` without the worst path of each kind. The
top level is timed with the chip boundary budgets of section 11.3.1, so the
unit boundaries are internal paths, and the nets between units have no
buffering beyond what each unit's own synthesis gave its ports.

The run of the present RTL gave the figures below. Its units were
synthesized six at a time (``SYN_JOBS=6``) on six cores of the 8-core
machine, whose other two cores carried a CI run, and the whole target took
2,112 s.

=======================  ==========================================================================
Figure                   Value
=======================  ==========================================================================
Worst setup slack        +91.9 ps
Total negative slack     0.0 ps, no failing endpoint
Cells                    1,942,030 and 80 macros (8 ``fakeram7_256x256``, 72 ``fakeram7_64x256``)
Flip-flops               230,645
Area                     386,804.4 um2
Five worst paths         +91.9 ps in each of the four ingress ports, and +95.1 ps in port 0, all
                         from the registered CXSCNTL (``in_cntl_r``) through the decode into the
                         slot registers of the slot queue (``o_slots``)
Timing run               223 s and 11.4 GB for loading, linking and timing the netlist
=======================  ==========================================================================

The five worst paths are those of the ingress unit run (section 11.5), four
times over. No path between units is among them.

The unit runs that made the netlists took the wall times and peak memory
below, measured by ``/usr/bin/time``. They ran side by side, so the unpacker
sets the wall time of the synthesis, and flattening the unit netlists took
a few minutes more before the timing run.

=====================  ==========  ===========
Unit                   Wall time   Peak memory
=====================  ==========  ===========
``snz_unpacker``       29:27       2.5 GB
``snz_packer``         20:24       1.2 GB
``snz_lane``           17:10       1.1 GB
``snz_cxs_ingress``    13:51       1.6 GB
``snz_link_tx``        4:29        0.5 GB
``snz_link_rx``        4:04        0.4 GB
``snz_link_mgr``       1:30        0.3 GB
``snz_cxs_egress``     0:29        0.3 GB
=====================  ==========  ===========

The figure leaves out three things. Each unit is mapped with its own ports
as the boundary, so no logic is optimized across units. The top-level nets
between units get no buffer tree, which placement would add. Paths through
the reset register ``rst_n_r`` and from ``i_presetn`` are not timed, as in
every run before placement, while the path from ``i_rst_n`` into
``rst_n_r`` is.

The linked timing run fails when an instance of the top level names a port
that its unit netlist lacks, or connects a net of another width to it
(``STA-0201`` and ``STA-0200`` in ``sta.log``). OpenSTA reports both as
warnings only and would otherwise time the build with those pins open.

The earlier form of the target synthesized ``snz_d2d_top`` as one
hierarchical design. Its last finished run, of the RTL before the registered
take, took 4 h 33 min and gave -756.5 ps in the take loop that the present
RTL breaks, with 1,784,728 cells. Its run of the later RTL was stopped by the
out-of-memory handler after 1 h 23 min.

11.6.1 Large FEC build
----------------------

``make synth-fec`` runs the steps of ``make synth`` on the large FEC build,
``snz_d2d_top`` with ``SMALL = 0`` and ``FEC = 1``, and writes into
``build/syn/large_fec/``, so the result of the released build is kept. It is
the same as ``make synth SYN_BUILD=large_fec``. The shell is read with the
FEC top parameters, and the linked netlist is timed as in section 11.6.

The FEC build has ten distinct units. ``snz_link_tx_fec`` and
``snz_link_rx_fec`` take the place of the CRC link layers, and the encoder and
decoder are added. A unit to which the top level gives other values than its
defaults is synthesized with the top level's values as top parameters, and it
keeps its module name, so its flattened netlist still matches the black box
instance once the parameters are stripped. The table below gives the
parameters of each unit run.

==========================  ========================================================
Parameters of the unit run  Units
==========================  ========================================================
Defaults                    ``snz_unpacker``, ``snz_lane``, ``snz_cxs_ingress``,
                            ``snz_cxs_egress``, ``snz_link_tx_fec``,
                            ``snz_link_rx_fec`` and ``snz_fec_dec``
``SLOT_LIMIT 13``           ``snz_packer``
``FEC 1``                   ``snz_link_mgr``
None                        ``snz_fec_enc``
==========================  ========================================================

The values are listed in ``syn/synth.mk`` and must follow the top level. A
unit run with other parameters than the top level's links without a message
as long as its ports keep their widths, which is the case for both
parameters in the table. The receive link layer's flit buffer is built of
``fakeregfile_128x64`` macros behind ``snz_ram_2p``, and the flow reads them
from the platform like the SRAM macros (section 11.2).

Like ``make synth``, the target maps every unit with its own ports as the
boundary, puts no buffer tree on the nets between units, leaves the reset
paths and the worst path of each kind untimed, and does not time the fast
corner.

The run of the present RTL met 600 MHz, with the figures below. Its units
were synthesized six at a time (``SYN_JOBS=6``) on six cores of the 8-core
machine, whose other two cores carried a CI run in the first 15 minutes, and
the whole target took 2,139 s. The source hash of ``summary.txt`` is that of
the ingress unit runs of section 11.5 and of ``make synth``.

=======================  ==========================================================================
Figure                   Value
=======================  ==========================================================================
Worst setup slack        +91.9 ps
Total negative slack     0.0 ps, no failing endpoint
Cells                    2,008,575 and 138 macros (8 ``fakeram7_256x256``, 72 ``fakeram7_64x256``,
                         58 ``fakeregfile_128x64``)
Flip-flops               242,115
Area                     412,975.0 um2
Five worst paths         +91.9 ps in each of the four ingress ports, and +95.1 ps in port 0, all
                         from the registered CXSCNTL (``in_cntl_r``) into the slot registers of
                         the slot queue (``o_slots``), as in the released build
Timing run               246 s and 11.8 GB for loading, linking and timing the netlist
=======================  ==========================================================================

The unit runs took the wall times and peak memory below.

=====================  ==========  ===========
Unit                   Wall time   Peak memory
=====================  ==========  ===========
``snz_unpacker``       29:43       2.5 GB
``snz_cxs_ingress``    15:02       1.6 GB
``snz_lane``           14:18       1.1 GB
``snz_packer``         11:40       1.1 GB
``snz_link_mgr``       4:57        0.5 GB
``snz_fec_dec``        3:42        0.4 GB
``snz_link_rx_fec``    3:38        0.5 GB
``snz_link_tx_fec``    3:21        0.5 GB
``snz_fec_enc``        1:21        0.3 GB
``snz_cxs_egress``     0:28        0.3 GB
=====================  ==========  ===========

Before the full run the target was checked in parts. Its shell was
synthesized, and the link steps were run on stand-in unit netlists that have
the ports of the units at the parameters of the table. All 16 unit instances
linked without a port message, and a stand-in with a missing port, a port of
another width or another module name failed the target.

11.7 Synthesis run time
=======================

Yosys spends its time on the large stream buffers. The unpacker (large) took
2 h 5 min in Yosys alone and the lane unit 47 minutes, on a loaded machine.
Two structures in ``snz_unpacker_stream`` had made the unpacker unfinishable,
and both were rewritten:

* The flop tail was written inside the loop over the incoming window with an
  index computed from the row number. Each of the 32 window slots became a
  shifter over the whole 8,896-bit tail, 32 of them per stream. The tail is
  now written through a decode of its row number per tail row, so each tail
  slot has a small multiplexer of the window slots that can land on it. The
  bank write data and the row taken over by the head use the same decode.
* The head window towards the egress was a select from the 32 head slots at
  the read pointer. It is now registered (section 7.4), with no change of
  function or latency.

Both targets synthesize hierarchically (``SYNTH_HIERARCHICAL=1``, section
11.1), which the stock flow offers, and ABC maps each large module alone. A
flat run of the unpacker had spent more than 17 minutes in ABC on 315,938
generic gates before it was stopped. The remaining size is inherent in the
buffers: each stream holds about 18,000 flip-flops (64 tail slots, 32 head
slots, a 32-slot window and the output window, at 136 bits a slot) with a
32-slot rotator and the row multiplexers in front of them.

The flow's timing script (``syn/sta.tcl``) is slow on the largest units,
because each worst-path query of a kind (register to register, input to
register and so on) searches the whole netlist again. It took 35 minutes on
the lane unit and was stopped after 17 minutes on the packer, where
``report_wns`` alone took 7 minutes on one thread. ``SNZ_STA_KINDS=0`` leaves
these queries out, and ``make synth`` always does.

11.8 Failing paths and not run
==============================

The packer no longer fails, after four restructurings of its selection. The
first run of the registered take failed by 256.7 ps from the current port,
which fanned out through a buffer chain of about 350 ps to the fresh flags of
every deficit and to the round-robin order of the position network, and the
take fanned out again to every deficit register. The fresh flags and the
order are now registered per port, and a deficit keeps only the take, the
fresh turn and the forfeit of a clock in small registers (-102.5 ps). Then
the slot count and run lengths of the selection stage were registered as the
one-hot and thermometer codes that the network forms and converted in the
crossbar stage, and the deficit's select flags and last take were split over
copies of their registers (-24.3 ps, on six bits of the binary take
register ``take_r`` from the queue view inputs). Last, the binary take and the
next group flag were formed both for a port that fills the flit and for one
that stops at its limit, from the stop count and 14 minus the position, and
the end-of-flit flag, which the network forms last, now chooses between them.
The conversion of the one-hot take to binary now runs beside the position
network instead of after it, and the large build meets the clock with 55.5 ps
(section 11.5).

The item below was not run, and no figure in this section stands for it.

* The fast corner (``BC``) before placement. Hold slack has no meaning
  before clock tree synthesis, and the layouts of section 11.9 report both
  corners.

11.9 Layout
===========

The units are laid out with the stock OpenROAD flow on ASAP7, from the same
configuration (``syn/config.mk``) and constraint file (``syn/constraint.sdc``)
as synthesis. Each layout runs synthesis, floorplan, placement, clock tree
synthesis, global and detailed routing and finishing, and is then timed at
the slow (``WC``) and the fast (``BC``) corner with the parasitics that
OpenRCX extracts from the routed layout. The layout target is not part of CI.

11.9.1 Running the layout
-------------------------

The target below is defined in ``syn/pnr.mk`` and runs ``syn/pnr.sh``.

===============================================  ==================================================
Target                                           Action
===============================================  ==================================================
``make pnr``                                     Lay out every row of the layout plan
                                                 (``syn/pnr_plan.txt``) in turn
``make pnr PNR_ONLY="<folder> ..."``             Lay out only the named rows of the plan, each with
                                                 its own parameters and flow settings
``make pnr UNIT=<module>``                       Lay out one module at its default parameters
``make pnr UNIT=<module> PNR_PARAMS="N V ..."``  Lay out one module with the given top parameters
===============================================  ==================================================

The variables below can be set on the command line or in the environment.

==================  ======================  ==========================================================
Variable            Default                 Use
==================  ======================  ==========================================================
``PNR_PARAMS``      empty                   Top parameters as name and value pairs
``PNR_TAG``         from ``PNR_PARAMS``     Suffix of the output folder name
``PNR_FLOW``        empty                   Flow settings of a ``UNIT`` run, as ``NAME=VALUE`` items
``PNR_ONLY``        empty                   Folder names of the plan rows to lay out
``NUM_CORES``       2                       Threads of the flow
``PNR_PLAN``        ``syn/pnr_plan.txt``    Layout plan
``FLOW_HOME``       ``/opt/orfs/flow``      OpenROAD flow scripts
==================  ======================  ==========================================================

A plan row or ``PNR_FLOW`` can end in flow settings, written as ``NAME=VALUE``
items and quoted where the value holds spaces (``MACRO_PLACE_HALO="5 5"``).
Each is given to the flow's ``make`` command, so it overrides
``syn/config.mk`` for that layout only. The item ``ROUTE_CORES=N`` is read by
``syn/pnr.sh`` instead. When N is below ``NUM_CORES``, the flow is run up to
global routing with ``NUM_CORES`` threads and then on with N threads, because
the memory of the detailed router grows with its thread count. The variables
that ``syn/pnr.sh`` sets itself, ``NUM_CORES`` among them, are refused in a
row. The settings of each layout are written to ``flow.txt`` in its folder.

Every layout is written to ``build/pnr/<module>`` or, with parameters,
``build/pnr/<module>_<tag>``, which is cleared at the start of the run. The
folder holds the flow's ``logs``, ``reports`` and ``results`` trees, the
flow output (``flow.log``), the parameters (``params.txt``), the flow
settings (``flow.txt``) and the wall time of the run (``runtime.txt``).
The flow runs at ``nice`` 5 with ``TMPDIR`` set to ``/tmp``.

After each layout ``scripts/check_pnr.py`` reads its reports and prints one
line, which starts with ``PASS`` or ``FAIL`` and gives the utilization, the
die size, the setup and hold worst and total negative slack at each corner,
the unrouted nets, the router DRC count and the run time. A layout fails on
any of the items below.

* Negative setup or hold slack, worst or total, at either corner.
* A port through which a path runs with no minimum or no maximum delay on it.
* An unrouted net, or a DRC violation left by the detailed router.
* A missing report, a missing or unparsed line of the sign-off report, or a
  router DRC report whose count differs from the router log.
* A worst setup slack in the flow's own final report that differs from the
  worse of the two corners.

``make pnr`` fails when any layout fails or when the flow stops.

11.9.2 Flow settings and constraints
------------------------------------

The settings below apply to layout only. Those of section 11.2 apply too,
including the utilization and placement density.

==========================  ==============================  ==============================================
Setting                     Value                           Reason
==========================  ==============================  ==============================================
``SYNTH_HIERARCHICAL``      1                               Same netlist as ``make synth-unit``
``HOLD_SLACK_MARGIN``       20 ps                           Repair leaves some hold slack for the change
                                                            from estimated to extracted parasitics
``POST_FINAL_REPORT_TCL``   ``syn/pnr_report.tcl``          Slack per corner, port delays and unrouted
                                                            nets after finishing
==========================  ==============================  ==============================================

The flow repairs setup and hold after clock tree synthesis and again after
global routing, each time at both corners of ``CORNERS``, so hold is repaired
at ``BC`` by the flow itself. Its final report gives the worst slack over
both corners only. ``syn/pnr_report.tcl`` therefore writes the setup and hold
worst and total negative slack of each corner to ``pnr_signoff.rpt``, with the
worst paths in ``pnr_setup.rpt`` and ``pnr_hold.rpt``.

In a unit run every port delay of section 11.3 is measured from the clock at
one register of the unit (``-reference_pin``, the first register clock pin by
name in each clock domain) instead of from the clock pin. The neighbouring
unit receives its clock with about the same insertion delay, so the delay of
the clock tree must not be charged to one side of the boundary. Measured from
the clock pin, the first egress layout still failed setup by 43.1 ps at a
register output (``o_quarantined``) after repair following clock tree
synthesis, and hold at 556 endpoints, the first-stage data registers among
them, where repair stopped at the flow's buffer limit with 54.7 ps still
missing.
Before the clock tree is built the reference pin has no delay, so synthesis
timing is unchanged. The top level keeps delays measured from its clock pins.

The link layers and the lane unit get their own flow settings in the plan,
given in the table below. They are chosen from the first receive layer run
(section 11.9.4) and from the flow's variable documentation. The lane unit and
the receive link layer have been laid out with them. The transmit link layer
ran with them up to detailed routing, which ran out of memory (section
11.9.4). The egress and the link manager keep the settings of their
passed layouts.

==================  ============================================  ==============================================
Unit                Flow settings                                 Reason
==================  ============================================  ==============================================
``snz_link_rx``     ``ROUTE_CORES=4``,                            Its router reached 17 GB with 5 threads, and
                    ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT=2``,     a gap beside every cell eases pin access,
                    ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT=1``      which dense datapath rows make hard
``snz_link_tx``     As ``snz_link_rx``, and                       More cells than the receive layer, and each
                    ``MACRO_PLACE_HALO="5 5"``                    macro has its 523 signal pins on one edge in
                                                                  M4, so placed cells are kept further away
``snz_lane``        ``ROUTE_CORES=5``,                            About a fifth fewer cells than the receive
                    ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT=1``,     layer, so one more router thread and less
                    ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT=1``      padding
``snz_fec_enc``     ``CORE_UTILIZATION=9``                        6,117 pins for 12,072 cells. At 40 % the die
                                                                  perimeter holds 2,996 pin positions and at
                                                                  10 % 5,972, so the flow stopped in pin
                                                                  placement both times
``snz_fec_dec``     ``ROUTE_CORES=4``                             Router memory, as for the receive layer
==================  ============================================  ==============================================

The padding is counted as cell area in global placement. At 40 % utilization
and an average cell of about 11 sites, 2 sites on each side give a density of
about 0.54, below the target of 0.60. The placer raises a target below the
padded density to that density and goes on. On ASAP7 the platform's
``fastroute.tcl`` fixes the global routing layer adjustment at 0.25 on M2 to
M7, so ``ROUTING_LAYER_ADJUSTMENT`` has no effect unless ``FASTROUTE_TCL`` is
replaced.

11.9.3 Layout plan
------------------

A unit of up to 40,000 cells is laid out whole. A larger unit is laid out at a
size reduced by its own top parameters (fewer lanes, ports or slots), never by
a change of RTL. The reduced size keeps every pipeline stage and every kind of
logic of the unit, at least two ports where the unit arbitrates between ports,
at least one spare lane and the SRAM macros where the unit has them, and it
must be a size that the parameter rules and assertions of the unit allow. It is
chosen between about 15,000 and 38,000 cells, to stay clear of the limit and
because routing time and memory grow with the cell count. Each layout is one
row of ``syn/pnr_plan.txt`` with the module, the tag of its folder, its
parameters and its flow settings.

The egress (4,476 cells) and the link manager (13,547 cells) are under the
limit and are laid out whole. The two link layers are laid out whole above it
(43,652 and 50,020 cells), because most of each is the 2048-bit flit datapath,
which no parameter reduces. Their only parameter, the retry depth, sets a
sequence constant in the receive layer and the depth of the 8 retry buffer
macros in the transmit layer, whose small build has 50,048 cells.

The table below gives the layout size of every unit. The cell counts of the
link manager, the receive link layer, the lane unit, the ingress and the
packer are from the synthesis step of the flow alone (below), and the
others are those of ``make synth-unit`` in section 11.5. The link manager
count is the same in both. The receive link layer count is of the present RTL
and differs from the 43,400 cells of section 11.5, whose run was not repeated.
The ingress count is of the small build. The packer count is of the present RTL,
where section 11.5 has 111,841 cells from the RTL before its last change.

=====================  ===========  ==============================  ===========  ==============================================
Unit                   Size         Parameters                      Cells        Reason
=====================  ===========  ==============================  ===========  ==============================================
``snz_cxs_egress``     Whole        Defaults (large)                4,476        Under 40,000 cells
``snz_link_mgr``       Whole        Defaults (large)                13,547       Under 40,000 cells
``snz_fec_enc``        Whole        Defaults                        12,072       Under 40,000 cells
``snz_fec_dec``        Whole        Defaults (large)                27,861       Under 40,000 cells
``snz_link_rx``        Whole        Defaults (large)                43,652       No parameter reduces the flit datapath
``snz_link_tx``        Whole        Defaults (large)                50,020 and   No parameter reduces the flit datapath
                                                                    8 macros
``snz_lane``           Reduced      ``DATA_LANES 2 SPARE_LANES 1    33,764       Fewer data lanes, each carrying more beats of
                                    BEATS 32``                                   the flit. Every lane keeps its aligner, deskew
                                                                                 FIFO and PRBS checker, and the shift-repair
                                                                                 maps, the deskew control and both beat
                                                                                 gearboxes remain
``snz_cxs_ingress``    Not planned  Smallest: ``CXS_DATA_W 256      149,920      The queue of at least 80 slots and its 28-slot
                                    CXS_CNTL_W 14 QUEUE_SLOTS 80``               view hold about 15,000 flip-flops at any size
``snz_packer``         Not planned  Smallest: ``NUM_PORTS 2         114,332      The crossbar and the run selection are sized
                                    QUEUE_SLOTS 80``                             by the 14 payload slots and the 28-slot queue
                                                                                 views, which no parameter changes
``snz_unpacker``       Not planned  Smallest: ``NUM_PORTS 2         272,052 and  Each stream keeps its 64-slot tail, head and
                                    POOL_SLOTS 512 CXS_SLOTS 2``    20 macros    window in flops, about 14,000 flip-flops
=====================  ===========  ==============================  ===========  ==============================================

The ingress, the packer and the unpacker are not laid out in this release.
Their smallest sizes are far above 40,000 cells, and no machine here can
route them whole, so their ``make synth-unit`` timing at the slow corner
(section 11.5) stands in for layout. Section 10.2 lists each of them among
the sign-off misses.

The lane unit carries a 2048-bit flit in ``BEATS`` beats over ``DATA_LANES``
lanes of 32 bits, so their product must be 64. ``BEATS`` must also be a power
of two no larger than the 32-clock marker period, because the beat is counted
in the low bits of the marker phase. With one spare lane, 4 data lanes over 16
beats gave 39,168 cells and 2 data lanes over 32 beats 33,825, and the smaller
is planned. The present RTL gives 33,764 cells at the planned size. The transmit side, which holds the flit and its remaining beats in
registers, has 17,674 of the 33,825 cells (17,158 with 4 lanes), and each
lane's aligner has about 2,760, so fewer lanes shrink only the part built per
lane. At this size the deskew capture is decided from 3 lanes instead of 68,
so the layout cannot show the fanout of the capture net that fails the large
build (section 11.5). The unit testbench (``dv/unit/lane``), run from a copy in
which these three parameters replace those of the build, passed seeds 1 to 3.

Before placement the reduced lane netlist meets 600 MHz at the slow corner with
128.0 ps, at the registered PRBS fail outputs against the 250 ps unit budget as
in the small build, and with 745.8 ps from register to register. It was timed
on the synthesized database by a short OpenROAD script like the one of
section 11.5, which calls ``report_worst_slack`` and ``report_tns``.

The cell count of a reduced size is the ``cells`` line of the top module's
total, counted with its submodules, in
``reports/asap7/<module>/base/synth_stat.txt`` after the synthesis step of the
flow has run with the settings of ``syn/pnr.sh``. It equals the instance count of the synthesized database that
``make synth-unit`` reports. The step is run from the repository root as below.

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk \
     DESIGN_NAME=snz_lane WORK_HOME=$PWD/build/<folder> SYNTH_HIERARCHICAL=1 \
     VERILOG_TOP_PARAMS="DATA_LANES 2 SPARE_LANES 1 BEATS 32" synth

The ingress, the packer and the unpacker have no size under 40,000 cells, and
the smallest size that each allows is its small build. The ingress queue must
be a multiple of 16 slots that covers the group scan of 76 slots, so 80 slots
is its smallest, and 256 bits is the narrowest CXSDATA width of the CXS
protocol. The packer's position network is built for 2 or 4 ports, and its
``QUEUE_SLOTS`` sets only the width of the queue counts. The unpacker has one
stream per port, its ``POOL_SLOTS`` sets only the depth of the bank macros, and
``CXS_SLOTS`` follows the CXS width. These units are not laid out, because a
size under the limit needs a parameter that reduces their flop queues and
buffers, which the RTL does not have.

11.9.4 Results
--------------

The layouts below were run one at a time. The egress ran with ``make pnr
UNIT=snz_cxs_egress NUM_CORES=4`` on six cores whose other two carried a CI
run. The lane unit and the receive link layer ran from their plan rows with
``NUM_CORES=8 make pnr PNR_ONLY=<folder>`` on an 8-core machine. That
machine carried unit testbench builds at two jobs in the first 25 minutes of
the lane run, and testbench builds and mutant runs at three jobs and
Rumur model checks at four threads for most of the receive layer run, so the
run times are only a rough guide. Slack is from the final timing after finishing, with
parasitics extracted from the routed layout. Every slack is in picoseconds,
given as worst and total negative slack.

======================  =====  =============  ===========  ===========  ============  ===========  ========  ===  =====
Unit                    Util.  Die            WC setup     WC hold      BC setup      BC hold      Unrouted  DRC  Time
                        (%)    (um)                                                                nets           (min)
======================  =====  =============  ===========  ===========  ============  ===========  ========  ===  =====
``snz_cxs_egress``      45.1   46.2 x 46.2    +91.8 / 0.0  +77.9 / 0.0  +177.9 / 0.0  +27.2 / 0.0  0         0    17
``snz_link_mgr``        41.8   70.2 x 70.2    +66.6 / 0.0  +58.0 / 0.0  +165.6 / 0.0  +26.0 / 0.0  0         0    58
``snz_lane`` (reduced)  43.5   115.8 x 115.8  +92.5 / 0.0  +71.6 / 0.0  +174.6 / 0.0  +20.9 / 0.0  0         0    110
``snz_link_rx``         42.6   137.3 x 137.3  +98.9 / 0.0  +75.2 / 0.0  +175.9 / 0.0  +22.4 / 0.0  0         0    69
``snz_fec_enc``         11.8   152.6 x 152.6  +21.9 / 0.0  +64.3 / 0.0  +141.5 / 0.0  +26.4 / 0.0  0         0    77
``snz_fec_dec``         43.2   103.7 x 103.7  +72.2 / 0.0  +70.9 / 0.0  +163.2 / 0.0  +21.2 / 0.0  0         0    48
======================  =====  =============  ===========  ===========  ============  ===========  ========  ===  =====

The FEC encoder and decoder layouts ran one at a time with ``NUM_CORES=5``
on the 8-core machine, beside testbench builds, unit synthesis runs and a CI
run held to two cores. The decoder ran with ``make pnr UNIT=snz_fec_dec``,
which does not read its plan row, so its router had five threads instead of
four. It peaked at 11.7 GB in detailed routing. The encoder ran from its plan
row with ``make pnr PNR_ONLY=snz_fec_enc``, and its router peaked at 14.3 GB.
The encoder's low utilization is set by its pins (section 11.9.2), and its
worst setup path at ``WC`` has +21.9 ps. Both layouts are of the present RTL of
the two units.

The egress layout of the present RTL (4,476 cells) passes every check of
section 11.9.1. Its worst setup path is the registered state output
``o_state`` (+91.8 ps at ``WC``), and its worst hold path is a registered
CXS data output at ``BC`` (+27.2 ps). Detailed routing took 9 of the 17
minutes and left 831 violations after its first pass and none after its
last, and the run peaked at 3.1 GB. Utilization is the cell area over the
core area after finishing, against 40 % at the floorplan. The layout of the
former egress RTL (5,534 cells) had also passed, with +50.5 ps setup on the
pop exception from ``i_str_slots`` to ``o_str_pop`` and +23.1 ps hold.

The link manager layout of the present RTL (13,547 cells) passes every check
of section 11.9.1. It ran from its plan row with ``NUM_CORES=5 make pnr
PNR_ONLY=snz_link_mgr``, beside testbench builds at two jobs and a unit
synthesis run. Its worst setup path is a registered receive fail map output
(``o_rx_fail_map``, +66.6 ps at ``WC``), and its worst hold path a registered
pool size output (``o_far_pool``, +26.0 ps at ``BC``). The paths between the
two clocks have +1,475.6 ps or more against their bound (section 11.3.3), the
worst from the held command address to its core copy. Detailed routing took
44 of the 58 minutes and left 3,552 violations after its first pass, then
461, 279 and 9, and none after its last. The run peaked at 6.0 GB. Earlier
layouts of older RTL, before the restart on a HELLO echo and with the two
clocks declared asynchronous, had also passed (+62.3 ps setup and +26.4 ps
hold).

The lane layout at its reduced size passes every check of section 11.9.1 in
its second attempt, with the settings of its plan row (section 11.9.2). Its
worst setup and hold paths are both registered receive flit outputs
(``o_rx_flit``), +92.5 ps at ``WC`` and +20.9 ps at ``BC``. Detailed routing
ran 65 of the 110 minutes with 5 threads and left 8,622 violations after its
first pass, then 1,016, 481, 23, 1 and 1, and none after its last. The run
peaked at 13.6 GB, in detailed routing. The first attempt, with
``NUM_CORES=3``, was held before detailed routing while the router of the
receive link layer ran.

The receive link layer, laid out whole (43,652 cells after the flow's
synthesis step, 46,665 instances after finishing), was run on the RTL as it
stood before its Verible formatting, which changed only whitespace and line
breaks (section 12.6.1). It passes every check of
section 11.9.1 in its second attempt, with the settings of its plan row
(section 11.9.2). Its worst setup and hold paths are both registered
outputs of the accepted payload to the unpacker (``o_acc``), +98.9 ps at
``WC`` and +22.4 ps at ``BC``.
Detailed routing ran 43 of the 69 minutes with 4 threads and left 7,127
violations after its first pass, then 587, 194 and 1, and none after its
last. The run peaked at 16.4 GiB (``/usr/bin/time -v``), in detailed
routing. The first attempt, with 5 router threads and no cell padding, was
stopped in its second routing pass at 17 GB, with 2,406 violations left.

The units below have not been laid out to the end.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - State
   * - ``snz_link_tx``
     - Not routed. Three runs, none finished (below)
   * - ``snz_cxs_ingress``
     - Not laid out in this release. Its ``make synth-unit`` timing stands in
       (section 11.9.3)
   * - ``snz_packer``
     - Not laid out in this release. Its ``make synth-unit`` timing stands in
       (section 11.9.3)
   * - ``snz_unpacker``
     - Not laid out in this release. Its ``make synth-unit`` timing stands in
       (section 11.9.3)

The transmit link layer has not been routed. Its first run was stopped
during placement to free memory. The second ran from its plan row with
``NUM_CORES=8 make pnr PNR_ONLY=snz_link_tx``, with no other build on the
machine after its first minute. Synthesis gave 50,028 cells and 8 macros,
and placement, clock tree synthesis and global routing finished in about 28
minutes with no global routing overflow, at 41 % utilization. After the
repair that follows global routing, the estimated worst setup slack at
``WC`` was -18.6 ps, from the input ``i_pay`` to a data input of a retry
buffer macro. Detailed routing with 4 threads then grew to 23.3 GB at 20
percent of its first pass, with no violation reported so far, and the
kernel stopped it for lack of memory after 6 minutes (24.3 GB peak). A third
run went on from the saved global routing with 2 router threads. Its memory
grew at the same rate, about 2.3 GB a minute, to 23.0 GB at 20 percent of
the first pass, and it was stopped there after 12 minutes, before the
machine ran out of memory. The router's memory on this unit therefore does
not follow its thread count, unlike the receive layer's, and the unit cannot
be routed whole on a machine of 24 GB with these settings. An intermediate
report of the global router, before it removed its overflow, put all 59 of
its overflows on one group of nets, bits 252 to 255 of the retry buffer read
data and two payload input bits. No layout figure exists for this unit, and
section 10.2 lists the miss.

``make pnr`` without ``UNIT`` has not been run through the whole plan. The
sign-off check was also run on copies of the egress reports with a hold
violation, a deleted slack line, an unparsed line, unrouted nets, a DRC
count that differs from the router log, a missing final report and a worst
slack that differs from the corners, and it failed on each. The port check
was run on the egress floorplan with one minimum input delay and one maximum
output delay removed, and it counted both.

The passing of flow settings from a plan row was run on the flow's own
``gcd`` example, with the configuration and sign-off report of this project,
``NUM_CORES=2`` and the row settings ``ROUTE_CORES=1``,
``CORE_UTILIZATION=35``, padding of 2 and 1 sites and a changed
``GLOBAL_ROUTE_ARGS``. The steps up to global routing ran with 2 threads and
detailed routing, fill and the final report with 1. The floorplan, global
placement and global routing logs show the row's values, and the layout
passed the sign-off check.

