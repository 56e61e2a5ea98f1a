High-order pointer processor
============================

The high-order pointer processor (``cpd_hopp``) sits between a receive line and the transmit-domain path of
that line, one instance per line. Its receive side interprets the AU-4 pointer of every slot on the line's
recovered clock and writes the VC-4 bytes it locates, each with a J1 flag, into a dual-clock elastic store.
Its transmit side reads the store on ``tx_clk``, places the bytes into the transmit frame under a pointer of
its own, and labels every VC-4 byte with its VC-4 column and row. The transmit pointer follows the store
fill, so the receive and transmit clocks may differ by the plesiochronous offset of the line.

The unit is split into ``cpd_hopp_rx`` (interpreter and store writer), ``cpd_hopp_tx`` (pointer generator and
store reader) and ``cpd_hopp_pos`` (position decode shared by both). ``cpd_hopp`` holds the store, one
Gray-coded write pointer crossing per slot and a crossing of the per-slot reports. Both crossings have two
synchronizer flops and one more flop in the transmit domain. The receive reset reaches ``line_fail_i`` as a
level through two synchronizer flops, so a pointer or report sampled while that reset clears it is never
used before the level masks it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Description
   * - ``rx_beat_i``
     - in
     - ``rx_clk``
     - Aligned receive bytes (``cpd_rx_beat_t``). Only ``valid``, ``pos`` and ``data`` are used.
   * - ``rx_fail_i``
     - in
     - ``rx_clk``
     - LOS, LOF or MS-AIS of the line. Forces every slot to AIS and stops all store writes.
   * - ``rx_ptr_inc_o``, ``rx_ptr_dec_o``, ``rx_ptr_ndf_o``
     - out
     - ``rx_clk``
     - One-cycle pulse on bit ``s`` when slot ``s`` takes an increment, a decrement or an NDF.
   * - ``tm_i``
     - in
     - ``tx_clk``
     - Transmit timing, stage 0. Only ``pos`` is used.
   * - ``line_fail_i``
     - in
     - ``tx_clk``
     - Line defect in the transmit domain (includes a receive reset). Forces AU-AIS on every slot.
   * - ``beat_o``
     - out
     - ``tx_clk``
     - Transmit-domain stream. ``beat_o.pos`` is ``tm_i.pos`` delayed exactly ``HOPP_TX_LAT`` (12) cycles.
   * - ``slip_o``
     - out
     - ``tx_clk``
     - One-cycle pulse on bit ``s`` for every counted slip of slot ``s``.

Receive pointer interpreter
---------------------------

Each slot captures H1 at row 3, column ``s`` and evaluates the pointer word when H2 arrives at row 3, column
``3N + s``. The evaluation classifies the word as one event, in this priority order. The NDF field counts as
enabled when it is ``1001`` or differs from it in one bit, and as normal when it is ``0110`` or differs from
it in one bit. The SS bits are not checked. I and D majorities are 3 of 5 bits inverted against the active
offset.

.. list-table::
   :header-rows: 1

   * - Event
     - Condition
   * - AIS
     - H1 = H2 = ``0xFF``
   * - normal
     - state NORM, NDF normal, value equal to the active offset
   * - increment
     - state NORM, NDF normal, I majority inverted and D majority not inverted
   * - decrement
     - state NORM, NDF normal, D majority inverted and I majority not inverted
   * - NDF
     - NDF enabled, value 0 to 782
   * - new pointer
     - NDF normal, value 0 to 782 (any other case above not met)
   * - concatenation
     - NDF enabled, value ``0x3FF``, on a slot that can be a member (see below)
   * - invalid
     - anything else

The state machine follows the pointer interpreter of ITU-T G.783, Characteristics of synchronous digital
hierarchy (SDH) equipment functional blocks, annex Algorithm for pointer detection, with the stricter LOP
count described below. Counts are of consecutive frames, and any other event clears them. After a reset
every slot is in LOP.

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Action
   * - NORM
     - increment, decrement
     - offset +1 or -1 modulo 783, justification in this frame, pulse
   * - NORM
     - NDF
     - offset taken at once, pulse
   * - NORM
     - 3 equal new pointers
     - offset taken at the third
   * - NORM
     - 8 frames in a row that are neither normal nor AIS
     - LOP, and the 8th frame takes no offset and gives no pulse
   * - NORM, LOP, CONC
     - 3 AIS
     - AIS
   * - AIS
     - NDF
     - NORM with that offset, pulse
   * - AIS, LOP
     - 3 equal new pointers
     - NORM with that offset
   * - AIS, CONC
     - 8 invalid
     - LOP
   * - AIS, LOP
     - 3 concatenation events
     - CONC
   * - CONC
     - anything but AIS and concatenation, 8 times
     - LOP
   * - any
     - ``rx_fail_i``
     - AIS at once

An increment or decrement is accepted in any frame, including the frame right after an NDF. Note that a
word whose I (or D) majority is inverted is an increment (or decrement) whatever value it decodes to.

G.783 leaves NORM for LOP on 8 consecutive invalid pointers or on 8 consecutive enabled NDFs. The unit
counts both in one run, together with increments, decrements, new pointers and concatenation events, and
only a normal event or an AIS event clears it. The 8th NDF in a row therefore still goes to LOP. With
separate counts and increments accepted in any frame, random H1 and H2 bytes would hold NORM for about 140
frames on average, because about 24% of random words decode as an enabled NDF in range and about 16% as an
increment or decrement, and each of them clears the invalid count. With the single run a line that turns
to noise reaches LOP by its 8th frame, unless a random word happens to carry the active offset (about 1
frame in 3,300). A conforming upstream sends the active offset with a normal NDF at least once in every 4
frames, because adjustments are at least 4 frames apart and an NDF is followed by normal pointers, so the
stricter run does not take such a signal out of NORM. An NDF that takes a slot from AIS to NORM counts as
the first frame of the run.

In NORM the slot writes every byte of its pointer window to the store. The window starts at the byte after
the last H3 byte of row 3 and holds 2349 bytes. On an increment the three bytes after H3 carry no data, and
on a decrement the three H3 bytes carry data. The byte at unit ``off`` (three bytes per unit, counted from
the start of the window) is written with its J1 flag set. H3 byte ``i`` of a decrement frame counts as unit
782, byte ``i`` of the previous window, so an offset of 782 flags H3 byte 0.

A pointer word that takes a new offset (an NDF or the third equal new pointer) leaves the bytes between
the start of its window and the new J1 without a VC-4 that could be delivered. Under the old offset they
would continue the interrupted VC-4, and under the new one they are the tail of a VC-4 whose start was
never received. They are written to the store with the discard flag set, so the store fill does not
change, and the transmit side never emits them.

Elastic store
-------------

The store (``cpd_ram_1r1w_2clk``) holds 64 words of 10 bits per slot, the byte with its J1 and discard
flags, at address ``{slot, pointer[5:0]}``. Every slot has a 7-bit write pointer that steps by one per
written byte and crosses to ``tx_clk`` through its own ``cpd_gray_sync``. Fill is the synchronized write
pointer minus the read pointer, modulo 128. A fill above 64 is treated as invalid.

The large build's store is 1,024 words of 10 bits, so it is placed in eight ASAP7 ``fakeregfile_128x64``
tiles. The tile's Liberty view times ``ren_in``, ``raddr_in`` and ``rdata_out`` against ``rclk`` alone and
``wen_in``, ``waddr_in``, ``wdata_in`` and ``wmask_in`` against ``wclk`` alone, with no arc between the two
clocks, so one tile can serve as a two-clock RAM with ``wclk`` on ``rx_clk`` and ``rclk`` on ``tx_clk``. The
tile gives no result for a read of the word that is being written. The transmit side never makes such a read,
because it reads only below the synchronized write pointer, and every word below that pointer was written at
least two ``tx_clk`` cycles before the pointer crossed. The small build's store is 640 bits and stays in
flops.

Two per-slot levels cross with ``cpd_sync_bits``: ``ok`` (slot in NORM, no ``rx_fail_i`` and no forming
group, see Concatenation) and ``conc`` (slot in CONC). Each falls in the cycle after its condition ends. It rises only at the second receive frame
start after its condition began, so the whole store holds bytes written after the change before the
transmit side relies on it.

Transmit pointer generator
--------------------------

Each slot of the transmit side is in one of four modes.

.. list-table::
   :header-rows: 1

   * - Mode
     - Output
     - Behaviour
   * - AIS
     - AU-AIS
     - The read pointer follows the write pointer. Leaves for FILL when ``ok`` is set and ``line_fail_i`` is clear.
   * - FILL
     - AU-AIS
     - Waits until the fill reaches 32 (the centre fill). A fill above 40 restarts it at 32 below the write pointer.
   * - HUNT
     - AU-AIS
     - Reads one byte per payload position until a byte with the J1 flag is due at a position whose phase in its
       unit is 0. That byte becomes J1 and the pointer is set to its unit (NORM).
   * - NORM
     - AU-4
     - Reads one byte per VC-4 position of the current pointer window.

A slot that enters NORM keeps AU-AIS on its output until the next pointer decision, so the first pointer it
sends carries NDF. Loss of ``ok`` or a set ``line_fail_i`` returns the slot to AIS at its next visit.

The pointer decision is taken once per frame, at the slot's visit in the last column group of transmit row 2,
after that visit's byte. It uses the fill after that byte and applies the first rule that matches.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
     - Result in this frame's H1/H2 and store
   * - slip
     - fill of 48 or more, or of 16 or less
     - The read pointer moves by 30 bytes toward the centre and the pointer by 10 units the other way
       (skip: -10, repeat: +10). NDF with the new pointer. ``slip_o`` pulses.
   * - realignment
     - NDF pending
     - NDF with the current pointer
   * - increment
     - fill below 29 and no pointer change in the last 3 frames
     - I bits inverted, three stuff bytes after H3, pointer +1
   * - decrement
     - fill above 35 and no pointer change in the last 3 frames
     - D bits inverted, H3 carries data, pointer -1
   * - none
     - otherwise
     - the current pointer with NDF normal

Adjustments are therefore at least 4 frames apart, and the first adjustment after an NDF comes 4 frames
after it at the earliest. A slip keeps every byte label correct, because it happens at the window boundary
that the NDF starts.

In NORM, a byte with the J1 flag that is due at a position whose label is not (0, 0) sets the pointer to the
unit of that position, and an NDF becomes pending. When that position is not the first byte of its unit, the
byte is held and the positions until the next unit carry no VC-4 byte (``pl = 0``). A byte with the
discard flag is read at its VC-4 position like any other, and the position carries no VC-4 byte. A store
that reaches a fill of 1 or less, 59 or more, or an invalid fill at any visit sends the slot back to HUNT
at the centre fill. That case also pulses ``slip_o`` when the slot was in NORM. It cannot occur while the
offset is within what one adjustment every 4 frames absorbs (about 320 ppm).

An upstream NDF with a new offset therefore reaches the output as follows. The interrupted VC-4 keeps its
labels up to its last received byte, and its remaining positions carry no VC-4 byte. The new VC-4 starts
at its J1 with label (0, 0) in the same frame, and the next H1/H2 carries NDF with its pointer. Every
labelled byte is a byte that the upstream sent at that VC-4 position, so the low-order path never sees a
byte of another container. A receiver of the transmit line still loses the VC-4 that starts at the new J1,
because the NDF that describes it is sent a frame late. The store holds 64 bytes, far less than the frame
that an NDF in time would need, so this loss is accepted, and that receiver counts B3 errors across it.

Output stream
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``soh``
     - rows 0 to 2 and 4 to 8 of columns below ``9N``, data ``0x00``
   * - ``hptr``
     - row 3, columns below ``9N``. H1/H2 as decided, Y bytes ``0x9B``, the two fixed bytes ``0xFF``, H3 ``0x00``
       unless it carries data
   * - ``pl``
     - every VC-4 byte emitted, including H3 on a decrement
   * - ``side.vc4_col``, ``side.vc4_row``
     - label of every byte with ``pl`` set, zero otherwise
   * - ``j1``
     - ``pl`` set and label (0, 0)
   * - ``side.au_ais``
     - every byte of the slot while it sends AU-AIS. H1, H2, H3, the fixed bytes and the payload are then
       ``0xFF`` and ``pl`` is clear.
   * - ``side.group``
     - every byte outside the SOH of a slot that belongs to a group, leader included: ``GROUP_16C`` when the
       group's leader is slot 0 and one of slots 1 to 3 is a member, otherwise ``GROUP_4C``. ``GROUP_NONE``
       on every other byte.
   * - other side-band fields
     - zero

Payload positions with no VC-4 byte (positive justification, a held J1, a discarded byte) carry ``0x00``
with ``pl`` clear.

Concatenation
-------------

A slot ``s`` can be a member of an AU-4-Xc group only at ``N`` = 16 and only for ``s`` > 0. Its leader is slot
``s mod 4`` when ``s`` is 4 or more and that slot is not itself in CONC, and slot 0 otherwise. With the byte
interleaving of G.707 this makes an AU-4-4c in AUG-4 ``a`` the slots ``a``, ``a + 4``, ``a + 8``, ``a + 12``
(leader ``a``) and an AU-4-16c the slots 0 to 15 (leader 0). Slot numbers are column modulo ``N``.

On the receive side a member in CONC writes its byte of a column group only when its leader writes in the same
column group, at the leader's write address, with the leader's J1 and discard flags. Its own write pointer
still steps.

A slot forms when its last pointer was a concatenation event and it is not in CONC. A forming slot has no
``ok``, and neither has the slot that would lead it, with the leader rule applied to the slots that are in
CONC or forming. The transmit side therefore sends AU-AIS on the whole group from the frame whose H1 and H2
first carry the indication until every member is in CONC. A leader that reaches NORM before its members reach
CONC (a group leaving AU-AIS, whose leader takes the NDF at once) or a single AU-4 whose slot turns into a
member never leaves as a single AU-4. A member that was in NORM still counts the concatenation events in its
run of 8 to LOP and joins the group three events later.

On the transmit side the group membership is sampled at slot 0 of a column group. A member repeats its
leader's decision of the same column group: it reads its own byte at the leader's read address, and copies
the leader's AU-AIS, ``pl`` and label. Its H1/H2 carry the concatenation indication ``0x93``/``0xFF``. The
members and the leader mark every byte with ``side.group`` from the same column group on, so the
cross-connect can mask a group that a slot map breaks from its first byte, although the POH monitor learns of
the group only from the H1 and H2 of the frame in which it leaves AU-AIS. When a
member joins or leaves a group, the leader restarts through AIS, FILL and HUNT, so the group comes back with
common write and read addresses and an NDF. A slot that leaves a group restarts on its own.

Resets
------

A receive reset alone clears the interpreter (LOP), the write pointers and the reports. The transmit side
sees ``line_fail_i`` and no ``ok``, so every slot sends AU-AIS and comes back through FILL and HUNT once the
interpreter has held NORM for a frame. No byte written before the reset leaves afterwards.

A transmit reset alone clears the generator. Every slot starts in AIS and comes back in the same way, while
the receive side keeps writing.

Verification
------------

``dv/unit/test_hopp.py`` drives ``rx_beat_i`` from a G.707 AU-4 builder in the test, runs the receive clock at
an offset from ``tx_clk``, and reads ``beat_o`` with its own pointer reader. Every payload label is checked
against the pointer sent, and every payload byte is matched to the byte the builder placed, so a lost or
repeated byte is seen. A disturbance (upstream NDF or new pointer, AIS, LOP, reset) excuses faults only in
the output frames from one frame before it to a few frames after it. ``pytest dv/unit/test_hopp.py`` runs
``test_hopp_small`` (N = 1) and ``test_hopp_large`` (N = 16). Both pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Checks
   * - ``steady_with_pointer_events``
     - 1, 16
     - +20 ppm. Upstream increment, decrement, NDF, increment in the frame after the NDF, three new pointers.
       Exact interpreted event counts. No byte lost or repeated outside the realignments.
   * - ``adjustments_receive_slow``, ``adjustments_receive_fast``
     - 1
     - -150 and +150 ppm. Increments (or decrements) only, at least 4 frames apart, no slip, every byte once.
   * - ``slips_receive_fast``, ``slips_receive_slow``
     - 1, and 16 for fast
     - +1000 and -1000 ppm (+2000 ppm at N = 16). Each counted slip is exactly one skip (or repeat) of 30
       bytes, and no other fault is seen.
   * - ``ais_and_lop``
     - 1
     - AIS after 3 AIS frames and not 2, NDF exit. LOP after 8 invalid pointers, no NDF exit, exit by 3 equal
       pointers. LOP after 8 NDFs. ``rx_fail_i``. AU-AIS output while down.
   * - ``noise_pointer_lop``
     - 1
     - Bursts of random H1/H2 words (3, 11 and twice 12 frames) on a slot in NORM, and 12 frames after 3 AIS
       frames. Slot state frame by frame and the inc, dec and NDF counts equal those of the model's
       ``Au4Interpreter`` fed the same words. LOP within 8 frames of every burst of 8 frames or more in NORM.
   * - ``ndf_jump_no_foreign_byte``
     - 1, 16
     - Upstream NDFs whose new J1 follows the tail of a container that is never completed, as the model's
       upstream sends them, on a single AU-4 and at N = 16 on an AU-4-4c, with an increment in the frame after
       the last one. No output byte that the upstream did not send at its labelled position, none repeated.
   * - ``ndf_jump_then_increment``
     - 1, 16
     - +5 ppm. On every slot an upstream NDF whose new J1 follows the tail of an unsent container, an
       increment in the next frame and a decrement 8 frames later, with the new J1 at another place of the
       output frame on each slot. Exactly one forward jump per slot, no byte found nowhere in the source.
   * - ``resets_in_traffic``
     - 1, 16
     - Receive reset alone and transmit reset alone in mid-frame, and at N = 1 a short receive reset with the
       line still aligned. Recovery, no stale byte, every byte once after.
   * - ``concatenated_groups``
     - 16
     - AU-4-4c on slots 1, 5, 9, 13 formed while slot 1 runs, AU-4-4c on slots 2, 6, 10, 14, and 8 single
       AU-4s. Leader NDF at formation, member indications, labels and bytes, no member pointer events.
