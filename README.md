# Copepod-ADM

Copepod-ADM is an SDH add-drop multiplexer subsystem written in SystemVerilog to ITU-T G.707. It terminates
two line ports (west and east) with 1+1 MSP, processes AU-4 and TU-12 pointers in both directions,
cross-connects VC-4s and VC-12s with SNCP, and maps up to 63 x N E1 tributaries asynchronously onto a
time-division tributary bus. One source serves two builds: STM-1 with 63 E1s at 19.44 MHz (`N = 1`) and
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

## Features that work today

The list below is what the tests exercise and pass (see Results). Everything else named in the
specification is under Known issues.

| Unit | Working |
|---|---|
| rx framer | Hunt at all 8 bit offsets over min(3N, 8) A1 and A2 bytes, four candidates per bit offset with B1 arbitration, OOF, LOF and LOS with programmable persistence, descrambler |
| receive SOH | B1, B2, B2 excessive and degraded with no B2 counting during LOS, LOF or accepted MS-AIS, J0 with CRC-7 and TIM, K1/K2 and S1 filters, MS-AIS, MS-RDI, M1, E1, F1 and E2 capture, DCCR and DCCM FIFOs, per-frame report to the transmit domain |
| HO pointer processor | AU-4 interpreter (NORM, AIS, LOP, NDF, increment, decrement, concatenation) with one run of 8 frames without the active pointer to LOP, bytes ahead of a new J1 discarded in the store, dual-clock elastic store with Gray pointers per slot, pointer regeneration from fill, counted slips, AU-4-4c and AU-4-16c groups through the block |
| HO POH | B3 (over the whole VC-4-Xc for a group), J1 (16 or 64 bytes) with TIM and the accepted trace readable by the host, C2 with PLM and UNEQ, G1 REI and RDI, H4 with LOM and a multiframe phase cleared after a VC-4 cut short by an NDF, squelch on PLM and LOM, POH generation for the add VC-4s with G1 from the dropped copy |
| VC-4 cross-connect | 2N-byte ping-pong time-slot interchange, any slot map, NDF and renew on a source change, AU-AIS on output slots that take part of a concatenated group not carried whole, from the group's first byte, 1+1 MSP selector with commands and a wait-to-restore of up to 2^24 frames |
| low-order receive | Position from VC-4 labels, 63 x N TU-12 pointer interpreters per lane in RAM, per-line pointer trackers whose pointer is taken at every MSP switch, with a 5-frame hit on the moved VC-4s, positions that lose the multiframe phase after an upstream NDF held until the next pointer word, V5 BIP-2, REI, RFI, RDI, signal label, J2 with CRC-7 and TIM on passing messages only, K4 |
| VC-12 cross-connect and SNCP | Two-bank per-E1 and add inverse tables with duplicate refusal, per-E1 selector with a hold-off of up to 2^20 frames, a wait-to-restore of up to 2^24 frames and commands |
| desynchronizer | C-12 destuffing into per-position drop stores, per-E1 NCO with PI loop and pointer leak, egress stamps, all-ones while squelched and until refilled, SNCP hand-over at the nearest bit with the two copies' fills compared at one instant |
| mapper | Ingress visits with sequence check, per-E1 stores of two whole words and the unfinished one, C-12 justification from stamped fill, V5, J2, fixed TU-12 pointer with NDF, TUG multiplexing, ingress loss and unequipped positions |
| transmit SOH | Timing generator and tributary time base, A1/A2, J0, B1, B2, K1 and all of K2 from the host with MS-RDI and MS-AIS overrides, S1, M1, DCC insertion, forced MS-AIS, scrambler, zero B1 and B2 in the first two frames after reset |
| performance and host | APB4 with wait states and PSLVERR, shadow and active configuration with frame-aligned commit, receive-domain snapshots, indirect table access, accepted K1, K2, S1, J0, J1 and J2 and the received orderwire readable as consistent sets with a K1/K2 event on every change of `RX_K`, one-second counters, alarm tree and `irq`, transmit DCC FIFOs |

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with `cpd_small.f` and `cpd_large.f` |
| `dv/model/` | Python and NumPy reference model of the upstream and downstream multiplexers |
| `dv/tb/`, `dv/tests/` | Top-level harness and tests (cocotb on Verilator) |
| `dv/unit/` | Unit testbenches |
| `dv/mutants/` | Mutant table and scripts |
| `dv/gates/` | Gate-level checks of the synthesized netlist |
| `doc/` | Interface specification, unit documents, design review |
| `syn/` | Elaboration script, ASAP7 flow configuration and constraints (`syn/README.rst`), formal proofs |
| `sw/cpd_regs.h` | Register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with cocotb 2.1.0, pytest,
pytest-xdist and NumPy (`dv/requirements.txt`).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `rtl/cpd_lint.vlt` and inline, each with a reason. |
| `make elab` | Yosys elaborates both builds and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make test` | Unit and top-level tests and the model's own tests, from random initial state with assertions on. |
| `make formal` | SymbiYosys proofs under `syn/formal`, each task a job of its own (`FORMAL_JOBS` at a time). A failed, undecided or timed-out proof fails the target. |
| `make coverage` | The whole test suite with Verilator line, branch and cover-point coverage, then the report against 90%. |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of `rtl/` and runs its test, which must fail. |
| `make synth` | The OpenROAD flow's synthesis of the large build for ASAP7, then OpenSTA at the WC and BC corners, and the report (`syn/README.rst`). Runs outside CI. |
| `make pnr` | The whole OpenROAD flow on one unit of the small build (`PNR_UNIT`), then the report. Runs outside CI. |
| `make gates` | After `make synth SYN_BUILD=small`, the X check of the netlist in Icarus and one top-level case on the netlist. With `GATES_UNITS`, one top-level case with routed unit netlists in place of their RTL (`dv/gates/README.rst`). Runs outside CI. |

CI runs `.ci/run`, which installs the Python packages and runs `make lint` and `make elab` side by side, then
`make test` with coverage collection and its report. On 6 cores or more, `make formal` and `make mutants` run
beside the tests on two cores of their own (the tests take the rest), and the mutant rows left when the tests
end spread over every core. On a smaller machine the proofs run one task at a time beside the tests, and the
mutants follow at full width with the coverage report beside them. Mutant rows that are expected to survive
run their whole test and start first. Every Verilator build, mutant builds included, takes the compiled
Verilator runtime from `build/verilated` when an earlier build with the same flags left it there, and the
top-level harness is compiled at `-O2`.
`make synth`, `make pnr` and `make gates` need the OpenROAD flow in `$FLOW_HOME` and take longer than CI
allows.

## Results

Every figure below was measured by `make test` (the test named in the last column), small build unless
stated, on fixed seeds from random initial state with assertions on.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Framing | Clean frame within 4 frames at any of the 8 bit offsets | 1.96 to 2.09 frames, STM-1, with a false A1/A2 word one bit off the true grid every frame. STM-16: 2.00 to 2.11 frames. 1.18 to 1.98 frames at STM-1 and STM-16 in the framer's own bench | `framing` (both builds), `test_rx_framer.py` |
| MSP switch on a defect | Move within 1 frame of the defect, E1s error-free within 8 frames | From the declaration: LOS moved 0.99 frames, E1s clean 6.51 frames. LOF, timed from the start of the earliest frame in which the model allows the declaration (the host saw the declaration 1.00 frame later): moved 1.01, clean 6.53. MS-AIS moved 0.56, clean 6.08. B2 excessive moved 0.01, clean 5.53. SD, LOS, LOF and MS-AIS switches in mid-multiframe with the lines' H4 phases 0 to 3 frames apart, both directions: at most 6.53 frames, all-ones until the E1s resume and no bit repeated. STM-16: moved 0.94 frames after LOS, E1s resumed 1.74 frames after the loss | `msp_resume_los`, `msp_resume_lof`, `msp_resume_ms_ais`, `msp_resume_b2_exc`, `protection_targets`, `msp_matrix_h4_0` to `msp_matrix_h4_3`, `msp_switch` (large) |
| MSP switch by command | E1s error-free within 8 frames | Forced and manual switches in the middle of a TU-12 multiframe with the lines' H4 phases 0, 1, 2 and 3 frames apart and different AU-4 pointers, both directions: the slowest E1 resumes 5.47 to 5.55 frames after the switch, all-ones until then and no bit repeated | `msp_mid_multiframe_in_phase`, `msp_mid_multiframe_h4_1`, `msp_mid_multiframe`, `msp_mid_multiframe_h4_3`, `msp_matrix_h4_0` to `msp_matrix_h4_3` |
| SNCP switch | Move within 1 frame of the defect, E1s error-free within 8 frames | Moved 0.02 frames after TU-LOP was declared, E1s clean 0.05 frames after the declaration. STM-16: moved 0.02 frames after TU-AIS | `protection_targets`, `sncp_switch` (both builds) |
| SNCP hand-over | Steps of at most 1/8 UI, at most 8 UI in all, 0.25 UI peak-to-peak over 32 frames from 64 frames after the switch | Largest step 0.125 UI, largest movement 0.688 UI, worst settled 0.233 UI over 24 hand-overs (both directions, copies at the peak and trough of their fill ripple, with and without data next to the V bytes, -50, 0 and +50 ppm). 0.063, 0.873 and 0.248 UI in the desynchronizer's bench | `sncp_handover_phase`, `test_desync.py` |
| Hold-off and wait-to-restore | Hold-off up to 10 s, wait-to-restore up to 12 minutes | SNCP hold-off of 16 frames moved 16.01 frames after TU-AIS, an 8-frame TU-AIS left it in place. SNCP and MSP wait-to-restore interrupted by a new request restarted and ended 23.96 and 10.02 frames after the last clear (24 and 10 set). Unit benches: hold-off 80,000 frames ended after 80,046, SNCP wait-to-restore 5,760,000 after 5,760,037, MSP wait-to-restore exact at 1 to 16,777,215 frames, each across its counter wrap | `sncp_holdoff`, `sncp_wtr_interrupted`, `msp_wtr_interrupted`, `test_vc12_xc.py`, `test_msp_wtr.py` |
| Pointer leak | Steps of at most 1/8 UI, absorbed within 64 frames | Largest step 0.125 UI. Within 0.17 UI of the final phase 66 frames after the adjustment (top level), within 0.18 UI after 64 frames (unit bench). At `leak_rate` 0 to 7 one 1/16 UI leak step every 0.985, 2.02, 3.99, 8.04, 16.02, 31.99, 64.00 and 128.02 half frames in the model, whose stamps the RTL equals, against 2^leak_rate, so one adjustment is absorbed in 57.6 to 7,489 frames. One store overflow from repeated decrements: one counted slip, 96 bits skipped, none repeated | `pointer_leak`, `test_desync.py` (`test_desync_leak_rates_and_overflow` for the leak rates and the overflow) |
| Jitter | At most 0.25 UI peak-to-peak over any 32 frames without pointer activity, offsets up to 50 ppm | 0.196 UI worst over frames 260 to 360 of a looped run at -50 to +50 ppm. 0.222 UI over frames 62 to 110 of the drop path at +/-20 ppm line offsets | `jitter_settled`, `drop_path` |
| BIP and REI counts | Every B1, B2, B3 and V5 count and M1, G1 and V5 REI match the model frame for frame | B1, B2, B3, M1 and G1 REI equal the model for bursts of 1 to 6 errors. V5 BIP-2 equal at 63 of 63 positions. G1 and V5 REI equal across an MSP and an SNCP switch. From the accepted MS-AIS on no B2 count and no B2 defect, B1 counted, and the B2 errors of the frames before acceptance counted and sent in M1, as the model gives. B3 over a VC-4-4c and a VC-4-16c equal the model | `error_counts`, `rei_across_msp`, `rei_across_sncp`, `b2_during_ms_ais`, `concat_4c`, `concat_16c` |
| Bit integrity | Every E1 bit leaves exactly once and in order while the path is free of defects | 63 E1s at -50 to +50 ppm on the add path, the drop path and the loop (20,576 bits or more per E1). STM-16: 48 E1s with every slot map reversed. C-4-4c and C-4-16c payloads byte-exact through the block in both directions across increments and decrements | `add_path`, `drop_path`, `loop`, `reversed_through`, `concat_4c`, `concat_16c` |
| Mapper store | At least 16 bits from empty and from full at +/-50 ppm, no slip at +/-100 ppm | 40 to 41 bits from empty and 41 to 44 bits from full at -100, -50, 0, +50 and +100 ppm with every byte offered at the latest visit the bus allows, no slip | `test_mapper.py::test_mapper_margin` |
| Concatenated groups | No byte of a group on a slot whose map breaks it | No frame without AU-AIS on the 7 slots blocked by a split map, nor on the 8 blocked slots of groups formed from AU-AIS and from LOP over 29 frames. Single AU-4s left AU-AIS last in transmit frame 11 with the groups queued at frame 10, never with the concatenation indication | `concat_split_map`, `concat_split_forming` (large) |
| One-second counters | Counters flip every 8,000 frames | The snapshot, current and total banks of B1, B2 and M1 equal the sums from the line's error plan across the 8,000-frame boundary, on a looped line with errors and M1 values laid by the harness, and the east counters read zero | `second_counters` |
| Pointer interpretation | AU-LOP on a line that turns to noise, no byte of an unsent container delivered after an NDF, every accepted TU-12 adjustment followed | AU-LOP at the 8th noise frame in each of three bursts, equal to the model frame for frame. After an NDF with a pointer jump no byte of the container whose start was never sent reaches an E1, and each E1 jumps forward once. TU-12 increments and decrements 0 to 16 frames after an AU-4 NDF (every gap, both kinds, on either line) are followed with every E1 bit-exact or all-ones, the longest all-ones run 10.3 frames after an NDF. Increments in the first multiframe after the NDF and 8 to 11 frames after it pass in both builds | `test_hopp.py` (`noise_pointer_lop`, `ndf_jump_no_foreign_byte`), `pointer_events`, `pointer_events_tu_close` (both builds), `pointer_events_tu_sweep`, `pointer_events_tu_sweep_east` |
| Section status | Readable accepted K1, K2, S1, J0, J1, J2 and orderwire, never a mix of two values | A request, bridge and release K1/K2 sequence read after each interrupt, J0 and J1 traces read back byte-exact, E1, F1 and E2 against the model, every transmit K2 override and its release on both ports, J2 with a bad CRC-7 never accepted. A west receive reset alone in traffic raised the K1/K2 event and `irq` 3 frames after the reset with `RX_K` reading zero, and the re-accepted value 2 frames later | `section_status`, `tx_k_overrides`, `j2_crc`, `k_after_rx_reset` |

The loop case also reports 0.547 UI peak-to-peak against the ingress arrival times over frames 60 to 100, when
the loop has not yet settled. That figure is printed and not held to the target.

The formal proofs (`make formal`) are unbounded proofs of the asynchronous FIFO, the Gray-pointer
synchronizer, the reset synchronizer, the mapper's two-bank table commit, the receive configuration
handshake under any reset order, the VC-4 cross-connect's ping-pong buffer at N = 2 with a shortened
frame, and the pointer processor's elastic store (N = 1, 64 words, by k-induction at depth 2), which reads
every word once and in order except exactly 30 words on a counted slip. They are listed in
`syn/formal/README.rst` with their sizes, times, environments and the faults each was shown to catch. Each
property also runs as concurrent SVA in Verilator.

The last full `.ci/run` on a clean clone with an empty `HOME` (commit c603e6a, 8 cores, nothing else
running) passed in 28.5 minutes against the 30 minutes CI aims at, with 190 passed tests and no expected
failure. `make formal` and `make mutants` ran beside the tests on two cores of their own. The run before it
(commit 268117c) gave the same test, coverage and mutant results in 26.7 minutes, but one proof task failed
when two tasks of one file met on sby's status database, which the Makefile now keeps apart. With
`taskset -c 0,1` and `JOBS=2`, a clean clone of commit 632dcd5 ran in 78.5 minutes against the 90 minutes
aimed at for a two-core machine. Its one failure was a harness fault fixed since, and the cases added after it
(the small-build `pointer_events_tu_close` and model self-tests) have not been timed on two cores.
`second_counters` runs on the looped line with its errors laid by the harness, and still takes about 16 CPU
minutes under coverage, because nearly all of it is the simulated design.

Coverage in that run (`CPD_COVERAGE=1 make test` and `make coverage-report`, as `.ci/run` does it, 128
simulation runs merged): 99.81% of RTL lines and 99.15% of branches against the 90% target, with the
exclusions and their reasons in `dv/coverage/exclusions.tsv`, and all 60 of the test plan's cover points hit.
`dv/coverage/report.py` fails on an unhit or absent plan cover point. The test plan and cover points are in
`doc/verification.rst`.

`dv/mutants/mutants.tsv` holds 30 rows. In that run's `make mutants` 28 were killed and two survived that are
waived as equivalent in `dv/mutants/waived.tsv`, with no open survivor. `make formal` passed every task.

### Implementation

`make synth` on the large build (N = 16) at commit 4d71596 gives the figures below. Its RTL is that of this
commit's tree apart from one harness file. The netlist has no wire load and its reset nets are unbuffered, so
only data pins are timed and the slack is an estimate of logic depth.

| Item | Figure |
|---|---|
| Cells | 324,137, of which 540 are RAM tiles |
| Area | 316,572 um2, most of it the tiles |
| Setup WNS at WC (slow) | `rx_w_clk` +1,893.8 ps, `rx_e_clk` +1,850.5 ps, `tx_clk` +712.4 ps, TNS 0 on every clock |
| Setup WNS at BC (fast) | `rx_w_clk` and `rx_e_clk` +1,913.4 ps, `tx_clk` +1,343.8 ps, TNS 0 |
| Hold WNS | +25.3 ps at WC and +6.6 ps at BC, no failing endpoint |
| Clock crossings | +1,598.0 ps at WC and +1,775.7 ps at BC against their one-period bounds |

The worst `tx_clk` paths run from the APB address to the host's commit counter and DCC FIFO pointers, then
from a low-order monitor's state RAM to its host write registers. The destuffers write their state back from
a register one cycle after the read, without forwarding because a position never returns within two cycles,
and the counter RAM tiles are driven from registers only. The paths are in `syn/README.rst`.

The RAM wrappers place every array above 4,096 bits in ASAP7 tiles through one shared tile grid
(`fakeregfile_64x64` and `fakeregfile_128x64` for the one-read one-write RAMs, including the pointer
processor's two-clock elastic store, and `fakeram7_256x32` and `fakeram7_2048x39` for the single-port trace
tables), and the flow's limit on other memories is its default 4,096 bits. The table of which RAM uses which
tiles is in `syn/README.rst`. The tests run on the project's own simulation models of these tiles.

The small build synthesizes to about 384,000 cells, because its many arrays of 4,096 bits or less are flops,
so `make pnr` lays out one unit at a time. Every unit up to `cpd_vc12_xc` (32,133 cells alone) is under 40,000
cells. `cpd_host`, `cpd_mapper` and `cpd_lo_rx` are above it, so their layout builds set `PNR_TILE_BITS=1024`,
which places every array above 1,024 bits in tiles and brings them to 29,393, 13,915 and 23,146 cells in the
flow's synthesis step (`syn/README.rst`). The units below have been taken through the whole flow at the 311.04
MHz clocks with `make pnr PNR_UNIT=<unit>`, each with every net routed, no router DRC violation and no
negative setup or hold slack at WC and BC. Each slack is the worst over the unit's clocks.

| Unit | Commit | Cells with fill and taps | Area | Setup WNS WC / BC | Hold WNS WC / BC |
|---|---|---|---|---|---|
| `cpd_tx_soh` | fbe167d | 6,752 | 821 um2 | +540.2 / +595.8 ps | +4.7 / +14.5 ps |
| `cpd_rx_framer` | fbe167d | 30,975 | 4,495 um2 | +1,174.3 / +1,555.1 ps | +41.3 / +19.4 ps |
| `cpd_rx_soh` | 58bb3ad | 40,742 | 6,026 um2 | +941.5 / +1,484.6 ps | +30.2 / +24.3 ps |
| `cpd_ho_pohmon` | 58bb3ad | 30,480 | 4,641 um2 | +415.0 / +539.2 ps | +47.4 / +22.6 ps |
| `cpd_hopp` | 6939a7e | 21,136 | 3,187 um2 | +866.4 / +1,458.0 ps | +12.1 / +14.0 ps |
| `cpd_ho_pohgen` | f6ff7c5 | 19,732 | 3,100 um2 | +223.9 / +449.6 ps | +42.7 / +25.3 ps |

The RTL of `cpd_tx_soh`, `cpd_rx_framer` and `cpd_rx_soh` is unchanged since their layouts. The
`cpd_ho_pohmon`, `cpd_hopp` and `cpd_ho_pohgen` layouts predate their current RTL (the multiframe phase
cleared after a VC-4 cut short by an NDF, the group marks of the side band, and the discard flag of the
elastic store). The worst paths of `cpd_ho_pohgen` and `cpd_tx_soh` run from an input port straight to an
output port, and continue into other units in the block, so only a layout of the block can time them in full.

`make gates` with `GATES_UNITS` runs a top-level case of the small build with routed unit netlists in place of
their RTL. With the routed `cpd_tx_soh`, `cpd_rx_framer` and `cpd_rx_soh` together inside the RTL of commit
c34f1f3, `loop` delivered all 63 E1s in order with the RTL's figures, and `error_counts` matched the model's
B1, B2, B3, M1, G1 REI and V5 BIP-2 counts. With the routed `cpd_hopp` and `cpd_ho_pohgen`, on the RTL of
commit f6ff7c5, `add_path` and `loop` passed, and `loop` delivered all 63 E1s in order. The routed
`cpd_ho_pohgen` alone passed both cases on later RTL. These runs use the project's own Verilog models of the
set/reset flop `DFFASRHQNx1` and of `DFFHQx4`, because Verilator 5.052 moves data through two stages of the
platform's table model in one clock (`dv/gates/README.rst`). `make gates` also started the whole small-build
netlist (383,792 cells, an earlier commit) from unknown state in Icarus: every control output was known in
every cycle of the 3,600 transmit cycles after reset, and the ID register read correctly in the first cycle
after the transmit reset ended and at the end.


## Known issues

Each line is a failing test kept in the suite as an expected failure, a missed target, a feature not yet
built, or a weakness found by a test, a review or reasoning.

| Area | Issue |
|---|---|
| MSP | Every MSP switch is a hit of about 5.5 frames on the E1s of the moved VC-4s, even between two healthy lines. No bit is repeated only while the new line's copy lags by less than 5 frames (1,280 UI), and a larger lag repeats its excess once. The hit shows as TU-AIS and V5 RDI, so an SNCP selector with a hold-off under 5 frames can move to its other copy. The lanes' own bench drives one line only, so the hit is covered by the top-level cases alone. |
| Concatenation | A group forming from single AU-4s is in AU-AIS for about 13 frames, and the bytes ahead of the first H1 with the concatenation indication (rows 0 to 2) leave as the tail of the old VC-4. A single AU-4 whose H1 and H2 are corrupted into exactly the concatenation indication stops for a few frames. The byte marks and the receive rule are exercised by the top-level cases only. An upstream NDF on a through AU-4 or AU-4-Xc costs a receiver of the transmit line the container that starts at the new J1, and the interrupted container ends in fixed stuff, because the transmit NDF follows a frame later and a 64-byte store cannot bring it forward. B3 errors are counted across it. The drop path gets only bytes the upstream sent. A group takes about 15 frames to show in the status after it forms. |
| HO pointer | A line that turns to noise reaches AU-LOP at its 8th noise frame, because every frame that is neither the active normal pointer nor AIS extends one run. This is stricter than G.783's separate counts for mixed sequences (4 invalid pointers, an NDF and 3 invalid pointers give LOP here). Until then the E1s carry noise, up to 219 bytes each, the last of them 9.02 frames after the noise began (`msp_on_lof`). After an upstream NDF with a pointer jump the E1s of that VC-4 carry all-ones for up to 10.3 frames (5.86 at STM-16), because the multiframe phase is unknown for two frames, the lanes wait for the next TU-12 pointer word, and the desynchronizer restarts at the next V5 and refills. The lanes report TU-AIS meanwhile, so with no SNCP hold-off those E1s move to the other copy (`pointer_events`, `pointer_events_tu_sweep`). A third equal new pointer that moves the offset also discards the realigned container's bytes ahead of its J1. AU-LOP and AU-AIS are not told apart downstream of the pointer processor. The reference model's line parser still uses the older interpreter, without the run rule. |
| Framer | A noisy line that also carries a payload framing word is never declared, because both candidates keep failing B1. More than three recurring payload words at the true offset can delay declaration. An errored STM-16 line took 4.09 frames in the framer's bench (the 4-frame target applies to clean streams). |
| Section overhead | The B2 errors of an MS-AIS frame before acceptance are counted, so with a low threshold they can raise B2 excessive, and MSP SF, one frame before MS-AIS is declared. An M1 count from just before a signal fail is still sent in the first M1 after it, because the count belongs to a frame received before the fail. |
| Desynchronizer | Leak rates other than the fastest are checked against the model's leak steps, with the RTL equal to the model stamp for stamp, and not by phase against the source, and full absorption is run only at the fastest rate. The desynchronizer's own bench with C-bit errors in most multiframes measures 0.307 UI peak-to-peak from frame 240 with the reset loop settings, and 0.184 UI with the bench's own acquisition settings. After an SNCP hand-over a residue under 1 UI is left to the loop, which leaves the settled jitter at +50 ppm between 0.19 and 0.25 UI (0.233 UI worst at the top level). |
| Mapper | An E1 that stops abruptly can cost one counted slip. An upstream that offers a byte one visit later than the specification allows leaves about 33 bits of margin from empty (estimate, not measured). |
| Low-order | Recovery after a source change took up to 4.92 frames at STM-16 in the lane's bench. BIP-2 excessive and degraded use fixed 32-multiframe blocks rather than the G.783 statistical rule. LO UNEQ and PLM are SNCP signal fails whatever the AIS enables say. SNCP commands wait while a commit is busy. Under TIM or UNEQ consequent action the lane's marks can be set with `valid` low (nothing reads them). |
| Protection spec | Through TU-12 pointers change without NDF at an MSP switch, so a downstream interpreter reads the change as a new pointer. Two commits in consecutive transmit frames can land in one receive frame when the transmit clock is faster, and the receive copy then skips the first one for a frame (the configuration proof assumes commits a receive frame apart). |
| Reset | B1 and B2 of the first two frames after a transmit reset are sent as zero by rule, so a receiver counts B1 and B2 errors in the second frame. The gate-level X check has not been repeated since. |
| Tests | The two-core CI time (78.5 minutes against 90) was measured at an earlier commit, and not again after the last cases were added. `second_counters` must run past an 8,000-frame boundary at STM-1 and takes about 16 CPU minutes under coverage, nearly all of it in the simulated design, so it sets a floor under the CI time on a small machine. The `hopp` and `lo_rx` unit benches read signals inside the design, so their harnesses keep every signal public, which slows them. |
| Timing | Every synthesis margin is before placement and without wire load. The registered row number of each tile grid drives the read multiplexer of every data bit through a chain of 13 to 17 buffers on the worst paths. The RAM wrappers' address checks start at the second clock edge, so an out-of-range access on the first edge after reset is not caught. |
| Implementation | Laid out on their current RTL: `cpd_tx_soh`, `cpd_rx_framer` and `cpd_rx_soh`. The layouts of `cpd_hopp`, `cpd_ho_pohgen` and `cpd_ho_pohmon` predate their current RTL, and `cpd_vc4_xc`, `cpd_cfg_cdc`, `cpd_desync`, `cpd_vc12_xc`, `cpd_host`, `cpd_mapper` and `cpd_lo_rx` have not been laid out (the last three with `PNR_TILE_BITS=1024`). The full design is only synthesized. The top-level test on the whole synthesized netlist has not run (its Verilator build was unfinished after 57 minutes), and only routed unit netlists have run a top-level case. The Icarus X check cannot take a routed unit inside the RTL, because Icarus cannot parse the RTL's concurrent assertions. |
| Formal | The elastic-store proof rests on about 40 helper invariants, with the line status inputs free, the receive reset only at the start, N = 1 and no concatenated slots, and it does not show that the right bytes carry the discard flag. Its failing mutants fail in the induction step, so they give no trace, and its cover task reaches only shallow states (the simulation counts show the checks fire). At a clock ratio of 1.5 the overrun limit leaves one word of margin. |
| Release | Release 1.0 is not tagged. The three expected failures that held it (the split-map frame, the MSP command switch and the TU-12 adjustments after an AU-4 NDF) are fixed and no case is an expected failure, but a release also needs every unit laid out on its current RTL and the top-level test on the synthesized netlist, and neither is done. |
| Not built | VC-3, virtual concatenation, tandem connection monitoring, STM-64 and E1 retiming, all of them later work. |
