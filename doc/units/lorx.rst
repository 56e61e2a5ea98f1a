Low-order receive lane
======================

The low-order receive lane (``cpd_lo_rx``) takes one dropped copy of the N VC-4s from the VC-4
cross-connect and turns it into VC-12 bytes for the desynchronizer. Two instances run on ``tx_clk``:
``LANE = 0`` takes copy A (``xc_a_beat``) and ``LANE = 1`` takes copy B (``xc_b_beat``). Each lane runs
63 x ``N`` TU-12 pointer interpreters and as many VC-12 path monitors, time-shared in RAM, and publishes
per-position defects and counts to the SNCP selector, the mapper and the host. Beside the TU-12 pipeline, the
TU-3 path (``cpd_lo_vc3``) interprets the TU-3 of every TUG-3 that is TU-3-structured on the lane's copy and
monitors its VC-3 (see TU-3 path of the lane).

The lane is a short pipeline of two read-modify-write loops. The first (``cpd_lo_ptr``) holds the pointer
interpreter state of every position and locates each VC-12 byte in its multiframe. The second
(``cpd_lo_mon``) holds the path monitor state and writes the three status copies. Each loop reads its
entry when a byte of that position arrives and writes it back one cycle later. A position's bytes are at
least 63 x ``N`` cycles apart in a steady stream, and the one-cycle write-back is forwarded, so a source
change that brings two bytes of one position close together is still handled exactly. The VC-12 output has
no fixed latency, because every beat carries its own position.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 56

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``cpd_cfg_lo_t``
     - Active low-order settings, changed only at a transmit frame start. The VC-12 monitor samples them
       when the frame start of ``beat_i`` reaches its input and uses them for that frame.
   * - ``beat_i``
     - in
     - ``cpd_tx_beat_t``
     - Drop copy from the VC-4 cross-connect
   * - ``from_i``
     - in
     - ``cpd_xc_from_t``
     - Line and slot that the byte on ``beat_i`` was taken from, in step with it
   * - ``west_i``, ``east_i``
     - in
     - ``cpd_tx_beat_t``
     - The two line streams at the input of the VC-4 cross-connect, for the line trackers
   * - ``vc12_o``
     - out
     - ``cpd_vc12_beat_t``
     - One beat per VC-12 byte
   * - ``sts_addr_i``, ``sts_o``
     - in, out
     - ``tpos_t``, ``cpd_lo_sts_t``
     - Defects of one position, one cycle after the address (SNCP selector)
   * - ``pub_addr_i``, ``pub_o``
     - in, out
     - ``tpos_t``, ``cpd_lo_pub_t``
     - Published counts of one position, one cycle after the address (mapper)
   * - ``commit_i``, ``commit_busy_o``
     - in, out
     - ``logic``
     - Commit pulse and busy, for the expected J2 and J1 tables
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``cpd_reg_req_t``, ``cpd_reg_rsp_t``
     - Host table port
   * - ``change_o``
     - out
     - ``logic``
     - One-cycle pulse when the host's defect set of any position or the AIS flag of any slot with a
       TUG-2-structured TUG-3 changes
   * - ``ho_cfg_i``
     - in
     - ``cpd_cfg_ho_t``
     - Active HO path settings, of which ``ais_on_tim`` and ``ais_on_uneq`` apply
   * - ``ho_sts_i``
     - in
     - ``cpd_ho_sts_t [N] [2]``
     - HO path status of both lines (``ho_sts`` of the top), used to tell LOM from the other squelch reasons
   * - ``tug3_idx_o``, ``tug3_i``
     - out, in
     - ``tug3_t``, ``cpd_tug3_view_t``
     - TUG-3 view of the drop bank, one cycle after the index (``tug3_a_o`` or ``tug3_b_o`` of the
       cross-connect)
   * - ``j1_len64_i``
     - in
     - ``logic``
     - ``vc3.j1_len64``, 64-byte VC-3 traces
   * - ``vc3_o``
     - out
     - ``cpd_vc3_beat_t``
     - One beat per VC-3 byte after the path monitor, none under consequent TU-AIS
   * - ``vc3_sts_idx_i``, ``vc3_sts_o``
     - in, out
     - ``tug3_t``, ``cpd_vc3_def_t``
     - VC-3 defect levels of one TUG-3, one cycle after the index (group selectors)
   * - ``vc3_pub_idx_i``, ``vc3_pub_o``
     - in, out
     - ``tug3_t``, ``cpd_vc3_pub_t``
     - The same defect levels and the running B3 error count of one TUG-3, one cycle after the index (add G1)
   * - ``vc3_cnt_o``
     - out
     - ``cpd_vc3_cnt_ev_t``
     - One beat per TUG-3 and frame of the drop copy stream with that frame's B3 errors, REI and pointer
       events
   * - ``vc3_change_o``
     - out
     - ``logic``
     - One-cycle pulse when the host view of any TU-3 changes

Locating a byte
---------------

A byte is handled when ``pl``, ``side.mf_valid`` and the ``tu`` flag of ``vc4_col_info(side.vc4_col)`` are all
set. The lane never counts from J1, so a change of labels takes effect on the next byte. The position and
the TU-12 byte index come from the labels alone:

* position = slot x 63 + K x 21 + L x 3 + M, with K, L and M zero-based from ``vc4_col_info``;
* TU-12 byte index = ``side.mf`` x 36 + ``side.vc4_row`` x 4 + ``tucol``, 0 to 143.

V1, V2, V3 and V4 sit at indices 0, 36, 72 and 108. The pointer offset of a byte at index i is i + 104 for
i from 1 to 35, i - 37 for 37 to 71, i - 38 for 73 to 107 and i - 39 for 109 to 143. Offset 0 is the byte
after V2. A VC-12 byte at offset o under pointer p has ``mfi`` = (o - p) mod 140.

Pointer interpreter
-------------------

Each position runs the G.783 TU-12 pointer interpreter with the states NORM, AIS and LOP. It starts in LOP
after reset. The pointer word is evaluated at V2 of each multiframe, together with the V1 byte of the same
multiframe. A V2 with no V1 before it (after reset or a source change) is ignored. The word is decoded as
``V1 = {NDF[3:0], SS[1:0], p[9:8]}``, ``V2 = p[7:0]``. The I bits are p bits 9, 7, 5, 3 and 1, the D bits
8, 6, 4, 2 and 0.

.. list-table:: Pointer events, checked in this order
   :header-rows: 1
   :widths: 20 80

   * - Event
     - Condition
   * - AIS indication
     - V1 = V2 = 0xFF
   * - NDF enable
     - NDF within one bit of 1001, SS = 10 and p below 140
   * - Increment, decrement
     - NORM state, NDF within one bit of 0110, SS = 10, at least three pointers since the last NDF,
       increment or decrement, and three or more I bits (increment) or D bits (decrement) inverted against
       the active pointer while the other set has fewer than three inverted. A pointer taken without an
       NDF (three equal new pointers, or fast acquisition of a normal pointer after a source change)
       counts as three pointers old, because an upstream that sent it made no adjustment in those
       multiframes. Pointer words lost with the multiframe phase count as pointers (see below).
   * - Normal pointer
     - NORM state, NDF within one bit of 0110, SS = 10 and p equal to the active pointer
   * - New pointer
     - NDF within one bit of 0110, SS = 10, p below 140 and not one of the above. A new pointer also counts
       as an invalid pointer.
   * - Invalid pointer
     - Anything else

.. list-table:: Transitions
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Effect
   * - NDF enable
     - NORM at the new pointer from any state
   * - Three equal new pointers in a row
     - NORM at that pointer from any state
   * - Three AIS indications in a row
     - AIS from NORM or LOP
   * - Eight invalid pointers in a row
     - LOP from NORM or AIS
   * - Increment
     - The byte after V3 of the same multiframe carries no data and the pointer becomes p + 1 (139 wraps to 0)
   * - Decrement
     - V3 of the same multiframe carries the VC-12 byte with ``mfi`` = (35 - p) mod 140 and the pointer
       becomes p - 1 (0 wraps to 139)

A new alignment applies from the byte after V2 of the multiframe that carried it. Any other event breaks
the run of equal new pointers, an AIS indication or a valid pointer breaks the run of invalid pointers, and
anything other than an AIS indication breaks the run of AIS indications.

VC-12 output
------------

A VC-12 beat is issued for every byte that carries VC-12 data while the position is in NORM. V1, V2, V4,
V3 without a decrement and the byte after V3 on an increment produce no beat. ``ptr`` is the pointer after
any adjustment made on that byte. The marks sit on one beat each:

* ``dec`` on the V3 byte of a decrement;
* ``inc`` on the first beat after the unused byte of an increment;
* ``ndf`` on the first beat after a new alignment (NDF enable, three equal new pointers, or fast
  acquisition after a source change).

No beat is issued for a position in TU-AIS or TU-LOP, nor while it waits for its first pointer after a
source change. When consequent actions are enabled, a position with TIM (``cfg_i.ais_on_tim``) or UNEQ
(``cfg_i.ais_on_uneq``) issues no beat either.

While the lane clears its RAMs after a reset, ``vc12_o`` carries neither a beat nor a mark (``valid``,
``inc``, ``dec`` and ``ndf`` are 0), whatever the input.

Slot AIS, squelch and source changes
------------------------------------

The lane keeps one flag per slot, set from ``side.au_ais | side.squelch`` of every non-SOH beat of that
slot. While the flag is set, ``sts_o``, ``pub_o`` and the host status word show TU-AIS for all 63 positions
of the slot at once, and payload bytes of a squelched slot put their position into the AIS state without a
beat. A slot in AU-AIS carries no payload labels, so the lane counts each rising edge of the flag as seen on
the slot's row 3 pointer bytes, which happens at most once per frame. The first byte of a position after
such an edge forces that position into the AIS state. Leaving AIS then takes an
NDF or three equal pointers, as it would after real AIS.

``side.renew`` marks the first frame after a slot's source changed. When the new source is a line, the
position takes that TU-12's pointer from the new line's tracker (described below) at its first renewed byte,
if the tracker holds one, whatever the state of the old copy. The position goes to NORM at once with the new
pointer and the ``ndf`` mark, and a justification that the tracker accepted at V2 of the current multiframe
is applied as if the lane had seen it (a decrement from byte 72 and an increment from byte 73 on). The byte
index comes from the new line's multiframe phase in ``side.mf``, so VC-12 beats continue from the first byte
of the new source. The position reports TU-AIS to the selector from the change until it issues the next V5.
When the tracker instead holds TU-AIS for that TU-12, the position goes to AIS at its first renewed byte, as
if it had seen the three AIS indications itself, and clears its counts of invalid and new pointers.

A change to a line source (an MSP switch or a new slot map) is also a hit on the whole slot. From the first
non-SOH byte of the renewed frame until the ``HIT_FRAMES``-th frame start of the lane's input after it,
``sts_o`` shows TU-AIS for all 63 positions of the slot, as for slot AIS, and the host status word sets its
hit bit. ``pub_o`` and the TU-AIS bit of the host word do not show the hit, and the hit raises no
``change_o``. ``HIT_FRAMES`` is the hit length that the interface specification gives. The SNCP selector then
squelches every E1 that reads this copy, and the desynchronizer counts every byte written up to the end of the
hit as sent. An E1 therefore resumes with bits that the new line delivered at the end of the hit, which
repeats nothing as long as the new copy lags the old one by less than the hit, and it resumes when 13 of those
bytes are in the store, about 0.4 frame after the hit ends. The VC-12 beats of the slot are not held back
during the hit, so the monitor and the destuffer are already in step with the new copy when it ends.

When the new source is not a line, or the tracker holds no pointer, the interpreter arms fast acquisition,
forgets any V1 it holds and any pending justification, and stops issuing beats. The first V1/V2 pair that
follows, with SS = 10, p below 140 and NDF within one bit of either 1001 or 0110, puts the position into NORM
at once with the ``ndf`` mark, from whatever state it was in. Any other pointer word disarms fast acquisition,
and the position then waits for a normal pointer that matches, an NDF or three equal pointers. An E1 behind
such a slot therefore resumes at the second V2 after the change at the latest, which is within six frames.
While a position waits for that pointer it reports TU-AIS to the selector, so the SNCP selector sees the
silent gap as a signal fail and the desynchronizer refills the store before the E1 carries data again.

Loss of the multiframe phase
----------------------------

An upstream AU-4 NDF that moves J1 cuts the VC-4 in progress short, and the H4 of the lost container is
never seen. The POH monitor then clears ``side.mf_valid`` until H4 is back in sequence, and the lane takes
no TU-12 byte of that slot in the meantime. The V1 or V2 of a TU-12 may have been among the lost or
unlabelled bytes, so a justification can have gone by unseen.

The lane keeps a second per-slot count, which steps on every TU-12 byte outside AIS that arrives with
``mf_valid`` clear after one that had it set. A position in NORM whose first byte finds a new count keeps
its pointer, stops issuing beats, reports TU-AIS and arms fast acquisition, as after a source change. The
next V1/V2 pair decides:

* an NDF, or a normal pointer with SS = 10 and p below 140, gives NORM at that pointer with the ``ndf``
  mark, and the normal pointer counts as one more pointer since the last adjustment;
* an increment or decrement against the held pointer is applied as usual, and beats resume after V2 with
  the ``ndf`` mark;
* any other word leaves the position waiting for a matching pointer, an NDF or three equal pointers.

The pointer words that the gap hid still count toward the spacing of adjustments, because their multiframes
went by upstream. Each position keeps the index of its last byte. At its first byte after the gap it adds
one to its count of pointers since the last adjustment (saturating at three) for each pointer word that the
gap kept it from evaluating:

* one when the last byte came before V2 (index below 36), because the V1 held from before the gap is
  dropped;
* one more when the first byte after the gap has an index no higher than the last byte's and is not V1,
  because that multiframe's V1 was lost.

This assumes a gap shorter than one multiframe. A longer gap is counted short by whole multiframes, so an
adjustment may then be refused, but never taken too soon.

A position in AIS or LOP is not affected. An adjustment is never made in two consecutive multiframes, so the
held pointer is either still right or is replaced by the next normal pointer, and no byte leaves at a stale
offset. The desynchronizer restarts at the gap in ``mfi`` in any case and refills its store before the E1
carries data again. Because the position reports TU-AIS while it waits, an SNCP selector without hold-off
moves such an E1 to its other copy.

Line trackers
-------------

Each lane has one tracker (``cpd_lo_track``) per line, which reads V1 and V2 of every TU-12 on that
line's stream and keeps one entry per position. A tracker never issues data and is stricter than the
interpreter, so that a pointer it hands over is one the interpreter would also hold:

* an NDF enable with SS = 10 and p below 140 is taken at once;
* a normal pointer equal to the held one keeps it, and a lone increment or decrement (three or more of
  the five I or D bits inverted, and not both) is held as pending until the next V1;
* three equal normal pointers are taken as a new pointer, and the first of them already withdraws the
  held one;
* any other word, an AIS indication included, withdraws the held pointer;
* the third AIS indication in a row sets a TU-AIS flag, which stays set while AIS indications continue and
  is cleared by any other word.

The tracker keeps its own generation count per slot, which steps on each rising edge of AU-AIS or squelch on
the line's pointer bytes, as the lane's does, and also on each loss of the multiframe phase (a TU-12 byte
without ``side.mf_valid`` after one with it, outside AIS), because a V1 or V2 may have gone by unseen. An
entry written under an older count is withdrawn, its TU-AIS flag included. The lane's generation count does
not step on a loss of the phase, because the lane keeps that in a count of its own.

The state is read at the pointer byte and written back one cycle later, and a second RAM holds a published
copy (valid, pointer, pending justification and generation), which the lane reads with the address of the
source position when it reads its own state. The tracker sees a byte at least four cycles before the lane
reads the same byte's entry, and a position's bytes are at least 63 x ``N`` cycles apart, so the lane
always finds the entry as left by the byte it is processing.

Path monitor
------------

The monitor sees every VC-12 beat of a position. A beat continues the multiframe when its ``mfi`` is one
more than the previous beat's (139 is followed by 0) and it has no ``ndf`` mark.

BIP-2 covers every bit of the 140 VC-12 bytes from one V5 up to the byte before the next V5, that V5
included. Bit 1 of V5 is the parity of bits 1, 3, 5 and 7 of all those bytes and bit 2 that of bits 2, 4, 6
and 8. At each V5 the received bits 1 and 2 are compared with the computed BIP-2, and the number of
differing bits (0, 1 or 2) is added to the counts, but only when the previous V5 and every byte since it
arrived as one continuous multiframe with the position in NORM. A position in TU-AIS or TU-LOP, a gap or an
``ndf`` mark restarts the check at the next V5.

.. list-table:: V5, J2 and K4 checks
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - REI
     - Every V5 with bit 3 set adds one to the REI count
   * - RFI, signal label, RDI
     - V5 bit 4, bits 5 to 7 and bit 8 are each accepted after five consecutive equal multiframes
   * - Enhanced RDI
     - K4 bits 5 to 7 are accepted after five consecutive equal multiframes
   * - UNEQ
     - Accepted signal label 000
   * - PLM
     - Accepted label not 000, not equal to ``cfg_i.v5_label_exp``, and neither of them 001
   * - TIM
     - See below, only while ``cfg_i.tim_en`` is set
   * - BIP-2 excessive, degraded
     - Errors are summed (saturating at 255) over fixed blocks of 32 multiframes (16 ms) per position.
       At the end of a block, excessive is set if the sum is at least ``cfg_i.exc_thr`` and cleared
       otherwise, and degraded likewise with ``cfg_i.deg_thr``. A threshold of 0 disables that defect.

J2 is the 16-byte trace of G.707 with the marker bit in byte 0. The lane keeps a trace index per position.
A J2 byte with its MSB set has index 0, and any other J2 byte has the previous index plus one, modulo 16.
Each byte is compared with the expected byte at its index in the active bank of ``TBL_J2_EXP``. A message
is the run of J2 bytes from index 0 to 15. Byte 0 carries a CRC-7 (x^7 + x^3 + 1) over the 16 bytes with
its own CRC bits taken as zero, as J0 does, and a message whose CRC mismatches is discarded without being
judged. A message that passes mismatches if any of its bytes differs from the expected trace. A marker
that arrives before index 15 was reached ends a mismatching message. The first message after a gap is not
judged. TIM is declared after three consecutive mismatching messages and cleared after three consecutive
matching ones, and a discarded message does not interrupt either run.

The lane also accepts the J2 trace of the one position selected by ``cfg_i.j2_sel`` with the rules of the
J0 monitor: 16 bytes from a marker byte, a correct CRC, and three identical messages in a row. TU-AIS,
TU-LOP, a gap and an ``ndf`` mark on that position restart the count and keep the accepted trace. A new
position clears it. The trace, its accepted flag and a change pulse go to the host.

UNEQ, PLM, TIM and received RDI are reported only while the position is in NORM. The accepted values are
kept through TU-AIS and TU-LOP.

Status outputs
--------------

The monitor keeps two views of a position's defects. The host view is the ``cpd_lo_sts_t`` set ``ais``,
``lop``, ``uneq``, ``tim``, ``plm``, ``exc``, ``deg`` and the accepted ``rdi``, in which ``ais`` is the
interpreter's AIS state, slot AIS, and a wait for a pointer that did not start at a change to a line source.
UNEQ, TIM, PLM and received RDI are hidden while ``ais`` or ``lop`` is set. The selector view adds the wait
after a change to a line source as ``ais`` and hides the same four defects under it.

``sts_o`` carries the selector view. ``pub_o.bip_cnt`` is the BIP-2 error count modulo 256, ``pub_o.rdi`` is
set while the host view has TU-AIS, TU-LOP, UNEQ or TIM (the defects that call for a far-end RDI), and
``pub_o.rfi`` while it has PLM. ``change_o`` pulses when the host view of a position changes or a slot's AIS
flag changes. A read of the entry being written in the same cycle returns the new value. During the reset
sweep ``sts_o`` shows AIS only and ``pub_o`` shows RDI only.

Tables
------

``TBL_J2_EXP`` holds the expected trace of every position in two banks. The host routes it to lane A when
index bit 15 is 0 and to lane B when it is 1. Bits 14:0 are position x 16 + byte index, and the byte is in
``wdata[7:0]``. Reads return the shadow bank. The reset value of every byte is 0x00.

A commit flips the banks at the next frame start of the lane's own input (``beat_i.pos.fs``) after the cycle
of ``commit_i``. The lane then copies the new active bank into the shadow bank in cycles with no J2 lookup,
which takes a little over 63 x ``N`` x 16 cycles. ``commit_busy_o`` is set from the cycle of ``commit_i``
until the copy is done, and every ``TBL_J2_EXP`` access waits (``ready`` low) during that time. Both banks
and the host access to the lane's own tables are held in ``cpd_lo_host``.

``TBL_LO_STS_A`` (lane A) and ``TBL_LO_STS_B`` (lane B) are read-only. The index is position x 2 + word.

.. list-table:: TBL_LO_STS word 0
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 7
     - TU-AIS (including slot AIS and squelch, excluding the hit)
   * - 6
     - TU-LOP
   * - 5
     - UNEQ
   * - 4
     - TIM
   * - 3
     - PLM
   * - 2
     - BIP-2 excessive
   * - 1
     - BIP-2 degraded
   * - 0
     - RDI received
   * - 10:8
     - Accepted signal label
   * - 13:11
     - Accepted K4 bits 5 to 7
   * - 14
     - Accepted RFI
   * - 15
     - MSP hit on the position's slot
   * - 17:16
     - Interpreter state (0 NORM, 1 AIS, 2 LOP)
   * - 31:24
     - Active TU-12 pointer

Bit 7 also shows slot AIS, and bit 15 shows the hit, each as it stands in the cycle in which the read is
accepted. Word 1 holds the BIP-2 error count in bits 15:0 and the REI count in bits 31:16. Both wrap and are
never cleared, so software takes differences. Any write, an index at or above 2 x 63 x ``N``, and any table
other than ``TBL_J2_EXP``, the lane's own status table and the three VC-3 tables are refused with ``err``.
The TU-12 positions of a TUG-3 that is TU-3-structured on the lane's copy read as zero, both words.

Reset
-----

After ``rst_n`` rises the lane sweeps all its RAMs for 63 x ``N`` x 16 cycles. It ignores its input, holds
every host access, and reports AIS on ``sts_o`` during the sweep. Afterwards every interpreter is in LOP,
every count is zero, every accepted label is 010, and both expected J2 banks are all zeros.

Verification
------------

``dv/unit/test_lo_rx.py`` drives the lane from a VC-4 builder written from G.707 (``dv/model/tu12.py``)
through the harness ``dv/unit/cpd_lo_rx_tb.sv``, which plays the stream from a file and records every VC-12
beat. The builder places VC-12 multiframes into TU-12s with scripted pointer events, fills the TUG-2,
TUG-3 and VC-4 columns, and records every TU-12 byte it places. A reference receiver written from the rules
above runs over those bytes, and the test requires the lane's beats to equal its beats for every position,
and the host status words to equal its state at the instant of each read. Where no pointer event disturbs a
position, the reference's output is also checked against the builder's record, so every VC-12 byte is
delivered exactly once and in order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Contents
   * - ``test_lo_rx_n1``
     - 340 frames at ``N = 1``: pointers next to every V byte, NDF and three-pointer acquisition, increment,
       decrement and wrap, an increment too soon after a decrement, NDF with one bit error, a new pointer
       without NDF, AIS, eight invalid pointers to LOP, two AIS pointers, BIP-2 errors of one and two bits,
       REI, RDI, RFI, K4 enhanced RDI, UNEQ, PLM, a foreign J2 trace against committed expected traces, a
       held write after a commit that must not go live, excessive and degraded BIP-2, squelch, two frames
       without a multiframe phase that hide a decrement's V1 and V2, with an increment and a decrement as the
       first pointer words after them, and a word with three I bits inverted that must be refused two and
       three multiframes after an increment (the second after a normal pointer), AU-AIS followed by a source
       change with ``renew``, a relabelled source with equal pointers, and a reset in mid-traffic with a
       host access in the first cycle after it
   * - ``test_lo_rx_n16``
     - 20 frames at ``N = 16`` with different AU-4 offsets, TU multiframe phases and pointers per slot. At
       frame 13 the even slots change to a source with other pointers under ``renew`` while the odd slots
       are relabelled with equal pointers.
   * - ``test_lo_rx_hit``
     - 64 frames at ``N = 1`` on two lines, switched from west to east with ``renew`` at frame 28. East
       carries TU-AIS on one position from the start, TU-AIS that begins two frames into the hit on a
       second, invalid pointers that end before the switch (so its tracker holds no pointer) on a third and
       invalid pointers up to TU-LOP on a fourth. West carries TU-AIS on a fifth, and both lines carry UNEQ
       on a sixth.
   * - ``test_lo_rx_persist``
     - 136 frames at ``N = 1``. Five positions change the signal label to 000 and to 011, V5 RDI, RFI and
       the K4 code in runs of 4, 3, 5, 4, 2 and 6 multiframes. The host status word is read four times per
       frame and must show every accepted value from the fifth equal V5 (or K4) of a run on, and never
       from the fourth, with UNEQ and PLM following the label.
   * - ``test_lo_rx_vc3``
     - 72 frames at ``N = 1`` of a VC-4 whose TUG-3 1 carries a TU-3 and whose TUG-3s 0 and 2 carry TU-12s,
       built by ``dv/model/vc3.py``. The AU-4 makes an increment in frame 14 and a decrement in frame 24, the
       TU-3 an increment and two decrements. The VC-3s carry bit errors that give B3 counts of 1, 2, 8 and
       2, and REI values 3, 8, 5 and 12 (counted as 0). The slot is squelched for LOM in frames 30 to 33,
       with the LOM status on ``ho_sts_i`` starting and ending 20 cycles before the squelch, and squelched
       for another reason in frames 64 and 65. The expected J1 trace is written and committed before the
       stream starts, the accepted trace is read in frame 2 and fixed in frame 68.
   * - ``test_lo_rx_vc3_lom_cause``
     - The run of ``test_lo_rx_vc3`` with TIM or UNEQ of the carrying VC-4 shown on ``ho_sts_i`` for as long as
       its LOM, and the HO AIS enable of that defect clear. The checks are those of ``test_lo_rx_vc3``.
   * - ``test_lo_rx_vc3_lom_tim_ais``
     - The same with TIM and ``ho.ais_on_tim`` set. The defect levels must show TU-3 AIS within a frame of
       the squelch, no VC-3 beat may leave from 30 cycles after its start to its end, and the TU-3 must resume.
   * - ``test_lo_rx_vc3_tim_en_toggle``
     - The run of ``test_lo_rx_vc3`` with ``cfg_i.tim_en`` cleared early in frames 8 and 40 and set again
       early in frames 9 and 41, while the TU-3 shows no TIM. The checks are those of ``test_lo_rx_vc3``, so
       ``vc3_change_o`` must stay quiet across the four changes.
   * - ``test_lo_rx_own_frame``
     - The stream of ``test_lo_rx_n1`` up to a few frames after UNEQ on position 17 and TIM on position 20
       are declared. ``ais_on_uneq`` is set for three frames and ``ais_on_tim`` for three frames that overlap
       it by one, each change made 300 beats ahead of the frame start at which it is meant to act. The
       host's flip leads the lane by about 24 beats, and the longer lead gives every position bytes between
       a flip and its frame start. Every VC-12 byte played up to two frames before the end must equal the
       reference's, less the bytes of a position whose TIM or UNEQ holds with the enable of that byte's own
       frame set, and some bytes between a flip and its frame start must be ones that the two readings of the
       settings treat differently.
   * - ``test_lo_rx_traces``
     - 72 frames at ``N = 1`` of a VC-4 whose TUG-3s 0 and 2 carry TU-3s with different 16-byte traces and
       whose TUG-3 1 carries TU-12s, at a fixed AU-4 pointer and without defects. ``TBL_VC3_J1_RX`` is read in
       frame 2 and again from frame 70 on.

The first two runs drive ``from_i`` with ``line`` at 0, so every source change takes the acquisition path. In
``test_lo_rx_hit`` the lane takes west and then east as line sources, and each tracker sees its line eight
beats ahead of the lane. The bench sweeps ``sts_addr_i`` and ``pub_addr_i`` over every position and records
every cycle with ``sts_o.ais``, ``pub_o.rdi`` or ``change_o``. The test takes the hit's start and end and the
V2 bytes that declare TU-AIS and TU-LOP from the east line's own record and requires that the selector sees
the hit on every position and nothing after it on a healthy one, that RDI comes for those defects only and
within 79 cycles of the instant each is declared, that the RDI of UNEQ never breaks off, that exactly four
change pulses come (one for each TU-AIS or TU-LOP that appears or ends), and that host reads during and after
the hit show bit 15 only during it and bit 7 only for declared TU-AIS. The hand-over of pointers into VC-12
beats across a switch is checked by the top-level MSP cases, not by this bench.

In ``test_lo_rx_vc3`` the bench sets copy A's structure from a plusarg, drives ``from_i`` as west line slot 0
and raises LOM of that slot on ``ho_sts_i`` at the given cycles. The model's TU-3 receiver, armed as the lane
is at the first frame start, runs over the same VC-4s and is not told of either squelch. The test requires
every whole VC-3 on ``vc3_o`` up to frame 64 to equal the next one that the receiver assembled, from its first
or second on, so the LOM must not interrupt the TU-3. After the second squelch the VC-3s must resume before
the end and still be the receiver's, in order. It requires the per-frame B3 errors, REI and justification
marks of ``vc3_cnt_o`` to equal the model's in every frame but the first three and the last two, with the
frame of each taken from where the builder placed the B3 and G1 bytes. Both ``TBL_VC3_STS`` words of all three
TUG-3s are read in frame 60 and after the stream ends, the 21 positions of TUG-3 1 in ``TBL_LO_STS_A`` must
read zero, the accepted trace must equal the model's, the beats' AU-4 phase must follow the two AU-4
adjustments, no VC-12 beat may come from TUG-3 1 while all 42 other positions deliver some,
and the defect levels (which the bench reads through ``vc3_sts_o`` for every TUG-3 in turn) may change only
while the TU-3 is acquired and from the second squelch on, where they must show TU-3 AIS within a frame and be
clear again at the end. ``vc3_change_o`` may pulse in the first three frames, exactly once in frames 3 to 9
(the acceptance of C2) and from the second squelch on, where it must pulse within a frame. The bench also reads ``vc3_pub_o`` for every
TUG-3 in turn, and the running B3 count of TUG-3 1 must end at the model's total modulo 256 while the others
stay at zero. Refused accesses to the VC-3 tables are also checked. AU-AIS, the MSP hit, 64-byte traces, lane
B, ``N = 16`` and a structure change in mid-stream are not covered by this bench.

In ``test_lo_rx_traces`` a model TU-3 receiver runs over each TU-3. A byte of TUG-3 2 must read zero in
frame 2. From frame 70 on, bytes 1 to 19 of TUG-3 2 are read before any byte 0, then bytes 0 to 19 of TUG-3
0, bytes 0 to 19 of TUG-3 2, bytes 1 to 19 of TUG-3 0 and bytes 0 to 3 of TUG-3 1. Every read of a TU-3 must
return the receiver's accepted trace of that TU-3 with the accepted flag, and zero from byte 16 on, and every
read of TUG-3 1 must return zero. The test also requires the two accepted traces to differ.

All runs pass. The longest wait from a source change to the first VC-12 beat of a position was 1.70
frames after AU-AIS at ``N = 1`` and 4.92 frames from NORM at ``N = 16``, against the limit of six frames that
the test applies.

Timing estimate
---------------

Each module was mapped at ``N = 16`` by Yosys and ABC onto the ASAP7 RVT slow-corner libraries, with the
RAM wrappers as black boxes, buffering and sizing, and no wire load. This is an estimate of logic depth
between registers and RAM ports, not a sign-off, and no layout has been run.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Module
     - Longest path (ps)
   * - ``cpd_lo_ptr``
     - 842
   * - ``cpd_lo_mon``
     - 1104
   * - ``cpd_lo_rx`` (whole lane, flattened)
     - 1170


TU-3 path of the lane
---------------------

``cpd_lo_vc3`` holds the lane's ``cpd_lo_tu3``, ``cpd_lo_vc3_mon`` and ``cpd_lo_vc3_pub`` with the logic that
connects them to the lane's ports and tables. It takes ``beat_i`` and ``from_i`` in the same cycle as the
TU-12 pipeline.

The structure of every TUG-3 on the lane's copy (``st.a`` of the TUG-3 view for ``LANE = 0``, ``st.b`` for
``LANE = 1``) is read through ``tug3_idx_o`` for TUG-3s 0 to 3 x ``N`` - 1 in turn, starting in the cycle
after each ``beat_i.pos.fs``, and held in flops for the frame. The reads end within the SOH columns of row 0,
ahead of the first TUG-3 byte, and the cross-connect flips its drop bank at the transmit frame start, which
the drop copy trails, so each frame takes one bank for all TUG-3s as a single read at the frame start would.
The TU-12 pipeline takes no byte of a TU-3-structured TUG-3, so its 21 positions issue no VC-12 beat, read as
zero in the lane's status table and raise no ``change_o``. A TUG-3 whose read shows it newly TU-3-structured
arms fast acquisition of its interpreter. The structure bits and the arm reach the interpreter's decode stage
only after the last bytes of the old frame have passed it, and each byte carries the structure bit of its
TUG-3 from there on. A source change of the drop copy slot arms the interpreter through ``side.renew`` inside
``cpd_lo_tu3``, which also keeps the wait out of the host view after a change to a line source. The
interpreters of TUG-2-structured TUG-3s run on whatever their columns carry. Their VC-3 bytes are dropped at
the monitor's input, and their defects, counts and status are masked to zero.

``side.squelch`` also carries LOM, which must not reach a TU-3, so ``ho_squelch_i`` of ``cpd_lo_tu3`` is
derived per slot from ``ho_sts_i`` of the source line and slot named by ``from_i`` and from the two HO AIS
enables in ``ho_cfg_i``. The causes that concern a TU-3 are TIM with ``ais_on_tim``, UNEQ with
``ais_on_uneq`` and PLM (``tim`` of ``ho_sts_i`` already includes ``tim_en``). A squelch is excused as LOM
while the source is a line whose status shows LOM and none of those causes. The status runs a few cycles
ahead of the beats, so the excuse is kept for as long as the slot's beats still carry the squelch, and it
ends at the first beat without it. A VC-4 in LOM whose squelch also has one of those causes therefore puts
its TU-3s into AIS, and a TIM or UNEQ shown without its AIS enable leaves them alone. The two enables are
sampled at the frame start of ``beat_i`` and used for that frame, as the HO monitor that set the squelch
used them. A squelch on a drop copy slot that is not sourced from a line is never excused.

The monitor's beats go to ``vc3_o``. Its frame count (``frame_i``) counts the frame starts of the lane's own
stream from reset, which equals the transmit frame count because the lane leaves reset with the timing
generator, so the B3 blocks begin at transmit frame counts that are multiples of 128.

.. list-table:: Defect levels of a TU-3-structured TUG-3
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Source
   * - ``ais``
     - TU-3 AIS as the selector sees it (slot AIS, the arming wait and a wait after a break included), or the
       MSP hit of the carrying slot
   * - ``lop``
     - TU-3 LOP as the selector sees it, cleared during the hit
   * - ``uneq``, ``plm``, ``tim``
     - The monitor's defects, hidden under TU-3 AIS and TU-3 LOP
   * - ``exc``, ``deg``
     - B3 excessive and degraded of the last block
   * - ``rdi_tx``
     - TU-3 AIS, TU-3 LOP, UNEQ or TIM in the host view, the hit excluded

When the frame start of the lane's stream reaches the monitor's check stage, the monitor takes the counts of
every TUG-3 in index order, one a cycle, and ``vc3_cnt_o`` carries them as a run of 3 x ``N`` beats. Each
beat holds the B3 errors and the REI of the frame that just ended (each saturating at 15) and whether an
increment, decrement or NDF was accepted in it, and zero for a TUG-3 whose last update was TUG-2-structured.
The first run after reset carries zeros. A count belongs to the frame in which its B3 or G1 byte, or the H2
that decided the event, passed the check stage.

``vc3_sts_o`` and ``vc3_pub_o`` answer the TUG-3 on their index one cycle later with the defect levels of
the table above, including a write of that TUG-3 in the cycle of the index. ``b3_sum`` of ``vc3_pub_o`` is
the running count of checked B3 errors of that TUG-3, modulo 256, which the mapper differences against its
own last copy for the add G1 REI.

``TBL_VC3_STS``, ``TBL_VC3_J1_EXP`` and ``TBL_VC3_J1_RX`` are served on the lane's ``reg_req_i``, with index
bits 14:0 as given in the interface specification. A TUG-2-structured TUG-3 reads as zero in
``TBL_VC3_STS``. Word 0 takes the host view of the interpreter (state 1 for TU-3 AIS, 2 for TU-3 LOP), the
monitor's defects, the accepted C2, the hit of the carrying slot and the pointer in force for the last VC-3
byte issued. Word 1 holds the two 16-bit totals of the monitor's state, added to at every checked B3 byte and
every G1 byte. Both words come from the host's reader of the publication one cycle after the request.
``TBL_VC3_J1_EXP`` holds 3 x ``N`` x 64 bytes in two banks, flipped and copied back exactly as
``TBL_J2_EXP``, and feeds the monitor's expected-byte lookup from the active bank. Its accesses wait while
a commit is busy.

The monitor keeps an accepted trace for every TUG-3. A read of byte 0 of ``TBL_VC3_J1_RX`` copies the
accepted trace of that TUG-3 into a 64-byte register, one byte in every cycle in which the monitor's trace
port is free, and starts over if a new trace of that TUG-3 is accepted meanwhile. The read then returns byte
0 of the copy, and reads of bytes 1 to 63 of that TUG-3 return the copy until byte 0 of any TUG-3 is read
again. A read of another byte of a TUG-3 that was not fixed this way returns its live accepted trace and
waits for the port. Bytes beyond the accepted length, and every byte of a TUG-3 with no accepted trace, read
as zero in both cases.

``vc3_change_o`` pulses when bits 0 to 15 of word 0 of ``TBL_VC3_STS`` (the defects and the accepted C2, and
with them the interpreter state) change for any TUG-3, whatever the cause (a write of the publication, slot
AIS, a structure change or a change of ``tim_en``). The publication compares these bits of one TUG-3 per
cycle, in index order, with the bits it last announced for that TUG-3, which are zero after reset as the word
is. Each difference gives one pulse and is then the announced value,
so a change is announced within 3 x ``N`` + 2 cycles, and one that is undone before its TUG-3's turn comes is
not announced. Slot AIS that begins on a TU-3 already showing TU-3 AIS, a change of ``tim_en`` without a TIM
and a structure change of a TUG-3 whose bits read zero either way therefore give no pulse. The hit is not
among the bits.

The TU-3 path has a reset sweep of its own over both ``TBL_VC3_J1_EXP`` banks (3 x ``N`` x 64 cycles),
during which it answers no access and reports busy. All other state is reset with ``rst_n``, the RAM entries
by marking them unwritten (see Per-TUG-3 state), which at ``N`` > 1 takes the first 3 x ``N`` cycles after
reset.

TU-3 interpreter and VC-3 monitor
---------------------------------

A TUG-3 that carries one TU-3 is handled by modules of its own, which sit beside the TU-12 pipeline and see
the same drop copy. ``cpd_lo_tu3`` holds the pointer interpreters of all 3 x ``N`` TUG-3s of the lane and
issues the VC-3 bytes. Its first two stages (``cpd_lo_tu3_locate``) register the beat and find the TUG-3 column
of each VC-4 column, and its last three stages (``cpd_lo_tu3_place``) turn the offset and pointer of each
byte into a VC-3 row and column. Its entries are held in ``cpd_lo_tu3_entry``, which also keeps the arms
and the slot AIS counts described in Per-TUG-3 state. Every byte that the interpreter processes also leaves
as an update of its TUG-3, beside the VC-3 byte if it issues one. ``cpd_lo_vc3_mon`` takes the updates and
bytes, checks the VC-3 path overhead and keeps the counts of each TUG-3, and writes each TUG-3's
publication. ``cpd_lo_vc3_pub`` holds the publication and answers the lookups. The TUG-3 index is
t = 3 x slot + k.

Per-TUG-3 state
~~~~~~~~~~~~~~~

The interpreter entries, the monitor entries with their counts and totals, the J1 trace positions, the trace
run states and the publication are each held in a ``cpd_lo_tug3_store``, one word per TUG-3 packed from the
fields of its engine. A store has a ``cpd_ram_1r1w`` of 3 x ``N`` words for each of its readers, all taking
the same writes, placed in RAM tiles at ``N`` > 1 (``TILES``) and in flops at ``N = 1``. Each engine reads the
entry of a byte one stage ahead, while the byte is located, and writes it back in the stage that processes the
byte.

The bytes of one slot are ``N`` cycles apart at the least, so at ``N`` = 16 a TUG-3 returns no sooner than
16 cycles later (48 in a steady stream), which is longer than every read-to-write loop (one cycle, two for
the trace run state). There the stores have no forwarding, and each asserts that two reads of one entry are
further apart than its loop and that no read meets a write of the same entry. At ``N = 1`` a TUG-3 comes back
every third cycle, and after a source change in the next one, so there the stores forward a write to a read
of the same entry in the same cycle, and the trace engine takes the run state of a byte from its second
stage when both bytes are of one TUG-3. The readers of the publication and the host's reader of the trace run
state always forward a write, so a lookup sees a write made in the cycle of its index.

An entry that was not written since reset reads as its reset value (the interpreter in LOP, the monitor with
nothing accepted and zero counts), which a mark of one bit per entry tells apart. At ``N = 1`` the marks are
flops cleared by ``rst_n``, so the first cycle after reset can carry traffic and lookups. At ``N`` > 1 the mark
is one more bit of each RAM word. Every store then clears the marks of its entries, one a cycle, in the first
3 x ``N`` cycles after reset, and every read in that time returns the reset value. The interpreter takes no
byte until its store has cleared, and the monitor does not sweep a frame start that reaches it before then,
so no store is written during its clear. The other stores are written only for the interpreter's updates,
which come later. A byte or frame start that reaches the TU-3 path in those cycles is dropped, as the TU-12
pipeline drops its input during its own, longer reset sweep.

Slot AIS must reach all three entries of a slot. The interpreter keeps per slot the flag ``slot_ais_o`` and
a 2-bit count of its starts (``slot_gen_o``), which steps when a beat in slot AIS follows one without it.
Each entry holds a copy of the count of its slot. An entry whose copy differs from the count has AIS still
to take, and takes it when its next byte outside slot AIS reads it, before the byte is interpreted. That
update carries ``upd_ais_o``, and every update carries the count that the entry copied (``upd_gen_o``). The
monitor keeps the count of the last update in its entry and publishes it, and the publication shows TU-3 AIS
for a TUG-3 while its slot flag is set or the published count differs from the slot's. Four starts of slot
AIS between two bytes of one TUG-3 would return the count to the entry's copy and go unseen, which the
frame-long AU-AIS and squelch never give.

The arm of a TUG-3 waits in flops at ``N = 1``. At ``N`` > 1 it is a bit of the interpreter entry. There the
structure read arms at most one TUG-3 a cycle, in the SOH columns of row 0 where no byte is read, so the arm
reads the entry and writes it back with the bit set as a byte would, and the next byte of the TUG-3 outside
slot AIS takes it and clears it. The structure itself is kept as one bit per TUG-3 in flops.

The monitor's counts of a frame are taken by a sweep. When the frame start reaches the monitor, it reads the
entries of TUG-3s 0 to 3 x ``N`` - 1 in turn, sends their counts on ``vc3_cnt_o`` and writes them back
cleared, and at a block start it also closes the B3 block of each entry. The sweep runs in the SOH columns
of row 0, which carry no TUG-3 byte for 9 x ``N`` cycles, so it has the monitor's entries to itself, which
the monitor asserts.

.. list-table:: ``cpd_lo_tu3`` ports
   :header-rows: 1
   :widths: 18 8 24 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``beat_i``
     - in
     - ``cpd_tx_beat_t``
     - Drop copy from the VC-4 cross-connect
   * - ``ho_squelch_i``
     - in
     - ``logic [N]``
     - Per slot, HO squelch of the carrying VC-4 for a cause that concerns a TU-3, sampled with ``beat_i``
   * - ``line_source_i``
     - in
     - ``logic [N]``
     - Per slot, the drop copy slot is sourced from a line, sampled with ``beat_i``
   * - ``tu3_i``
     - in
     - ``logic [3N]``
     - TUG-3 structure of this copy, read at the decode stage
   * - ``arm_i``
     - in
     - ``logic [3N]``
     - One-cycle pulse when a TUG-3 becomes TU-3-structured on this copy
   * - ``vc3_o``
     - out
     - ``cpd_vc3_beat_t``
     - One beat per VC-3 byte, with its TUG-3, VC-3 row and column (column 0 is the POH) and marks
   * - ``fs_o``
     - out
     - ``logic``
     - Frame start of ``beat_i``, delayed to line up with ``vc3_o``
   * - ``upd_valid_o``, ``upd_tug3_o``
     - out
     - ``logic``, ``tug3_t``
     - Update of the TUG-3 of a processed byte, in step with ``vc3_o``
   * - ``upd_sts_o``, ``upd_host_o``
     - out
     - ``cpd_tu3_sts_t``
     - TU-3 AIS and TU-3 LOP after the byte as the selector and as the host see them, without slot AIS
   * - ``upd_inc_o``, ``upd_dec_o``, ``upd_ndf_o``
     - out
     - ``logic``
     - The byte was the H2 of an accepted increment, decrement or NDF
   * - ``upd_tu3_o``
     - out
     - ``logic``
     - Structure bit of the byte's TUG-3
   * - ``upd_ais_o``
     - out
     - ``logic``
     - The entry took a pending slot AIS at this byte
   * - ``upd_gen_o``
     - out
     - ``logic [2]``
     - The entry's copy of the count of slot AIS starts after this byte
   * - ``slot_ais_o``
     - out
     - ``logic [N]``
     - Per slot, the last non-SOH beat was in AU-AIS or squelch
   * - ``slot_gen_o``
     - out
     - ``logic [2] [N]``
     - Per slot, the count of slot AIS starts, modulo 4

``side.squelch`` is not used, because the high-order POH monitor also raises it for LOM. The lane drives
``ho_squelch_i`` as described in TU-3 path of the lane, ``line_source_i`` from ``from_i.line``, and
``tu3_i`` and ``arm_i`` from the TUG-3 structure it reads at its frame start.

The interpreter's events are named signals of ``cpd_lo_tu3`` for the cover points of the top harness:
``event_ndf``, ``event_inc`` and ``event_dec`` for an accepted NDF, increment and decrement,
``event_new3`` for three equal new pointers taken, and ``event_ais`` and ``event_lop`` for an entry into
TU-3 AIS and TU-3 LOP by its pointer words.

.. list-table:: ``cpd_lo_vc3_mon`` ports
   :header-rows: 1
   :widths: 18 8 24 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``cpd_cfg_lo_t``
     - ``tim_en``, ``ais_on_tim``, ``ais_on_uneq``, ``exc_thr`` and ``deg_thr`` apply, sampled at ``fs_i``
   * - ``j1_len64_i``
     - in
     - ``logic``
     - ``vc3.j1_len64``, 64-byte traces, sampled at ``fs_i``
   * - ``vc3_i``, ``fs_i``, ``upd_*_i``
     - in
     - as ``cpd_lo_tu3``
     - ``vc3_o``, ``fs_o`` and the update outputs of ``cpd_lo_tu3`` other than ``upd_ais_o``
   * - ``frame_i``
     - in
     - ``logic [7]``
     - Low bits of the transmit frame count, read at ``fs_i``
   * - ``exp_re_o``, ``exp_addr_o``, ``exp_i``
     - out, out, in
     - ``logic``, t x 64 + byte, ``byte_t``
     - Expected J1 trace lookup, answered one cycle after the address
   * - ``vc3_o``
     - out
     - ``cpd_vc3_beat_t``
     - The input beats of TU-3-structured TUG-3s, without those of a VC-3 under consequent TU-AIS
   * - ``cnt_valid_o``, ``cnt_tug3_o``
     - out
     - ``logic``, ``tug3_t``
     - A count beat, sent on each B3 and each G1 byte
   * - ``cnt_b3_o``, ``cnt_b3_err_o``
     - out
     - ``logic``, ``logic [3:0]``
     - The B3 byte was checked, and its number of errored bits (0 to 8)
   * - ``cnt_rei_o``, ``cnt_rei_val_o``
     - out
     - ``logic``, ``logic [3:0]``
     - A G1 byte, and its REI count (0 to 8)
   * - ``frame_cnt_o``
     - out
     - ``cpd_vc3_cnt_ev_t``
     - The counts of each TUG-3 for the frame that ended, from the sweep (``vc3_cnt_o`` of the lane)
   * - ``pub_next_valid_o``, ``pub_next_tug3_o``
     - out
     - ``logic``, ``tug3_t``
     - The entry that the monitor writes in the next cycle
   * - ``pub_we_o``, ``pub_tug3_o``, ``pub_*_o``
     - out
     - fields
     - Every write of an entry with its published fields: the last update's status and count of slot AIS
       starts, the accepted
       TIM, UNEQ, PLM and RDI (not hidden), B3 excessive and degraded, the accepted C2, the pointer of the
       last byte and the two totals
   * - ``trace_sel_i``, ``trace_idx_i``
     - in
     - ``tug3_t``, ``logic [5:0]``
     - TUG-3 and byte of the accepted trace to read
   * - ``trace_ready_o``
     - out
     - ``logic``
     - The trace RAM took the read in this cycle
   * - ``trace_byte_o``
     - out
     - ``byte_t``
     - Accepted trace byte, one cycle after a cycle with ``trace_ready_o`` set, zero beyond the accepted
       length and without an accepted trace
   * - ``trace_valid_o``, ``trace_long_o``
     - out
     - ``logic``, ``logic``
     - The TUG-3 read a cycle earlier has an accepted trace, and it was accepted in 64-byte mode
   * - ``trace_change_o``
     - out
     - ``logic``
     - A pulse when a trace of the TUG-3 on ``trace_sel_i`` is accepted, in the cycle its bank changes

``frame_i`` is the count of the transmit timing generator. It changes at the transmit frame start, and the
drop copy trails that by less than a frame, so the value read at ``fs_i`` is the count of the frame in which
the lane sees its bytes.

``cpd_lo_vc3_pub`` keeps the publication in a store with four readers: one each for ``vc3_sts_o``,
``vc3_pub_o`` and the host, and one that steps through the TUG-3s for ``vc3_change_o`` and keeps the bits
last announced for each in a RAM of 3 x ``N`` words of 16 bits. A lookup takes the structure bit of its TUG-3 and the AIS flag, count of AIS starts and hit of its slot
in the cycle of the index, and the word in the next. Slot AIS, and a count in the word that differs from the
slot's, show as TU-3 AIS in both views, and TIM, UNEQ, PLM and RDI are hidden while the selector's view shows TU-3 AIS or
TU-3 LOP.

Locating a TU-3 byte
~~~~~~~~~~~~~~~~~~~~

A byte belongs to a TU-3 when ``pl`` is set and its labels give a VC-4 row below 9 and a column c from 3 to
260. It lies in TUG-3 k = (c - 3) mod 3 at TUG-3 column j = (c - 3) div 3, which is computed as
(c - 3) x 171 / 512. Column 0 carries H1 in row 0, H2 in row 1, H3 in row 2 and fixed stuff below. A byte in
row r and column j of 1 to 85 has the offset 85 x ((r - 2) mod 9) + j - 1, so offset 0 follows H3 and offset
764 is row 1, column 85. A VC-3 byte at offset o under pointer p has index i = (o - p) mod 765 and goes out
as VC-3 row i div 85, column i mod 85. The beat also carries ``au_phase``, the AU-4 pointer of the drop copy's
slot modulo 87 at its byte, which is ((j - 9 - c) mod 261) div 3 for the byte's VC-4 column c and its column
j = ``pos.col`` div ``N`` among the slot's own columns of the line frame.

Every byte of a TUG-3 also has the sequence number 86 x r + j, and consecutive bytes of a TUG-3 must carry
consecutive numbers (773 is followed by 0). A break means that the VC-4 was cut short upstream by an AU-4
NDF.

Pointer interpreter
~~~~~~~~~~~~~~~~~~~

The pointer word is classified and acted on with the AU-4 rules and the TU-3 tables of the interface
specification. Each TUG-3 starts in LOP after reset. The interpreter takes its decision at H2, and that
frame's bytes in row 1 still go out under the old pointer. A new alignment, an increment or a decrement
takes effect at H3 and offset 0 of the same frame:

* a decrement makes H3 carry the VC-3 byte ahead of offset 0, which goes out as offset 764 under the
  decremented pointer, with the ``dec`` mark.
* an increment leaves the byte at offset 0 unused, and the next beat carries the ``inc`` mark.
* a new alignment (NDF, three equal new pointers, a way out of AIS or LOP, or the end of a wait) is applied
  at offset 0, and the first beat from there on carries the ``ndf`` mark.

``ptr`` of a beat is the pointer in force for that byte. A beat is issued for every byte that carries VC-3
data while the TUG-3 is in NORM and not waiting. The event outputs pulse one cycle after H2 has been
processed. ``ptr_ndf_o`` marks an accepted NDF, and three equal new pointers give no pulse.

Waits, slot AIS and source changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Any non-SOH beat with ``side.au_ais``, or of a slot whose ``ho_squelch_i`` bit is set, puts the three
TUG-3s of its slot into AIS, clears their runs and any pending action, and keeps their pointers.
``slot_ais_o`` shows it from that beat on, and each entry takes it at its next byte outside slot AIS (see
Per-TUG-3 state). Leaving AIS then takes an NDF or three equal new pointers. LOM of the carrying VC-4 raises
only ``side.squelch`` and leaves the TU-3s alone.

Fast acquisition is armed in any state by the first byte of a TUG-3 with ``side.renew`` after one without
it, and by the first byte of a TUG-3 after an ``arm_i`` pulse for it. Bytes of a slot in AIS do not take the
arm, which then waits for the slot to leave AIS. The next pointer word whose NDF is enabled or normal and
whose value is 0 to 764 puts the TUG-3 into NORM at that value, as an NDF does (an enabled NDF also sets
``upd_ndf_o``), and any other word disarms it.

A break in the sequence numbers while the TUG-3 is in NORM starts a wait, because an H1 or H2 may have been
lost. The pointer is kept, and the next pointer word decides. A normal pointer equal to the kept one, an
increment or a decrement ends the wait with a new alignment at the pointer that results. So does an NDF, and
so does a new pointer, which is then taken at once. Any other word leaves the TUG-3 waiting for one of those
or for three equal new pointers.

No byte is issued during either wait, and ``upd_sts_o`` shows AIS (and not LOP) until the wait ends.
``upd_host_o`` shows the same, except in a wait that ``side.renew`` started while ``line_source_i`` was set
for the slot. There it shows the state that the interpreter had before the change, so the host does not see
a line switch as TU-3 AIS. An arm, or a break that comes with the renewed byte, shows the wait to the host as
well.

VC-3 monitor
~~~~~~~~~~~~

A beat continues its VC-3 when it follows the previous beat of the TUG-3 in row and column order (column 84
is followed by column 0 of the next row, and row 8 by row 0) and has no ``ndf`` mark. A break restarts the B3
check.

.. list-table:: Checks of each VC-3
   :header-rows: 1
   :widths: 18 82

   * - Check
     - Rule
   * - B3
     - The BIP-8 of every beat from one J1 up to the next is compared with the B3 byte of the following VC-3,
       but only when that J1, the whole previous VC-3 and every byte up to B3 arrived without a break. A B3
       byte always sends a count beat, with ``cnt_b3_o`` set when it was checked.
   * - B3 excessive, degraded
     - The errors of checked B3 bytes are summed per TUG-3, saturating at 255. At each ``fs_i`` with
       ``frame_i`` = 0 the sweep compares each sum with ``cfg_i.exc_thr`` and ``cfg_i.deg_thr`` and clears
       it. Excessive and degraded are set when the sum reaches their threshold and cleared otherwise, and a
       threshold of 0 keeps them clear. The first block after reset is shorter than 128 frames.
   * - REI, RDI
     - G1 bits 1 to 4 count when 0 to 8 and count as 0 otherwise. G1 bit 5 is accepted after five consecutive
       equal frames.
   * - C2, UNEQ, PLM
     - C2 is accepted after five consecutive equal frames. UNEQ is an accepted 0x00, and PLM an accepted value
       other than 0x00, 0x01 and 0x04. No label is valid before the first acceptance.
   * - J1, TIM
     - In 16-byte mode a J1 byte with bit 1 set is byte 0 of the trace. In 64-byte mode a 0x0A that follows a
       0x0D is byte 63. Any other J1 byte follows the previous one of the TUG-3, modulo the trace length.
       Each byte is compared with the expected byte at its place, and a period ends on the last byte. TIM is
       set after three consecutive periods with a mismatch and cleared after three clean ones, and it is
       shown only while ``cfg_i.tim_en`` is set.
   * - Accepted trace
     - A period of a TUG-3 is the run of its J1 bytes from byte 0 to the last byte, each at the place after
       the one before. A trace is accepted when three periods in a row are identical, whatever their CRC-7,
       as the host accepts a VC-4 J1. A break, TU-3 AIS or TU-3 LOP of that TUG-3 and a change of
       ``j1_len64_i`` discard the period in progress and restart the count. A byte 0 that cuts a period short
       also restarts it. Bytes beyond the accepted length read as zero.

Accepted values are kept through TU-3 AIS and LOP, and the publication hides TIM, UNEQ, PLM and RDI while the
selector's view shows either. B3 excessive and degraded are not hidden. A VC-3 whose TIM (with
``cfg_i.tim_en`` and ``cfg_i.ais_on_tim``) or UNEQ (with ``cfg_i.ais_on_uneq``) holds after a byte has been
checked issues no beat for that byte on ``vc3_o``.

The monitor samples its settings and ``j1_len64_i`` when ``fs_i`` is set, and each stage switches to the new
copy as that frame start passes it. A commit therefore takes effect at the first byte of the next frame of the
lane's own stream, although the lane's bytes lag the transmit frame start at which the host flips the active
copy. The ``tim_en`` that the publication applies to TIM is sampled at the same frame start.

The accepted traces are kept by ``cpd_lo_vc3_j1`` in one ``cpd_ram_1r1w`` of 3 x ``N`` x 64 words of 24 bits.
The word of a TUG-3 and byte position holds that byte in each of three banks, which take turns as the accepted
trace, the previous period and the period being received. Every TUG-3 keeps its three bank numbers, its run
state, its accepted and 64-byte flags and the trace length it was counting in a run-state store, read with the
monitor's input stage and written back by the second stage for every update of the TUG-3. A second reader of
that store answers the host's reads. A J1 byte that continues the period reads its word in the first stage.
The second stage compares the byte with the previous period's and writes the word back with the byte placed in
the current bank. On the last byte of a whole period the current bank becomes the previous one, and the third
bank becomes the current one. On an acceptance the current bank also becomes the accepted one. The accepted
bank is therefore never written, and the RAM contents need no reset because a comparison counts only after a
whole period.

An update whose selector view shows TU-3 AIS or LOP, and the first update after a change of ``j1_len64_i``,
discard the period in progress of its TUG-3. A TUG-3 issues no byte in AIS or LOP and leaves either only with
a new alignment, whose first byte breaks the VC-3, so no period survives them.

The read port serves ``trace_sel_i`` only in a cycle in which neither stage holds a J1 byte, so it never
reads a word that is being written. J1 bytes of one TUG-3 are at least a frame apart, so a word read by the
first stage is never written before the second stage uses it.

Verification of the TU-3 path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/test_lo_tu3.py`` drives ``cpd_lo_tu3``, ``cpd_lo_vc3_mon`` and ``cpd_lo_vc3_pub`` through the
harness ``dv/unit/cpd_lo_tu3_tb.sv``, which plays a stream from a file and records every output. The harness
rebuilds each TUG-3's two status views and its defect and block outputs from the update stream, ``slot_ais_o``
and the publication writes as ``cpd_lo_vc3_pub`` composes them, registered as the lookups are, and reads the
accepted C2 through the publication's host lookup. It drives every structure bit set. Each stream word holds a
labelled line beat and the lane's other inputs for that cycle, including a reset request. The test builds VC-3
frames with scripted J1, B3, C2 and G1, places them in TU-3s by scripted pointer actions, interleaves three
TUG-3s into each VC-4 and labels every byte. A reference receiver written from the rules above runs over the
same stream.

The test requires the VC-3 beats of both modules and the count beats to equal the reference's, and the
pointer events and every change of both status views, the defect outputs and the B3 block outputs to come in
the reference's order within 12 (events and status) or 24 (defects and blocks) cycles of their cause. The
accepted C2 of every TUG-3 and the accepted trace of one TUG-3 are read through their ports and compared,
the trace in every cycle in which its port is free, and the change pulses must equal the reference's
acceptances in number. Where the
upstream pointer is known to the receiver, every issued byte is also checked against the builder's record, so
each VC-3 byte leaves once, in order and at its place. A reset in the stream starts a new reference, and
outputs caused in the last 28 cycles before it may be missing. The first read of both read ports, addressed in
the cycle the reset ends, must return zero with its valid flag clear.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Contents
   * - ``test_lo_tu3_small``
     - 150 frames at ``N = 1``. TUG-3 0 carries increments and decrements, pointers 764 and 0 with wrap in
       both directions, an NDF with one bit error, an increment with four of five I bits, a word with three I
       and three D bits inverted, a new pointer without NDF, five AIS frames and an NDF, ten invalid words to
       LOP, eight NDFs to LOP, an increment in the frame after an NDF, and an NDF out of range. TUG-3 1 carries
       B3 errors of 1, 8 and 2 bits and then 36 frames of 8 bits, REI values 0 to 15, RDI for 12 and for 3
       frames, UNEQ, PLM, a short C2 change, and a 16-byte trace followed by a foreign one with a wrong CRC-7,
       which is accepted. TUG-3 2 moves by single and consecutive justifications around pointers 0, 764, 84
       and 85. With ``exc_thr`` 255 and ``deg_thr`` 10, the first block sets only degraded on TUG-3 1 and the
       saturated second block sets excessive. The slot then sees LOM alone, squelch, AU-AIS, a cut by an AU-4
       NDF followed by a new pointer, a change to a line source and an arm on TUG-3s 0 and 2 followed by a new
       pointer.
   * - ``test_lo_tu3_long_trace``
     - 210 frames at ``N = 1`` in 64-byte mode. TUG-3 0 sends the expected trace and raises no TIM, TUG-3 1
       sends another one, raises TIM and has it accepted, and TUG-3 2 stays in LOP. In frame 200 the lane is
       reset for 4 cycles in mid-row, after which both TU-3s acquire again.
   * - ``test_lo_tu3_own_frame``
     - 74 frames at ``N = 1`` at fixed pointers. TUG-3 0 sends a foreign trace and has TIM from frame 63,
       TUG-3 1 sends C2 00 and has UNEQ. The bench changes ``ais_on_tim`` and ``ais_on_uneq`` 24 beats ahead
       of the frame starts of frames 68, 70 and 71, and the reference applies each change from that frame
       start. TUG-3 0 must be dropped in frames 68 and 69 only and TUG-3 1 must pass in frames 68 to 70 only,
       with every monitor beat equal to the reference's, and some bytes of the 24 beats before a flip must
       be ones that a reading of the settings as the bench flips them would treat differently.
   * - ``test_lo_tu3_large``
     - 9 frames at ``N = 16`` with a different pointer on each of the 48 TUG-3s, increments, decrements and
       NDFs on some of them, AU-AIS on slot 3, squelch on slot 5 and LOM on slot 7. It is marked ``release``.

.. list-table:: Results
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Result
   * - ``pytest dv/unit/test_lo_tu3.py`` (the release case included)
     - All four runs pass
   * - Verilator ``-Wall`` and slang on ``cpd_lo_rx`` at ``N = 1`` and ``N = 16``
     - No warnings
   * - ``make cells CELLS_UNIT=cpd_lo_vc3``
     - 14,050 cells with 1,559 flops and 42 RAM arrays, against 15,784 cells with 1,847 flops and 41 RAM
       arrays with the written marks, arm and pending slot AIS bits in flops, and 67,561 cells with 13,931
       flops when all per-TUG-3 state was held in flops
   * - ``make cells CELLS_UNIT=cpd_lo_rx``
     - 39,339 cells with 2,969 flops and 138 RAM arrays, against 41,008 cells with 3,224 flops and 137 RAM
       arrays with those bits in flops, and 92,894 cells with 15,307 flops when all per-TUG-3 state was held
       in flops

The structure bit of every TUG-3 (48 flops at ``N = 16``) is the only state of the TU-3 path that still
grows with 3 x ``N``, beside per-slot flags and counts that grow with ``N``. It is read by every byte of the
TU-3 and TU-12 pipelines, by three lookups and by the host, which one RAM could not serve. The counts are
generic cells at ``N = 16`` with each RAM tile as one cell.

No timing estimate has been made for these modules or for ``cpd_lo_vc3``.
