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

The tests exercise and pass every function below. Features not yet built and the weaknesses found so far
are listed under known issues in `doc/results.rst`.

| Unit | Function |
|---|---|
| rx framer | A1/A2 hunt at all 8 bit offsets, OOF, LOF and LOS, descrambler |
| receive SOH | B1 and B2, J0, K1/K2 and S1 filters, MS-AIS and MS-RDI, M1, orderwire and DCC |
| HO pointer processor | AU-4 pointers with AU-4-4c and AU-4-16c, dual-clock elastic store, pointer regeneration |
| HO POH | J1, B3, C2, G1 and H4 monitoring and generation with TIM, PLM, UNEQ and LOM |
| VC-4 cross-connect | Time-slot interchange with any slot map, 1+1 MSP selector |
| low-order receive | 63 x N TU-12 pointer interpreters per copy, V5, J2 and K4 monitoring, 3 x N TU-3 interpreters per copy with VC-3 B3, J1, C2 and G1 monitoring |
| VC-12 cross-connect and SNCP | Two-bank E1, group and TUG-3 tables with reference counts and refusals, per-E1 and per-group selectors with hold-off and wait-to-restore |
| desynchronizer | C-12 and C-3 destuffing, per-E1 and per-TUG-3 stores, NCO with pointer leak per E1 and per group, egress stamps |
| mapper | Asynchronous E1 to C-12 and E3 or DS3 to C-3 justification, VC-12 and VC-3 POH, TU-12 and TU-3 pointers, TUG multiplexing |
| transmit SOH | Frame timing, SOH insertion, DCC insertion, MS-AIS and MS-RDI, scrambler |
| performance and host | APB4 registers, frame-aligned commit, one-second counters (VC-3 B3, REI and pointer events included), alarms and `irq`, DCC FIFOs |

## Results

Every figure was measured on fixed seeds from random initial state with assertions on, in the small build
unless STM-16 is named, by `make test`, or by `make test-release` for `second_counters` and the STM-16
figures other than those of `add_path`, `loop` and the concatenation cases. `doc/results.rst` gives every
figure of each test.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Framing | Within 4 frames at any of the 8 bit offsets | 1.96 to 2.09 frames with a false A1/A2 word one bit off (STM-16: 2.00 to 2.11) | `framing` |
| MSP switch on a defect | Move within 1 frame, E1s error-free within 8 frames | Moved 0.99 frames after LOS. E1s clean within 6.53 frames after LOS, LOF, MS-AIS, SD and B2 excessive | `msp_resume_*`, `msp_matrix_h4_*` |
| MSP switch by command | E1s error-free within 8 frames | Slowest E1 resumes 5.47 to 5.55 frames after the switch | `msp_mid_multiframe*` |
| SNCP switch | Move within 1 frame, E1s error-free within 8 frames | Moved 0.02 and E1s clean 0.05 frames after TU-LOP was declared | `protection_targets` |
| SNCP hand-over | Steps of at most 1/8 UI, 8 UI in all, 0.25 UI peak-to-peak from 64 frames after | Step 0.125 UI, movement 0.688 UI, settled 0.233 UI over 24 hand-overs | `sncp_handover_phase` |
| Hold-off and wait-to-restore | Up to 10 s and 12 minutes | SNCP hold-off of 80,000 frames ended after 80,046, wait-to-restore of 5,760,000 after 5,760,037, MSP exact at 1 to 16,777,215 | `test_vc12_xc.py`, `test_msp_wtr.py` |
| Pointer leak | Steps of at most 1/8 UI, absorbed within 64 frames | Step 0.125 UI, within 0.18 UI of the final phase after 64 frames | `pointer_leak`, `test_desync.py` |
| Jitter | At most 0.25 UI peak-to-peak over any 32 frames without pointer activity | 0.196 UI on the loop at -50 to +50 ppm, 0.222 UI on the drop path | `jitter_settled`, `drop_path` |
| BIP and REI counts | Every count equal to the model frame for frame | Equal for bursts of 1 to 6 errors, at 63 of 63 V5 positions and across MSP and SNCP switches | `error_counts`, `rei_across_*` |
| Bit integrity | Every E1 bit once and in order on a path free of defects | 63 E1s at -50 to +50 ppm on add, drop and loop, 20,576 bits or more each | `add_path`, `drop_path`, `loop` |
| Mapper store | At least 16 bits from empty and full at +/-50 ppm, no slip at +/-100 ppm | At least 40 bits from empty and 41 from full, no slip | `test_mapper_margin` |
| Concatenated groups | No byte of a group on a slot whose map breaks it | AU-AIS in every frame on every blocked slot (STM-16) | `concat_split_*` |
| One-second counters | Flip every 8,000 frames | B1, B2 and M1 banks equal the error plan's sums across the boundary | `second_counters` |
| Pointer interpretation | AU-LOP on noise, no foreign byte after an NDF, TU-12 adjustments followed | AU-LOP at the 8th noise frame as the model, TU-12 adjustments 0 to 16 frames after an NDF followed | `test_hopp.py`, `pointer_events*` |
| Section status | Accepted overhead readable, never a mix of two values | K1/K2 read after each interrupt, J0 and J1 byte-exact, J2 with a bad CRC-7 never accepted | `section_status`, `j2_crc` |
| E3 and DS3 bit integrity | Every bit once and in order on a path free of defects | Add, drop and loop at -20, 0 and +20 ppm beside 21 E1s, and a mixed map through both lines at STM-16 | `add_path`, `drop_path`, `loop`, `loop_large` (`test_top_vc3.py`) |
| E3 and DS3 pointer leak | Steps of at most 1/8 UI, absorbed within 64 frames | Steps of 0.0625 UI, E3 +5.41 UI and DS3 -7.28 UI as the model | `tu3_leak` |
| E3 and DS3 jitter | At most 0.25 UI peak-to-peak over any 32 frames without pointer activity | 0.107 to 0.188 UI at -20, 0 and +20 ppm (the +/-20 ppm runs in `make test-release`) | `tu3_jitter` |
| E3 and DS3 protection | Move within 1 frame, resume within 8 frames | Moved in the frame of the declaration on TU-3 AIS, LOP and LOS, MSP hit rule held | `sncp_*`, `msp_*` (`test_top_vc3_events.py`) |
| B3 and G1 REI of each VC-3 | Equal to the model frame for frame | Equal on both lanes with scripted errors | `drop_path`, `loop` (`test_top_vc3.py`) |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with cocotb 2.1.0, pytest,
pytest-xdist and NumPy (`dv/requirements.txt`).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/cpd_lint.vlt` and inline |
| `make elab` | Yosys on both builds, fails on a latch, loop, undriven or multiply driven net |
| `make test` | Unit, top-level and model tests from random initial state with assertions on, less the release cases |
| `make test-release` | The release cases: `second_counters`, the STM-16 top-level cases other than `add_path`, `loop` and the concatenation cases, and the longer E3 and DS3 cases |
| `make formal` | SymbiYosys proofs under `syn/formal`, `FORMAL_JOBS` tasks at a time, fails on any failed, undecided or timed-out proof |
| `make coverage` | The test suite with line, branch and cover-point coverage against 90% |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` against its test, which must fail |
| `make synth` | OpenROAD synthesis of the large build and OpenSTA at WC and BC (`syn/README.rst`) |
| `make pnr` | The whole OpenROAD flow on one unit of the small build (`PNR_UNIT`) |
| `make gates` | X check of the netlist in Icarus and top-level cases on netlists (`dv/gates/README.rst`) |

CI runs `.ci/run`, which runs `make lint` and `make elab` side by side and then `make test` with coverage
and its report, with `make formal` and `make mutants` beside the tests. CI does not run the 24 release
cases, which take over an hour of CPU together and would take a two-core CI run past the 75 minutes it
aims at. They run with `make test-release` before each release. On two cores (`taskset -c 0,1`,
`JOBS=2`) a clean-clone `.ci/run` takes 80.4 minutes at bc589d5, which misses the 75 minutes aimed at
(62.2 minutes before the E3 and DS3 paths were wired in, at d024254), and on eight cores it took 19.9
minutes at 4e10f6f, before the E3 and DS3 unit benches were added. `make synth`,
`make pnr` and `make gates` need the OpenROAD flow in `$FLOW_HOME` and run outside CI.

## Status

Release 1.0 is the block without its E3 and DS3 modes, at commit 2faaa42. Every target of the specification
was measured and met there, `make test-release` passed at 68f12c7 (and its 24 cases of this tree at bc589d5), and every unit but `cpd_vc12_xc` and
`cpd_host` is laid out on its release RTL with `make pnr` (routed, no router DRC violation, no negative
setup or hold slack at WC and BC). These two are listed with their best figures after several attempts:
`cpd_vc12_xc` misses hold at BC by 10.6 ps on 35 write data pins of a RAM tile, and `cpd_host`, now routed
with no DRC violation, by 0.8 ps on 5 endpoints. `make synth` of the large release build meets 311.04 MHz at
WC and BC at eda7914 (worst setup slack +535.8 ps, on `tx_clk`).

E3 and DS3 tributaries over VC-3 are the first feature after the release, and this tree has them in
`cpd_top`: group and TUG-3 tables with their refusals, the group ingress and C-3 builder with the TUG-3
multiplexer, TU-3 interpreters and VC-3 monitors in both lanes, C-3 destuffers and group egress with their
loops, group SNCP, and the VC-3 status, traces, counters and events. Their top-level cases pass in the small
build and one in the large build, and `make synth` of the large build with them meets 311.04 MHz at WC and
BC at eee167d (worst setup slack +420.7 ps, on `tx_clk`, with 754,474 cells against the release's
323,602). The feature is not finished: its new logic has not been laid out, and the remaining gaps and
limits are in the known issues of `doc/results.rst`, with the CI figures, coverage, mutants, proofs and
layouts.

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
