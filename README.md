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
| receive SOH | B1, B2, B2 excessive and degraded, J0 with CRC-7 and TIM, K1/K2 and S1 filters, MS-AIS, MS-RDI, M1, DCCR and DCCM FIFOs, per-frame report to the transmit domain |
| HO pointer processor | AU-4 interpreter (NORM, AIS, LOP, NDF, increment, decrement, concatenation), dual-clock elastic store with Gray pointers per slot, pointer regeneration from fill, counted slips, AU-4-4c groups |
| HO POH | B3, J1 (16 or 64 bytes) with TIM, C2 with PLM and UNEQ, G1 REI and RDI, H4 with LOM, squelch on PLM and LOM, POH generation for the add VC-4s with G1 from the dropped copy |
| VC-4 cross-connect | 2N-byte ping-pong time-slot interchange, any slot map, NDF and renew on a source change, 1+1 MSP selector with commands and WTR |
| low-order receive | Position from VC-4 labels, 63 x N TU-12 pointer interpreters per lane in RAM, V5 BIP-2, REI, RFI, RDI, signal label, J2 TIM, K4, fast acquisition after a source change |
| VC-12 cross-connect and SNCP | Two-bank per-E1 and add inverse tables with duplicate refusal, per-E1 selector with hold-off, WTR and commands |
| desynchronizer | C-12 destuffing into per-position drop stores, per-E1 NCO with PI loop and pointer leak, egress stamps, all-ones while squelched and until refilled, gap-corrected SNCP hand-over |
| mapper | Ingress visits with sequence check, per-E1 stores, C-12 justification from stamped fill, V5, J2, fixed TU-12 pointer with NDF, TUG multiplexing, ingress loss and unequipped positions |
| transmit SOH | Timing generator and tributary time base, A1/A2, J0, B1, B2, K1/K2 with automatic MS-RDI, S1, M1, DCC insertion, forced MS-AIS, scrambler |
| performance and host | APB4 with wait states and PSLVERR, shadow and active configuration with frame-aligned commit, receive-domain snapshots, indirect table access, one-second counters, alarm tree and `irq`, transmit DCC FIFOs |

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with `cpd_small.f` and `cpd_large.f` |
| `dv/model/` | Python and NumPy reference model of the upstream and downstream multiplexers |
| `dv/tb/`, `dv/tests/` | Top-level harness and tests (cocotb on Verilator) |
| `dv/unit/` | Unit testbenches |
| `dv/mutants/` | Mutant table and scripts |
| `doc/` | Interface specification, unit documents, design review |
| `syn/` | Elaboration script |
| `sw/cpd_regs.h` | Register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with cocotb 2.1.0, pytest,
pytest-xdist and NumPy (`dv/requirements.txt`).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `rtl/cpd_lint.vlt` and inline, each with a reason. |
| `make elab` | Yosys elaborates both builds and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make test` | Unit and top-level tests and the model's own tests, from random initial state with assertions on. |
| `make formal` | SymbiYosys proofs under `syn/formal`. A failed, undecided or timed-out proof fails the target. |
| `make coverage` | The whole test suite with Verilator line, branch and cover-point coverage, then the report against 90%. |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of `rtl/` and runs its test, which must fail. |

CI runs `.ci/run`, which installs the Python packages and runs `make lint`, `make elab`, `make formal`,
`make test` with coverage collection and its report, and `make mutants`.

## Results

Every figure below was measured by `make test` (the test named in the last column), small build unless
stated, on fixed seeds from random initial state with assertions on.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Framing | Clean frame within 4 frames at any of the 8 bit offsets | 1.96 to 2.09 frames, STM-1, with a false A1/A2 word one bit off the true grid every frame. 1.18 to 1.98 frames at STM-1 and STM-16 in the framer's own bench | `framing`, `test_rx_framer.py` |
| MSP switch | Move within 1 frame of the defect, E1s error-free within 8 frames | LOS: moved 0.99 frames after LOS was seen, E1s resumed 1.77 frames after the loss. LOF: moved 0.01 frames after LOF, E1s clean 7.48 frames after the switch. B2 degraded: moved 1.01 frames after the level was polled | `msp_switch`, `msp_on_lof`, `b2_msp` |
| SNCP switch | Move within 1 frame of the defect, E1s error-free within 8 frames | Moved 0.01 frames after TU-AIS was declared, the switched E1s resumed 0.06 frames after the declaration | `sncp_switch` |
| Pointer leak | Steps of at most 1/8 UI, absorbed within 64 frames | Largest step 0.125 UI. Within 0.17 UI of the final phase 66 frames after the adjustment (top level), within 0.18 UI after 64 frames (unit bench) | `pointer_leak`, `test_desync.py` |
| Jitter | At most 0.25 UI peak-to-peak over any 32 frames without pointer activity, offsets up to 50 ppm | 0.196 UI worst over frames 260 to 360 of a looped run at -50 to +50 ppm. 0.222 UI over frames 62 to 110 of the drop path at +/-20 ppm line offsets | `jitter_settled`, `drop_path` |
| BIP and REI counts | Every B1, B2, B3 and V5 count and M1, G1 and V5 REI match the model frame for frame | B1, B2, B3, M1 and G1 REI equal the model for bursts of 1 to 6 errors. V5 BIP-2 equal at 63 of 63 positions. G1 and V5 REI equal across an MSP and an SNCP switch | `error_counts`, `rei_across_msp`, `rei_across_sncp` |
| Bit integrity | Every E1 bit leaves exactly once and in order while the path is free of defects | 63 E1s at -50 to +50 ppm on the add path, the drop path and the loop (20,576 bits or more per E1). STM-16: 48 E1s with every slot map reversed | `add_path`, `drop_path`, `loop`, `reversed_through` |

The loop case also reports 0.547 UI peak-to-peak against the ingress arrival times over frames 60 to 100, when
the loop has not yet settled. That figure is printed and not held to the target.

The formal proofs (`make formal`) are unbounded proofs of the asynchronous FIFO, the Gray-pointer
synchronizer, the reset synchronizer and the mapper's two-bank table commit, listed in
`syn/formal/README.rst`.

Coverage was measured by `make test` with `CPD_COVERAGE=1` and `make coverage-report`, as `.ci/run` does it
(111 passed, 3 expected failures): 99.78% of RTL lines and 98.86% of branches against the 90% target, with the
exclusions and their reasons in `dv/coverage/exclusions.tsv`, and all 24 of the test plan's cover points hit.
The test plan and cover points are in `doc/verification.rst`.

`dv/mutants/mutants.tsv` holds 29 rows. In the last `make mutants` run 25 were killed, two survived that are
waived as equivalent in `dv/mutants/waived.tsv`, and two survived that are listed in `dv/mutants/open.tsv`.

A full `.ci/run` on a clean clone passed in about 34 minutes on 8 cores.

## Known issues

Each line is a failing test kept in the suite as an expected failure, a missed target, a feature not yet
built, or a weakness found by a test, a review or reasoning.

| Area | Issue |
|---|---|
| MSP | When the two lines' H4 phases are two frames apart, a forced MSP switch puts the E1s in all-ones from about 16 frames after the switch until about 16 frames after the switch back (`msp_mid_multiframe`, expected failure). After an MSP switch on MS-AIS the E1s resume 8.97 frames after the declaration, against the 8-frame target (`protection_targets`, expected failure). |
| SNCP | A hand-over at equal gap-corrected fill still leaves a residue of up to about 4 UI, which the leak drains over the following frames. The output phase walks by up to 6.0 UI, and 6.26 UI peak-to-peak over 32 frames was measured after a switch (`sncp_handover_phase`, expected failure). The specification does not yet say whether a switch counts as pointer activity for the jitter rule. |
| HO pointer | Before LOF, random noise decodes as an enabled NDF with an in-range offset in about 23% of frames, which clears the invalid-pointer count, so AU-LOP does not follow and the E1s carry noise bytes until LOF (up to 28.7 frames). An NDF with a pointer jump delivers up to 26 errored bytes per E1 before the jump without a declared defect. AU-LOP and AU-AIS are not told apart downstream of the pointer processor. |
| Framer | A noisy line that also carries a payload framing word is never declared, because both candidates keep failing B1. More than three recurring payload words at the true offset can delay declaration. An errored STM-16 line took 4.09 frames in the framer's bench (the 4-frame target applies to clean streams). |
| Host visibility | The accepted J0 trace, K1/K2, K2 bits 6 to 8 and S1 values cannot be read by the host, only their change events and the MS-AIS and MS-RDI levels. Transmit K2 bits 6 to 8 are 000 unless MS-RDI is sent. |
| Desynchronizer | The overflow slip and leak rates other than the fastest are not tested. The desynchronizer's own bench with C-bit errors in most multiframes measures 0.307 UI peak-to-peak from frame 240 with the reset loop settings, and 0.184 UI with the bench's own acquisition settings. |
| Mapper | Because the store RAM has no write mask, 72 of the 128 bits of an E1 store are usable, which leaves a model-estimated margin of about 3 bits at 50 ppm. An E1 that stops abruptly can cost one counted slip. |
| Low-order | Recovery after a source change took up to 4.92 frames at STM-16 in the lane's bench. J2 TIM compares whole 16-byte messages and does not check the J2 CRC-7. BIP-2 excessive and degraded use fixed 32-multiframe blocks rather than the G.783 statistical rule. LO UNEQ and PLM are SNCP signal fails whatever the AIS enables say. SNCP commands wait while a commit is busy. |
| Protection spec | Through TU-12 pointers change without NDF at an MSP switch, so a downstream interpreter reads the change as a new pointer. B2 is checked during MS-AIS, so an MS-AIS episode can raise B2 degraded or excessive. |
| Tests | `second_counters` runs past an 8,000-frame boundary and takes several minutes. The test harness `dv/tb` is not in `make lint`. The large build runs `add_path`, `loop` and `reversed_through` only. |
| Implementation | Nothing has been synthesized for ASAP7 or placed and routed yet (`make synth` and `make pnr` do not exist), so the 311.04 MHz clock is unverified. RAMs above 4,096 bits are not yet mapped to `fakeregfile` or `fakeram` tiles. The mapper builder is 776 lines, past the split guideline. |
| Mutants | Rows 19 (mapper C bits in the VC-12 where a position becomes equipped, which the mapper document does not yet specify) and 24 (the low-order `ndf` mark outside a valid beat) survive without a test. |
| Not built | VC-3, virtual concatenation, tandem connection monitoring, STM-64 and E1 retiming, all of them later work. |


