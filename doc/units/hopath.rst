High-order path
===============

The high-order path consists of three transmit-domain units. The POH generator (``cpd_ho_pohgen``) writes
the path overhead and the AU-4 pointer of the N add VC-4s that the mapper builds. One POH monitor
(``cpd_ho_pohmon``) per line checks the VC-4s that leave the line's pointer processor, labels every
payload byte with its TU-12 frame phase and raises path squelch. The VC-4 cross-connect (``cpd_vc4_xc``)
moves whole AU-4 slots between the west, east and add streams and the transmit and drop outputs, and it
contains the 1+1 MSP selector (``cpd_msp_sel``). The expected and transmitted J1 traces are kept in
``cpd_ho_trace_tbl``, a two-bank table on one single-port RAM.

Every unit passes the position of each byte through with a fixed latency and changes only data, flags and
side-band fields.

.. list-table:: Latency
   :header-rows: 1

   * - Unit
     - Output position
   * - POH generator
     - ``beat_i.pos`` delayed ``POHGEN_LAT`` (4) cycles
   * - POH monitor
     - ``beat_i.pos`` delayed ``POHMON_LAT`` (4) cycles, data unchanged
   * - VC-4 cross-connect
     - ``tm_i.pos`` delayed ``XC_LAT`` (N + 2) cycles on all three outputs

.. list-table:: Ports beyond clock, reset and the stream (``beat_i``, ``beat_o``)
   :header-rows: 1

   * - Unit
     - Port
     - Direction
     - Meaning
   * - generator
     - ``cfg_i``, ``cfg_xc_a_i``, ``msp_east_i``
     - in
     - Path settings, copy A sources and the MSP selection, used for G1
   * - generator
     - ``ho_sts_i[2]``, ``cnt_valid_i[2]``, ``cnt_i[2]``
     - in
     - Status and per-frame counts of the two monitors
   * - generator
     - ``reg_req_i``, ``reg_rsp_o``, ``commit_i``, ``commit_busy_o``
     - in, out
     - Host table port and commit
   * - generator
     - ``exp_req_o[2]``, ``exp_rsp_i[2]``, ``exp_busy_i[2]``
     - out, in
     - Table requests passed on to each monitor, and their answers and busy
   * - monitor
     - ``cfg_i``
     - in
     - Path settings, sampled at each frame start on ``beat_i``
   * - monitor
     - ``sts_o``, ``cnt_valid_o``, ``cnt_o``
     - out
     - Status levels and per-frame counts per slot
   * - monitor
     - ``commit_i``, ``exp_req_i``, ``exp_rsp_o``, ``exp_busy_o``
     - in, out
     - Table requests from the generator
   * - cross-connect
     - ``cfg_tx_i``, ``cfg_a_i``, ``cfg_b_i``, ``cfg_msp_i``
     - in
     - Source of every output slot and the MSP settings
   * - cross-connect
     - ``tm_i``, ``west_i``, ``east_i``, ``add_i``
     - in
     - Timing and the three inputs, all at the same position
   * - cross-connect
     - ``sf_i[1:0]``, ``sd_i[1:0]``
     - in
     - Line SF and SD, bit 0 west
   * - cross-connect
     - ``break_4c_i[3]``, ``break_16c_i[3]``
     - in
     - Output slots whose map does not carry an AU-4-4c (AU-4-16c) of the slot they take, per output (0
       transmit, 1 copy A, 2 copy B)
   * - cross-connect
     - ``tx_o``, ``a_o``, ``b_o``
     - out
     - Transmit slots and drop copies A and B
   * - cross-connect
     - ``a_from_o``, ``b_from_o``
     - out
     - Line (``line`` set, ``east``) and slot that the byte on ``a_o`` or ``b_o`` was taken from
   * - cross-connect
     - ``msp_east_o``, ``msp_switch_o``
     - out
     - Selected line (1 east) and a one-cycle pulse when it changes
   * - group check
     - ``cfg_tx_i``, ``cfg_a_i``, ``cfg_b_i``, ``msp_east_i``
     - in
     - The three slot maps and the MSP selection, as given to the cross-connect
   * - group check
     - ``fs_i``
     - in
     - The frame start of the cross-connect's ``tm_i``
   * - group check
     - ``break_4c_o[3]``, ``break_16c_o[3]``
     - out
     - The masks for ``break_4c_i`` and ``break_16c_i``

POH generator
-------------

The generator recognises the POH column of each add VC-4 by its label (``pl`` set and ``side.vc4_col`` 0)
and the pointer row by ``hptr``. Every other byte, and every label, passes through unchanged.

.. list-table:: Bytes written in each add VC-4
   :header-rows: 1

   * - Byte
     - Value
   * - J1
     - Byte p of the slot's transmit trace, where p advances by one at every frame start and wraps at 16,
       or at 64 when ``cfg.ho.j1_len64`` is set. The first frame after reset sends byte 0.
   * - B3
     - BIP-8 over every byte of the previous VC-4 of the slot as sent, inverted when ``cfg.ho.b3_inv`` has
       the slot's bit set. The first frame after reset sends 0x00.
   * - C2
     - ``cfg.ho.c2_tx``
   * - G1
     - REI in bits 1 to 4, RDI in bit 5, bits 6 to 8 zero (see below)
   * - H4
     - 0xFC plus the TU-12 frame phase of the next frame, where the phase of this frame is the mapper's
       ``side.mf`` label of the H4 byte
   * - F2, F3, K3, N1
     - 0x00
   * - H1, H2
     - Pointer 522 with SS = 10, so 0x6A and 0x0A, and NDF (0x9A) in the first frame after reset
   * - Y bytes, 1* bytes, H3
     - 0x9B, 0xFF and 0x00

The generator reads ``cfg_i`` and ``cfg_xc_a_i`` as they arrive, without a copy of its own. Its beats are
16 cycles behind the timing generator, and every byte that depends on a setting lies in rows 0 to 3 of a
POH column (9N to 10N - 1) at the fixed pointer, while the trace position moves at the frame start itself.
Each of them therefore sees the active copy that the host flipped at the start of its own frame.

G1 of add VC-4 k reports the VC-4 that the cross-connect drops into copy A slot k. The source is read as
the G1 byte is written. It is the line and slot named by ``cfg.xc_a[k]``, where ``XC_MSP`` stands for the
line that ``msp_east_i`` selects. A source of ``XC_ADD``, ``XC_UNEQ`` or a slot number of N or above has no
line, so G1 carries REI 0 and RDI 0.

The REI is drawn from a pending count per add slot. Each frame the latest B3 error count from the source
monitor (``cnt_i``) is added to it, REI is the smaller of the pending count and 8, and REI is subtracted.
A count is used once, because the generator remembers the sequence number of the monitor frame it last
took. When the source differs from the one used for the previous G1 of that slot, the pending count is
cleared and the source's latest count is dropped, so the first G1 after a change carries REI 0. That count
covers a frame before the change, and adding it would report errors the path never carried. RDI is set
while the source slot's status shows AU-AIS, AU-LOP, TIM or UNEQ.

POH monitor
-----------

The monitor treats each AU-4 slot separately. All per-slot state is held in flops, because it is
touched at most at every POH byte and there are only N slots.

B3 and REI
~~~~~~~~~~

The BIP-8 is accumulated over every byte labelled ``pl`` from one J1 to the next, so it covers exactly the
bytes of a VC-4 whatever the pointer does. The B3 byte of a frame is compared with the parity of the
previous frame, and the number of differing bits is the B3 error count. The first frame after reset or
after AU-AIS is not checked. The G1 REI value is counted when it lies between 0 and 8, and values 9 to 15
count as 0.

``cnt_o`` holds, per slot, the B3 errors and REI seen in one frame of the monitor's own stream, each
saturating at 15. ``cnt_valid_o`` is a one-cycle pulse in the cycle in which ``beat_o.pos.fs`` is 1, and
it carries the counts of the frame that has just ended.

Trace, signal label and RDI
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The received J1 byte is placed by its own content. In 16-byte mode a byte with bit 1 (the MSB) set is byte
0, and in 64-byte mode the byte after a CR (0x0D) that is LF (0x0A) is byte 63. Any other byte follows the
previous one of the slot. Each byte is written to the capture RAM at its place and compared with the
expected trace of the slot. A trace period ends on byte 15 (or 63). TIM is declared after 3 consecutive
periods with at least one mismatch and cleared after 3 consecutive clean periods. ``sts_o.tim`` shows it
only while ``cfg.ho.tim_en`` is set. The expected trace holds the whole trace, the marker byte with its
CRC-7 included.

C2 is accepted when the same value arrives in 5 consecutive frames. UNEQ is an accepted C2 of 0x00. PLM
is an accepted C2 that is neither 0x00 nor ``cfg.ho.c2_exp``. No PLM is raised when the accepted or the
expected label is 0x01 (equipped, non-specific). RDI (G1 bit 5) changes state after 5 consecutive frames
that carry the other value.

H4 multiframe
~~~~~~~~~~~~~

H4 of VC-4 frame k carries the phase of frame k + 1 in its two LSBs. An H4 value is in sequence when it
is one more (modulo 4) than the H4 value of the previous frame, and every H4 that is not in sequence is a
sequence error. The phase annotated on the next frame is the received value when it is in sequence, and
otherwise the current phase plus one. A single corrupted H4 therefore causes two sequence errors and no
change of phase, and a jump of the phase is followed after one frame. LOM is declared after 4
consecutive frames with a sequence error and cleared after 2 consecutive frames in sequence.

Every payload byte leaves with ``side.mf`` set to the phase of the VC-4 frame it belongs to. The phase of
a frame takes effect on its J1 byte. ``side.mf_valid`` is set once two consecutive H4 values have been in
sequence, and cleared during LOM, during AU-AIS and after reset.

A J1 that arrives before the last byte of the previous VC-4 (row 8, column 260) follows an upstream NDF
that cut that VC-4 short. The H4 of the lost container was never seen, so the phase of the new one is
unknown. ``side.mf_valid`` is then cleared from that J1 on, and the H4 history is dropped, until two
consecutive H4 values have again been in sequence. The low-order lanes take no TU-12 byte during that
time.

Squelch and status
~~~~~~~~~~~~~~~~~~

``side.squelch`` is raised on every ``pl`` and ``hptr`` byte of a slot while any of the following holds:
TIM with ``cfg.ho.ais_on_tim`` (and ``tim_en``), UNEQ with ``cfg.ho.ais_on_uneq``, PLM, or LOM. An input
squelch is passed on. The low-order lanes then treat every TU-12 of the VC-4 as TU-AIS.

The monitor samples ``c2_exp``, ``tim_en``, ``ais_on_tim``, ``ais_on_uneq`` and ``j1_len64`` in the cycle in
which ``beat_i.pos.fs`` is set and uses them for the whole of that frame, in the squelch, in ``sts_o`` and
in the J1 trace. Its beats lag the timing generator, at whose frame start the host flips the active copy,
so a commit takes effect at the next frame start of the monitored stream.

.. list-table:: ``sts_o`` per slot
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ais``
     - The slot's last byte outside the SOH carried ``side.au_ais``
   * - ``lop``
     - Always 0, because the pointer processor delivers LOP as AU-AIS
   * - ``tim``, ``uneq``, ``plm``, ``rdi``, ``lom``
     - The defects above, all 0 while ``ais`` is set
   * - ``concat``
     - The slot carries the concatenation indication

While a slot carries AU-AIS its B3, trace, label, RDI and H4 detectors restart from their reset state.

Concatenation
~~~~~~~~~~~~~

A slot whose H1 and H2 carry the concatenation indication (NDF 1001, pointer bits 9 and 8 set, H2 0xFF)
belongs to the group of slot s mod 4 when s is 4 or more and that slot carries no indication, and otherwise to the group of slot 0, because AUG-4 number a interleaves slots a, a + 4, a + 8 and a + 12. The
group is checked once, at its first slot, with B3 compared against the parity of all its slots' bytes.
Member slots report no counts, carry no ``mf_valid`` and show the status and squelch of their group.

VC-4 cross-connect
------------------

Each input (west, east, add) is written into a buffer of two column groups of N bytes, one group being
filled while the other is read. The read side runs N cycles behind the write side, so output slot j in
column group g takes the byte written at slot s of the same group from the bank that was filled one group
earlier. Any slot map is therefore served, including a fully reversed one. Two registers follow the read.

.. list-table:: Source of an output slot
   :header-rows: 1

   * - ``src``
     - Bytes of the output slot
   * - ``XC_WEST``, ``XC_EAST``, ``XC_ADD``
     - Slot ``slot`` of that input, with flags and side band
   * - ``XC_MSP``
     - Slot ``slot`` of the line that the MSP selector has chosen for this frame
   * - ``XC_UNEQ``, a code above 4, or a slot of N or above
     - An unequipped VC-4 made in the cross-connect: pointer 522 with the fixed bytes, every VC-4 byte 0x00
       and labelled, J1 flagged, ``side.squelch`` set

SOH positions (rows 0 to 2 and 4 to 8 of columns below 9N) belong to no slot, so all three outputs carry
the add input's bytes there. Row 3 of those columns is moved with its slot, so the H1, H2 and H3 bytes of
the source slot arrive with it and per-slot AU-AIS follows the source.

The source tables of all three outputs are taken from ``cfg_tx_i``, ``cfg_a_i``, ``cfg_b_i`` and the MSP
selection at the frame start of the read side, and they stay fixed for the whole output frame. An output
slot whose source differs from the previous frame's (by configuration or by an MSP switch) has
``side.renew`` set on every byte of that frame. On the transmit output, the H1 of such a slot also carries
NDF (1001) with the new source's pointer, unless it is all ones (AU-AIS) or a concatenation indication.
The first frame after reset counts as a change for every slot. Before that frame the outputs carry only
positions. ``a_from_o`` and ``b_from_o`` name the input slot behind every byte of the drop copies, so that
the low-order lanes can take the new source's TU-12 pointers from their line trackers after a change.
``line`` is 0 for the add input and for unequipped slots.

Concatenated groups
~~~~~~~~~~~~~~~~~~~

The cross-connect sends AU-AIS in place of every byte of a group that an output slot's map does not carry.
The pointer processor marks every byte of a group member or leader in ``side.group`` (``GROUP_4C`` or
``GROUP_16C``), and the POH monitor passes the mark on. A byte whose mark is ``GROUP_4C`` and whose output slot
has its ``break_4c_i`` bit set, or whose mark is ``GROUP_16C`` and whose slot has its ``break_16c_i`` bit set,
leaves as 0xFF with ``side.au_ais`` set, ``pl`` and ``j1`` clear, the other side-band fields 0 and
``side.renew`` kept. The mask therefore follows the group byte by byte, on all three outputs alike, and it
covers the first frame of a group as well as every later one.

``cpd_vc4_xc_group`` drives the two masks from the slot maps alone. Each output slot is resolved to a line
and slot as the cross-connect does, with ``XC_MSP`` standing for the line that ``msp_east_i`` selects. A
source of ``XC_ADD``, ``XC_UNEQ`` or a code above 4 sets neither bit. For an output slot j that takes slot s
of a line:

* ``break_4c`` is set unless output slot j mod 4 + 4i takes slot s mod 4 + 4i of the same line for every i
  from 0 to 3, which is the AUG-4 grid of an AU-4-4c whose leader is s mod 4.
* ``break_16c`` is set unless every output slot i takes slot i of the same line.

A group is therefore whole when its members come through ``XC_MSP`` and ``XC_WEST`` while west is selected.
The block is only built when N is 16. In every other build both masks are 0, and the pointer processor marks
no byte.

The check runs in two register stages and its result is held in a third register that loads at the read
side's frame start, N cycles after ``fs_i``. An output frame therefore uses the maps and the MSP selection as
they stood N - 2 cycles after the ``fs_i`` that starts it. The maps change XC_IN_LAT cycles before ``fs_i``
and the MSP selection one cycle after it, so both are always settled for the frame they belong to, and the
masks never change inside an output frame.

MSP selector
------------

The selector chooses between the working line (west, or east when ``cfg_msp.work_east`` is set) and the
protection line. It evaluates its requests at every frame start of the cross-connect's input
(``tm_i.pos.fs``). ``msp_east_o`` changes on the following clock edge only, and ``msp_switch_o`` pulses for
one cycle in the same cycle. The new selection holds for the output frame that begins with that frame
start, so a defect declared on a line moves the selection within one frame.

.. list-table:: Request priority, highest first
   :header-rows: 1

   * - Request
     - Selection
   * - ``enable`` clear, lockout or forced to working
     - Working
   * - Forced to protection
     - Protection
   * - SF on exactly one line
     - The other line
   * - SD on exactly one line
     - The other line
   * - Manual to protection or to working
     - As commanded
   * - None, selection on protection after SF or SD, revertive
     - Protection during wait-to-restore, then working
   * - None, selection on protection after a command, revertive
     - Working
   * - None, non-revertive
     - Unchanged

When SF (or SD) is present on both lines the selection does not move. Wait-to-restore starts at the first
frame start without a request and counts ``wtr_frames`` frame starts. The selector returns to working at
the frame start ``wtr_frames`` frames later (at once when ``wtr_frames`` is 0). Any request stops the
count. ``wtr_frames`` has 24 bits, so the longest wait-to-restore is 16,777,215 frames (about 35 minutes)
and the usual operator range of 5 to 12 minutes (2,400,000 to 5,760,000 frames) fits. After reset the
selection is working and west.

Tables
------

The generator serves three table numbers on its host port and passes the expected trace and the status
requests to the monitor of the line named by index bit 10, on ports added for that purpose
(``exp_req_o``, ``exp_rsp_i``, ``exp_busy_i``). Fields not named are 0 and must be written as 0, and an
index outside the ranges below is refused with ``err``.

.. list-table:: Table layout
   :header-rows: 1

   * - Table
     - Index
     - Data
     - Access
   * - ``TBL_J1_TX`` (6)
     - bits 5:0 byte, 9:6 slot
     - bits 7:0 trace byte
     - read and write, two banks, reset 0x00
   * - ``TBL_J1_EXP`` (7), bit 11 = 0
     - bits 5:0 byte, 9:6 slot, 10 line
     - bits 7:0 expected byte
     - read and write, two banks, reset 0x00
   * - ``TBL_J1_EXP`` (7), bit 11 = 1
     - bits 5:0 byte, 9:6 slot, 10 line
     - bits 7:0 captured byte
     - read only, reset 0x00
   * - ``TBL_HO_STS`` (13)
     - bits 3:0 slot, 10 line
     - bits 7:0 ``sts_o`` of the slot as AU-AIS (7), LOP (6), TIM (5), UNEQ (4), PLM (3), RDI (2), LOM (1)
       and concatenation (0), the reverse of ``HO_STS``, 15:8 accepted C2, 31:16 H4 sequence errors (wrapping)
     - read only

Writes and reads of the two-bank tables go to the shadow bank. After ``commit_i`` the banks swap at the
next frame start on the reader's own stream (the generator's ``beat_i`` and each monitor's ``beat_i``),
and the new active bank is copied into the shadow bank. ``commit_busy_o`` is high from the commit cycle
until every flip and copy is done, and writes wait while it is high. After reset both banks are cleared,
which takes 2 x 64 x N cycles, and every access waits for the clear. A trace byte read during the clear
is 0x00. Each access is answered with ``ready`` for one cycle, one cycle after the RAM access, and the
answer to a refused access comes one cycle after the request.

Verification
------------

The first two tests run in both builds with assertions on and start from random initial state.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``dv/unit/test_ho_poh.py``
     - The generator feeds both monitors through a harness that flips chosen bits. A Python model of the
       add VC-4s gives every POH byte, H1 and H2, the B3 error and REI counts of both monitors and the
       annotated phase and squelch of every frame. Covered are J1 from the table after a commit and the
       capture read-back, B3 errors on either line, REI with its reload across changes to east, to MSP
       and across an MSP switch, inverted B3, a single bad H4, a two-frame phase jump, a stuck H4 into
       and out of LOM with the H4 error count, PLM, UNEQ with RDI returned through G1, TIM with RDI,
       refused accesses, and a reset in mid-frame with a table write in the first cycle after it. The
       small build also sends and captures a 64-byte trace. The large build adds a concatenation
       indication on west slot 1, so that B3 of slot 0 covers both slots and its errors reach G1. A
       separate run at N = 1 (``test_ho_poh_own_frame``) holds TIM on west slot 0 and changes
       ``ais_on_tim`` and ``c2_exp`` 16 cycles ahead of the monitor's frame start, as the host's flip leads
       the received line. The squelch of every payload byte of the west monitor must follow the settings
       of the frame the byte belongs to.
   * - ``dv/unit/test_ho_poh_persist.py``
     - The same harness at N = 1, with copy A taken from the add stream so that G1 is sent clean, and bits
       of one west POH byte flipped in chosen frames. Each filter gets a new value for 4 frames and for
       exactly 5 (2 and 3 trace periods for TIM, 3 and 4 sequence errors for LOM), in both directions, and
       the status, the accepted C2 read back and the row 8 squelch are checked after every frame. C2 covers
       PLM and UNEQ, then come G1 RDI, H4 with LOM and the J1 trace with TIM. East must stay clean.
   * - ``dv/unit/test_vc4_xc.py``
     - Every byte of all three outputs is compared with a model of the three input streams (different
       pointers per input) over 12 frames: identity map, reversed slot map (at N = 16 slot 15 to slot 0
       and back, in all three directions), unequipped output, AU-AIS and squelch in the side band, an
       MSP-selected drop switching on west SF, NDF and renew on change, and reset in mid-frame. The line
       and slot on ``a_from_o`` and ``b_from_o`` are checked on every byte. A second
       test runs 56 MSP steps (28 in the large build) (scripted and random SF, SD and commands, revertive and not, both working
       lines, a reset alone) against a model of the priority rules, checking the selection and the
       one-cycle switch pulse at every frame start.
   * - ``dv/unit/test_vc4_xc_group.py``
     - The group check alone, in both builds, against a Python copy of the masks. The masks applied to bytes
       marked from a membership pattern must give the output slots of the interface's rule. It covers the
       five examples of the interface for a group in west AUG-4 1 on each of the three outputs, a group
       carried whole with copies of three members elsewhere, AU-4-16c carried in place, rotated and with
       one slot from the other line, ``XC_MSP`` mixed with ``XC_WEST`` across an MSP switch, the cycle after
       which a map change waits for the next frame, and 160 frames of random membership and maps.
   * - ``dv/unit/test_msp_wtr.py``
     - The selector alone, from a bench whose frame start comes every cycle. A revertive selection must
       return exactly ``wtr_frames`` frame starts after the first clean one for 1, 3, 65,535, 65,536,
       65,537 and 16,777,215 frames, and for 98,304 frames when SF returns three frames before the end.
       Lockout ends a running wait-to-restore at the next frame start.

Limitations
~~~~~~~~~~~

The monitor cannot tell AU-LOP from AU-AIS, because the stream carries only AU-AIS, so ``sts_o.lop`` is
always 0. TIM is cleared again only in the small-build test, to keep the large build short.
