# Snezka-D2D

Snezka-D2D is a die-to-die adapter that carries AMBA CXS streams between two
dies over a parallel PHY. Packets are packed into 256-byte flits with a
CRC-32 and go-back-N replay, striped over the lanes, and returned to the CXS
egress port of their stream on the far die.

```
                 +--------------------------- snz_d2d_top ---------------------------+
    CXS in  ---->| cxs_ingress[p] -> packer -> link_tx ----------------> lane tx    |----> lanes
                 |                     ^ credits    ^ ack, freed counts              |
    CXS out <----| cxs_egress[p]  <- unpacker <- link_rx <-------------- lane rx    |<---- lanes
                 |                                                                  |
                 |  link_mgr: sideband, training, credit init, registers, interrupt |<---> sideband, APB
                 +------------------------------------------------------------------+
```

## Release

This is release 1.0, whose number the `release_major` and `release_minor`
fields of the BUILD register carry. It has both builds end to end on a clean
link, replay under flit errors, training, deskew, spare repair and retrain
under traffic, and parity, error containment and the registers. No test of
`make test` fails, and the known-issues list (section 10 of the datasheet)
holds no data corruption or hang.

Every sign-off step has passed or has had its second attempt, and the misses
are listed in section 10.2 of the datasheet. The egress, the link manager,
the receive link layer and the reduced lane unit met sign-off in layouts of
their present RTL. The transmit link layer could not be routed, because its
detailed router needed more than the machine's 24 GB in two runs. The
ingress, packer and unpacker are not laid out in this release, because no
size of theirs is under 40,000 cells. For these four units the `make
synth-unit` timing stands in. Both builds meet 600 MHz in synthesis. The
netlist of the small-build synthesis of the present RTL passes its
gate-level test and reset check, and the large-build netlist has not been
simulated. The link manager layout, the ingress and link manager unit runs,
and the syntheses of both builds and of the large FEC build are of the
present RTL, and the other unit layouts are of RTL whose synthesized source
is unchanged since. Some of the older runs were made on the RTL before its
Verible formatting, which changed whitespace and line breaks only (section
12.6.1 of the datasheet).

FEC mode, a link layer with Reed-Solomon correction and selective replay for
longer reach, is built into either build by the top parameter `FEC` (section
13 of the datasheet). A build with `FEC = 0`, the default, is the released
adapter. Yosys gives both such builds the same cell count per cell type as
the released RTL, which is a structural comparison and not a formal
equivalence proof. The testbench runs FEC mode in `large_fec` and
`small_fec`, with FEC on both dies, and in `large_mix` and `small_mix`, with
FEC on die A against a `FEC = 0` die B. `make top-large_fec`, `make
top-small_fec`, `make top-large_mix` and `make top-small_mix` run their
top-level tests, which `make test` includes, and they pass. The FEC units
and the whole large FEC build meet 600 MHz in synthesis, and the encoder and
decoder have passed layout. The FEC link layers have no layout yet (section
10.3 of the datasheet).

## Builds

| Build     | Streams | CXS data | Lanes   | Clocks per flit | Payload slots | Retry buffer | Receive replay buffer | Receive pool per stream |
|-----------|---------|----------|---------|-----------------|---------------|--------------|-----------------------|-------------------------|
| Large     | 4       | 512 bits | 64 + 4  | 1               | 14            | 128 flits    | none                  | 1024 slots              |
| Small     | 2       | 256 bits | 16 + 1  | 4               | 14            | 32 flits     | none                  | 512 slots               |
| Large FEC | 4       | 512 bits | 64 + 4  | 1               | 13            | 256 flits    | 256 flits             | 1024 slots              |
| Small FEC | 2       | 256 bits | 16 + 1  | 4               | 13            | 64 flits     | 64 flits              | 512 slots               |

The top level is `snz_d2d_top`. Its parameter `SMALL` selects the build, and
`FEC` (default 0) adds FEC mode. One clock (`i_clk`, 600 MHz target) runs
the CXS ports, the adapter and the PHY lane interface, and the APB4 port has
its own clock.

## Features

- CXS ingress and egress ports with credits, the activation handshake,
  explicit credit return, CXSDEACTHINT, odd byte parity and CXSCNTL
  placement checks.
- Deficit-weighted round-robin packing of 16-byte slots into 14 payload
  slots per flit, with groups kept together and remote slot credits.
- Sequence numbers, a retry buffer in one-port SRAM, CRC-32 in three
  pipeline stages, and go-back-N replay on NAK or timeout.
- Per-stream receive buffers in banked one-port SRAM.
- Lane striping, word alignment, deskew of up to 8 clocks and shift repair
  with spare lanes.
- A link manager with sideband messages, training, retrain and credit
  initialization, APB4 registers and a level interrupt.
- Link health on an idle or busy link: a run of CRC-bad flits, idle flits
  included, at a register threshold starts a retrain, which maps failing
  lanes to spares or takes the link down.
- FEC mode (`FEC = 1`): Reed-Solomon RS(64,62) over GF(2^8) in four
  interleaved codewords per flit, each corrected in one byte, selective
  replay of lost flits with sequence numbers modulo 512 and a receive replay
  buffer in two-port register-file macros, a correction score per lane that
  retrains on a dead lane, and a mode check in the sideband handshake.

## Repository

| Folder | Content |
|--------|---------|
| `rtl/` | RTL, one folder per unit, file list `rtl/snz_d2d.f` |
| `dv/`  | Top-level testbench (`dv/tb`), tests (`dv/tests`), unit testbenches (`dv/unit`), protocol models (`dv/model`), mutant table (`dv/mutants`) |
| `doc/` | Datasheet in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Synthesis and timing setup for the OpenROAD flow on ASAP7 |
| `include/` | C register header |

## Running

The test command is `make test`. CI runs `.ci/run`, which calls the first
five targets below. Every target runs `JOBS` jobs at a time, by default
one per core (`make test JOBS=2`).

| Target | Function |
|--------|----------|
| `make lint` | Verible format check of every RTL file with `rtl/lint/verible_format.flags`, then Verilator `-Wall` and slang on both builds and both FEC builds (`lint-large_fec`, `lint-small_fec`), waivers in `rtl/lint/waivers.vlt` |
| `make elab` | Yosys elaboration of both builds and both FEC builds (`elab-large_fec`, `elab-small_fec`), module by module: no latch, no multiple or missing driver, no loop; Verilator finds loops across modules |
| `make test` | Unit tests, the testbench self-test and top-level tests of the six testbench builds (`large`, `small`, `large_fec`, `small_fec`, `large_mix`, `small_mix`), with the summary line |
| `make mutants` | The mutant table, each fault on a copy against its test |
| `make formal` | SymbiYosys proofs of the credit, window, order and buffer invariants |
| `make formal-planted` | The FEC receive window proof against planted faults, each on a copy of the RTL |
| `make coverage` | Every test of `make test` on instrumented builds in `build/coverage`, then `make coverage-report`: RTL line and branch figures and the cover points, exclusions in `dv/coverage/exclusions.txt`. CI runs its tests instrumented and calls `make coverage-report COV_DIR=build` |
| `make regress` | Every top-level test with seeds 1 to 10 on both builds |
| `make top-<build>` | The top-level tests of one testbench build, for example `make top-large_fec` |
| `make model` | Rumur runs of the three protocol models and their planted faults |
| `make synth-unit UNIT=<module>` | One unit through synthesis and slow-corner timing on ASAP7 |
| `make synth` | The large build through synthesis and timing |
| `make synth-fec` | The large FEC build (`SMALL 0`, `FEC 1`) through synthesis and timing as `make synth` does, into `build/syn/large_fec` |
| `make pnr` | Layout of the units in `syn/pnr_plan.txt` (or one with `UNIT=<module>`) through routing, checked at the slow and fast corners |
| `make synth-small` | The small build through synthesis and timing, into `build/syn/snz_d2d_top_small` |
| `make gate` | The netlist of `make synth-small`, checked to be the netlist of the flow's database: top-level test `gate_smoke` in Verilator, compiled in blocks, and reset from unknown state in Icarus Verilog 13 |

Verilator 5.052, slang, Yosys with `read_slang`, Verible's
`verible-verilog-format`, SymbiYosys for the proofs, Rumur for the models,
the OpenROAD flow for synthesis, and zlib are required.

## Measured results

The results below were measured by the make target named in each row.
Section 10 of the datasheet lists what is not yet met or not yet built.

| Figure | Required | Large | Small | Measured by |
|--------|----------|-------|-------|-------------|
| Goodput, every port saturated with 64-byte packets | at least 87 % of raw lane bandwidth | 87.50 % | 87.50 % | `make test` (top test `target1`) |
| Payload-slot bytes carrying packet bytes, lengths 4 to 512 bytes | at least 95 % | 97.78 %, 97.74 % | 97.61 %, 97.58 % | `make test` (top test `target1`) |
| Goodput at a flit error rate of 1e-3, as a share of the error-free figure | at least 80 % | 87.88 %, 84.46 % | 97.70 %, 96.62 % | `make test` (top test `target2`) |
| CXS ingress to lane output, idle link | at most 10 clocks | 10 | not specified | `make test` (top test `target3`) |
| Lane input to CXS egress, idle link | at most 12 clocks | 11 | not specified | `make test` (top test `target3`) |
| Clock of every unit, before placement, slow corner | 600 MHz | met by all eight units | met by all eight units | `make synth-unit UNIT=<module>` (table below) |
| Clock of the whole build, before placement, slow corner | 600 MHz | +91.9 ps, units linked (section 11.6) | +282.3 ps (section 11.5) | `make synth`, `make synth-small` |
| Layout: every net routed, no DRC violation, no negative setup or hold slack at the slow and fast corners | every unit, whole or reduced | the egress, the link manager, the receive link layer and the reduced lane unit passed on their present RTL; transmit link layer not routed, its router over 24 GB (section 10.2); ingress, packer and unpacker not laid out in this release | | `make pnr` |
| Gate-level netlist: one top-level test | passes | not simulated | `gate_smoke` seed 1 passed, 76,364 checks, on the netlist of `make synth-small` of the present RTL | `make gate-test` |
| Gate-level netlist started from X: control outputs known after reset | every control output | not simulated | 8,704 checks, none unknown, on the netlist of `make synth-small` of the present RTL | `make gate-reset` |
| RTL lines and branches covered, cover point bins hit | 90 %, 90 %, every bin | 98.5 %, 98.7 %, 148 of 148, all builds merged, FEC builds included | merged with the large build | `.ci/run` (`make coverage-report COV_DIR=build`) |
| Proofs of the credit, window, order and buffer invariants | pass | 12 of 12 (7 unbounded, 3 bounded, 2 cover runs) | | `make formal` |
| Deliberate one-line RTL faults caught | 30, at most two waived | 44 of 47 caught, 1 equivalent, 2 waived | | `make mutants` |
| Protocol model checks and planted protocol faults caught | pass, every fault | 7,520, 8,278,012 and 3,611,750 states, 27 of 27 faults | | `make model` |
| CI run time | about half an hour on eight cores, well inside 120 minutes on two | eight cores: 1,394 s; two cores: 5,940 s, inside the limit but not well inside it (section 10.2) | | `.ci/run` |
| Top-level runs with seeds 1 to 10: made, passed, failed | every run passes | 810, 810, 0 | 800, 800, 0 | `make regress` |

The two directions of the link are measured separately, and the figures
with two values give both. All figures use an acknowledgment round trip of
128 clocks. The regression ran every top-level test with seeds 1 to 10 in
both builds on the RTL before its Verible formatting and before FEC mode was
added (section 12.3.5 of the datasheet).

The targets of FEC mode (section 13.12 of the datasheet) were measured on
the present RTL by the make targets named below. The error-free window of
F2 and F3 is measured in the same run, and it carried 81.25 % in every run.

| Figure | Required | Large FEC | Small FEC | Measured by |
|--------|----------|-----------|-----------|-------------|
| F1 Goodput, every port saturated with 64-byte packets, no errors | at least 80.5 % of raw lane bandwidth | 81.25 %, 81.25 % | 81.25 %, 81.25 % | `make top-large_fec`, `make top-small_fec` (top test `fec_f1`) |
| F2 Goodput with random bit errors at 1e-5 per bit on every lane, as a share of the error-free figure, nothing lost | at least 95 % | 99.54 %, 99.54 % | 99.67 %, 99.75 % | `make top-large_fec`, `make top-small_fec` (top test `fec_f2`) |
| F3 Goodput at a flit error rate of 1e-3, as a share of the error-free figure, nothing lost | at least 80 % | 98.37 %, 98.03 % | 98.81 %, 97.39 % | `make top-large_fec`, `make top-small_fec` (top test `fec_f3`) |
| F3 Data flits replayed per bad data flit | at most 1.5 | 1.000, 0.977 | 1.000, 1.040 | `make top-large_fec`, `make top-small_fec` (top test `fec_f3`) |
| F4 CXS ingress to lane output, idle link | at most 12 clocks | 11 | not specified | `make top-large_fec` (top test `fec_f4`) |
| F4 Lane input to CXS egress, idle link | at most 15 clocks | 14 | not specified | `make top-large_fec` (top test `fec_f4`) |
| Top-level runs of the FEC builds in CI: made, passed, failed | every run passes | 37, 37, 0 (`large_fec`) and 1, 1, 0 (`large_mix`) | 34, 34, 0 (`small_fec`) and 1, 1, 0 (`small_mix`) | `.ci/run` (`make top-large_fec`, `make top-small_fec`, `make top-large_mix`, `make top-small_mix`) |
| Clock of every FEC unit, before placement, slow corner | 600 MHz | met by the encoder (+150.7 ps), the decoder (+128.0 ps), the link layers (+60.2 ps, +95.7 ps) and the packer with 13 slots (+9.3 ps) | met by the decoder, the link layers (+52.8 ps, +126.3 ps) and the packer (+150.7 ps) | `make synth-unit UNIT=<module> UNIT_PARAMS=...` (section 11.5) |
| Clock of the whole large FEC build, before placement, slow corner | 600 MHz | +91.9 ps, units linked, 2,008,575 cells and 138 macros (section 11.6.1) | | `make synth-fec` |
| Layout of the FEC encoder and decoder, whole: every net routed, no DRC violation, no negative setup or hold slack at both corners | passes | encoder passed (+21.9 ps setup at the slow corner, +26.4 ps hold at the fast corner), decoder passed (+72.2 ps, +21.2 ps) | | `make pnr` |
| Layout of the FEC link layers | passes | not yet run (section 10.3) | | `make pnr` |

Synthesis and timing are run before placement at the slow corner. Each unit
output must leave from a register, which the unit runs check with a 250 ps
budget at every port between units, and two listed exceptions have their own
budgets, with a third between the link layers of FEC mode. The figures below come from `make synth-unit UNIT=<module>` (large
build unless named) and `make synth-small`.

| Design | Worst slack at 600 MHz | Cells | Macros |
|--------|------------------------|-------|--------|
| `snz_cxs_ingress` (one of four) | +91.9 ps | 178,530 | 0 |
| `snz_cxs_egress` (one of four) | +143.2 ps, hierarchical and flat alike, +187.1 ps on the listed pop exception | 4,476 | 0 |
| `snz_packer` | +25.8 ps, +141.9 ps (small), both with `SNZ_STA_KINDS=0` | 208,697 | 0 |
| `snz_unpacker` | +92.1 ps | 646,178 | 72 |
| `snz_link_tx` | +41.6 ps | 50,020 | 8 |
| `snz_link_rx` | +147.9 ps | 43,400 | 0 |
| `snz_lane` | +128.0 ps (large), +128.0 ps (small) | 247,833 | 0 |
| `snz_link_mgr` | +122.3 ps | 13,547 | 0 |
| Whole large build (`make synth`, units linked) | +91.9 ps | 1,942,030 | 80 |
| Whole small build (`make synth-small`) | +282.3 ps | 883,031 | 28 |

`make synth` synthesizes each distinct unit of the large build once, eight
at a time, links the unit netlists under the top level and times the whole
build at the slow corner. The run of the present RTL met 600 MHz with
+91.9 ps and no failing endpoint, 1,942,030 cells, 230,645 flip-flops,
80 macros and 386,804 um2. Its five worst paths are the ingress decode of the
unit run, one in each port. The longest unit, the unpacker, took 29 minutes
and 2.5 GB, and the timing of the linked netlist 4 minutes and 11.4 GB. No
logic is optimized across units, and the nets between units have no buffer
tree before placement. Section 11 of the datasheet gives every run and the
small-build unit figures.

`make pnr` lays out a unit whole where it has up to 40,000 cells, and
otherwise at a size reduced by its own parameters. The egress (4,476 cells)
and the link manager (13,547 cells) are laid out whole. The receive and
transmit link layers (43,652 and 50,020 cells) are laid out whole because no
parameter reduces their flit datapath. The lane unit is laid out with 2 data
lanes and 1 spare carrying each flit in 32 beats (`DATA_LANES 2
SPARE_LANES 1 BEATS 32`, 33,764 cells), which keeps every lane's aligner,
deskew FIFO and PRBS checker, the repair maps, the deskew control and both
gearboxes. The ingress, packer and unpacker have no layout, because the
smallest sizes their parameters allow, their small builds, have 149,920,
114,332 and 272,052 cells. The egress, the link manager, the receive link
layer and the reduced lane unit have been laid out, each with every net
routed, no router DRC violation and positive setup and hold slack at both
corners at 600 MHz (egress +91.8 ps setup at the slow corner and +27.2 ps
hold at the fast corner, link manager +66.6 ps and +26.0 ps, receive link
layer +98.9 ps and +22.4 ps, lane unit +92.5 ps and +20.9 ps). The lane
layout took 110 minutes with 8 threads (5 in detailed routing) and peaked at
13.6 GB, the receive link layer 69 minutes (4 threads in detailed routing)
and 16.4 GiB, and the link manager layout 58 minutes and 6.0 GB. The
transmit link layer reached detailed routing, whose memory grew past 23 GB
at 20 percent of its first pass with 4 threads and again with 2, so it has
no layout. Section 11.9 of the datasheet gives the plan and every result.

The ingress, packer and unpacker are not laid out in this release. No
parameter set brings them under 40,000 cells, and no machine here can route
them whole, so their `make synth-unit` timing stands in for layout and is
listed among the sign-off misses.

The gate-level checks use the netlist of `make synth-small` of the present
RTL (883,031 cells and 28 macros), which `make gate-netlist` checks against
the netlist of the flow's database. `make gate-test` runs the top-level test
`gate_smoke` with seed 1 on both adapters as netlists in Verilator 5.052:
the link comes up and every stream of both dies carries three checked
packets, with the scoreboard and the flit CRC check on. It passed with
76,364 checks, the same log as the RTL run, after a build of 1,720 s and a
run of 37 s. `make gate-reset` starts the netlist from X in Icarus Verilog
13 and passed its 8,704 output checks in a run of 335 s. The large-build
netlist has not been simulated (section 12.9 of the datasheet).

`make mutants` applies the 47 deliberate one-line faults of
`dv/mutants/mutants.tsv` to copies of the RTL: 44 are caught by the test
named in the table, one is proved equivalent, and two are waived with their
reasons in `dv/mutants/waived.txt`. Rows M34 to M49 are drawn over the FEC
lines (section 12.6.3 of the datasheet).

`.ci/run` runs its tests on instrumented builds and reports coverage from
them. The top-level testbench is compiled with generated functions split at
1,000 statements and its start-up code unoptimized, which took the large
build's compile from 2,573 s to 610 s of CPU time. Mutants start from the
product's own builds and compile only what their change touches. In a fresh
clone with an empty home folder, the run of this tree took 1,394 s on eight
cores (1,219 s for lint, elaboration, tests and proofs), passing. A run of
this tree restricted to two cores with `taskset` passed in 5,940 s (5,061 s
for lint, elaboration, tests and proofs), inside CI's limit of 120 minutes
but not well inside it (section 12.6 of the datasheet). Both runs were made
before the documentation took their figures and those of the synthesis and
gate-level runs.
