Verification
============

Copepod-ADM is verified by self-checking cocotb tests on Verilator. One transaction-level Python model
(``dv/model``) acts as the upstream and downstream multiplexers. It builds and parses STM-1 and STM-16 frames
byte-exact, scripts AU-4 and TU-12 pointer events, per-E1 frequency offsets, bit errors and defects, and
contains a bit-exact copy of the desynchronizer loop. Expected values come from the model or from an
independent calculation in the test, never from the design.

The top-level tests run ``cpd_top`` inside the harness ``dv/tb/cpd_tb_top.sv``. The harness generates the
three clocks on a femtosecond grid, plays the line and tributary streams from frame-sized buffers, captures
both transmit lines and the tributary egress, and can loop the transmit line back to both receive ports with
a delay and a bit offset. Python therefore wakes once per frame in bulk traffic. On the way into the loop the
harness can flip chosen bits of chosen transmit bytes, from a table that the test loads once. Frames are
counted from the first framing word seen on ``tx_w_data``, and the harness counts the entries applied, the
entries found already past, and framing words out of place. Each unit also runs alone in a small
SystemVerilog harness under ``dv/unit``.

Every test starts from random initial state (``+verilator+rand+reset+2``), runs with assertions on and uses a
fixed seed. The design assertions in the top-level harness are enabled once every clock domain has seen its
reset input low for four of its own clock edges, because the simulation starts from random flop state without
the clear that an asynchronous reset gives in silicon.

Running the tests
-----------------

``make test`` runs the suite with ``pytest -n`` on every core, less the cases marked ``release``, which
``make test-release`` runs. These are ``second_counters`` and ``vc3_counts_second``, which must pass an 8,000-frame boundary, the
STM-16 top-level cases other than ``add_path``, ``loop`` and the concatenation cases, the E3 and DS3
``loop_large``, the E3 and DS3 add, drop and loop cases at the two tributary offsets that CI leaves out, and
the E3 and DS3 phase cases at +/-20 ppm. Together they take over an hour of CPU, which would hold a two-core CI run past its time
limit, so CI leaves them out and they are run before each release. Every STM-16 case left in CI still builds the large harness, and the small build
runs every case of the release set that has a small-build form. ``pytest dv/unit/test_<unit>.py`` runs one
unit, and ``pytest dv/tests`` runs the top-level tests. Each unit test builds its own Verilator model
under ``build/sim``, and the top-level tests share one model per build (``build/sim/top_n1`` and
``build/sim/top_n16``).

Every pytest run writes ``test_cpu.tsv`` in its build folder (``build/sim`` or ``build/coverage``), one line
per test with its CPU seconds. The figure covers the pytest worker, the simulator and any Verilator build that
the test started, and the build and the worker's own share are also given in columns of their own. CPU
seconds, unlike wall time, stay comparable on a loaded machine.

Most unit builds make public only the signals of their harness and the few design signals that the test
reads, named in the call to ``cpd_sim.run``, so that Verilator can optimize the rest of the design.

Unit tests
----------

Each unit document lists the checks of its own tests in detail. Tests marked 1, 16 run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - File
     - Builds
     - Covers
   * - ``test_rx_framer.py``
     - 1, 16
     - Framing within four frames at all 8 bit offsets, false framing words at the adjacent and at the same
       offset, an errored line, OOF and LOF persistence, LOS runs, a receive reset in traffic
   * - ``test_rx_soh.py``
     - 1, 16
     - B1, B2 and M1 counts per frame, B2 window defects, K1/K2 and S1 filters, MS-AIS and MS-RDI, the J0
       trace with CRC-7 and TIM, no B2 count during signal fail, DCC under backpressure and on overflow, a
       reset in each domain, clock activity
   * - ``test_rx_soh_persist.py``
     - 1
     - The frame at which the K2 code and the J0 trace are accepted, one frame short of the stated count and
       exactly at it
   * - ``test_hopp.py``
     - 1, 16
     - AU-4 increment, decrement, NDF and an increment in the frame after the NDF, spaced adjustments at
       150 ppm, counted slips at 1000 ppm, AIS and LOP entry and exit, each reset alone in traffic, AU-4-4c
       groups
   * - ``test_ho_poh.py``
     - 1, 16
     - Generated J1, B3, C2, G1 and H4 and both monitors (B3, TIM, PLM, UNEQ, REI, RDI, H4 sequence and LOM)
       against an independent path model, and the squelch of every payload byte with ``ais_on_tim`` and
       ``c2_exp`` changed 16 cycles ahead of the monitor's frame start
   * - ``test_ho_poh_persist.py``
     - 1
     - The frame at which each filter of the VC-4 POH monitor accepts and clears (C2 with PLM and UNEQ, G1
       RDI, H4 LOM, J1 TIM), with one frame fewer than the stated count and exactly that count, both ways
   * - ``test_vc4_xc.py``
     - 1, 16
     - Slot maps against a byte-level model of the three inputs, NDF on a source change, the source flags of
       every drop byte, the MSP selector with scripted and random SF, SD and commands, revertive and not
   * - ``test_vc4_xc_group.py``
     - 1, 16
     - The break masks against a copy of the concatenation rule, applied to marked bytes: the examples of the
       interface specification on all three outputs, MSP and west members across a switch, 160 random
       frames, and the cycle from which a map change applies
   * - ``test_msp_wtr.py``
     - 1
     - MSP wait-to-restore with a frame tick every cycle, exact at 1 to 16,777,215 frames and across the
       16-bit boundary, restarted by SF and ended by lockout
   * - ``test_lo_rx.py``
     - 1, 16
     - Every VC-12 beat against a reference receiver over a G.707 VC-4 builder, TU-12 pointer events, AIS and
       LOP, V5, J2 with CRC-7 and K4 status, the accepted J2, table reads, a relabelled source, a reset and a
       quiet output while the RAMs clear, the multiframe at which each V5 and K4 filter accepts, and every
       VC-12 byte with the consequent TU-AIS enables changed 300 beats ahead of the lane's frame start
   * - ``test_vc12_xc.py``
     - 1, 16
     - Per-E1 tables and the add inverse table against a table model, duplicate refusal, lookups across a
       bank flip, the SNCP selector with hold-off, WTR and commands, both timers across their full range and
       counter wrap, command reads that meet an evaluation, hold-off started by SD and running under each
       command, and WTR stopped by SD and by each command, checked against the request table, and a change
       of settings in every cycle of the rotation, which must give each evaluation one copy of them
   * - ``test_desync.py``
     - 1, 16
     - Destuffing and the NCO loop bit-exact against the model at offsets up to 50 ppm, the leak at every
       ``leak_rate``, squelch, the stale-data rule, an overflow slip, SNCP hand-overs in both directions between
       copies at the peak and trough of their fill ripple at -50, 0 and +50 ppm (step, movement and settled
       jitter), path starts of 63 E1s at -50 to +50 ppm at the reset loop settings with the jitter judged from
       256 frames after each start, a reset in traffic, and an E3 and a DS3 group beside 21 E1s, bit-exact
       against the E1 and group loop models with the group egress rule on every byte
   * - ``test_mapper.py``
     - 1, 16
     - C-12 justification at offsets up to 200 ppm, store margin from empty and full at -100 to +100 ppm with
       the latest arrivals, C bits of the VC-12 in which a position becomes equipped, VC-12 POH, J2 commit,
       REI and RDI, ingress loss, a slot sequence break, unequipped positions, a reset
   * - ``test_tx_soh.py``
     - 1, 16
     - Every timing field per cycle across the TTB wrap and the one-second mark, every SOH byte of both ports
       against the frame model, K1 and K2 from the host with the MS-RDI and MS-AIS overrides, a reset in
       traffic, and settings changed at the host's flip instant with the beats lagging the timing generator
   * - ``test_host.py``
     - 1, 16
     - APB wait states and refusals, configuration reset values and masks, commit at frame start, table
       routing, counter banks over second boundaries, the alarm tree, transmit DCC, the receive section
       status and trace registers with their read buffers, each reset alone after an odd and an even number of
       commits
   * - ``test_mapper_c3.py``
     - 1
     - The E3 and DS3 add side (group time bases, group ingress engine, C-3 builder) against an independent
       C-3 demapper: every bit once and in order at -20 to +20 ppm, justification from the offered bytes,
       the VC-3 POH and TU-3 pointer, loss and restart, store underflow with one slip per episode, unequipped
       TU-3s, slot sequence breaks, and mode changes in all three directions at every phase of a group's pass
   * - ``test_lo_tu3.py``
     - 1 (16 in the release cases)
     - TU-3 interpreters and the VC-3 monitor of one lane against a reference receiver: every VC-3 byte,
       increments, decrements, NDF, AIS and LOP, B3 and REI counts per frame, B3 blocks, C2, RDI and J1 in 16
       and 64 bytes, fast acquisition, a reset in traffic, and every VC-3 byte with the consequent TU-AIS
       enables changed 24 beats ahead of the lane's frame start
   * - ``test_desync_c3.py``
     - 1
     - The C-3 destuffer, group egress engine and group loop against an independent C-3 mapper: every bit
       once and in order at -20 to +20 ppm, the egress rule, jitter over 32 frames (from 256 frames after the
       path start at the reset loop settings), one TU-3 and one AU-4 adjustment at the fastest leak, all-ones
       during and after a defect, two groups on one store
   * - ``test_desync_c3_store.py``
     - 1, 16
     - The C-3 destuffer alone with random C-3s, one wrong C bit in about a third of the opportunities, AU-4
       phase steps and a reset in traffic: every published entry and store word read back against the source
       bits and the model's credits
   * - ``dv/model/test_*.py``
     - none
     - The model itself (scrambler, BIP, CRC-7, pointer codec, C-12 and C-3 mappings, TU-3 pointers, VC-3 POH,
       the group bus and both NCO loops) on small known cases. ``test_c3_layout.py`` compares the E3 and DS3
       C-3 layouts of the model bit for bit with a table typed in from the mapping figures of ITU-T G.707,
       10.1.2.1 and 10.1.2.2, and the field counts of every row and subframe with the text of those sections.
       The path-start checks of both loops judge every 32-frame window from 256 frames after the first data
       byte, over at least 96 frames, for E1s at -50 to +50 ppm started at reset, and for an E3 and a DS3 at
       -20 to +20 ppm and at +/-2.6 and +/-3.2 ppm started at reset and in traffic

Top-level tests
---------------

The top-level cases are in modules under ``dv/tests``, each listed with its length in frames in a pytest
file. ``top_cases.py`` holds the main paths and targets, ``top_cases_protection.py`` the MSP, SNCP and
table-change cases, ``top_cases_msp.py`` the matrix of MSP switches, ``top_cases_section.py`` the overhead,
defect, alarm and counter cases, ``top_cases_status.py`` the host's view of the received overhead, ``top_cases_concat.py`` the AU-4-4c and
AU-4-16c cases, ``top_cases_vc3.py`` the E3 and DS3 paths, ``top_cases_vc3_regs.py`` the group, TUG-3 and
VC-3 tables, ``top_cases_vc3_counts.py`` the VC-3 counters, status and events as the host reads them, and
``top_cases_jitter.py`` the jitter targets of the E1s and of the E3 and DS3 groups. ``top_cases_cfg_reset.py``
holds the frame alignment of configuration changes on the transmit lines and the receive resets under traffic. Timing targets are measured in the small build. The large build runs shorter tests with three
E1s active on every slot. Known failures are marked ``xfail`` with their reason in the pytest files.

.. list-table:: ``test_top.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``add_path``
     - 1, 16
     - E1s on the ingress bus leave byte-exact on both transmit lines
   * - ``drop_path``
     - 1
     - Model STM-N on both lines at clock offsets, every E1 bit once and in order at the egress
   * - ``framing``
     - 1, 16
     - In-frame within four frames at all 8 bit offsets, with a false framing word at the adjacent offset
   * - ``error_counts``
     - 1
     - B1, B2 and B3 counts frame for frame through the counters, M1, G1 and V5 REI on the transmit side
   * - ``loop``
     - 1, 16
     - Transmit line looped to both receive ports with a delay and a bit offset
   * - ``commit_frame_boundary``
     - 1
     - Transmit SOH settings change together at the first frame start after a commit
   * - ``reset_rx_west``, ``reset_rx_east``, ``reset_tx``
     - 1, 16
     - Each reset alone in traffic, with an APB access in the first cycle after it
   * - ``pointer_leak``
     - 1
     - One TU-12 adjustment reaches the egress in steps of at most 1/8 UI and is absorbed within 64 frames
   * - ``pointer_events``
     - 1, 16
     - AU-4 increment in the frame after an NDF, AU-4 and TU-12 adjustments in one frame, an H4 sequence
       error
   * - ``pointer_events_tu_close``
     - 1, 16
     - As ``pointer_events``, with the TU-12 increments in the first multiframe after the NDF, where their V1
       or V2 can be lost with the cut VC-4
   * - ``pointer_events_tu_sweep``, ``pointer_events_tu_sweep_east``
     - 1
     - Four AU-4 NDFs with pointer jumps on the line that carries the E1s (west, then east through copy B), and
       TU-12 increments and decrements on 34 E1s, one E1 for each kind and each gap of 0 to 16 frames after an
       NDF. Every E1 is all-ones or its source bits in order, with at most one skip of at most two C-12
       multiframes per NDF
   * - ``msp_switch``
     - 1, 16
     - Working line lost in the middle of a TU-12 multiframe, MSP moves within one frame and the E1s resume
       within 8 frames
   * - ``add_table_swap``
     - 1
     - A duplicate add address is refused, and a three-step swap moves two E1s at one commit
   * - ``sncp_switch``
     - 1, 16
     - TU-AIS on copy A of a few E1s, the selector moves to copy B and the E1s carry on

The jitter cases take the phase of each egress byte as its stamp less the source instant of its first bit,
which the model's E1, E3 and DS3 sources give, with no fitted line. The path starts at its first data byte,
and every 32-frame window from 256 frames after it to the end of the run is judged. A run that judges fewer
than 96 frames fails.

.. list-table:: ``test_top_jitter.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``jitter_e1``
     - 1
     - 63 E1s at -50 to +50 ppm dropped from a clean west line on ``tx_clk`` with fixed AU-4 and TU-12
       pointers, copy B dead and ``DESYNC`` at its reset value, run for 400 frames. Every E1 bit once and in
       order, and the phase within 0.25 UI peak-to-peak over every judged window
   * - ``jitter_e1_near_nominal``
     - 1
     - The setting of ``jitter_e1`` with 63 E1s at 1.5 to 6 ppm, alternately slow and fast, whose upstream
       mappers start so far into their justification pattern that each E1's first justification leaves 255
       to 299 frames after its path start (two runs, 8 frames apart), for 430 frames. At least 48 E1s must
       justify from 256 frames after the path start with at least 96 frames judged after it, every bit once
       and in order, and the phase within 0.25 UI peak-to-peak over every judged window
   * - ``jitter_groups``
     - 1
     - An E3 and a DS3 group beside 21 E1s, dropped from clean TU-3s at -20, -2.4, 0, +2.2 and +20 ppm on the
       same line with the same settings, run for 380 frames after the commit. At -2.4 and +2.2 ppm the first
       E3 justification falls near the end of the fast stage of the group acquisition. Every bit once and in
       order, the egress rule on every byte, and the phase within 0.25 UI peak-to-peak over every judged window
   * - ``test_model_loop_jitter_e1``, ``test_model_loop_jitter_e1_near_nominal``,
       ``test_model_loop_jitter_groups``
     - none
     - The same rule on the model's E1 loop alone at 21 offsets from -50 to +50 ppm (400 frames), on 21 E1s
       of ``jitter_e1_near_nominal`` each justifying in the judged frames (420 frames), and on its group loop
       for an E3 and a DS3 at -20, -2.4, 0, +2.2 and +20 ppm (380 frames), all at the reset loop settings. The
       model's paths start with their tributaries, not some frames into them as at the top level
   * - ``test_phase_measure_on_model_stamps``
     - none
     - The phase rule on ideal model stamps (within 1/16 UI), on stamps with a 0.3 UI step at frame 300
       (found in the window that holds it), on runs of 350 and 356 frames (refused and judged), and on a
       skipped byte

.. list-table:: ``test_top_protection.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``msp_mid_multiframe``, ``msp_mid_multiframe_h4_1``, ``msp_mid_multiframe_h4_3``,
       ``msp_mid_multiframe_in_phase``
     - 1
     - Forced MSP switches in the middle of a TU-12 multiframe between lines with other AU-4 and TU-12
       pointers, with the H4 phases 2, 1, 3 and 0 frames apart, in both directions. Every E1 is checked
       bit-exact against the hit rule of the specification (old bits in order, then all-ones, then new bits
       in order with none repeated), and the resume time of the slowest E1 is measured for each switch
   * - ``msp_matrix_h4_0`` to ``msp_matrix_h4_3``
     - 1
     - Forced, manual, SD, LOS, LOF and MS-AIS switches, each in the middle of a TU-12 multiframe and in
       alternating directions, with the H4 phases 0 to 3 frames apart and another east AU-4 pointer in each
       run. Each kind goes west to east in two runs and east to west in the other two. Every egress bit is
       in order or all-ones, and every E1 is held to the hit rule of the specification at every switch,
       taken at the cycle the testbench records for it. Its resume is timed from the switch, or for a defect
       from the declaration instant of the model (the start of the model's span for LOF), and the selector
       must move within 1 frame of that instant. The status poll only checks that the host sees the defect
       when the model declares it. The V5 RDI that each E1 sends back is parsed from ``tx_w``. It must be
       clear from 2 frames before each forced, manual and SD switch to 12 frames after it, and after each
       LOS, LOF and MS-AIS switch from 1.25 frames on, as the model's reverse RDI rule gives for a selected
       copy without defects. At each command switch one moved position of lane A is polled through the hit
       (MSP hit set from 1.5 to 4.5 frames and clear from 7 frames, TU-AIS never), and no low-order change
       event or ``irq`` may follow a command or SD switch while only those events are enabled
   * - ``msp_hit_tu_ais``
     - 1
     - Forced switch onto a line that carries TU-AIS on three positions: one from the start, one from
       8 frames before the command, so that one or two of its AIS pointers come before the switch, and one
       from 1 frame after the switch. The model gives the instant at which each is declared: at the switch
       for the first, and at the V2 of the third AIS pointer that the lane receives after the switch for the
       other two. Each position's TU-AIS bit and V5 RDI follow that instant within a quarter frame, the MSP
       hit bit follows the hit on all of them and on a clean position, a lane A change event and ``irq``
       follow the switch and each declaration, and none is raised when the hit ends. Every other E1 sends
       no RDI
   * - ``msp_resume_los``, ``msp_resume_lof``, ``msp_resume_ms_ais``, ``msp_resume_b2_exc``
     - 1
     - Selector move and E1 resume time from the declaration instant that the specification gives for each
       defect, and every E1 held to the hit rule of the switch
   * - ``sncp_holdoff``, ``sncp_wtr_interrupted``, ``msp_wtr_interrupted``
     - 1
     - A hold-off that expires and one cancelled by the defect clearing, and wait-to-restore restarted by a
       new request, against the timer rules
   * - ``b2_during_ms_ais``
     - 1
     - An MS-AIS episode with low B2 thresholds: B2 counts, defects, B1 and the transmit M1 against the model
   * - ``msp_on_lof``
     - 1
     - The west line turns to noise, AU-LOP and then LOF, MSP moves and the E1s resume
   * - ``rei_across_msp``, ``rei_across_sncp``
     - 1
     - G1 and V5 REI frame for frame with the model across forced MSP and SNCP switches
   * - ``stale_after_double_lop``
     - 1
     - Both copies lose their TU-12 pointers and B recovers first, no pre-defect bit leaves afterwards
   * - ``sncp_handover_phase``
     - 1
     - 24 forced SNCP hand-overs timed to the fill ripple of both copies, in both directions, with and without
       data next to the V bytes, at -50, 0 and +50 ppm: largest step, total movement and settled jitter
   * - ``table_commit_mapping``, ``writes_during_commit``
     - 1
     - VC-12 cross-connect commits in mid-frame build every multiframe from one mapping, and writes made
       before the bank flip wait for their own commit
   * - ``protection_targets``
     - 1
     - SNCP on TU-LOP and MSP on MS-AIS, selector move after the declaration and E1 resume time
   * - ``reversed_through``
     - 1, 16
     - Reversed slot map in the through direction and on both drop copies

.. list-table:: ``test_top_section.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``k_and_s1``, ``j0_trace``
     - 1
     - K1/K2 accepted after 3 equal frames and S1 after 8, MS-AIS and MS-RDI received and forced, the J0
       trace with CRC-7 and TIM
   * - ``ho_path_defects``, ``lo_path_defects``
     - 1
     - HO PLM, UNEQ and J1 TIM with their AIS enables, V5 PLM and UNEQ and J2 TIM, all-ones on exactly the
       affected E1s
   * - ``dcc_receive``
     - 1, 16
     - Received DCC bytes in order under random ready, overflow dropped, counted and signalled
   * - ``dcc_transmit``
     - 1, 16
     - Host-written DCC bytes in order in the D1 to D12 bytes of both ports
   * - ``b2_msp``
     - 1
     - B2 degraded on west and excessive on east from injected errors move the MSP selector each way
   * - ``alarm_tree``
     - 1
     - Masks, W1C, group summaries and ``irq``, and a W1C that meets a new event in the same cycle
   * - ``r11_resets``
     - 1
     - Each reset alone after an odd and an even number of commits, the framers running the committed LOS
       length
   * - ``second_counters``
     - 1
     - One-second counters of both lines over the 8,000-frame boundary, with the line looped in the harness
       and B2 bursts and M1 values laid on the west line. The expected B1, B2 and M1 sums come from the BIP
       of the error pattern and the M1 values sent. M1 also carries the design's own B2 count back, so
       the values laid on the line are placed where no count is pending, and one of them is above 24 to
       read as zero

.. list-table:: ``test_top_status.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``section_status``
     - 1
     - A request, bridge and release K1/K2 sequence and S1 read after each interrupt, the orderwire sets and
       their sticky flag against the model, J0 and the J1 traces of both lines read back byte-exact
   * - ``k_after_rx_reset``
     - 1
     - A west receive reset alone in traffic with both lines' K1/K2 accepted. ``RX_K`` read in the first
       cycle after the reset still holds the accepted value, the first report after it raises the K1/K2
       event and ``irq`` with ``RX_K`` zero, the re-accepted value comes back with a second event, and the
       east line sees no event
   * - ``tx_k_overrides``
     - 1
     - Host K1 and K2 on both ports, MS-RDI forced and automatic and forced MS-AIS, each with its release
   * - ``j2_crc``
     - 1
     - J2 messages with a bad CRC-7 never accepted and never counted for TIM, the accepted J2 of one selected
       VC-12 read back

.. list-table:: ``test_top_cfg_reset.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``cfg_ms_ais_phases``
     - 1, 16
     - ``force_ms_ais`` of one port committed and cleared early in a frame, in mid-frame and within the last
       40 bytes before the frame boundary of ``tx_w``, in the small build on both sides of the timing
       generator's frame start. The flip is due at the first timing-generator frame start after the
       ``COMMIT`` access, found from ``trib_time``, and shows on the line from row 0, column 0 of the next
       frame. Every frame of the forced port is compared byte for byte with the same frame of the other port,
       all-ones outside the RSOH where forced, with B1 and B2 recomputed over the frame sent before it
   * - ``cfg_slot_map``
     - 1
     - Transmit slot 0 switched from the add VC-4 to unequipped and back twice, committed at four phases,
       in two runs with the same seed. The run without the change gives the reference frames. Every frame of
       the run with it must equal them up to the flip frame, then show an unequipped VC-4 from row 0,
       column 0 (pointer 522 with NDF in its first frame, every VC-4 byte 0x00), then the reference again
       with NDF in H1
   * - ``reset_rx_west_traffic``, ``reset_rx_east_traffic``
     - 1
     - One receive reset asserted 0.37 of a ``tx_clk`` period after an edge, in mid-frame, held for three
       frames, while both lines carry DCC bytes, K1/K2 and S1 changes, B1 and B2 errors and M1 values, and
       the reset line's DCC outputs hold bytes under backpressure. A monitor checks the handshake in every
       cycle against the Resets section of the interface document (held bytes stable, withdrawn only at
       edge 2 or 3, nothing offered from edge 4 of the reset). The K1/K2 and S1 events of both lines, B1,
       B2 and M1 counts, DCC overflow events and counters, and the final ``RX_K`` and ``RX_S1`` must equal
       the model, with exactly two K1/K2 events after the reset and an APB access in the first cycle after
       it

.. list-table:: ``test_top_concat.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``concat_4c``, ``concat_16c``
     - 16
     - A VC-4-4c and a VC-4-16c west to east and east to west with increments, decrements and an NDF, the
       C-4-Xc payload byte-exact, the concatenation indication in every member's H1 and H2, B3 over the
       group, and the formation of a group from independent AU-4s
   * - ``concat_split_map``
     - 16
     - Maps that break a group or move part of it send AU-AIS on every output slot that takes a member, in
       every frame from the fifth, with the group carried whole beside them
   * - ``concat_split_forming``
     - 16
     - Three groups form in one frame under maps that break them, one from AU-AIS, one from single AU-4s
       and one from LOP. No blocked slot leaves AU-AIS for a frame of a group, a single AU-4 passes only
       until the group's first frame and never with the concatenation indication, and the group from LOP
       is carried whole to another AUG-4 beside its broken copy

The E3 and DS3 cases use the group bus driver and sink of ``dv/tests/vc3_sim.py``. The driver offers each
tributary's bytes on its group's visits by the group ingress rule, stamped on the group time base found from
``trib_time_e3`` and ``trib_time_ds3``, and the sink holds every issued byte of a group to the egress rule
4,096 - R <= (stamp - t0) mod 2^16 < 4,096. In each small-build case group 0 carries an E3 in TUG-3 0,
group 1 a DS3 in TUG-3 1, and group 2 keeps its 21 E1s. The add, drop and loop cases each run with all
tributaries at -20, 0 and +20 ppm. CI runs ``add_path`` at -20 ppm, ``drop_path`` at +20 ppm and ``loop`` at
0 ppm, and ``make test-release`` the other six. The harness leaves its E1 stamp-lead assertion off for the slots of
groups in E3 or DS3 mode.
The model-only tests in the same file run the driver, the sink and the error positions on model streams,
with one fault of each kind.

.. list-table:: ``test_top_vc3.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``group_time_bases``
     - 1
     - Both group time bases equal floor(11,456 n / (405 N)) and floor(14,912 n / (405 N)) modulo 2^16 in every
       cycle over several wraps, from the transmit reset and again from a reset in mid-run, and zero while in
       reset
   * - ``add_path``
     - 1
     - The TU-3s of both groups on both transmit lines: H1 0x9A in the frame in which each appears and 0x6A
       after it, H2 0x53, H3 and fixed stuff 0x00, J1 the written trace in turn, B3 the BIP-8 of the VC-3 sent
       before (0x00 in the first), C2 0x04, G1 0x00 without a drop source, F2 to N1 0x00, and every tributary
       bit once and in order from the C-3s, beside 21 E1s byte-exact
   * - ``drop_path``
     - 1
     - Model lines with both TU-3s at their own pointers and clock offsets, scripted B3 errors in fixed stuff
       bits and far-end REI: the group egress every bit once and in order and within the egress rule, the E1s
       bit-exact, B3 and received REI counts of both lanes equal to the model's frame for frame, the lane
       status (NORM at the line's pointer, C2 0x04, no defect), and the add G1 REI equal to copy A's B3 errors
   * - ``loop``
     - 1
     - The transmit line looped to both receive ports: E3, DS3 and E1s at the egress every bit once and in
       order, the egress rule, and bit errors inserted in C-3 fixed stuff on the west copy only, counted by
       copy A frame for frame, sent back as the add G1 REI and counted as received REI on both copies
   * - ``loop_large``
     - 16
     - A mixed map looped through both lines under the reversed slot maps of ``loop``: E3s in TUG-3s 0 and 47
       (slots 0 and 15), DS3s in TUG-3s 2 and 22 (slots 0 and 7) at +20 and -20 ppm, and three E1s of the
       other groups on every slot. Every E3, DS3 and E1 bit once and in order at the egress, the egress rules,
       both lanes of each TU-3 in NORM at 595 with C2 0x04 and no defect, and their B3 and REI counts
       unchanged from the commit to the end

.. list-table:: ``test_top_vc3_regs.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``e1_tables_unchanged``
     - 1
     - Identity reset of ``TBL_VC12_XC``, its readback, refusals and the three-step add swap, as in release
       1.0
   * - ``group_refusals``
     - 1
     - Every refusal rule of ``TBL_GROUP`` and ``TBL_TUG3`` with ``err`` and ``pslverr``, each followed by a
       write whose acceptance depends on the reference counts, the accepted counterparts, readback against
       a model of the shadow bank (``dv/model/vc3_tables.py``), the add TU-3s of every transmit frame
       against the tables committed before it, and the drop structure in force in ``TBL_VC3_STS`` of both
       looped copies
   * - ``group_commit``
     - 1
     - The E3 setup sequence after reset, shadow readback before the commit, the TU-3 with its NDF and J1
       from the first frame after the commit, ``VC3`` shadow and active copies with the J1 length change at
       the flip, and a ``TBL_TUG3`` write held by a busy commit that lands in the shadow bank only
   * - ``vc3_status``
     - 1
     - With both lines looped, ``TBL_VC3_STS`` of both lanes (zero for TUG-2 TUG-3s, NORM at pointer 595
       with C2 0x04, TIM and received RDI on a mismatched expected trace), the VC-3 trace tables read back,
       the accepted traces, zero TU-12 status inside a TU-3, and every index and write refusal
   * - ``group_tx_reset``
     - 1
     - A transmit reset alone returns every group, TUG-3, trace and ``VC3`` to reset, a table read and a
       table write in the first cycle after it end after the cross-connect's clear
   * - ``group_time_reset``
     - 1
     - ``trib_time_e3`` and ``trib_time_ds3`` stay zero through a transmit reset and follow the exact
       time base expressions from the first cycle after it
   * - ``group_rx_reset``
     - 1
     - A west receive reset alone with both lines looped: the copy A TU-3 in AIS during the reset and back in
       NORM after it, the group tables and the add TU-3s unchanged
   * - ``group_sncp_command``
     - 1
     - Entry 21g of ``TBL_SNCP_CMD`` shows the group selector in E3 and DS3 mode and the E1 selector in E1
       mode, and a lockout written there is kept across both mode changes

``top_cases_vc3_closure.py`` holds the E3 and DS3 cases of the pass rule, shared drop TUG-3s, resets, the J1
phase, LOM and the large build. Its group bus follows a plan of modes per group, and each egress pass of a
changed group is held to the rule of the mode that the egress bus gives it: the E1 stamp lead in E1 mode, the
group egress rule of its rate otherwise.

.. list-table:: ``test_top_vc3_closure.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``j1_frame_phase``
     - 1
     - The J1 of the E3 and DS3 add VC-3s on both ports is byte f mod 16 of the written trace in every frame
       from the one in which each TU-3 appears, and byte f mod 64 from the frame of the ``vc3.j1_len64``
       commit, f being the transmit frame count from the reset. The NDF is in the frame of the commit.
   * - ``mode_change_first_visit``, ``mode_change_middle_visit``, ``mode_change_last_visit``
     - 1
     - Group 1 goes from E1 to E3, E3 to DS3 and DS3 to E1, each commit taking effect at a frame start that
       falls on visit 0, 10 or 20 of the group's ingress pass, in a loop beside a DS3 in group 0 and 21 E1s in
       group 2. The transmit release is placed so that the frame starts land there, and the bus changes what
       it carries from the first pass that begins at or after the frame start. The TU-3 pointer appears with
       its NDF, changes rate with another NDF and leaves exactly at the three frame starts. Every egress pass
       of group 1 is checked in its mode, with each E1 and each E3 or DS3 path bit-exact, and the DS3 of group
       0 and the E1s of group 2 are bit-exact across all three changes with their counts unchanged
   * - ``mode_change_egress_edge``
     - 1
     - The same three changes of group 0 beside a DS3 in group 1, each at a frame start 21 cycles before the
       first visit of an egress pass of group 0, which therefore still runs in the old mode. That pass is
       evaluated in the cycle of the frame start, and it may carry all-ones after the path's last data,
       because the destuffer of the TUG-3 restarts at the change
   * - ``two_groups_one_tug3``
     - 1
     - Two E3 groups drop copy A TUG-3 0 in a loop. Both issue the bits of the E3 added in TUG-3 0 by their own
       passes, both add G1s send as REI the bits flipped in that TU-3 on the west copy, and the B3 and REI
       counts of both lanes follow them frame for frame
   * - ``rx_west_reset_groups``, ``rx_east_reset_groups``
     - 1
     - A receive reset alone in a loop with an E3 that drops only that line's copy, a DS3 on both copies and
       21 E1s, and an APB access in the first transmit cycle after it, answered with one wait state. The lane
       shows TU-3 AIS in the reset and NORM after it, the configuration is unchanged, the E3 issues all-ones
       in the reset and afterwards no bit offered before the reset began, its G1 RDI follows the selected
       copy (copy A while both fail), and the DS3 and E1s move to the other copy or carry on untouched
   * - ``tx_reset_groups``
     - 1
     - A transmit reset alone with an E3, a DS3 and 21 E1s in traffic. A ``TBL_GROUP`` read started in the
       first cycle after it ends after the clear and reads zero, every group and TUG-3 entry and ``VC3`` are
       reset, both group time bases restart with the TTB, no TU-3 is sent afterwards, and E1s on the former
       group slots go through as E1s with the E1 stamp lead
   * - ``lom_beside_tu3``
     - 1
     - H4 sequence errors held into LOM on the west VC-4, which carries an E3 and 42 TU-12s and shows TIM with
       ``ho.ais_on_tim`` clear. The E3 stays bit-exact without TU-3 AIS and without B3 errors, and the TU-12s
       show TU-AIS and carry all-ones for the LOM
   * - ``large_copy_b_counts``
     - 16
     - An E3 in TUG-3 47 and a DS3 in TUG-3 22 forced to copy B, with different B3 errors and far-end REI on
       the two model lines. The egress is the east line's bits in order, the B3 and REI counts of both lanes
       follow the model frame for frame, and the add G1 REI carries copy B's errors alone
   * - ``large_tu3_loop_short``
     - 16
     - An E3 in TUG-3 3 and a DS3 in TUG-3 46 looped through both lines for 14 frames beside three E1s per slot,
       bit-exact, both lanes in NORM at 595, J1 on the frame count and the counts unchanged

``test_top_vc3_leak.py`` holds the leak-credit cases of the E3 and DS3 loops. Each runs the same sources twice,
with and without the adjustment, and holds the phase difference to the move that the model predicts.

.. list-table:: ``test_top_vc3_leak.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``tu3_leak_other_au4``
     - 1
     - One TU-3 increment of an E3 and of a DS3 while the carrying AU-4 pointer is 562: steps of at most 1/8
       UI, and from 64 frames after the adjustment the move within 3/32 UI of the predicted move on average and
       within 0.25 UI at every byte
   * - ``tu3_au4_same_frame``
     - 1
     - A TU-3 increment and an AU-4 decrement in one frame, for both rates, held to the same limits
   * - ``test_criteria_on_the_model``
     - none
     - The same limits hold on the model at every phase at which a pass can sample the store

``test_top_vc3_events.py`` holds the pointer, slip, jitter and protection cases of the dropped groups. The model
lines carry the E3 and the DS3 on both lines, and copy A is the west line.

.. list-table:: ``test_top_vc3_events.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``tu3_pointer_events``
     - 1
     - TU-3 increment, decrement, NDF, new pointer, AIS, LOP, and a TU-3 with an AU-4 adjustment in one frame.
       The interpreter's state and pointer in ``TBL_VC3_STS`` follow the model frame for frame, the bits run
       in order through the adjustments, and break only at the NDF, the new pointer, AIS and LOP, with
       all-ones while the host shows TU-3 AIS or LOP and data again within 8 frames of it. The desynchronizer
       slip counter does not move
   * - ``tu3_burst_slip``
     - 1
     - A TU-3 adjustment in every other frame for 128 frames at the reset loop settings, increments on the E3
       and decrements on the DS3. Each group slips exactly once, as the model does, with ``avail`` in range
       and at its bound in ``TBL_DESYNC`` up to the slip, and ``acq`` set and ``avail`` within a pass of the
       centre fill after it. The slip comes between three frames before the earliest and one frame after
       the latest time of the model over four pass phases, counted from the first pointer move that the
       host sees. The E3 store runs dry and sends all-ones, as many bytes as the model within one pass, until
       it can re-centre, skipping less than one pass of bytes and repeating none. The DS3 store overfills
       and re-centres at once, skipping 41 to 43 bytes. The desynchronizer slip counter rises by the model's
       count in the frame after each slip, ``GLOBAL_EVT`` bit 13 is set, the pointers move by 64, and the
       bits are in order again to the end
   * - ``tu3_leak``
     - 1
     - One TU-3 adjustment per group at the fastest leak: steps of at most 1/8 UI, the move within 1 UI of
       the model's credit, and within 0.25 UI of the final phase from 64 frames on
   * - ``tu3_jitter``
     - 1
     - No pointer activity, 0.25 UI peak-to-peak over any 32 frames from frame 130, at 0 ppm here and at -20
       and +20 ppm in ``test_jitter_tributary_offset`` (release)
   * - ``tu3_jitter_line_offset``
     - 1, release
     - Lines at -20 and +20 ppm, so the AU-4 pointer generator adjusts: steps of at most 1/8 UI and the
       peak-to-peak within 0.5 UI of the model's for the same adjustments
   * - ``sncp_tu3_defects``, ``sncp_line_los``
     - 1
     - TU-3 AIS, TU-3 LOP or LOS on copy A: the defect shown within 20 frames, the group selector on copy B
       within a frame of it, and one discontinuity no larger than the copies' differential delay
   * - ``sncp_timers``
     - 1
     - A TU-3 AIS shorter than the hold-off moves nothing, a longer one moves the group within the hold-off
       rule, and the revertive wait-to-restore brings it back within its rule
   * - ``sncp_group_command``
     - 1
     - Forced switches and a clear written to entry 21g of ``TBL_SNCP_CMD``, seen within a quarter frame,
       with the other group left alone and each hand-over within the differential delay
   * - ``msp_forced_switch``, ``msp_line_los``
     - 1
     - An MSP switch with both groups in the moved VC-4: the old line's bytes end within three passes, then
       all-ones, then the new line's bytes in order within 8 frames
   * - The other tests of the file
     - none
     - The event script, leak, jitter and burst expectations on the model alone, and each egress checker
       against captures with one fault each

``test_top_vc3_cbit.py`` errs C bits on purpose. Its case loops the transmit line of an E3 (group 0) and a DS3
(group 1) beside 21 E1s and flips bits of the west copy on the way into the loop, after B3 was computed. The
model parses the captured transmit line twice, as sent and with the same bits flipped, and gives copy A's
stream and B3 errors from the second. The case runs twice with the same sources, once without its majority
flips, and the second run holds the egress phase against the first.

.. list-table:: ``test_top_vc3_cbit.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``cbit_errors``
     - 1
     - Nine frames with one or two of the five C bits of a justification opportunity flipped, on every E3
       opportunity and on three DS3 rows in each frame, then three of the five flipped on one opportunity of
       each rate (S2 of the second E3 subframe, the S of DS3 row 2). The flipped line bits are exactly the
       planned C bits, and the model turns exactly one decision per group, so that one bit is lost or one
       stuff bit is taken as data. The egress of each group follows the source with that bit lost or added,
       bit for bit across all the flips and for at least 52 frames past the event, within the egress rule. The
       two runs issue equal stamps up to the event, and from there their difference follows the move of the
       model's loop on the same event (within 0.25 UI at every byte, and within 3/32 UI on average over the
       last 24 of 72 frames). Copy A counts the model's B3 errors frame for frame, copy B none, the add G1
       sends them as REI and both lanes count that REI

``test_top_vc3_counts.py`` reads the VC-3 counters of both lanes through ``TBL_COUNTERS`` as software does,
in the bank of the interval in progress, the total and, across the first one-second boundary, the snapshot.
The line errors are laid by the harness's inserter on C-3 fixed stuff bytes of the looped west line, one
byte per VC-3 at most so that no two flips cancel in the BIP. Copy A counts the flipped bits, the add G1
returns them one VC-3 at a time, and both copies count that REI, so every expected count is the stimulus's
own sum. The pointer case holds the counters to the model's events and B3 and REI counts. The model counts a
B3 or a G1 when its byte arrives, as the path monitor does, so a VC-3 cut by a new pointer after that byte is
counted.

.. list-table:: ``test_top_vc3_counts.py``
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Builds
     - Checks
   * - ``vc3_counts_loop``
     - 1
     - Looped E3 and DS3 with 20 errored VC-3s each on the west line. In the total bank, copy A's B3 counters
       and both lanes' REI counters hold the flipped bits, copy B's B3 and all increment and decrement
       counters hold zero, and each NDF counter holds the NDF of the frame in which the add TU-3 appears. The
       current bank equals the total and, read once a frame, follows the per-frame count. The snapshot bank
       and ``CNT_STATUS`` are zero, ``TBL_VC3_STS`` word 1 equals the counters, and the TUG-2 TUG-3 counts
       nothing. At the ends of the first two 128-frame blocks B3 excessive and degraded of copy A are set and
       then cleared as the block sums of the flipped bits give at the reset thresholds, copy B's stay clear,
       and only lane A's VC-3 status change event is raised
   * - ``vc3_counts_pointer_events``
     - 1
     - The TU-3 pointer script of ``tu3_pointer_events`` on copy A: the increment, decrement and NDF counters
       of both lanes move by the model's events (copy B by none), and B3 and REI by the model's counts
   * - ``vc3_alarm_events``
     - 1
     - TU-3 AIS, UNEQ and received RDI on copy A and PLM, TU-3 LOP and TIM on copy B, one episode at a time
       per lane but for the TIM, which overlaps the LOP:
       the defect bits and state of ``TBL_VC3_STS`` word 0 follow the model frame for frame, each change of a
       lane's view sets that lane's VC-3 status change event, W1C clears it, and ``IRQ_SUMMARY`` and ``irq``
       follow the events that ``GLOBAL_MASK`` enables, with lane B masked for its PLM episode
   * - ``vc3_ndf_fast_acquisition``
     - 1
     - Fast acquisitions at words with a normal NDF, on both lanes after the TUG-3s become TU-3-structured and
       on copy A after a forced MSP switch moves its source to the east line, whose TU-3 pointers differ by 17:
       each TU-3 is in NORM at its line's pointer, and the NDF, increment and decrement counters of both
       lanes stay at zero
   * - ``vc3_change_pointer_moves``
     - 1
     - TU-3 increments and decrements on both lines, then a TU-3 AIS episode on copy A, with ``GLOBAL_EVT``
       and word 0 of ``TBL_VC3_STS`` read once a frame: no VC-3 status change event is raised while the
       state, bits 0 to 7 and the accepted C2 hold, the pointer moves are read in such stretches, and every
       change of them raises the lane's event
   * - ``vc3_change_c2``
     - 1
     - Copy A's accepted C2 from 0x04 to 0x01 and back, which changes neither the state nor bits 0 to 7:
       each change raises lane A's VC-3 status change event, and lane B's stays clear
   * - ``vc3_counts_second``
     - 1
     - The loop of ``vc3_counts_loop`` past the 8,000-frame boundary, errors in the first frames, in the 30
       frames before the boundary and in the 30 after it, none within 20 frames of it: ``CNT_STATUS`` and a
       zero snapshot before it, then the snapshot bank holds the first second, the current bank the second
       and the total both, for all five counters of both lanes

Cover points
------------

The cover points are ``cover property`` statements at the end of the top-level harness, and for the three
slip points also in the testbenches of their units (``dv/unit/cpd_hopp_tb.sv``, ``dv/unit/tb_desync.sv`` and
``dv/unit/cpd_mapper_tb.sv``). The harness looks into the design through hierarchical references. The
points of the SNCP timers under SD and under commands are the exception. They need the selector's own
pipeline state, so they sit in the ```ifndef SYNTHESIS`` block at the end of ``cpd_sncp_sel`` and fire in
the unit testbench as well as at the top level. A point is hit when it fires at least once in any run of a
coverage measurement, in any file that declares it.

Most points probe nets declared in ``cpd_top``. Where the top level shows no signal for an event, the harness
follows it with a small observer of its own. The J2 CRC-7 is computed from the VC-12 beats of the selected
position, the SNCP timers are followed per E1 from ``sncp_sel`` and the copy status that the selector reads,
and the MSP wait-to-restore is counted in frame starts of the cross-connect input without SF, SD or a
command. The orderwire event is seen only in ``LINE_EVT``, so its point is an APB read of that register.
The group points exist in both builds but can fire only in the large build.

The E3 and DS3 points probe named nets inside the units: the events of the lanes' TU-3 interpreters, the C bit
vote of the C-3 destuffers, the decisions of the C-3 builder, the mode latch of the mapper's and the
desynchronizer's group engines, the refusals of the group and TUG-3 tables, the timers of the group selectors
and the slips and shared stores of the group egress. ``cp_c3_cbit_one_outvoted`` is also declared at the end
of ``cpd_desync_c3``, so the C bit errors of ``test_desync_c3.py`` hit it. No top-level case errs a C bit on
purpose, and there it fires only where a new pointer or the end of an AIS leaves one C bit of an opportunity
against the other four.

.. list-table::
   :header-rows: 1
   :widths: 32 50 18

   * - Cover point
     - Event
     - Case
   * - ``cp_frame_offset_0``, ``cp_frame_offset_1``, ``cp_frame_offset_2``, ``cp_frame_offset_3``,
       ``cp_frame_offset_4``, ``cp_frame_offset_5``, ``cp_frame_offset_6``, ``cp_frame_offset_7``
     - The west framer declares in-frame at bit offset 0 to 7
     - ``framing``
   * - ``cp_false_word_rival``
     - The west framer declares while a second candidate is held
     - ``framing``
   * - ``cp_au4_inc_after_ndf``
     - A west AU-4 increment on a slot between half a frame and one and a half frames after an NDF on that
       slot
     - ``pointer_events``
   * - ``cp_au4_and_tu12_adjust``
     - A TU-12 adjustment takes effect in lane A within six frames of a west AU-4 adjustment. A TU-12
       adjustment sent in the same frame as the AU-4 one takes effect about five frames later, at the next
       TU-12 multiframe.
     - ``pointer_events``
   * - ``cp_h4_sequence_error``
     - A POH monitor sees an H4 out of sequence
     - ``pointer_events``
   * - ``cp_msp_switch_mid_multiframe``
     - The first copy A payload byte after an MSP switch belongs to TU-12 frame 1, 2 or 3
     - ``msp_switch``, ``msp_mid_multiframe``
   * - ``cp_sncp_switch``
     - An SNCP selector moves
     - ``sncp_switch``
   * - ``cp_reset_tx_alone``, ``cp_reset_rx_west_alone``, ``cp_reset_rx_east_alone``
     - One reset input falls while the other two are high and the affected lines are in frame
     - ``reset_tx``, ``reset_rx_west``, ``reset_rx_east``
   * - ``cp_access_after_tx_reset``, ``cp_access_after_rx_west_reset``, ``cp_access_after_rx_east_reset``
     - An APB setup phase in the first or second transmit cycle after that reset input rises
     - the same
   * - ``cp_commit``
     - The host accepts a commit
     - ``commit_frame_boundary``
   * - ``cp_slip_hopp``, ``cp_slip_desync``, ``cp_slip_mapper``
     - A slip of the HO elastic store, a desynchronizer store or a mapper store (in the harness from 127
       transmit cycles after the transmit reset, in a unit testbench outside reset)
     - ``test_hopp.py``, ``test_desync.py``, ``test_mapper.py``
   * - ``cp_rx_k_change``, ``cp_rx_s1_change``, ``cp_rx_j0_accepted``
     - A frame report of either line carries a change of the accepted K1/K2, of the accepted S1 or of the
       accepted J0 trace
     - ``section_status``, ``k_and_s1``, ``j0_trace``
   * - ``cp_rx_ow_event_read``
     - An APB read of ``LINE_EVT`` of either line returns the orderwire event (bit 21) set
     - ``section_status``
   * - ``cp_dccr_received``, ``cp_dccm_received``
     - A byte is taken from a DCCR or a DCCM output of either line
     - ``dcc_receive``
   * - ``cp_dcc_overflow``
     - A received DCC byte finds its FIFO full
     - ``dcc_receive``
   * - ``cp_dcc_sent``
     - A transmit port takes a host-written DCC byte
     - ``dcc_transmit``
   * - ``cp_j2_crc_rejected``
     - A complete J2 message of the VC-12 selected by ``LO_J2_SEL`` arrives with a CRC-7 that does not
       match its bytes (the harness computes the CRC from the lane's VC-12 beats)
     - ``j2_crc``
   * - ``cp_j2_accepted``
     - A low-order lane accepts a new J2 trace of the selected VC-12
     - ``j2_crc``
   * - ``cp_group_4c_formed``, ``cp_group_16c_formed``
     - The concatenation flags of a line's POH monitor start to show an AU-4-4c (three members on slots a + 4,
       a + 8 and a + 12 behind leader a) or an AU-4-16c (slots 1 to 15 behind slot 0)
     - ``concat_4c``, ``concat_16c``
   * - ``cp_group_split_ais``
     - The cross-connect masks a byte of a group on the transmit output because the slot map breaks the group
     - ``concat_split_map``, ``concat_split_forming``
   * - ``cp_msp_tracker_handover``
     - A copy A VC-12 beat carries the ``ndf`` mark within 64 cycles of a renewed byte whose new source is
       a line, which is a pointer taken from a line tracker
     - ``msp_resume_los``, ``msp_resume_ms_ais``
   * - ``cp_sncp_holdoff_expired``
     - An E1 moves to copy B with a non-zero hold-off, at least the hold-off after its first evaluation with
       SF on copy A
     - ``sncp_holdoff``
   * - ``cp_sncp_holdoff_cancelled``
     - SF on copy A of an E1 clears while its hold-off runs
     - ``sncp_holdoff``
   * - ``cp_sncp_wtr_expired``, ``cp_sncp_wtr_interrupted``
     - A revertive E1 returns to copy A at least ``wtr_frames`` - 1 frames after its first evaluation on B
       without SF, or SF on copy A returns while it waits
     - ``sncp_wtr_interrupted``
   * - ``cp_sncp_holdoff_sd_started``, ``cp_sncp_holdoff_sd_expired``
     - A non-zero hold-off of a copy starts, or expires, with SD and no SF on that copy
     - ``sncp_timer_requests`` (``test_vc12_xc.py``)
   * - ``cp_sncp_holdoff_forced``, ``cp_sncp_holdoff_manual``, ``cp_sncp_holdoff_lockout``,
       ``cp_sncp_holdoff_clear``
     - An evaluation with a non-zero hold-off running on either copy sees a forced (to A or B), manual (to A
       or B) or lockout command, or a newly written clear command
     - ``sncp_timer_requests`` (``test_vc12_xc.py``)
   * - ``cp_sncp_wtr_sd``
     - SD after hold-off on either copy reaches an E1 whose wait-to-restore runs
     - ``sncp_timer_requests`` (``test_vc12_xc.py``)
   * - ``cp_sncp_wtr_forced``, ``cp_sncp_wtr_manual``, ``cp_sncp_wtr_lockout``, ``cp_sncp_wtr_clear``
     - A forced, manual, lockout or newly written clear command reaches an E1 whose wait-to-restore runs
     - ``sncp_timer_requests``, and ``sncp_selector`` for the clear (``test_vc12_xc.py``)
   * - ``cp_msp_wtr_expired``, ``cp_msp_wtr_interrupted``
     - A revertive MSP selector returns to working after ``wtr_frames`` frame starts without a request, or a
       request arrives while it waits on protection
     - ``msp_wtr_interrupted``
   * - ``cp_tx_ms_rdi_forced``, ``cp_tx_ms_rdi_auto``, ``cp_tx_ms_ais_forced``
     - A transmit frame starts with a port sending forced MS-RDI, automatic MS-RDI (its line has LOS, LOF or
       MS-AIS) or forced MS-AIS
     - ``tx_k_overrides``
   * - ``cp_b2_suppressed_ms_ais``
     - A frame report of a line in MS-AIS carries a B2 count of zero
     - ``b2_during_ms_ais``, ``msp_resume_ms_ais``
   * - ``cp_b1_counted_ms_ais``
     - The same, with B1 errors counted in that frame
     - ``b2_during_ms_ais``
   * - ``cp_tu3_inc``, ``cp_tu3_dec``, ``cp_tu3_ndf``, ``cp_tu3_new_pointer``
     - A TU-3 interpreter of either lane, on a TUG-3 that its lane holds as a TU-3, takes an increment, a
       decrement, an NDF other than the first pointer after a structure or source change, or a new pointer
       after three equal words
     - ``tu3_pointer_events``
   * - ``cp_tu3_ais``, ``cp_tu3_lop``
     - The same interpreter enters AIS or LOP
     - ``tu3_pointer_events``
   * - ``cp_c3_cbit_one_outvoted``
     - A C-3 destuffer of either lane decides a justification opportunity against one of its five C bits
     - ``test_desync_c3.py``
   * - ``cp_c3_map_e3_more``, ``cp_c3_map_e3_less``
     - The C-3 builder carries data in both justification opportunities of an E3 subframe, or in neither
     - ``two_groups_one_tug3``, and ``add_path`` for the second
   * - ``cp_c3_map_ds3_data``, ``cp_c3_map_ds3_stuff``
     - The C-3 builder carries data, or no data, in the S bit of a DS3 row
     - ``add_path``, ``loop``
   * - ``cp_group_mode_change_add``, ``cp_group_mode_change_drop``
     - A commit lands inside a pass of a group and changes its mode, which the mapper's group engine takes at
       the group's next pass and the desynchronizer's group engine sees at the last visit of the pass
     - ``mode_change_middle_visit``, ``mode_change_last_visit``
   * - ``cp_tbl_refuse_e1_in_tu3``, ``cp_tbl_refuse_group_in_tug2``
     - A table write is refused because it places an E1 address in a TUG-3 structured as a TU-3, or a group
       address in one structured as TUG-2s
     - ``group_refusals``
   * - ``cp_tbl_refuse_add_taken``, ``cp_tbl_refuse_mixed_rate``
     - A group write is refused because another group owns its add TUG-3, or because groups of the other rate
       drop from its drop TUG-3
     - ``group_refusals``
   * - ``cp_tbl_refuse_tu3_under_e1``, ``cp_tbl_refuse_tug2_under_group``
     - A ``TBL_TUG3`` write is refused because it makes a TUG-3 a TU-3 while an E1 address points into it, or
       makes it TUG-2s while a group names it
     - ``group_refusals``
   * - ``cp_tbl_refuse_field``, ``cp_tbl_refuse_index``
     - A ``TBL_GROUP`` or ``TBL_TUG3`` write is refused for a field out of range, or an access for an index
       out of range
     - ``group_refusals``
   * - ``cp_group_holdoff_expired``, ``cp_group_wtr_expired``
     - The non-zero hold-off of a group selector expires with its copy in defect, or the wait-to-restore of a
       revertive group selector runs out
     - ``sncp_timers``
   * - ``cp_slip_group``
     - A slip at the group egress (from 127 transmit cycles after the transmit reset)
     - ``tu3_burst_slip``
   * - ``cp_group_shared_tug3``
     - A group's pass reads a C-3 store that another group has read since that group's previous pass
     - ``two_groups_one_tug3``

Code coverage
-------------

``make coverage`` runs the whole suite with Verilator coverage and then ``dv/coverage/report.py``. The
environment variable ``CPD_COVERAGE=1`` makes ``dv/cpd_sim.py`` and ``dv/tests/top_sim.py`` build with
``--coverage-line --coverage-user`` under ``build/coverage``, so the normal models in ``build/sim`` are left
alone. Every simulation run writes its own data file (``coverage_<test>_<seed>.dat``) in its build folder, and
the target deletes the old ones first.

The report merges the data files with ``verilator_coverage --write`` (``build/coverage/merged.dat``) and also
writes ``build/coverage/merged.info`` in lcov form for ``genhtml``. It counts only files under ``rtl``, and a
point counts as hit when any instance hits it in any run. The figures follow Verilator's own points, as
below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Figure
     - Counted
   * - Lines
     - Source lines inside Verilator line points (statement blocks, ``if`` arms with a statement, case items).
       Continuous assignments carry no line points.
   * - Branches
     - Verilator branch points: both outcomes of every ``if`` (an empty ``else`` included) and both arms of
       every ``?:``
   * - Cover points
     - The ``cp_`` names in the table above, read from the user points of the data files

The target is 90 % of lines and 90 % of branches in total, and every cover point of the table must be hit.
The report exits with status 1 when a figure is below the target (printed as ``NOT MET``), when a cover
point of the table is not hit or is absent from the data, and when it cannot produce figures: no data file,
a data line it cannot parse, a failed merge or a malformed exclusion. ``make coverage`` and
``make coverage-report`` fail with it, and so does a test run that pytest itself reports as interrupted or
broken (exit status above 1). Failed tests are reported but do not stop the report, because ``make test`` is
where they fail. A report over part of the suite therefore fails on the points that only other tests hit.

The report has two options for finding gaps. ``--files`` adds one row per file, and
``--missed 'rtl/hopp/*'`` lists the lines and branches never hit in the matching files.
``--added-by '*/hopp_n16/*'`` lists the points that only the runs with matching data files hit, and exits with
status 1 when there is any. A run can leave the instrumented set only when this list is empty for it over the
data of a whole coverage run.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` holds one exclusion per row as file glob, place and reason. The place is ``*``
for the whole file, a line number, a ``/regex/`` matched against the source line, ```ifndef SYNTHESIS`` for
every line inside such a block, or ``function NAME`` for the lines of that function. Only code that cannot be
reached by design, or that Verilator cannot measure, goes there. The report prints how many lines and branches
each row removed, and says so when a row matches nothing.

Verilator 5.052 places the counter of a function arm after its ``return`` statement, so an ``if`` arm or case
item that returns never shows a hit, although its caller runs. A function in a package gets no runtime points
at all once it is inlined. Lines with ``return`` and the package are therefore excluded, and the logic they
describe is measured at the call sites.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` on every row of ``dv/mutants/mutants.tsv``. A row is a one-line
RTL fault, given as file, line number, old and new text, and the unit test that must catch it. Each row is
applied to its own copy of ``rtl/`` and its test is run against that copy. The row is killed when the test
fails, on a check or on the testbench's cycle watchdog. A row whose line no longer holds its old text, whose
unit does not build, or whose test runs past 40 minutes of wall time was not run, and the target fails.

The rows are drawn by ``dv/mutants/draw.py`` with ``shuf`` from a fixed operator list, half of them on lines
of control logic, and each draw is committed before any run. Later draws only add rows. A row that survives
gets a new test or is proved equivalent. A row listed in ``dv/mutants/proved.tsv`` is proved in the same
run by a miter of the original and the mutated copy of its unit, which ABC's ``dprove`` proves unbounded
from power-up with the reset free. A proof that finds a difference, is undecided or cannot run fails the
target. A survivor that is argued equivalent but not proved can be waived in ``dv/mutants/waived.tsv`` with
its reason, at most two in all. A survivor that has none of these is a known issue, listed with its reason
in ``dv/mutants/open.tsv``, and any other survivor fails the target. Rows 1 to 31 were drawn across the units
of the E1 path (row 16 has left the table), and rows 32 to 41 from the E3 and DS3 files of the mapper, the
low-order lanes, the desynchronizer, the cross-connect and the host. ``dv/mutants/README.rst`` gives the
command of that draw, and the harness, inputs and compared outputs of each proof.

Results
-------

The measured targets, the coverage of the last full CI run per unit with the exclusions applied, the hit
count of every cover point and the known issues, those of the coverage measurement included, are given in
``doc/results.rst``.
