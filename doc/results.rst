Results
=======

Copepod-ADM is measured in the small build (STM-1, 63 E1s) and, where a row names STM-16 or the large build,
in the large build with a subset of tributaries active. The test plan, with every case, is in
``doc/verification.rst``.

Targets
-------

Every figure in the table was measured by ``make test`` (the test named in the last column), on fixed seeds
from random initial state with assertions on. The figures of ``second_counters`` and of the STM-16 cases other
than ``add_path``, ``loop`` and the concatenation cases were measured by ``make test`` at the commits of
their cases, and these cases now run in ``make test-release``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 48 20

   * - Target
     - Requirement
     - Measured
     - Test
   * - Framing
     - Clean frame within 4 frames at any of the 8 bit offsets
     - 1.96 to 2.09 frames, STM-1, with a false A1/A2 word one bit off the true grid every frame. STM-16:
       2.00 to 2.11 frames. 1.18 to 1.98 frames at STM-1 and STM-16 in the framer's own bench
     - ``framing`` (both builds), ``test_rx_framer.py``
   * - MSP switch on a defect
     - Move within 1 frame of the defect, E1s error-free within 8 frames
     - From the declaration: LOS moved 0.99 frames, E1s clean 6.51 frames. LOF, timed from the start of the
       earliest frame in which the model allows the declaration (the host saw the declaration 1.00 frame
       later): moved 1.01, clean 6.53. MS-AIS moved 0.56, clean 6.08. B2 excessive moved 0.01, clean 5.53.
       SD, LOS, LOF and MS-AIS switches in mid-multiframe with the lines' H4 phases 0 to 3 frames apart,
       both directions: at most 6.53 frames, all-ones until the E1s resume and no bit repeated. STM-16:
       moved 0.94 frames after LOS, E1s resumed 1.74 frames after the loss
     - ``msp_resume_los``, ``msp_resume_lof``, ``msp_resume_ms_ais``, ``msp_resume_b2_exc``,
       ``protection_targets``, ``msp_matrix_h4_0`` to ``msp_matrix_h4_3``, ``msp_switch`` (large)
   * - MSP switch by command
     - E1s error-free within 8 frames
     - Forced and manual switches in the middle of a TU-12 multiframe with the lines' H4 phases 0, 1, 2 and 3
       frames apart and different AU-4 pointers, both directions: the slowest E1 resumes 5.47 to 5.55 frames
       after the switch, all-ones until then and no bit repeated
     - ``msp_mid_multiframe_in_phase``, ``msp_mid_multiframe_h4_1``, ``msp_mid_multiframe``,
       ``msp_mid_multiframe_h4_3``, ``msp_matrix_h4_0`` to ``msp_matrix_h4_3``
   * - SNCP switch
     - Move within 1 frame of the defect, E1s error-free within 8 frames
     - Moved 0.02 frames after TU-LOP was declared, E1s clean 0.05 frames after the declaration. STM-16:
       moved 0.02 frames after TU-AIS
     - ``protection_targets``, ``sncp_switch`` (both builds)
   * - SNCP hand-over
     - Steps of at most 1/8 UI, at most 8 UI in all, 0.25 UI peak-to-peak over 32 frames from 64 frames
       after the switch
     - Largest step 0.062 UI, largest movement 0.834 UI, worst settled 0.131 UI over 24 hand-overs (both
       directions, copies at the peak and trough of their fill ripple, with and without data next to the V
       bytes, -50, 0 and +50 ppm). 0.063, 0.702 and 0.216 UI in the desynchronizer's bench. Measured at
       6a5a808
     - ``sncp_handover_phase``, ``test_desync.py``
   * - Hold-off and wait-to-restore
     - Hold-off up to 10 s, wait-to-restore up to 12 minutes
     - SNCP hold-off of 16 frames moved 16.01 frames after TU-AIS, an 8-frame TU-AIS left it in place. SNCP
       and MSP wait-to-restore interrupted by a new request restarted and ended 23.96 and 10.02 frames after
       the last clear (24 and 10 set). Unit benches: hold-off 80,000 frames ended after 80,046, SNCP
       wait-to-restore 5,760,000 after 5,760,037, MSP wait-to-restore exact at 1 to 16,777,215 frames, each
       across its counter wrap
     - ``sncp_holdoff``, ``sncp_wtr_interrupted``, ``msp_wtr_interrupted``, ``test_vc12_xc.py``,
       ``test_msp_wtr.py``
   * - Pointer leak
     - Steps of at most 1/8 UI, absorbed within 64 frames
     - Largest step 0.125 UI. Within 0.106 UI of the model's move 66 frames after the adjustment (top level),
       within 0.219 UI of the predicted phase after 64 frames (unit bench), measured at 6a5a808. At ``leak_rate`` 0 to 7 one 1/16 UI leak step every
       0.985, 2.02, 3.99, 8.04, 16.02, 31.99, 64.00 and 128.02 half frames in the model, whose stamps the RTL
       equals, against 2^leak_rate, so one adjustment is absorbed in 57.6 to 7,489 frames. One store
       overflow from repeated decrements: one counted slip, 96 bits skipped, none repeated
     - ``pointer_leak``, ``test_desync.py`` (``test_desync_leak_rates_and_overflow`` for the leak rates and
       the overflow)
   * - Jitter
     - At most 0.25 UI peak-to-peak over any 32 frames without pointer activity, offsets up to 50 ppm, from
       256 frames after the path start
     - 0.169 UI worst (E1 4 at -43.5 ppm), no E1 above 0.25 UI. Every 32-frame window from 256 frames after
       each E1's first data byte to the end of the run (123 to 126 frames judged), the phase taken against
       the E1's own source clock with no fitted line. 63 E1s at -50 to +50 ppm dropped from a clean west line
       on ``tx_clk`` with fixed pointers, copy B dead, ``DESYNC`` at its reset value 0x83C61000. With 63 E1s
       at 1.5 to 6 ppm either side of nominal whose first justification leaves 255 to 299 frames after the
       path start (110 to 157 frames judged after it), 0.176 UI worst in each of the two runs. Measured at
       365d5d6 and 1f4e1ce
     - ``jitter_e1``, ``jitter_e1_near_nominal`` (``make test``)
   * - BIP and REI counts
     - Every B1, B2, B3 and V5 count and M1, G1 and V5 REI match the model frame for frame
     - B1, B2, B3, M1 and G1 REI equal the model for bursts of 1 to 6 errors. V5 BIP-2 equal at 63 of 63
       positions. G1 and V5 REI equal across an MSP and an SNCP switch. From the accepted MS-AIS on no B2
       count and no B2 defect, B1 counted, and the B2 errors of the frames before acceptance counted and
       sent in M1, as the model gives. B3 over a VC-4-4c and a VC-4-16c equal the model
     - ``error_counts``, ``rei_across_msp``, ``rei_across_sncp``, ``b2_during_ms_ais``, ``concat_4c``,
       ``concat_16c``
   * - Bit integrity
     - Every E1 bit leaves exactly once and in order while the path is free of defects
     - 63 E1s at -50 to +50 ppm on the add path, the drop path and the loop (20,576 bits or more per E1).
       STM-16: 48 E1s with every slot map reversed. C-4-4c and C-4-16c payloads byte-exact through the block
       in both directions across increments and decrements
     - ``add_path``, ``drop_path``, ``loop``, ``reversed_through``, ``concat_4c``, ``concat_16c``
   * - Mapper store
     - At least 16 bits from empty and from full at +/-50 ppm, no slip at +/-100 ppm
     - 40 to 41 bits from empty and 41 to 44 bits from full at -100, -50, 0, +50 and +100 ppm with every
       byte offered at the latest visit the bus allows, no slip
     - ``test_mapper.py::test_mapper_margin``
   * - Concatenated groups
     - No byte of a group on a slot whose map breaks it
     - No frame without AU-AIS on the 7 slots blocked by a split map, nor on the 8 blocked slots of groups
       formed from AU-AIS and from LOP over 29 frames. Single AU-4s left AU-AIS last in transmit frame 11
       with the groups queued at frame 10, never with the concatenation indication
     - ``concat_split_map``, ``concat_split_forming`` (large)
   * - One-second counters
     - Counters flip every 8,000 frames
     - The snapshot, current and total banks of B1, B2 and M1 equal the sums from the line's error plan
       across the 8,000-frame boundary, on a looped line with errors and M1 values laid by the harness, and
       the east counters read zero
     - ``second_counters``
   * - Pointer interpretation
     - AU-LOP on a line that turns to noise, no byte of an unsent container delivered after an NDF, every
       accepted TU-12 adjustment followed
     - AU-LOP at the 8th noise frame in each of three bursts, equal to the model frame for frame. After an
       NDF with a pointer jump no byte of the container whose start was never sent reaches an E1, and each
       E1 jumps forward once. TU-12 increments and decrements 0 to 16 frames after an AU-4 NDF (every gap,
       both kinds, on either line) are followed with every E1 bit-exact or all-ones, the longest all-ones
       run 10.3 frames after an NDF. Increments in the first multiframe after the NDF and 8 to 11 frames
       after it pass in both builds
     - ``test_hopp.py`` (``noise_pointer_lop``, ``ndf_jump_no_foreign_byte``), ``pointer_events``,
       ``pointer_events_tu_close`` (both builds), ``pointer_events_tu_sweep``,
       ``pointer_events_tu_sweep_east``
   * - Section status
     - Readable accepted K1, K2, S1, J0, J1, J2 and orderwire, never a mix of two values
     - A request, bridge and release K1/K2 sequence read after each interrupt, J0 and J1 traces read back
       byte-exact, E1, F1 and E2 against the model, every transmit K2 override and its release on both
       ports, J2 with a bad CRC-7 never accepted. A west receive reset alone in traffic raised the K1/K2
       event and ``irq`` 3 frames after the reset with ``RX_K`` reading zero, and the re-accepted value 2
       frames later
     - ``section_status``, ``tx_k_overrides``, ``j2_crc``, ``k_after_rx_reset``

The MSP hit is kept from the far end and the host. In ``msp_matrix_h4_0`` to ``msp_matrix_h4_3`` no E1 sent
V5 RDI on the transmit line from 2 frames before to 12 frames after any forced, manual or SD switch between
healthy lines, ``TBL_LO_STS`` word 0 bit 15 showed the hit from about 0.02 to 5.12 frames after the switch
with bit 7 clear, and no lane status event was raised. In ``msp_hit_tu_ais`` a TU-AIS already on the new line
was shown and sent as RDI from the first V5 after the switch, and TU-AIS that started 8 frames before the
switch and 1 frame after it was declared 10.04 and 14.21 frames after the switch, where the model places the
third AIS pointer at 10.01 and 14.01 frames. The lane's own bench (``test_lo_rx_hit``) declared a TU-AIS that
started two frames into the hit 11.65 frames after the switch. These figures were measured with the RTL of
commit 698bc0d by the cases of ``make test``.

E3 and DS3 targets
~~~~~~~~~~~~~~~~~~

The E3 and DS3 cases run in the small build with an E3 group in TUG-3 0, a DS3 group in TUG-3 1 and 21 E1s in
TUG-3 2. The figures below were logged by the cases named in the last column, run with pytest as
``make test`` and ``make test-release`` run them. The rows on bit integrity, BIP and REI, protection and line
offset were measured on the first integration of the E3 and DS3 units (commit eee167d), and their
cases pass unchanged on the redesigned RTL of this tree, where they were not measured again. The rows on leak
credits, closure cases and LOM were measured on the redesigned RTL (commits 6f10380 and 95b298f), and the
rows on slips, C bits and counters on the RTL of this tree. The cases marked release run in
``make test-release``.

.. list-table::
   :header-rows: 1
   :widths: 18 30 34 18

   * - Area
     - Target
     - Measured
     - Case
   * - Bit integrity
     - Every E3 and DS3 bit once and in order while the path is free of defects
     - Held on the add side, the drop side and through the loop at -20, 0 and +20 ppm, with the 21 E1s
       bit-exact beside the groups, and every egress byte within the egress rule
     - ``add_path``, ``drop_path``, ``loop``
   * - BIP and REI
     - B3 and G1 REI counts of each VC-3 equal to the model frame for frame
     - Equal on both lanes for both groups, with scripted B3 errors and far-end REI, and the add G1 REI
       equal to copy A's B3 errors
     - ``drop_path``, ``loop``
   * - Pointer leak
     - One TU-3 adjustment in steps of at most 1/8 UI, absorbed within 64 frames (fastest leak)
     - E3 increment +5.41 UI (model +5.30), DS3 decrement -7.28 UI (model -7.35), largest step 0.0625 UI,
       within 0.25 UI of the final phase from 64 frames on
     - ``tu3_leak``
   * - Group slip
     - A store that runs dry or overflows slips, the slip is counted, and no byte leaves twice
     - Under a TU-3 adjustment in every other frame the E3 store ran dry 119.0 frames after the host saw the
       first one (model 116.0 to 119.2), sent 42 all-ones bytes and re-centred 56 bits forward. The DS3 store
       overfilled after 108.1 frames (model 109.4 to 113.4) and re-centred at once, 327 bits forward. The
       slip counter rose by 2, and both tributaries ran in order to the end
     - ``tu3_burst_slip``
   * - C-bit errors
     - Majority vote on every justification opportunity, and B3 counts equal to the model frame for frame
     - One or two of five C bits flipped in nine frames on every E3 opportunity and on three DS3 rows a frame:
       both groups bit-exact. Three of five flipped once per rate: exactly one decision turned per group (an
       E3 data bit lost, a DS3 stuff bit taken as data), the egress following the source with that bit, and
       the loop's move within 0.062 UI of the model's. Copy A's B3 counts and the REI sent for them equal to
       the model
     - ``cbit_errors``
   * - VC-3 counters and alarms
     - B3, REI, TU-3 increment, decrement and NDF counters of every VC-3 in the one-second banks, status and
       change events as the host interface gives them
     - Counts equal to the injected errors and the model's pointer events on both lanes, in the current,
       snapshot and total banks, within the first second and across the first boundary. No NDF counted at a
       fast acquisition, no change event at a pointer move, one at each defect and C2 change
     - ``test_top_vc3_counts.py``
   * - Leak credits at any AU-4 pointer
     - As above, with the carrying AU-4 pointer away from a multiple of 87, and with a TU-3 and an AU-4
       adjustment in one frame
     - TU-3 adjustment at AU-4 pointer 562: within 0.044 UI (E3) and 0.019 UI (DS3) of the predicted move from
       64 frames on. TU-3 and AU-4 adjustment in one frame: within 0.010 UI at both rates. Steps of at most
       1/8 UI. The E3 offset of -0.044 UI is the part of the credit that the leak keeps (180/4096 UI)
     - ``test_top_vc3_leak.py``
   * - Mode and structure changes
     - Taken at a frame boundary, each group's mode latched at its first visit after it
     - E1 to E3, E3 to DS3 and DS3 to E1 taking effect at visit 0, 10 and 20 of the group's ingress pass and at
       the egress pass on the 21/22-cycle edge: the other groups bit-exact, every egress pass in the mode the
       rule gives, the TU-3 pointer, NDF and J1 exact on the line
     - ``mode_change_*`` (``test_top_vc3_closure.py``)
   * - Two groups on one drop TUG-3
     - Both bit-exact
     - Two E3 groups on copy A TUG-3 0: both egresses bit-exact, both add G1s carry its B3 errors as REI, B3
       and REI of both lanes equal to the model frame for frame
     - ``two_groups_one_tug3``
   * - Resets with groups in traffic
     - Each reset alone in mid-traffic, a host access in the first cycle after it
     - Transmit, west receive and east receive resets with E3, DS3 and E1 groups: access answered, no byte from
       before the reset afterwards. The E3 resumed 9.2 frames after the west and 16.8 after the east receive
       reset (the specification gives no bound)
     - ``tx_reset_groups``, ``rx_west_reset_groups``, ``rx_east_reset_groups``
   * - J1 of the add VC-3s
     - The byte of each frame from the transmit frame count
     - Every J1 on both ports equal to byte f mod 16 of the trace, and f mod 64 after the length change
     - ``j1_frame_phase``
   * - LOM beside a TU-3
     - H4 plays no part in a TU-3
     - LOM held 14 frames on a VC-4 carrying an E3 and 42 TU-12s, TIM shown with ``ho.ais_on_tim`` clear: the
       E3 bit-exact without TU-3 AIS, the TU-12s in TU-AIS
     - ``lom_beside_tu3``
   * - STM-16
     - Both lines, copy B
     - Looped E3 in slot 1 and DS3 in slot 15, and E3 and DS3 forced to copy B with B3 and REI of both lanes
       equal to the model frame for frame and the add G1 REI carrying copy B's errors only
     - ``large_tu3_loop_short``, ``large_copy_b_counts``
   * - Jitter
     - 0.25 UI peak-to-peak over any 32 frames without pointer activity, tributaries up to 20 ppm, from 256
       frames after the path start
     - E3 0.091, 0.117, 0.000, 0.112 and 0.088 UI and DS3 0.069, 0.070, 0.000, 0.071 and 0.071 UI at -20,
       -2.4, 0, +2.2 and +20 ppm. Every 32-frame window from 256 frames after the group's first data byte to
       the end of the run (124 frames judged), the phase taken against the tributary's own source clock with
       no fitted line. Both groups dropped from clean TU-3s on a west line on ``tx_clk``, copy B dead,
       ``DESYNC`` at its reset value 0x83C61000. Measured at 365d5d6
     - ``jitter_groups`` (``make test``)
   * - Protection
     - The group's selector moves within 1 frame of the defect and the tributary resumes within 8 frames
     - The selector moved in the same frame as the declaration on E3 AIS, DS3 LOP and LOS of the working
       line. The hand-over had one discontinuity (-81 E3 bits, -128 DS3 bits). The MSP hit rule held on
       both groups, with the new line's bytes about 5.2 frames after the switch
     - ``sncp_tu3_defects``, ``sncp_line_los``, ``sncp_timers``, ``msp_forced_switch``, ``msp_line_los``
   * - Line offset
     - Not a target: the block's own AU-4 adjustments count as pointer activity
     - With the line at +/-20 ppm (an AU-4 adjustment about every 65 frames) the steps are at most 0.063 UI,
       and over 32 frames the phase moves 1.66 and 1.78 UI for the E3 and 0.66 and 0.84 UI for the DS3, as
       the model gives for the same disturbance
     - ``tu3_jitter_line_offset`` (release)

Continuous integration
----------------------

``.ci/run`` installs the Python packages and runs ``make lint`` and ``make elab`` side by side, then
``make test`` with coverage collection and its report. On 6 cores or more, ``make formal`` and
``make mutants`` run beside the tests on two cores of their own (the tests take the rest), and the mutant
rows left when the tests end spread over every core. On a smaller machine the proofs run one task at a time
beside the tests, and the mutants follow at full width with the coverage report beside them. Mutant rows
that are expected to survive run their whole test and start first. Every Verilator build, mutant builds
included, takes the compiled Verilator runtime from ``build/verilated`` when an earlier build with the same
flags left it there, and the top-level harness is compiled at ``-O2``.

The runs below were made on clean clones with an empty ``HOME``. The coverage, mutant and formal figures
further down come from the row of commit 5b2bad3. Commit 5b2bad3 differs from this tree in one short top-level case
(``vc3_change_c2``), the model's G1 counting of a cut VC-3 with one model test, the split of ``cpd_lo_tu3``
into two files and documents. The eight-core row at bc7e0f8 is the landing run of the tree before this one.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 54

   * - Run
     - Commit
     - Time
     - Outcome
   * - Four cores (``taskset -c 0-3``, ``JOBS=4``), with the lower tracking gains, the geared group
       acquisition and the near-nominal E1 cases, beside a layout and other test runs on the other cores
     - 1f4e1ce
     - 67.6 min, failed
     - 567 passed tests, 2 expected failures and 3 failures (the test stage took 58.0 min):
       ``test_cbit_errors``, ``tu3_burst_slip`` and ``test_burst_slip_on_the_model``, whose events fell
       inside the longer group acquisition. They were moved after it at ef69362 and pass there, run alone.
       Without the burst's slip ``cp_slip_group`` was not hit (84 of 85 cover points). Lines 99.8% (3,998 of
       4,006), branches 99.0% (2,375 of 2,398), 37 of 40 mutants killed, 2 proved equivalent and 1 waived.
       The ``cfg_cdc`` prove task reached its 600 s limit on the loaded machine (172 to 373 s in earlier
       runs), and every other formal task passed. No two-core run of this tree has been made
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``), with the jitter cases from 256 frames and the two
       crossing proofs
     - c3212b8
     - 110.8 min, which misses the 75 min aimed at for a two-core machine
     - 559 passed tests and 10 expected failures (the test stage took 95.7 min), lines 99.8% (3,993 of
       4,002), branches 99.1% (2,376 of 2,398), 85 of 85 cover points, 37 of 40 mutants killed, 2 proved equivalent and 1 waived, every formal task passed
       (967 s in all, of which 586 s for the FIFO's bounded check). A second two-core run of a later commit
       ran on two other cores beside it for its first 82 minutes and was stopped, and a layout ran on two
       more for its first 30 minutes
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``), with the jitter, configuration and reset cases
     - b4b4540
     - 56.7 min, failed
     - 513 passed tests, 15 expected failures and 2 failures (the test stage took 48.9 min), lines 99.8%
       (3,988 of 3,997), branches 99.1% (2,372 of 2,394), 85 of 85 cover points, 37 of 40 mutants killed, 2 proved
       equivalent and 1 waived, every formal task passed. The failures were ``test_cbit_errors``, whose flips fell
       inside the new group acquisition, and ``test_desync_path_start_reset_settings``, whose run folder was
       shared with a test running beside it. Both tests were mended afterwards and pass alone. Layouts ran
       on the other six cores beside it
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``), the E3 and DS3 closure cases, the group slip, C-bit and
       counter cases and the mutant proofs
     - 5b2bad3
     - 62.7 min, against the 75 min aimed at for a two-core machine
     - 414 passed tests and 2 expected failures (the test stage took 54.1 min), lines 99.8% (3,920 of
       3,929), branches 99.1% (2,342 of 2,364), 85 of 85 cover points, 37 of 40 mutants killed, 2 proved
       equivalent and 1 waived, every proof task passed. A layout of ``cpd_desync`` and the release cases
       ran on the other six cores beside it
   * - Eight cores (landing run)
     - bc7e0f8
     - 25.2 min, failed
     - 395 passed tests. Mutant rows 9 and 34 no longer found their lines after edits above them, and
       ``cp_slip_group`` was not hit, because the exact leak credits let ``tu3_pointer_events`` absorb its
       adjustments. ``make lint`` now checks every row's line, and ``tu3_burst_slip`` slips on purpose
   * - ``make test-release`` (``JOBS=3``, on the cores beside the first row)
     - 0c2aaa9
     - 31.3 min
     - 25 passed, ``vc3_counts_second`` among them
   * - ``make test-release`` (``JOBS=2``)
     - 6d7479d
     - 52.0 min
     - 24 passed, on the RTL before the lanes' RAM change and the split of the group egress
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``), the redesigned E3 and DS3 state and the new cases
     - dfdbcb0
     - not finished
     - Stopped with the session after 44 min, of which 40 in the test stage, with 225 of the about 400 tests
       passed and none failed. The test stage of the tree before the redesign (dcaf607), run the same way beside
       other work, had passed 101 tests after about 50 min and ended after 65.6 min. This tree's two-core
       time has not been measured
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``)
     - bc589d5
     - 80.4 min, which misses the 75 min aimed at for a two-core machine
     - 345 passed tests and 8 expected failures (the test stage took 67.7 min), lines 99.8% (3,618 of
       3,627), branches 99.0% (2,219 of 2,242), 60 of 60 cover points, 28 of 30 mutants killed and 2
       waived, every proof task passed. The release cases ran on the other cores beside it
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``)
     - d024254
     - 62.2 min, against the 75 min aimed at for a two-core machine
     - 279 passed tests and 5 expected failures of the E3 and DS3 units (the test stage took 51.1 min,
       6,125 CPU seconds), coverage as below, 28 of 30 mutants killed and 2 waived, every proof task passed.
       Place-and-route runs were using the other six cores.
   * - Two cores (``taskset -c 0,1``, ``JOBS=2``)
     - 68f12c7
     - 64.0 min
     - 193 passed tests (the test stage took 51.8 min), coverage as below, 28 of 30 mutants killed and 2
       waived, every proof task passed. Place-and-route runs were using the other six cores.
   * - Eight cores
     - 4e10f6f
     - 19.9 min
     - 193 passed, 28 of 30 mutants killed and 2 waived, every proof task passed. A unit layout was ending
       beside it during its first eight minutes.
   * - Two cores, every case in ``make test``
     - afefc58
     - stopped
     - After 62 min of the test stage 88 of 205 tests had run (7,028 CPU seconds), which put the run well
       past 75 min, so the 12 release cases were moved to ``make test-release``.
   * - The E3 and DS3 release cases (``pytest -m release`` on ``test_top_vc3.py``, ``test_top_vc3_events.py``,
       ``test_top_vc3_regs.py`` and ``test_lo_tu3.py``, six workers), on the redesigned RTL
     - dfdbcb0
     - 8.6 min
     - 12 passed, among them the add, drop and loop cases at -20 and +20 ppm, the jitter cases with the line
       off ``tx_clk`` or the tributaries at -20 and +20 ppm, and the STM-16 mixed map through both lines. The
       other release cases were not run on this RTL
   * - The 24 cases of ``make test-release``, run as ``pytest -m release`` in two parts on the cores beside
       the two-core run of bc589d5
     - bc589d5
     - 14.8 min (the 11 E3 and DS3 cases, one worker) and 16.3 min (the other 13, four workers)
     - 24 passed
   * - ``make test-release`` (``JOBS=3``, on the six cores beside the first row)
     - 68f12c7
     - 46.2 min
     - 12 passed
   * - Eight cores
     - 734617e
     - 34.5 min
     - 190 passed, before the test costs below were cut
   * - Two cores
     - 734617e
     - 101.1 min
     - 190 passed, tests 98 min, then the mutants
   * - Eight cores, nothing else running
     - c603e6a
     - 28.5 min
     - 190 passed tests and no expected failure

The test time was cut in three ways, without dropping a case or a check. The top-level harness compiles
Verilator's assertion-control query inline (``dv/tb/verilated_assert_inline.h``), which had taken a fifth of
the CPU of a top-level case, and the unit benches take the same header. Unit benches leave public only the
design signals that they read. Waits of many cycles in the top-level cases sleep on a timer instead of
waking Python on every clock. The cases below were measured alone under coverage, in CPU seconds.

.. list-table::
   :header-rows: 1

   * - Case
     - Before
     - After
   * - ``second_counters``
     - 1,084
     - 595
   * - ``reset_rx_west`` (STM-16)
     - 483
     - 268
   * - ``dcc_receive`` (STM-16)
     - 347
     - 117
   * - ``add_path`` (STM-16)
     - 225
     - 133
   * - ``test_hopp_large``
     - 432
     - 251
   * - ``test_ho_poh_n16``
     - 292
     - 143
   * - ``test_host_counters_large`` with its build
     - 180
     - 142
   * - Every unit bench together
     - 2,351
     - about 1,720

``second_counters`` must run past an 8,000-frame boundary at STM-1. With the STM-16 cases other than
``add_path``, ``loop`` and the concatenation cases it takes about an hour of CPU, so these 12 cases run in
``make test-release`` before each release. Every plan cover point that they hit is also hit by a case that
CI runs (``pointer_events``, ``dcc_receive`` and ``dcc_transmit`` of the small build).

Coverage
--------

Coverage was measured in the two-core run of commit 5b2bad3 as ``.ci/run`` does it: ``make test`` with
``CPD_COVERAGE=1``, then ``make coverage-report``, with 186 simulation runs merged (the release cases are not
among them). The run gave 99.8 % of RTL lines (3,920 of 3,929) and 99.1 % of branches (2,342 of 2,364)
against the 90 % target, and all 85 of the test plan's cover points were hit. The E3 and DS3 logic is in
``cpd_top`` and is exercised by the top-level cases as well as the unit benches. The table below gives the
figures per unit. The exclusions and their reasons are in ``dv/coverage/exclusions.tsv``.
``dv/coverage/report.py`` fails on an unhit or absent plan cover point. The method and the cover points are
described in ``doc/verification.rst``.

.. list-table:: Line and branch coverage per unit
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
   * - ``common``
     - 54
     - 54
     - 61
     - 62
   * - ``desync``
     - 491
     - 491
     - 409
     - 412
   * - ``hopath``
     - 383
     - 383
     - 226
     - 228
   * - ``hopp``
     - 266
     - 266
     - 120
     - 122
   * - ``host``
     - 591
     - 592
     - 216
     - 216
   * - ``lorx``
     - 789
     - 791
     - 507
     - 512
   * - ``mapper``
     - 405
     - 410
     - 371
     - 376
   * - ``rxline``
     - 298
     - 298
     - 161
     - 164
   * - top (``cpd_top``, ``cpd_pkg``)
     - 30
     - 30
     - 0
     - 0
   * - ``txsoh``
     - 128
     - 129
     - 74
     - 74
   * - ``vc12xc``
     - 485
     - 485
     - 197
     - 198
   * - Total
     - 3920
     - 3929
     - 2342
     - 2364

.. list-table:: Exclusions applied
   :header-rows: 1
   :widths: 34 16 16 34

   * - Place
     - Lines
     - Branches
     - Reason
   * - ``rtl/*.sv`` ```ifndef SYNTHESIS``
     - 84
     - 48
     - Assertion support logic, never synthesized
   * - ``rtl/*.sv`` ``/\breturn\b/``
     - 147
     - 158
     - Function arms that return, not counted by Verilator 5.052
   * - ``rtl/cpd_pkg.sv`` ``*``
     - 65
     - 10
     - Package functions, constants built during elaboration or inlined at callers
   * - ``rtl/host/cpd_host_counters.sv`` ``function pend_width``
     - 4
     - 8
     - Sets counter widths during elaboration only

The points left unhit are single arms. They include the idle read cycle of the dual-clock RAM, the wrap of
the received AU-4 pointer offset at either end of its range on an increment or decrement, revertive MSP with
a zero WTR, an out-of-range slot on the ingress bus, an unmapped configuration index, the ``default`` row of
the SOH decode in ``cpd_tx_soh``, and a few ``?:`` arms in the desynchronizer, mapper, low-order monitor, J1
trace table, framer and VC-12 cross-connect. ``report.py --missed`` lists them with their lines.

.. list-table:: Cover points (hits in the run of commit 5b2bad3)
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Hits
   * - ``cp_access_after_rx_east_reset``
     - 4
   * - ``cp_access_after_rx_west_reset``
     - 13
   * - ``cp_access_after_tx_reset``
     - 6
   * - ``cp_au4_and_tu12_adjust``
     - 21
   * - ``cp_au4_inc_after_ndf``
     - 3
   * - ``cp_b1_counted_ms_ais``
     - 105
   * - ``cp_b2_suppressed_ms_ais``
     - 197
   * - ``cp_c3_cbit_one_outvoted``
     - 5,975
   * - ``cp_c3_map_ds3_data``
     - 2,609
   * - ``cp_c3_map_ds3_stuff``
     - 5,232
   * - ``cp_c3_map_e3_less``
     - 9
   * - ``cp_c3_map_e3_more``
     - 6
   * - ``cp_commit``
     - 172
   * - ``cp_dcc_overflow``
     - 72
   * - ``cp_dcc_sent``
     - 40
   * - ``cp_dccm_received``
     - 132,103
   * - ``cp_dccr_received``
     - 44,238
   * - ``cp_false_word_rival``
     - 8
   * - ``cp_frame_offset_0``
     - 6
   * - ``cp_frame_offset_1``
     - 5
   * - ``cp_frame_offset_2``
     - 6
   * - ``cp_frame_offset_3``
     - 71
   * - ``cp_frame_offset_4``
     - 1
   * - ``cp_frame_offset_5``
     - 17
   * - ``cp_frame_offset_6``
     - 1
   * - ``cp_frame_offset_7``
     - 1
   * - ``cp_group_16c_formed``
     - 1
   * - ``cp_group_4c_formed``
     - 7
   * - ``cp_group_holdoff_expired``
     - 1
   * - ``cp_group_mode_change_add``
     - 35
   * - ``cp_group_mode_change_drop``
     - 35
   * - ``cp_group_shared_tug3``
     - 6,977
   * - ``cp_group_split_ais``
     - 437,229
   * - ``cp_group_wtr_expired``
     - 1
   * - ``cp_h4_sequence_error``
     - 236
   * - ``cp_j2_accepted``
     - 2
   * - ``cp_j2_crc_rejected``
     - 3
   * - ``cp_msp_switch_mid_multiframe``
     - 39
   * - ``cp_msp_tracker_handover``
     - 2,707
   * - ``cp_msp_wtr_expired``
     - 1
   * - ``cp_msp_wtr_interrupted``
     - 1
   * - ``cp_reset_rx_east_alone``
     - 4
   * - ``cp_reset_rx_west_alone``
     - 13
   * - ``cp_reset_tx_alone``
     - 4
   * - ``cp_rx_j0_accepted``
     - 84
   * - ``cp_rx_k_change``
     - 46
   * - ``cp_rx_ow_event_read``
     - 17
   * - ``cp_rx_s1_change``
     - 119
   * - ``cp_slip_desync``
     - 758
   * - ``cp_slip_group``
     - 2
   * - ``cp_slip_hopp``
     - 22
   * - ``cp_slip_mapper``
     - 3
   * - ``cp_sncp_holdoff_cancelled``
     - 151
   * - ``cp_sncp_holdoff_clear``
     - 2
   * - ``cp_sncp_holdoff_expired``
     - 4
   * - ``cp_sncp_holdoff_forced``
     - 13
   * - ``cp_sncp_holdoff_lockout``
     - 12
   * - ``cp_sncp_holdoff_manual``
     - 12
   * - ``cp_sncp_holdoff_sd_expired``
     - 2
   * - ``cp_sncp_holdoff_sd_started``
     - 2
   * - ``cp_sncp_switch``
     - 11,700
   * - ``cp_sncp_wtr_clear``
     - 2
   * - ``cp_sncp_wtr_expired``
     - 4
   * - ``cp_sncp_wtr_forced``
     - 4
   * - ``cp_sncp_wtr_interrupted``
     - 4
   * - ``cp_sncp_wtr_lockout``
     - 2
   * - ``cp_sncp_wtr_manual``
     - 4
   * - ``cp_sncp_wtr_sd``
     - 4
   * - ``cp_tbl_refuse_add_taken``
     - 3
   * - ``cp_tbl_refuse_e1_in_tu3``
     - 6
   * - ``cp_tbl_refuse_field``
     - 12
   * - ``cp_tbl_refuse_group_in_tug2``
     - 3
   * - ``cp_tbl_refuse_index``
     - 12
   * - ``cp_tbl_refuse_mixed_rate``
     - 4
   * - ``cp_tbl_refuse_tu3_under_e1``
     - 6
   * - ``cp_tbl_refuse_tug2_under_group``
     - 5
   * - ``cp_tu3_ais``
     - 9
   * - ``cp_tu3_dec``
     - 74
   * - ``cp_tu3_inc``
     - 80
   * - ``cp_tu3_lop``
     - 6
   * - ``cp_tu3_ndf``
     - 20
   * - ``cp_tu3_new_pointer``
     - 4
   * - ``cp_tx_ms_ais_forced``
     - 18
   * - ``cp_tx_ms_rdi_auto``
     - 1,486
   * - ``cp_tx_ms_rdi_forced``
     - 18

In the run of commit 68f12c7 the counts confirmed the observers. ``cp_j2_crc_rejected`` fired exactly for the three messages with a spoiled
CRC that ``j2_crc`` sends to the selected VC-12. ``cp_msp_tracker_handover`` counts every change of a lane
slot to a line source, forced switches between healthy lines included. ``cp_sncp_holdoff_expired``,
``cp_sncp_wtr_expired`` and ``cp_sncp_wtr_interrupted`` each fire once for each of the four E1s that their
case drives, and ``b2_during_ms_ais`` gives ``cp_b1_counted_ms_ais`` five hits, one for each frame in which it
adds B1 errors during MS-AIS.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 40 rows: the 30 of the release and 10 drawn over the E3 and DS3 files
(rows 32 to 41, the draw command in ``dv/mutants/README.rst``), committed before their first run.
``make mutants`` ran in full in the two-core CI run of commit 5b2bad3, after the tests, and gave the figures
below. Row 38 survived its first run and is killed by ``test_mapper_c3_underflow``, which counts the slips of
a store that runs dry. Rows 30 (``s3_sf_b`` reset to 1 in ``cpd_sncp_sel``) and 37 (``s6_mode_ok`` reset to 1
in ``cpd_mapper_c3``) survive their tests and are proved equivalent to the RTL from reset by the miters of
``dv/mutants/README.rst``, in 44 s and 9 s in that run. Row 9 (``tu_valid`` reset to 1 in ``cpd_lo_rx``)
survives and stays waived with its argument, because its miter was too large to prove within 10 minutes.
No survivor is open.

.. list-table::
   :header-rows: 1

   * - Rows
     - Killed
     - Survived, proved equivalent
     - Survived, waived in ``dv/mutants/waived.tsv``
     - Open survivors
   * - 40
     - 37
     - 2
     - 1
     - 0

Formal proofs
-------------

``make formal`` passed every task in the two-core CI runs of commits 5b2bad3 and c3212b8. Each property also runs as
concurrent SVA in Verilator. The proofs are listed in ``syn/formal/README.rst`` with their sizes, times,
environments and the faults each was shown to catch.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Proof
     - Kind and size
   * - Asynchronous FIFO, under any reset order
     - Bounded, 52 steps from reset (see the known issues)
   * - Gray-pointer synchronizer
     - Unbounded
   * - Reset synchronizer
     - Unbounded
   * - Two-bank table commit of the mapper
     - Unbounded
   * - Receive configuration handshake, under any reset order, with a sample taken during a transmit
       reset's clear or at a commit's change of the snapshot as a free value
     - Unbounded, clocks within 2:1
   * - Line status crossing, with synchronizer bits that resolve late
     - Unbounded
   * - Ping-pong buffer of the VC-4 cross-connect
     - Unbounded, at N = 2 with a shortened frame
   * - Elastic store of the pointer processor
     - Unbounded by k-induction at depth 2, at N = 1 with 64 words. Every word is read once and in order
       except exactly 30 words on a counted slip.

Implementation
--------------

Synthesis
~~~~~~~~~

``make synth`` on the large build (N = 16) gives the figures below: at commit dfdbcb0, the RTL with the E3
and DS3 state in RAM, before the lanes moved their written marks, arm bits and slot AIS into RAM and before
the group egress engine was split into two files (``make synth`` has not been run on this tree's RTL); at eee167d, the first integration of the E3 and DS3 logic with that state in
flops; and at the release commit eda7914 without it. The netlist has no wire load and its reset nets are
unbuffered, so only data pins are timed and the slack is an estimate of logic depth.

.. list-table::
   :header-rows: 1
   :widths: 19 27 27 27

   * - Item
     - dfdbcb0 (this tree)
     - eee167d (E3 and DS3 in flops)
     - eda7914 (release)
   * - Cells
     - 381,850, of which 710 are RAM tiles
     - 754,474, of which 587 are RAM tiles
     - 323,602, of which 540 are RAM tiles
   * - Area
     - 405,634 um2
     - 427,265 um2
     - 316,498 um2, most of it the tiles
   * - Setup WNS at WC (slow)
     - ``rx_w_clk`` +1,824.2 ps, ``rx_e_clk`` +1,742.3 ps, ``tx_clk`` +503.5 ps, TNS 0 on every clock
     - ``rx_w_clk`` +1,760.4 ps, ``rx_e_clk`` +1,817.0 ps, ``tx_clk`` +420.7 ps, TNS 0 on every clock
     - ``rx_w_clk`` +1,815.5 ps, ``rx_e_clk`` +1,836.0 ps, ``tx_clk`` +535.8 ps, TNS 0 on every clock
   * - Setup WNS at BC (fast)
     - ``rx_w_clk`` and ``rx_e_clk`` +1,913.4 ps, ``tx_clk`` +1,241.1 ps, TNS 0
     - ``rx_w_clk`` and ``rx_e_clk`` +1,913.4 ps, ``tx_clk`` +1,242.2 ps, TNS 0
     - ``rx_w_clk`` and ``rx_e_clk`` +1,913.4 ps, ``tx_clk`` +1,295.2 ps, TNS 0
   * - Hold WNS
     - +25.3 ps at WC and +3.2 ps at BC, no failing endpoint
     - +25.3 ps at WC and +3.2 ps at BC, no failing endpoint
     - +25.3 ps at WC and +6.6 ps at BC, no failing endpoint
   * - Clock crossings
     - +1,598.0 ps at WC and +1,775.7 ps at BC against their one-period bounds
     - +1,592.0 ps at WC and +1,773.9 ps at BC against their one-period bounds
     - +1,598.0 ps at WC and +1,775.7 ps at BC against their one-period bounds

With the E3 and DS3 state in RAM the large build has 18.0% more cells than the release, within the 25% aimed
at, and meets 311.04 MHz at both corners. Its area is 28% above the release's and 5% below the first
integration's. About 354,000 um2 of it are the tiles (80 ``fakeregfile_64x64``, 579 ``fakeregfile_128x64``
and 51 ``fakeram7_2048x39``, by their LEF sizes), and the 170 tiles added since the release hold the E3 and
DS3 state and the lanes' VC-3 trace stores. The first integration had more than twice the release's cells. The per-unit figures below show where the redesign took them.

The run at 4d71596 gave +712.4 ps on ``tx_clk`` at WC with otherwise similar figures. The worst ``tx_clk``
path of this run starts at the desynchronizer loop's pipeline state and ends at the store bypass register of
the copy A destuffer, through the egress read address. One net on it drives many loads without a buffer and
takes 1.04 ns, a net that placement would buffer. In the earlier run
the worst paths ran from the APB address to the host's commit counter and DCC FIFO pointers. The destuffers write their state
back from a register one cycle after the read, without forwarding because a position never returns within
two cycles, and the counter RAM tiles are driven from registers only. The paths are in ``syn/README.rst``.

Per-unit growth
^^^^^^^^^^^^^^^

The E3 and DS3 state of every TUG-3 and group is now held in RAM at N = 16 (design review V6). The table gives
the generic cell count of each changed unit at N = 16 by ``make cells CELLS_UNIT=<unit>`` (Yosys with
``read_slang``, word-level clean-up, ``memory -nomap`` and the gate map, every RAM one cell), with the flops in
parentheses, at the release (2faaa42), before the redesign (96d724b) and on this tree's RTL (0c2aaa9). The
figures are of one script and one Yosys, so they compare with each other but not with ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Release
     - Before
     - This tree
   * - ``cpd_lo_rx`` (each lane)
     - 25,008 (1,453)
     - 92,894 (15,307)
     - 39,233 (2,893)
   * - ``cpd_desync``
     - 29,717 (4,078)
     - 144,516 (20,809)
     - 53,943 (7,306)
   * - ``cpd_vc12_xc``
     - 8,429 (635)
     - 72,187 (8,981)
     - 17,016 (1,061)
   * - ``cpd_mapper``
     - 9,813 (1,700)
     - 40,339 (9,817)
     - 19,553 (3,229)
   * - ``cpd_host``
     - 128,703 (9,403)
     - 148,410 (12,537)
     - 137,254 (9,599)
   * - ``cpd_top``
     - 419,255
     - 783,544
     - 498,602 (48,778)

On this count the block is 18.9% above the release, against 87% before the redesign. At N = 16 each lane
keeps its written marks, arm bits and slot AIS in the RAM words of its TUG-3s, and the TUG-3 structure is the
one per-TUG-3 state left in flops (48 flops and their multiplexers per lane), because every byte of both
pipelines, three lookups and the host read it. ``cpd_host_cfg`` grew by about 6,800 cells for the one-bit
``VC3`` register because its write side rebuilds the configuration struct at every address.

The RAM wrappers place every array above 4,096 bits in ASAP7 tiles through one shared tile grid
(``fakeregfile_64x64`` and ``fakeregfile_128x64`` for the one-read one-write RAMs, including the pointer
processor's two-clock elastic store, and ``fakeram7_256x32`` and ``fakeram7_2048x39`` for the single-port
trace tables), and the flow's limit on other memories is its default 4,096 bits. The table of which RAM uses
which tiles is in ``syn/README.rst``. The tests run on the project's own simulation models of these tiles.

Unit layouts
~~~~~~~~~~~~

The small build synthesizes to about 384,000 cells, because its many arrays of 4,096 bits or less are
flops, so ``make pnr`` lays out one unit at a time. ``cpd_host``, ``cpd_mapper``, ``cpd_lo_rx`` and
``cpd_desync`` are above 40,000 cells in the flow's synthesis step, so their layout builds set
``PNR_TILE_BITS=1024``, which places every array above 1,024 bits in tiles (``syn/README.rst``). For
``cpd_desync`` on this tree's RTL that takes the synthesis step from 75,194 to 42,134 cells.

``make pnr`` checks recovery and removal at WC and BC beside setup and hold, and the reset port of a unit
laid out alone is timed like any other input. The units below were laid out on this tree's RTL with that
check, before the port delays of a unit laid out alone were taken from its own clock tree. Their input
hold and output setup checks were therefore stricter, and their input setup checks looser, by the clock
tree's insertion delay than with the constraints of this tree. Each has every net routed, no router DRC violation and no negative setup, hold, recovery or removal
slack at WC and BC. Each slack is the worst over the unit's clocks (setup includes the clock crossings), and
the cell count includes fill and tap cells. The RTL of each unit is the same at its commit as in this tree.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area
     - Setup WNS WC / BC
     - Hold WNS WC / BC
     - Recovery WNS WC / BC
     - Removal WNS WC / BC
   * - ``cpd_vc4_xc``
     - b1d08af
     - 10,203
     - 1,338 um2
     - +1,412.2 / +1,705.1 ps
     - +26.3 / +24.4 ps
     - +1,696.1 / +1,828.1 ps
     - +36.6 / +30.9 ps
   * - ``cpd_tx_soh``
     - 675c412
     - 8,666
     - 1,020 um2
     - +439.0 / +550.5 ps
     - +24.6 / +23.2 ps
     - +1,738.4 / +1,847.9 ps
     - +37.3 / +36.0 ps
   * - ``cpd_ho_pohmon``
     - 675c412
     - 30,242
     - 4,637 um2
     - +433.1 / +547.5 ps
     - +57.8 / +22.6 ps
     - +1,624.1 / +1,799.8 ps
     - +97.0 / +54.3 ps
   * - ``cpd_hopp``
     - 64aa149
     - 22,532
     - 3,411 um2
     - +735.0 / +1,399.7 ps
     - +37.2 / +23.0 ps
     - +1,572.2 / +1,758.4 ps
     - +44.5 / +33.3 ps
   * - ``cpd_rx_soh``
     - 64aa149
     - 40,934
     - 6,110 um2
     - +911.7 / +1,401.1 ps
     - +57.2 / +24.8 ps
     - +1,248.4 / +1,631.0 ps
     - +53.0 / +38.6 ps
   * - ``cpd_cfg_cdc``
     - 23a4cee
     - 29,504
     - 3,863 um2
     - +1,216.3 / +1,591.4 ps
     - +62.8 / +26.8 ps
     - +1,144.1 / +1,554.7 ps
     - +98.0 / +54.9 ps
   * - ``cpd_line_sts_cdc``
     - 6b838bb
     - 360
     - 43 um2
     - +1,638.9 / +1,795.9 ps
     - +59.5 / +28.2 ps
     - +1,826.7 / +1,887.0 ps
     - +29.6 / +35.7 ps
On its earlier layout ``cpd_vc4_xc`` showed removal slack of -81.7 ps at WC and -26.2 ps at BC on 63 endpoints
once its reset port was timed, which the new layout repairs with delay buffers on the reset tree.

Two units on this tree's RTL missed the layout targets:

* ``cpd_desync`` (6c7ef48, the RTL of this tree) has no finished layout. With ``PNR_TILE_BITS=1024`` and the
  port delays of a unit laid out alone taken from its own clock tree (``syn/README.rst``), synthesis gave
  43,897 cells and 19 tiles. Clock tree synthesis repaired hold at 946 endpoints with 3,496 buffers (hold
  +20.0 ps, setup +52.1 ps, 4 slew violations), and global routing had no overflow (59,856 cells, hold
  +20.8 ps, setup +5.1 ps at WC, estimated). Detailed routing had started its first pass when the run was
  stopped at the end of the session, so there are no routed figures, and recovery and removal were not
  reached. A run
  of the RTL before the loop change reached 12.5 GB 9 minutes into detailed routing and was stopped. An
  earlier run (ac6f6cd) with the port delays taken from the clock port stopped in clock tree synthesis,
  because the hold repair reached its buffer limit after 11,388 buffers. The port delays then put the
  tree's whole insertion delay (about 300 ps at BC and 500 ps at WC) into the hold requirement of every
  input, which was the cause.
* ``cpd_vc12_xc`` (81bdb34). The run with ``PNR_TILE_BITS=1024`` was killed by the kernel for lack of memory
  in detailed routing, beside three other layouts. Its best figure is the run at 35a2ca8 below, with hold
  -1.7 ps at BC and recovery and removal unchecked.

The tables below hold the layouts made before recovery and removal were checked. A false path from every
reset port then hid a unit's reset nets from recovery and removal altogether, so these figures are for setup
and hold only. ``cpd_mapper``, ``cpd_host``, ``cpd_ho_pohgen``, ``cpd_rx_framer``, ``cpd_lo_rx``, ``cpd_desync`` and
``cpd_vc12_xc`` have no layout with that check. The layout of ``cpd_lo_rx`` on this tree's RTL (81bdb34) had
routed globally and was in detailed routing, at 133 violations and 14 GB, when the session's time ran out.

The units below have been taken through the whole flow at the 311.04 MHz clocks with
``make pnr PNR_UNIT=<unit>``, each with every net routed, no router DRC violation and no negative setup or
hold slack at WC and BC. Each slack is the worst over the unit's clocks, and the cell count includes fill and
tap cells. ``cpd_mapper`` and ``cpd_host`` were laid out on the RTL of this tree, and the other units on that
of release 1.0. ``cpd_rx_framer`` and ``cpd_rx_soh`` were laid out at earlier commits, and neither their files
nor any package type or common module that they use changed before the release. Of the units that the E3 and
DS3 modes changed, ``cpd_lo_rx`` and ``cpd_desync`` have not been laid out on their current RTL, and
``cpd_vc12_xc`` is listed below. The detailed route of ``cpd_desync`` on this tree's RTL (fa753c0) was killed
for lack of memory at 22.9 GB with three threads beside other work, and a second run with two threads and
nothing else large beside it was killed the same way at 24.3 GB, at 60% of its first routing pass. ``cpd_lo_rx`` was not started, because one detailed route
takes the machine's memory alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area
     - Setup WNS WC / BC
     - Hold WNS WC / BC
   * - ``cpd_vc4_xc``
     - bb9ec5c
     - 10,021
     - 1,338 um2
     - +1,447.2 / +1,711.3 ps
     - +8.7 / +18.5 ps
   * - ``cpd_tx_soh``
     - bb9ec5c
     - 6,698
     - 821 um2
     - +540.2 / +595.7 ps
     - +1.2 / +14.5 ps
   * - ``cpd_hopp``
     - bb9ec5c
     - 22,410
     - 3,382 um2
     - +774.5 / +1,413.0 ps
     - +7.5 / +15.2 ps
   * - ``cpd_mapper`` (``PNR_TILE_BITS=1024``), current RTL with the E3 and DS3 group engine and C-3 builder
     - 6d7479d
     - 108,833
     - 21,781 um2
     - +42.9 / +366.7 ps
     - +50.5 / +15.8 ps
   * - ``cpd_desync``
     - 734617e
     - 89,531
     - 19,779 um2
     - +535.4 / +1,319.6 ps
     - +37.2 / +6.1 ps
   * - ``cpd_ho_pohgen``
     - 698bc0d
     - 19,926
     - 3,133 um2
     - +275.1 / +474.2 ps
     - +29.4 / +23.2 ps
   * - ``cpd_ho_pohmon``
     - 590891b
     - 30,758
     - 4,681 um2
     - +421.5 / +543.6 ps
     - +41.9 / +18.1 ps
   * - ``cpd_rx_framer``
     - fbe167d
     - 30,975
     - 4,495 um2
     - +1,174.3 / +1,555.1 ps
     - +41.3 / +19.4 ps
   * - ``cpd_rx_soh``
     - 58bb3ad
     - 40,742
     - 6,026 um2
     - +941.5 / +1,484.6 ps
     - +30.2 / +24.3 ps
   * - ``cpd_lo_rx`` (``PNR_TILE_BITS=1024``)
     - 698bc0d
     - 101,227
     - 22,241 um2
     - +34.0 / +362.7 ps
     - +58.0 / +22.3 ps
   * - ``cpd_host`` (``PNR_TILE_BITS=1024``), current RTL with the VC-3 count streams
     - de1cc29
     - 112,585
     - 16,747 um2
     - +222.2 / +1,172.7 ps
     - +62.4 / +26.1 ps

The two units below missed the layout targets on their release RTL after several attempts, each by a few
picoseconds of hold at BC that detailed routing took from paths the earlier repairs had left clean. The flow
now repairs hold to 20 ps above zero (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). With it ``cpd_host`` on
its current RTL meets every target (table above, commit de1cc29, detailed routing alone in about 13 GB).
``cpd_vc12_xc`` on its current RTL (35a2ca8, whose logic equals this tree's, which only splits the file)
still misses, by less: 125,929 cells, 19,882 um2, every net routed with no router DRC violation, setup
slack +33.4 ps at WC and +366.7 ps at BC, hold slack +36.5 ps at WC and -1.7 ps at BC on 13 endpoints
(-10.5 ps in total), all of them write data pins of the same ``fakeregfile_64x64`` tile of the E1 SNCP
selector's state RAM. Its first detailed routing was stopped by memory beside the ``cpd_host`` layout and
resumed alone. The figures below are the release runs without the margin.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - State
   * - ``cpd_vc12_xc``
     - Best figure at bb9ec5c (the unit's current RTL): 96,134 cells, 16,018 um2, every net routed with no
       router DRC violation, setup slack +56.4 ps at WC and +374.1 ps at BC, hold slack +18.0 ps at WC and
       -10.6 ps at BC (35 endpoints, -229.9 ps in total). Every failing endpoint is a write data pin of the
       ``fakeregfile_64x64`` tile of the SNCP selector's state RAM, driven straight from the selector's
       ``nxt`` register. The hold repair after global routing left them clean, and the routed parasitics
       took them below zero. Two earlier runs were stopped at detailed routing for time and two for memory
       beside other layouts.
   * - ``cpd_host`` (``PNR_TILE_BITS=1024``)
     - Best figure at bb9ec5c (the unit's release RTL and constraints): 105,412 cells, 15,209 um2, every net
       routed with no router DRC violation, setup slack +7.4 ps at WC and +1,061.1 ps at BC, hold slack
       +64.8 ps at WC and -0.8 ps at BC (5 endpoints, -2.1 ps in total). Detailed routing took about 13 GB
       and ran alone on four threads. Its five earlier runs were stopped in the first iteration beside other
       layouts, for lack of time or memory, and the first run at 734617e stopped in clock tree synthesis at
       the buffer limit because the report ports were timed as ordinary inputs, which the constraints now
       fix (``syn/cpd_top.sdc``).


The worst paths of ``cpd_ho_pohgen`` and ``cpd_tx_soh`` run from an input port straight to an output port,
and continue into other units in the block, so only a layout of the block can time them in full.

Gate-level runs
~~~~~~~~~~~~~~~

``make gates`` with ``GATES_UNITS`` or ``GATES_UNIT_NETLISTS`` runs a top-level case of the small build with
unit netlists in place of their RTL. These runs use the project's own Verilog models of the set/reset flop
``DFFASRHQNx1`` and of ``DFFHQx4``, because Verilator 5.052 moves data through two stages of the platform's
table model in one clock. ``make gates`` also starts the whole small-build netlist from unknown state in
Icarus. The commands, wrappers and the full record are in ``dv/gates/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Netlists
     - RTL commit
     - Result
   * - Routed ``cpd_vc4_xc``, ``cpd_tx_soh``, ``cpd_mapper``, ``cpd_desync`` and ``cpd_hopp`` together
       (58,157 cells, laid out at bb9ec5c and 734617e)
     - 27a5717
     - ``loop`` delivered all 63 E1s in order (20,576 to 20,584 bits each) with the RTL's figures (0.126 UI
       peak-to-peak over 32 frames, 0.547 UI against the arrival times) and the RTL's end time
   * - Routed ``cpd_mapper`` (laid out at 6d7479d) and ``cpd_host`` (de1cc29) together, both on the RTL of
       this tree
     - 0c2aaa9
     - ``loop`` delivered all 63 E1s in order with the RTL's figures. ``vc3_loop`` (the E3 and DS3 ``loop``
       case at 0 ppm) delivered the E3 and the DS3 in order, 425,582 and 553,951 bits as in the RTL run, with
       B3 and REI counts equal to the model. Its printed phase figures, which no check holds before the loop
       has settled, differ from the RTL run (0.500 and 0.812 UI peak-to-peak against 1.063 and 2.456 UI),
       because the netlist's flops and RAM words start from other random values
   * - Routed ``cpd_vc4_xc`` and ``cpd_tx_soh``
     - 27a5717
     - ``error_counts`` matched the model's counts
   * - Synthesized ``cpd_host``, and synthesized ``cpd_vc4_xc``, ``cpd_cfg_cdc`` and ``cpd_lo_rx`` together
     - 27a5717
     - ``loop`` passed, and ``stale_after_double_lop`` passed with the lane B table read through the wrapper
   * - Routed ``cpd_tx_soh``, ``cpd_rx_framer`` and ``cpd_rx_soh`` together
     - c34f1f3
     - ``loop`` delivered all 63 E1s in order with the RTL's figures, and ``error_counts`` matched the
       model's B1, B2, B3, M1, G1 REI and V5 BIP-2 counts
   * - Whole small-build netlist (383,792 cells, an earlier commit), X check in Icarus
     - earlier
     - Every control output was known in every cycle of the 3,600 transmit cycles after reset, and the ID
       register read correctly in the first cycle after the transmit reset ended and at the end

No routed netlist of ``cpd_ho_pohmon``, ``cpd_ho_pohgen``, ``cpd_vc12_xc``, ``cpd_lo_rx`` or ``cpd_cfg_cdc``
has run inside the RTL. ``loop`` cannot show a wrong element order in the array wrappers, which
only the ``cpd_tx_soh`` report order (``error_counts``) and the ``cpd_lo_rx`` table swap exercise. The
top-level test on the whole synthesized netlist has not run, because its Verilator build was unfinished after
57 minutes.

Known issues
------------

Each row is a failing test kept in the suite as an expected failure, a missed target, a feature not yet
built, or a weakness found by a test, a review or reasoning.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Area
     - Issue
   * - Resets
     - The unbounded proof of ``cpd_async_fifo`` is open. Its harness gives each side a free reset and
       follows the tracked word through the flush rules of :doc:`units/common`, but neither ``abc pdr``
       nor k-induction converges on it, so ``make formal`` runs a bounded check of 52 steps instead
       (26 edges of each clock). A fault that needs a longer history, such as one at the end of the write
       side's hold after a read reset or in a second flush, is not excluded by it. The Verilator run of the harness passes with 19
       tracked words delivered and 27 discarded in 48 rounds.
   * - Resets
     - A commit reaches a receive domain as a change of a one-bit toggle, so a domain whose clock is stopped
       across two commits keeps its old copy when the clock returns, and one stopped across a transmit reset
       misses the first commit after it. The specification asks software to commit again once the receive
       clock stopped bit has cleared. After a transmit reset, a line whose receive clock has already stopped
       shows its last status, healthy or not, for about 60 transmit cycles, until the clock activity detector
       declares the stopped clock again. No test stops a receive clock across a commit or a transmit reset.
   * - Formal
     - ``read_slang`` does not make a flop clocked by a ``gclk`` wire a flop of the solver's step, as
       ``read_verilog -formal`` does, so the ``step_clk`` of each harness is a free clock. Its only use, the flop that holds the resets asserted until the first
       step, then holds them for a free number of steps, which allows a longer reset at the start and nothing
       else. A harness flop that must change at every step cannot be written this way.
   * - MSP
     - Every MSP switch is a hit of about 5.5 frames on the E1s of the moved VC-4s, even between two healthy
       lines. No bit is repeated only while the new line's copy lags by less than 5 frames (1,280 UI), and a
       larger lag repeats its excess once. The SNCP selector sees the hit as TU-AIS, so a selector with a
       hold-off under 5 frames can move to its other copy. The far end and the host do not see it as a
       defect (no V5 RDI, no TU-AIS bit, no change event).
   * - Concatenation
     - A group forming from single AU-4s is in AU-AIS for about 13 frames, and the bytes ahead of the first H1
       with the concatenation indication (rows 0 to 2) leave as the tail of the old VC-4. A single AU-4 whose
       H1 and H2 are corrupted into exactly the concatenation indication stops for a few frames. The byte
       marks and the receive rule are exercised by the top-level cases only. An upstream NDF on a through AU-4
       or AU-4-Xc costs a receiver of the transmit line the container that starts at the new J1, and the
       interrupted container ends in fixed stuff, because the transmit NDF follows a frame later and a 64-byte
       store cannot bring it forward. B3 errors are counted across it. The drop path gets only bytes the
       upstream sent. A group takes about 15 frames to show in the status after it forms.
   * - HO pointer
     - A line that turns to noise reaches AU-LOP at its 8th noise frame, because every frame that is neither
       the active normal pointer nor AIS extends one run. This is stricter than G.783's separate counts for
       mixed sequences (4 invalid pointers, an NDF and 3 invalid pointers give LOP here). Until then the E1s
       carry noise, up to 219 bytes each, the last of them 9.02 frames after the noise began (``msp_on_lof``).
       After an upstream NDF with a pointer jump the E1s of that VC-4 carry all-ones for up to 10.3 frames
       (5.86 at STM-16), because the multiframe phase is unknown for two frames, the lanes wait for the next
       TU-12 pointer word, and the desynchronizer restarts at the next V5 and refills. The lanes report TU-AIS
       meanwhile, so with no SNCP hold-off those E1s move to the other copy (``pointer_events``,
       ``pointer_events_tu_sweep``). A third equal new pointer that moves the offset also discards the
       realigned container's bytes ahead of its J1. AU-LOP and AU-AIS are not told apart downstream of the
       pointer processor. The reference model's line parser still uses the older interpreter, without the run
       rule.
   * - Framer
     - A noisy line that also carries a payload framing word is never declared, because both candidates keep
       failing B1. More than three recurring payload words at the true offset can delay declaration. An
       errored STM-16 line took 4.09 frames in the framer's bench (the 4-frame target applies to clean
       streams).
   * - Section overhead
     - The B2 errors of an MS-AIS frame before acceptance are counted, so with a low threshold they can raise
       B2 excessive, and MSP SF, one frame before MS-AIS is declared. An M1 count from just before a signal
       fail is still sent in the first M1 after it, because the count belongs to a frame received before the
       fail.
   * - Jitter
     - ``tu3_jitter`` sets ``DESYNC`` to 0x32C67800 rather than its reset value and judges only from frame
       130, so it does not measure the target.
   * - Desynchronizer
     - Leak rates other than the fastest are checked against the model's leak steps, with the RTL equal to the
       model stamp for stamp, and not by phase against the source, and full absorption is run only at the
       fastest rate. The desynchronizer's own bench with C-bit errors in most multiframes measured 0.307 UI
       peak-to-peak from frame 240 with the reset loop settings, and 0.184 UI with the bench's own acquisition
       settings, on the E1 loop before its entry capture. The reset-settings figure has not been measured on
       the current loop. After an SNCP hand-over a residue under 1 UI is left to the loop, which leaves the settled
       jitter at +50 ppm up to 0.216 UI in the desynchronizer's bench (0.131 UI worst at the top level).
   * - Mapper
     - An E1 that stops abruptly can cost one counted slip. An upstream that offers a byte one visit later
       than the specification allows leaves about 33 bits of margin from empty (estimate, not measured).
   * - Low-order
     - Recovery after a source change took up to 4.92 frames at STM-16 in the lane's bench. BIP-2 excessive
       and degraded use fixed 32-multiframe blocks rather than the G.783 statistical rule. LO UNEQ and PLM are
       SNCP signal fails whatever the AIS enables say. SNCP commands wait while a commit is busy. Under TIM or
       UNEQ consequent action the lane's marks can be set with ``valid`` low (nothing reads them).
   * - Protection spec
     - Through TU-12 pointers change without NDF at an MSP switch, so a downstream interpreter reads the
       change as a new pointer. Two commits in consecutive transmit frames can land in one receive frame when
       the transmit clock is faster, and the receive copy then skips the first one for a frame (the
       configuration proof assumes commits a receive frame apart).
   * - Reset
     - B1 and B2 of the first two frames after a transmit reset are sent as zero by rule, so a receiver counts
       B1 and B2 errors in the second frame. The gate-level X check has not been repeated since.
   * - Tests
     - The two-core CI run of c3212b8 took 110.8 minutes against the 75 aimed at, 95.7 of them in the
       test stage. It shared the machine with a second two-core run for 82 minutes, and a run alone on two
       cores has not been measured on this tree. Beside the tests on the same two cores the FIFO's bounded
       check took 586 s and the configuration proof 180 s.
   * - Tests
     - ``second_counters`` and the STM-16 top-level cases other than ``add_path``, ``loop`` and the
       concatenation cases run only in ``make test-release``, not in CI, because together they take about an
       hour of CPU. A change can therefore break one of them without failing CI until the next release run.
       The top-level harness and the
       unit benches compile an inline copy of Verilator's assertion-control query, which must be checked
       against the runtime whenever the Verilator version changes.

   * - Timing
     - Every synthesis margin is before placement and without wire load. The registered row number of each
       tile grid drives the read multiplexer of every data bit through a chain of 13 to 17 buffers on the
       worst paths. The RAM wrappers' address checks start at the second clock edge, so an out-of-range access
       on the first edge after reset is not caught.
   * - Implementation
     - ``cpd_desync`` and ``cpd_vc12_xc`` have no layout on this tree's RTL (Unit layouts gives each attempt
       and the best figure), and that of ``cpd_lo_rx`` did not finish. ``cpd_lo_rx``, ``cpd_mapper``,
       ``cpd_host``, ``cpd_ho_pohgen`` and ``cpd_rx_framer`` keep layouts
       made before recovery and removal were checked, so their reset timing is unchecked. The reset
       synchronizers in ``cpd_top`` itself are timed by no layout, because the block is laid out unit by
       unit, and each unit takes its reset port with the port budget in their place. The line status crossing
       is laid out alone as ``cpd_line_sts_cdc``. The layout constraints name reset
       synchronizer and level flops by instance name (``*rst*.stage*``, ``*caught*``), so a synchronizer
       renamed without ``rst`` would lose its exception and show as a failing crossing. The full design is only synthesized. The top-level test on the whole synthesized netlist has not run (its
       Verilator build was unfinished after 57 minutes). Routed netlists of six units have run top-level
       cases inside the RTL, and those of ``cpd_ho_pohgen``, ``cpd_ho_pohmon``, ``cpd_vc12_xc``,
       ``cpd_lo_rx`` and ``cpd_cfg_cdc`` have not. The Icarus X check cannot take a routed
       unit inside the RTL, because Icarus cannot parse the RTL's concurrent assertions. ``make gates`` has not
       been run on the layouts made on this tree's RTL.

   * - E3 and DS3
     - With the line at +/-20 ppm the block's own AU-4 adjustments (one about every 65 frames) are each
       credited and leaked at 1/16 UI per half frame, so the output phase keeps moving, 1.66 to 1.78 UI (E3)
       and 0.66 to 0.84 UI (DS3) over 32 frames in ``tu3_jitter_line_offset`` (measured at eee167d). The
       specification counts these adjustments as pointer activity, so no target is missed, but such a line
       is not kept within 0.25 UI (``test_line_offset_jitter_on_the_model``, two expected failures on the
       model, unchanged by the new credits).
   * - E3 and DS3
     - The lanes' 128-frame B3 blocks count the lane's own frame starts since reset, which match the transmit
       frame count only when both leave reset together. The J1 trace engine clears a period at each AIS or
       LOP update, so a J1 byte in flight within a few cycles of AIS or LOP onset can be taken. At N = 16 each
       lane keeps the TUG-3 structure in 48 flops that grow with 3 x N. A change of a lane's VC-3 host view that
       is undone within 3 x N + 2 cycles can go unannounced, as the specification allows. The lanes' structure reads assume that
       the drop copy trails the transmit frame start by less than a frame less 3 x N + 3 cycles. A group that has no pass for 15 frames can take
       a new mode one frame late. The mapper's ingress and status table see a new group mode up to 3 x N + 2
       cycles after the frame start plus the scan's start, against five cycles before.
   * - E3 and DS3
     - The receive resets have no resume bound in the specification. The E3 resumed 9.2 frames after a west and
       16.8 after an east receive reset. At the top level the cycle in which a changed group switches mode on
       the ingress bus cannot be seen, because a new path drops its first bytes when it re-centres, so a wrong
       switch is caught only through the other groups and the restarted paths. The top-level cases read the
       VC-3 one-second counters within the first second in CI and across the first one-second boundary in
       ``make test-release`` (``vc3_counts_second``), and keep every counted error 20 frames clear of a
       boundary, so the rule for a count near one is tested only as that bound. The model reads J1 and C2
       only from whole VC-3s, and the specification does not say whether the J1 or C2 of a VC-3 cut short
       counts.
   * - E3 and DS3
     - Cover points: the group selector's copy of ``cpd_sncp_sel`` declares the plan's E1 timer points too, so
       a group can hit them. The mode-change points are also hit by the first commit of most E3 and DS3
       cases, not only by the mode-change cases.
   * - E3 and DS3
     - Mutant row 33 is caught only by an assertion of the RAM wrapper, not by a check of its test. The group
       selector's bench checks a selection change only at its sweep of the G1 port, which is weaker than the
       per-cycle check it replaced.
   * - E3 and DS3
     - The mapper keeps three copies of a one-bit flag per group in 64 x 64 tiles at N = 16, which costs more
       area than 48 flops each.
   * - E3 and DS3
     - Of the units that the E3 and DS3 paths changed, ``cpd_desync``, ``cpd_vc12_xc`` and ``cpd_lo_rx`` have
       no layout on their current RTL (see Implementation). The C-bit and opportunity positions of the E3 and DS3
       C-3 agree between the model, the RTL and tables of the mapping figures of G.707, 10.1.2.1 and 10.1.2.2
       (``dv/model/test_c3_layout.py``), with the field counts of the text. No copy of G.707 is among the
       project's references, so those tables have not been checked against the standard's figures.
   * - Not built
     - Virtual concatenation, tandem connection monitoring, STM-64 and E1 retiming, all of them later
       work.
