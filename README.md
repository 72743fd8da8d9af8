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

## Builds

| Build | Streams | CXS data | Lanes   | Clocks per flit | Retry buffer | Receive pool per stream |
|-------|---------|----------|---------|-----------------|--------------|-------------------------|
| Large | 4       | 512 bits | 64 + 4  | 1               | 128 flits    | 1024 slots              |
| Small | 2       | 256 bits | 16 + 1  | 4               | 32 flits     | 512 slots               |

The top level is `snz_d2d_top`, and its parameter `SMALL` selects the build.
One clock (`i_clk`, 600 MHz target) runs the CXS ports, the adapter and the
PHY lane interface, and the APB4 port has its own clock.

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
- A link manager with sideband messages, training and credit
  initialization, and APB4 registers.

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
four targets below. Every target runs `JOBS` jobs at a time, by default
one per core (`make test JOBS=2`).

| Target | Function |
|--------|----------|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/waivers.vlt` |
| `make elab` | Yosys elaboration of both builds, module by module: no latch, no multiple or missing driver, no loop; Verilator finds loops across modules |
| `make test` | Unit and top-level tests of both builds, with the summary line |
| `make mutants` | The mutant table, each fault on a copy against its test |
| `make coverage` | Every test of `make test` on instrumented builds: RTL line and branch figures and the cover points, exclusions in `dv/coverage/exclusions.txt` |
| `make regress` | Every top-level test with seeds 1 to 10 on both builds |
| `make model` | Rumur runs of the two protocol models |
| `make synth-unit UNIT=<module>` | One unit through synthesis and slow-corner timing on ASAP7 |
| `make synth` | The large build through synthesis and timing |

Verilator 5.052, slang, Yosys with `read_slang`, Rumur for the models, the
OpenROAD flow for synthesis, and zlib are required.

## Measured results

The results below were measured by the make target named in each row.
Section 10 of the datasheet lists what is not yet met or not yet built.

| Figure | Required | Large | Small | Measured by |
|--------|----------|-------|-------|-------------|
| Goodput, every port saturated with 64-byte packets | at least 87 % of raw lane bandwidth | 87.50 % | 87.50 % | `make test` (top test `target1`) |
| Payload-slot bytes carrying packet bytes, lengths 4 to 512 bytes | at least 95 % | 97.7 % | 97.6 % | `make test` (top test `target1`) |
| Goodput at a flit error rate of 1e-3, as a share of the error-free figure | at least 80 % | 87.9 %, 84.5 % | 97.7 %, 96.6 % | `make test` (top test `target2`) |
| CXS ingress to lane output, idle link | at most 10 clocks | 10 | not specified | `make test` (top test `target3`) |
| Lane input to CXS egress, idle link | at most 12 clocks | 11 | not specified | `make test` (top test `target3`) |

The two directions of the link are measured separately, and the target 2
figures are given for both. All figures use an acknowledgment round trip of
128 clocks.

Synthesis and timing have been run only on single units, before placement at
the slow corner, with 30 % of the period as input and output delay. The
figures below come from `make synth-unit UNIT=<module>`.

| Unit | Worst slack at 600 MHz | Cells | Macros |
|------|------------------------|-------|--------|
| `snz_crc32` | +711 ps | 16,654 | 0 |
| `snz_link_tx` (before replay) | +312 ps | 41,346 | 0 |
| `snz_link_rx` (before replay) | +706 ps | 43,717 | 0 |
| `snz_cxs_egress` (before containment) | +231 ps | 4,024 | 0 |
| `snz_lane` (before PRBS) | +163 ps | 217,160 | 0 |
| `snz_link_mgr` (before the full register block) | +709 ps | 5,552 | 0 |
| `snz_packer` | -507 ps (register to register +349 ps) | 120,289 | 0 |
| `snz_ram_1p`, 128 x 1950 | +949 ps | 1 | 8 |

The packer misses the clock on its path from the ingress queue count to the
take, and the full design has not been synthesized. Section 10 of the
datasheet lists these and every other open item.

`make mutants` applies the 30 deliberate one-line faults of
`dv/mutants/mutants.tsv` to copies of the RTL: 27 are caught by the test
named in the table, one is proved equivalent, and two are waived with their
reasons in `dv/mutants/waived.txt`.

The protocol models (`make model`) check 7,520 states of the activation
handshake and 8,278,012 states of go-back-N, and 15 planted protocol faults
are each caught by the check they name.
