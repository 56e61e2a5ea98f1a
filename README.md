# Copepod-ADM

Copepod-ADM is an SDH add-drop multiplexer subsystem written in SystemVerilog to ITU-T G.707. It terminates
two line ports (west and east) with 1+1 MSP, processes AU-4 and TU-12 pointers in both directions,
cross-connects VC-4s and VC-12s with SNCP, and maps up to 63 x N E1 tributaries asynchronously onto a
time-division tributary bus. Any group of 21 bus slots can carry an E3 or a DS3 instead, mapped into a C-3
and carried as a VC-3 in a TU-3. One source serves two builds: STM-1 with 63 E1s at 19.44 MHz (`N = 1`) and
STM-16 with 1,008 E1s at 311.04 MHz on ASAP7 (`N = 16`).

```
                 +-----------+   +------------+   +-----------+   +-----------+
 rx_w_data ----->| rx framer |-->| receive SOH|-->| HO pointer|-->| HO POH    |--+
 (rx_w_clk)      +-----------+   +------------+   | processor |   | monitor   |  |  west
                                                  +-----------+   +-----------+  |
 rx_e_data ----->  (same chain for the east line, rx_e_clk)  ------------------->+  east
                                                                                 |
 trib_in_* ---->+--------+   +-----------+                                       v
                | mapper |-->| HO POH    |---------------- add ------------->+-----------+
                +--------+   | generator |                                   |  VC-4     |--> transmit SOH --> tx_w_data
                    ^        +-----------+                                   |  cross-   |                 --> tx_e_data
                    | add inverse table                                      |  connect  |
                +-----------------+   copy A   +----------------+            |  and MSP  |
 trib_out_* <---| desynchronizer  |<-----------| low-order rx A |<-----------|           |
 trib_time      |                 |<-----------| low-order rx B |<-----------|           |
                +-----------------+   copy B   +----------------+            +-----------+
                        ^                              |
                        +---- VC-12 cross-connect and SNCP selector <--- status

 APB4, irq <---> performance and host (configuration, tables, counters, alarms, DCC)
```

The transmit clock runs everything after the pointer processors' elastic stores, and each line has its own
receive clock. Every data path carries one byte per clock, and per-E1 and per-position state is time-shared
in RAM behind the wrappers in `rtl/common`.

## Features

Every function below is exercised by the tests and passes. Weaknesses and features not yet built are listed
under known issues in `doc/results.rst`.

| Unit | Function |
|---|---|
| rx framer | A1/A2 hunt at all 8 bit offsets, OOF, LOF and LOS, descrambler |
| receive SOH | B1 and B2, J0, K1/K2 and S1 filters, MS-AIS and MS-RDI, M1, orderwire and DCC |
| HO pointer processor | AU-4, AU-4-4c and AU-4-16c pointers, dual-clock elastic store, pointer regeneration |
| HO POH | J1, B3, C2, G1 and H4 monitoring and generation with TIM, PLM, UNEQ and LOM |
| VC-4 cross-connect | Time-slot interchange with any slot map, 1+1 MSP selector |
| low-order receive | TU-12 and TU-3 pointer interpreters for both copies, V5, J2 and K4, VC-3 B3, J1, C2 and G1 |
| VC-12 cross-connect and SNCP | Two-bank E1, group and TUG-3 tables with refusals, per-E1 and per-group selectors |
| desynchronizer | C-12 and C-3 destuffing, per-E1 and per-TUG-3 stores, NCO and pointer leak per E1 and per group |
| mapper | E1 to C-12 and E3 or DS3 to C-3 justification, VC-12 and VC-3 POH, TU-12 and TU-3 pointers |
| transmit SOH | Frame timing, SOH and DCC insertion, MS-AIS and MS-RDI, scrambler |
| performance and host | APB4 registers, frame-aligned commit, one-second counters, alarms and `irq`, DCC FIFOs |

## Results

Figures were measured on fixed seeds from random initial state with assertions on, in the small build
unless STM-16 is named, by `make test` or `make test-release`. `doc/results.rst` gives each with its test
and commit.

| Target | Requirement | Measured |
|---|---|---|
| Framing | Within 4 frames at any bit offset | 1.96 to 2.09 frames with a false A1/A2 word one bit off (STM-16: 2.00 to 2.11) |
| MSP and SNCP | Move within 1 frame, tributaries clean within 8 | MSP moved in 0.99 frames with E1s clean within 6.53, SNCP in 0.02 with E1s clean in 0.05 |
| E1 pointer leak | Steps of at most 1/8 UI, absorbed within 64 frames | Step 0.125 UI, within 0.106 UI of the model's move 66 frames after the adjustment (`pointer_leak`) and within 0.219 UI after 64 frames in the unit bench |
| E1 jitter | 0.25 UI peak-to-peak over any 32 frames, from 256 frames after the path start | 0.169 UI worst over every 32-frame window, 63 E1s at -50 to +50 ppm, and 0.176 UI with 63 E1s at 1.5 to 6 ppm either side of nominal justifying in the judged frames, reset loop settings, `make test` (`jitter_e1`, `jitter_e1_near_nominal`) |
| BIP and REI | Equal to the model frame for frame | Equal for E1s and VC-3s, across MSP and SNCP switches |
| Bit integrity | Every bit once and in order | 63 E1s at -50 to +50 ppm, and an E3 and a DS3 beside 21 E1s at -20, 0 and +20 ppm and at STM-16 |
| E3 and DS3 leak | Steps of at most 1/8 UI, absorbed within 64 frames | Within 0.044 UI of the predicted move, also at AU-4 pointer 562 and with an AU-4 adjustment in the same frame |
| E3 and DS3 jitter | 0.25 UI peak-to-peak over any 32 frames, from 256 frames after the path start | E3 up to 0.117 UI and DS3 up to 0.071 UI at -20, -2.4, 0, +2.2 and +20 ppm, over every 32-frame window, reset loop settings, `make test` (`jitter_groups`) |
| Synthesis | 311.04 MHz at WC and BC, STM-16 | Met, `tx_clk` +503.5 ps at WC, hold +3.2 ps at BC, 381,850 cells (release 323,602), `make synth` at dfdbcb0 |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with cocotb 2.1.0, pytest,
pytest-xdist and NumPy (`dv/requirements.txt`).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and the line of every mutant row |
| `make elab` | Yosys on both builds, fails on a latch, loop, undriven or multiply driven net |
| `make test` | Unit, model and top-level tests, less the release cases |
| `make test-release` | The release cases (`doc/verification.rst`) |
| `make formal` | SymbiYosys proofs under `syn/formal` |
| `make coverage` | The tests with line, branch and cover-point coverage |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` against its test |
| `make cells` | Generic cell count of one unit (`CELLS_UNIT`, `CELLS_BUILD`) |
| `make synth` | OpenROAD synthesis of the large build, fails on negative setup or hold slack at WC or BC, and leaves recovery and removal to `make pnr` (`syn/README.rst`) |
| `make pnr` | The OpenROAD flow on one unit of the small build (`PNR_UNIT`), fails on an unrouted net, a DRC violation or negative setup, hold, recovery or removal slack |
| `make gates` | Netlist checks in Icarus and Verilator (`dv/gates/README.rst`) |

CI runs `.ci/run`: lint and elaboration, then `make test` with coverage, with the proofs and mutants beside
it. `make synth`, `make pnr` and `make gates` need the OpenROAD flow in `$FLOW_HOME` and run outside CI.
A clean-clone `.ci/run` on two cores (`taskset -c 0,1`, `JOBS=2`, empty `HOME`) at commit c3212b8 took
110.8 minutes, which misses the 75 minutes aimed at (559 tests passed and 10 expected failures in 95.7
minutes, 99.8% of lines, 99.1% of branches, all 85 cover points, 37 mutants killed, 2 proved and 1 waived,
every formal task passed). A second two-core run shared the machine for its first 82 minutes. The present
tree adds about 6 CPU minutes of jitter, C-bit and slip cases and has not been run on two cores. `doc/results.rst` gives the other runs.

## Status

Release 1.0 is the block without its E3 and DS3 modes, at commit 2faaa42. Every target of the specification
was met there as then measured, with the E1 jitter judged over frames 260 to 360 of a looped run. `doc/results.rst` lists its layouts and their two misses.

The E3 and DS3 modes are in `cpd_top`, and their cases in `make test` and `make test-release` pass except
the expected failures listed in `doc/results.rst`. At STM-16 their per-TUG-3 and per-group state is held in
RAM, and `make cells` counts 18.9% more cells than the release.

Measured from 256 frames after a path start, every E1, E3 and DS3 of the jitter cases meets the jitter
target, including E1s and an E3 a few ppm from nominal whose justifications are rare.

`make pnr` checks recovery and removal as well as setup and hold. It meets every target on this tree's RTL of
`cpd_vc4_xc`, `cpd_tx_soh`, `cpd_ho_pohmon`, `cpd_hopp`, `cpd_rx_soh`, `cpd_cfg_cdc` and the line status
crossing `cpd_line_sts_cdc`, laid out before the port delays of a unit laid out alone followed its own clock
tree. `cpd_desync`, `cpd_vc12_xc` and `cpd_lo_rx` have no layout on this tree's RTL (the run of `cpd_desync`
passed clock tree synthesis and global routing and did not finish detailed routing), and the other units
keep layouts made before recovery and removal were checked. `make synth` has not been run on this tree's RTL.
The modes are therefore not yet a release. The known issues of `doc/results.rst` list what is left.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with `cpd_small.f` and `cpd_large.f` |
| `dv/model/` | Reference model |
| `dv/tb/`, `dv/tests/` | Top-level harness and tests |
| `dv/unit/` | Unit testbenches |
| `dv/mutants/` | Mutant table and scripts |
| `dv/gates/` | Gate-level checks |
| `doc/` | Specification, unit documents, test plan, results, design review |
| `syn/` | Elaboration, ASAP7 flow, constraints, formal proofs |
| `sw/cpd_regs.h` | Register header |
