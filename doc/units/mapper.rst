Mapper
======

The mapper (``cpd_mapper``) takes the E1 bytes of the tributary ingress bus, maps each E1 asynchronously into
a C-12, adds the VC-12 overhead and a fixed TU-12 pointer, and multiplexes the TU-12s through TUG-2 and TUG-3
into the N add VC-4s. A group of 21 bus slots in E3 or DS3 mode is mapped into a C-3 instead and carried
as a TU-3 in one TUG-3 (see E3 and DS3 add path). It runs on ``tx_clk``. Three parts share the E1 work:

* The ingress side (``cpd_mapper_ingress``) checks the slot sequence, writes each E1's store and owns the
  ingress state RAM. It publishes the write count, the last stamp, the loss flag and the unfinished store
  word of every E1 in a RAM of its own that the builder reads.
* The builder (``cpd_mapper_builder``) follows the add timing, looks up the E1 of every TU-12 byte, decides
  the justification, reads the store and writes the byte. Its per-position state is a separate RAM. Its
  first four stages (``cpd_mapper_locate``) turn the timing into the VC-4 column, TU-12 position, multiframe
  index and byte kind, and issue the add lookup.
* The tables (``cpd_mapper_tables``) hold the two-bank J2 and VC-3 J1 trace tables and the status table.

Every RAM has one writer and sees at most one read and one write per cycle. Where the builder reads an entry
in the cycle the ingress side writes it, the registered write data stands in for the read.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``cpd_cfg_mapper_t``
     - Active configuration (``loss_visits``)
   * - ``tm_i``
     - in
     - ``cpd_tx_time_t``
     - Add timing (``tm_add``)
   * - ``trib_slot_i``, ``trib_valid_i``, ``trib_data_i``, ``trib_stamp_i``
     - in
     - bus
     - Tributary ingress visit
   * - ``add_fs_o``
     - out
     - 1
     - Frame start of the mapper's lookup stream, asserted with the lookups of row 0 column 0
   * - ``add_req_o``, ``add_rsp_i``
     - out, in
     - lookup
     - Add inverse table lookup, one per TU-12 byte, answered ``ADD_LOOKUP_LAT`` cycles later
   * - ``pub_a_addr_o``, ``pub_a_i``, ``pub_b_addr_o``, ``pub_b_i``
     - out, in
     - ``tpos_t``, ``cpd_lo_pub_t``
     - Published counts of the low-order lanes, one cycle after the address
   * - ``sncp_sel_i``
     - in
     - ``cpd_sncp_sel_t``
     - SNCP selection stream, used for the V5 REI, RDI and RFI source
   * - ``grp_idx_o``, ``grp_i``
     - out, in
     - ``tug3_t``, ``cpd_grp_view_t``
     - Group lookup in the active add bank, answered in the next cycle, used by the group engine
   * - ``grp_g1_idx_o``, ``grp_g1_i``
     - out, in
     - ``tug3_t``, ``cpd_grp_view_t``
     - Group lookup in the active add bank with the group's SNCP selection, used by the frame scan and the G1
       source
   * - ``tug3_idx_o``, ``tug3_i``
     - out, in
     - ``tug3_t``, ``cpd_tug3_view_t``
     - TUG-3 lookup in the active add bank, used by the C-3 builder for every TUG-3 byte
   * - ``vc3_pub_a_idx_o``, ``vc3_pub_a_i``, ``vc3_pub_b_idx_o``, ``vc3_pub_b_i``
     - out, in
     - ``tug3_t``, ``cpd_vc3_pub_t``
     - VC-3 defects and running B3 error count of each lane, the G1 source
   * - ``gtb_e3_i``, ``gtb_ds3_i``
     - in
     - ``ttb_t``
     - Group time bases, aligned with the transmit timing ahead of ``tm_i`` by ``XC_IN_LAT`` -
       ``ADD_PATH_LAT`` cycles, as the bus is
   * - ``j1_len64_i``
     - in
     - 1
     - 64-byte VC-3 traces (``cfg.vc3.j1_len64``)
   * - ``commit_i``, ``commit_busy_o``
     - in, out
     - 1
     - Table commit and busy
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - register port
     - Tables ``TBL_J2_TX``, ``TBL_VC3_J1_TX`` and ``TBL_MAPPER``
   * - ``beat_o``
     - out
     - ``cpd_tx_beat_t``
     - Add stream, ``tm_i.pos`` delayed exactly ``MAP_LAT`` cycles
   * - ``seq_err_o``
     - out
     - 1
     - Pulse on a tributary slot sequence break
   * - ``slip_o``
     - out
     - 1
     - Pulse on a counted store slip of an E1 or a group

Add stream
----------

Each add VC-4 sits behind the fixed AU-4 pointer 522, so VC-4 column c, row r of slot s is line row r,
column 9N + cN + s, and J1 is at row 0 of VC-4 column 0. The mapper drives zero on every SOH and pointer row
byte and on the POH column, which the HO POH generator fills. Every payload byte has ``pl`` set and carries
its VC-4 column and row in ``side.vc4_col`` and ``side.vc4_row``. ``side.mf_valid`` is set on payload bytes
and ``side.mf`` equals ``tm_i.mf``. ``j1`` marks VC-4 column 0, row 0. ``side.au_ais``, ``side.squelch`` and
``side.renew`` are zero.

VC-4 columns 1 and 2 carry fixed stuff 0x00. In a TUG-2-structured TUG-3 the second column carries fixed stuff as
well, and the first column carries the null pointer indication of G.707 (H1* = 0x9B, H2* = 0xE0, the SS bits sent
as 10) in rows 0 and 1 and 0x00 in rows 2 to 8. The TU-12 columns follow the byte interleave of the column decode
``vc4_col_info``. A TU-3-structured TUG-3 carries the TU-3 of the C-3 builder.

TU-12 pointer
-------------

Every TU-12 carries the fixed pointer 105, so V5 is the byte after V1 and each VC-12 lies inside one TU-12
multiframe. The VC-12 index of a TU-12 byte is ``mfi`` = 35 x ``mf`` + index - 1 for TU-12 frame indices 1 to
35.

.. list-table::
   :header-rows: 1

   * - Byte
     - Value
   * - V1
     - 0x68, or 0x98 (NDF 1001) in the first multiframe after the position became equipped
   * - V2
     - 0x69
   * - V3, V4
     - 0x00

A position becomes equipped, and sends NDF, when the add table names an E1 for it where it named none or a
different E1 before, and after reset. Unequipped positions carry the same valid pointer.

VC-12 overhead
--------------

.. list-table::
   :header-rows: 1

   * - ``mfi``
     - Content
   * - 0
     - V5: BIP-2 over the previous VC-12 (V5 included, V1 to V4 excluded), REI, RFI, signal label 010, RDI
   * - 35
     - J2 byte from ``TBL_J2_TX``
   * - 70, 105
     - N2 and K4, both 0x00
   * - 1, 34, 69, 104, 139
     - Fixed stuff 0x00
   * - 36, 71
     - C1 C2 followed by O and R bits, all 0
   * - 106
     - C1 C2, five R bits at 0, S1

REI, RDI and RFI report the receive side of the same E1 through the lane that its SNCP selector currently
selects. A private copy of the selection stream (``sel_b``, ``pos_a``, ``pos_b``, written every cycle from
``sncp_sel_i``) gives the drop position, whose published entry is read from lane A or lane B. RDI and RFI are
the published flags. The published BIP-2 count is a modulo-256 bit error count, so REI is 1 in a V5 when that
count has changed since the previous V5 of the position, and the last-seen count is then updated. When the
selected lane or drop position differs from the one of the previous V5, or the position is newly equipped,
the last-seen count is reloaded and REI is 0, so a switch never shows as errors.

Ingress and store
-----------------

The ingress bus must visit E1 (slot + 1) modulo 63N in the cycle after slot. A visit that breaks the
sequence raises ``seq_err_o`` in the next cycle and is ignored, and the three visits after it are ignored
too. The sequence is then taken up from the new value. A slot value of 63N or more is a break and is not
taken as the new sequence. After such a visit the sequence continues as if the visit had carried the
expected slot. Holding off the three visits keeps a repeated E1 from meeting its own write in the state RAM
pipeline.

An ingress stamp is the TTB value, in sixteenths of a nominal UI, at which the first bit of the byte arrived
on the E1's own clock, modulo 2^16. A byte is offered at the first visit after its last bit has arrived, at
most one byte per visit, bytes in order. Bit 7 is first in time.

Bytes are numbered from the end of the RAM clear, and byte k of an E1 is byte k mod 8 of its word
floor(k / 8). The store RAMs have no write mask, so the ingress side collects the bytes of a word in its own
state and writes the whole word when its eighth byte arrives, even words to one RAM and odd words to the
other. It publishes the unfinished word together with the write count. The builder reads the published entry
and both store words in the same cycle and takes each byte from the unfinished word or from the RAM of its
word parity. With W bytes written, bytes 8 floor(W / 8) - 16 to W - 1 are held, which is between 128 and
184 bits.

A byte offered in cycle v can be read for every TU-12 byte that ``tm_i`` presents in cycle v - 3 or later.

Justification
-------------

The builder decides the two justification opportunities of a VC-12 at its V5 byte. For the E1 of the
position it computes, in sixteenths of a UI, ::

   fill = 128 (W - 1) + D - 16 R

where W is the published write count in bytes, D = ``tm.ttb`` - stamp of the last byte (clamped to 0 to
511), and R is the builder's read pointer in bits. The fill is therefore the number of bits that have arrived
on the E1's clock and not yet been sent, at sub-bit resolution. With the centre C = 1216 (76 bits) and
e = fill - C:

.. list-table::
   :header-rows: 1

   * - Condition
     - C1
     - C2
     - Data bits in the VC-12
   * - e > 8
     - 0
     - 0
     - 1025 (S1 and S2 carry data)
   * - -8 <= e <= 8
     - 1
     - 0
     - 1024 (S2 carries data)
   * - e < -8
     - 1
     - 1
     - 1023

The centre holds for the V5 phase. While a block is read the visible fill dips by up to about 30 bits, so
the store is re-centred only at V5: the read pointer is set to 76 bits behind the arrived bit count
8 (W - 1) + round(D / 16), and the VC-12 is sent at the nominal rate. The centre balances the distance to
empty, which also loses up to 8 bits to the byte in flight and 6.6 bits to the wait for the next visit,
against the distance to the oldest held byte.

Loss, unequipped and slips
--------------------------

An E1 is declared lost after ``cfg_i.loss_visits`` consecutive visits without a byte. A value of 0 declares
loss on every visit without a byte. Loss clears only after 16 bytes have arrived, so the store holds only
fresh bytes when the builder re-centres 76 bits behind the newest. After reset every E1 starts lost. A VC-12 whose V5 sees
loss carries all-ones in every data bit, C1 = 1, C2 = 0 (the nominal rate), and a valid V5 with signal label
010. Loss that begins inside a VC-12 turns its remaining data bits to ones. The next V5 without loss
re-centres the store.

A position for which the add table names no E1 carries an unequipped TU-12: the valid pointer, V5 with
signal label 000 and the BIP-2 of the previous VC-12, and zero in every other byte. An unequipped V5 sets the
position's C bits to C1 = 1 and C2 = 0. When a position becomes unequipped inside a VC-12, the rest of that
VC-12 is free and the next VC-12 is unequipped.

The C bits of a VC-12 are decided at its V5 and hold to its end. A position that becomes equipped inside a
VC-12 therefore sends, from its first equipped byte to the end of that VC-12, ones in every data bit and in
S2, the C bits decided at that V5, S1 as 1 where C1 = 0 and 0 where C1 = 1, and J2 and the fixed bytes as
usual. Where the position was unequipped at that V5, the C bytes that follow the change are 0x80, byte 106
is 0x80 and byte 107 is 0xFF, and a receiver counts 1024 bits of ones for the part after the change. Where
it changed from one E1 to another, the old E1's C bits are kept. The next V5 re-centres the store and its
VC-12 is sent at the nominal rate (C1 = 1, C2 = 0) with the new E1's data. A position that becomes equipped
exactly at a V5 starts there, with no VC-12 of ones.

An E1 whose group is in E3 or DS3 mode is treated as lost. From the frame in which the mapper takes the group
table, every TU-12 byte of its add position is built as under loss, so the VC-12 carries ones at the nominal
rate, and its V5 carries REI, RFI and RDI at 0. Its ``TBL_MAPPER`` entry is not written. The ingress side
takes no byte from a visit of a group that its copy of the group modes shows in E3 or DS3 mode and sets the
E1 lost at that visit, so an E1 whose group returns to E1 mode restarts lost and is re-centred on fresh bytes.
Both sides take the modes from the frame scan (see E3 and DS3 add path).

The store is checked at every data read. An overflow (a needed byte already overwritten) is a slip: the rest
of the VC-12 carries ones and the store is re-centred at the next V5. An underflow sends a byte of ones and
keeps the read pointer, so no bit is repeated, and the data resumes when the bytes arrive. It counts as a
slip once per underflow episode, except when the last byte is older than 24 UI (D >= 384), which means that
the E1 has stopped and loss is about to be declared. Each slip pulses ``slip_o`` and increments the E1's slip
count.

Reset
-----

After reset the mapper clears its RAMs, the VC-3 trace banks included, for 4 x 63N cycles. During that time it
ignores ingress visits, holds every table access (``ready`` low) and sends every position unequipped. An access
presented in the first cycle after reset completes when the clear has finished.

Tables
------

``TBL_J2_TX`` (table 2) holds the 16-byte J2 trace of every E1 in two banks. Index 4e + w addresses word w
(0 to 3) of E1 e, and bits 8b + 7 to 8b of the word hold trace byte 4w + b. The VC-12 of an E1 sends trace
byte ``(tm.frame >> 2) mod 16`` in J2, as written, so the host supplies the frame start marker and CRC-7 in
byte 0. Reads and writes reach the shadow bank. ``commit_i`` raises ``commit_busy_o``, the banks flip at the
next frame start of the mapper's own stream, and the new active bank is then copied into the shadow, one
word per cycle whenever the builder is not reading a trace. Every table access waits while busy. The reset
value is 0. An index of 4 x 63N or more is refused.

``TBL_VC3_J1_TX`` (table 16) holds the 64-byte J1 trace of every group in two banks, one byte per index
64g + byte in bits 7:0. It shares the commit, the flip and the copy-back of ``TBL_J2_TX``. The copy-back
runs only in cycles in which neither trace is read by a builder. The reset value is 0, and an index of
64 x 3N or more is refused.

``TBL_MAPPER`` (table 11) is read only, index e = E1 number.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - loss
     - Ingress loss, as seen at the last V5 of the E1's add position
   * - 15:8
     - slips
     - Slip count modulo 256 since the E1 took its add position

The entry is written at each V5 of the E1's add position, so an E1 without one keeps its last value. The
reset value is 0. A write, or an index of 63N or more, is refused.

While group g is in E3 or DS3 mode, a read of entry 21g returns the group's status in the same layout. The
C-3 builder writes it at the first decision of every VC-3 of the group's equipped add TU-3 into a RAM entry
per group, which holds its value while the group has no equipped TU-3. Whether a group is in E3 or DS3 mode
comes from the copy that the frame scan writes. The RAM entry of E1 21g is kept and
is seen again when the group returns to E1 mode.

Verification
------------

``dv/unit/test_mapper.py`` drives the mapper through ``dv/unit/cpd_mapper_tb.sv``, which answers the add lookup
with an identity table whose equipped set, and an optional swap of two positions, are taken at ``add_fs_o``. The
testbench returns lane counts from arrays and sends a selection stream with drop position equal to the E1 number.
The test generates every E1 on its own clock, stamps each byte from its first bit time, parses ``beat_o`` with
its own G.707 demapper and compares the demapped bits with the bytes that the mapper accepted. For the E3 and DS3
path it answers the group, TUG-3 and VC-3 lookups from the group and TUG-3 tables, the group selections and
the lanes' ``rdi_tx`` and running ``b3_sum`` that it drives, one cycle after the index, and it makes the group time bases with ``cpd_group_time``, which the test checks against its own
count in every cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``test_mapper_small``
     - N = 1, 128 frames
     - 61 E1s at -200 to +200 ppm (stamps cross the 16-bit wrap 8 times), every bit of every E1 in order
       from the first data VC-12, justification direction and rate, layout, labels, fixed stuff and NPI,
       pointer and NDF, BIP-2, signal label, J2 through a commit, REI across a lane switch, RDI and RFI,
       two unequipped positions and one equipped late, ingress loss with the status table, a slot break with
       junk bytes on the ignored visits, refused and held table accesses, reset in mid-traffic with an access
       in the first cycle after it, and two E1s at +3000 and -3000 ppm whose overflow and underflow slips are
       matched pulse by pulse against their position and the ``TBL_MAPPER`` slip count
   * - ``test_mapper_equip``
     - N = 1, 32 frames
     - Four positions equipped at frame starts with multiframe phases 1, 2, 3 and 0, and two positions whose
       E1s at +700 and -700 ppm trade places at phase 2. Every byte of the VC-12 that straddles the change
       against the values given above, then NDF and a re-centred data VC-12
   * - ``test_mapper_margin``
     - N = 1, 100 frames
     - Twelve E1s at each of -100, -50, 0, +50 and +100 ppm with phases spread over one byte, every bit in
       order, no slip, and the store margin from frame 8 on, which must be at least 16 bits from empty and
       from full at -50 to +50 ppm
   * - ``test_mapper_large``
     - N = 16, 12 frames
     - 5 E1s on slots 0, 1, 5 and 15 at up to 200 ppm bit-exact, two lost E1s with all-ones, unequipped
       positions, pointer, NDF, BIP-2
   * - ``test_mapper_vc3``
     - N = 1, 20 frames
     - An E3 at +15 ppm and a DS3 at -12 ppm beside 21 E1s. Every E3 and DS3 bit once and in order through
       the model's TU-3 receiver and C-3 demapping, with each byte offered at the first visit after its last
       bit. Pointer column with NDF in the first frame, J1 through a commit of ``TBL_VC3_J1_TX``, B3, C2 and G1
       in every frame against the add path rule, with two drop frames in one transmit frame, RDI of each
       lane, an SNCP switch and a drop address disabled for two frames. An E1 of the E3 group, placed on a
       position of the TUG-2-structured TUG-3, sends all-ones with REI, RFI and RDI at 0 although its lane
       reports RDI, RFI and errors. The other E1s bit-exact with their overhead and NPI. The E3 stopped in
       frame 15 drains to ones and reports loss in entry 21 of ``TBL_MAPPER``, and the index 64 x 3N of
       ``TBL_VC3_J1_TX`` is refused
   * - ``test_mapper_vc3_modes``
     - N = 1, 24 frames
     - Group 1 goes from E1 to E3 mode at frame 8 and back at frame 14, with the bus following the pass rule
       and the add table changing with the group table, beside a DS3 and 21 E1s. The E1s of group 1
       bit-exact before the change and again after their return, TUG-2 structure with NPI outside the E3
       frames, the TU-3 with NDF and an all-ones VC-3 at the nominal rate in frame 8, every E3 bit from
       frame 9 once and in order, and a 64-byte DS3 trace with ``j1_len64_i`` set

The margin is the least distance of the store fill from empty and from full, in bits, over all data reads.
The testbench works it out from the bytes it offered and the bits it demapped, using the read timing and the
held bytes given under Ingress and store. Every byte is offered at the first visit after its last bit, which
is the latest the bus allows and makes it wait up to one visit period. The twelve E1s of an offset start at
phases spread over one byte. The visit phase against the multiframe moves by 18 cycles every multiframe and
takes 7 values, so within 28 frames a byte waits within 9 cycles of the longest wait at the deepest point of
the read pattern. Measured by ``python3 -m pytest -q -s dv/unit/test_mapper.py -k margin``:

.. list-table::
   :header-rows: 1

   * - Offset (ppm)
     - From empty (bits)
     - From full (bits)
     - Slips
   * - -100
     - 40
     - 43
     - 0
   * - -50
     - 40
     - 43
     - 0
   * - 0
     - 40
     - 44
     - 0
   * - +50
     - 41
     - 42
     - 0
   * - +100
     - 40
     - 41
     - 0

E3 and DS3 add path
-------------------

A group of 21 bus slots in E3 or DS3 mode is mapped by four blocks beside the E1 path. ``cpd_group_time`` makes
the two group time bases at the top of the block. The group engine (``cpd_mapper_group``) takes the group's byte
stream off the ingress bus into a store of its own. The C-3 builder (``cpd_mapper_c3``) maps each stream into a
C-3 and gives the TUG-3 byte of every VC-4 position with the latency ``MAP_LAT`` of the E1 builder, so the TUG-3
multiplexer can take each TUG-3 from either builder. Its overhead block (``cpd_mapper_c3_poh``) writes the TU-3
pointer column and the VC-3 POH and works out the path identity, B3 and G1 fields of the TUG-3's state word.
Its first two stages (``cpd_mapper_c3_locate``) find the TUG-3 and TUG-3 column of each line position, and
``cpd_mapper_c3_state`` holds the state words with their clear after reset and the write forwarding.

Group side timing
~~~~~~~~~~~~~~~~~

The group and TUG-3 tables stay in the VC-12 cross-connect and are read through its lookup ports, each
answered in the cycle after its index from the active add bank. That bank flips at ``add_fs_o``, 3 cycles after
the frame start of ``tm_i``. The mapper needs a lookup to see the new bank if it is indexed 4 or more cycles
after that frame start, and the old bank if it is indexed 1 or fewer cycles after it, and it indexes nothing
whose answer depends on the bank in between.

The group side takes the group table ``GRP_TAKE`` = 6 cycles after the frame start, and everything it reads
from the bus is late by the same amount, so the new bank is in place before the bus rule needs it. The
ingress visit and both time bases pass through one pipe of ``XC_IN_LAT`` - ``ADD_PATH_LAT`` + ``GRP_TAKE``
cycles on their way to the engine and the C-3 builder. The engine gets ``commit_i`` at the take of every
frame. In the delayed stream that cycle is the transmit frame start, so a pass that begins at or after the
frame start runs in the new mode and one in progress finishes in the old one. A frame without a commit marks
the groups all the same, which changes nothing because their modes are unchanged.

The delay moves the whole group path by a constant, because the store fill is measured on the delayed time
base. A byte offered in cycle v can be read for every C-3 byte that ``tm_i`` presents in cycle v + 3 or
later.

Frame scan
~~~~~~~~~~

From the take on, the mapper reads one group per cycle through ``grp_g1_idx_o``, so group g is read
``GRP_TAKE`` + g + 1 cycles after the frame start, and writes whether the group is in E3 or DS3 mode into three
copies of one bit per group, one cycle after its read. The E1 ingress side, the E1 builder and the status
table each read their own copy. The scan ends ``GRP_TAKE`` + 3N + 2 cycles after the frame start, before the
first E1 or C-3 byte of the frame (12N cycles after the frame start) and before the first G1 lookup of the C-3
builder, which shares the port. The RAM clear after reset sets every copy to E1 mode, and a scan write that
meets the clear is dropped, so the copies follow the table from the first scan after the clear.

The E1 builder therefore sees one mode per group for the whole frame. The ingress side and the status table
see a new mode from the scan's write of the group on, which is up to ``GRP_TAKE`` + 3N + 2 cycles after the frame
start and within one rotation of the bus.

G1 source
~~~~~~~~~

The G1 of an equipped TU-3 reports the receive side of its group through the drop copy that the group's SNCP
selection names. The C-3 builder works it out at the H1 byte of the TU-3 in every frame, in three lookups
that follow the byte through its pipeline: the TUG-3 view gives the group, ``grp_g1_i`` gives its drop
addresses and selection (``sel.sel_b``) 4 cycles after ``tm_i`` presents H1, and ``vc3_pub_a_i`` or
``vc3_pub_b_i`` gives the selected copy's ``def.rdi_tx`` and running ``b3_sum`` one cycle later. The source is
valid while the TU-3 is equipped and the selected drop address is enabled. RDI is ``rdi_tx`` of a valid source,
and REI comes from the change of ``b3_sum`` since the last H1, taken modulo 256. Per add TUG-3 the builder keeps
the count seen last, a pending count (saturating at 255) and the source it came from:

.. list-table::
   :header-rows: 1

   * - Case at H1
     - REI sent
     - Pending count after
   * - No valid source
     - 0
     - 0
   * - Source (copy or drop TUG-3) differs from the last H1, the TU-3 was not equipped then, or its group or
       rate has changed
     - 0
     - 0, and the count seen is reloaded
   * - Same source
     - The smaller of 8 and the pending count plus the new errors
     - The rest

The count seen is reloaded at every H1, so a switch of the selection or of the drop address never shows as
errors. REI and RDI are kept with the TUG-3's state and sent in the G1 byte of the same VC-3.

TUG-3 multiplexer
~~~~~~~~~~~~~~~~~

Both builders present every byte of the add stream in the same cycle. For a byte of a TUG-3 that is
TU-3-structured in the frame's configuration of the C-3 builder (``tu3_o``), the data comes from the C-3
builder, and otherwise from the E1 builder. All other fields of the beat come from the E1 builder. The E1
builder still runs over a TU-3-structured TUG-3, where no E1 can be equipped. ``slip_o`` is set for a slip of
either builder, and a slip pulse that meets another is sent in the next free cycle.

Group time bases
~~~~~~~~~~~~~~~~

Each time base is a 16-bit count in sixteenths of the tributary's nominal UI with a modulo-405 accumulator.
In every cycle the accumulator adds ``GTB_STEP_E3`` or ``GTB_STEP_DS3`` modulo 405 and the count adds the
whole part of the step plus the carry. Both are zero in the first cycle after reset.

Group engine
~~~~~~~~~~~~

The engine counts visits by the sequence rule of the E1 ingress side. The count of a cycle is the slot that
the rule expects in it, and a pass is a run of cycles whose count lies in one group. The state of a group
(mode, write count, last stamp, unfinished word, loss, fresh count, pass count, commit count) is read from its
state RAM at the first cycle of a pass, held in registers through the pass and written back at the first cycle
of the next pass. A read of the group whose write-back is in the same cycle takes the written word. A pass of
the same group that follows directly, as after a break, keeps the registers. A visit that the sequence rule
ignores delivers no byte, but it still belongs to the pass. The group of a slot is floor(slot / 21), worked
out as slot x 3121 / 2^16.

``commit_i`` is asserted in the cycle of the frame start at which a commit takes effect. The engine asks for
the mode of the group in the first cycle of each pass (``mode_idx_o``) and gets it with the state
(``mode_i``). The commit advances a 4-bit commit count, and a group whose stored count differs takes the mode
that it is given at the first cycle of its next pass and stores the current count. A pass that begins in the
commit cycle therefore already runs in the new mode and a pass in progress finishes in the old one. A change
of mode restarts the group lost with its write count kept. A group that has had no pass for 15 commits in a
row, which needs the bus to stop for that long, can take a new mode one frame late.

A pass without a byte is counted when the group's next pass is loaded, and ``loss_rotations_i`` such passes
in a row declare the group lost. Loss clears when 48 bytes have arrived after it was declared or after the
change of mode. The 48 bytes are 384 bits, which covers the 288-bit centre and the byte in flight, so the
re-centre that ends the AIS reads only bytes that arrived after the loss. Every group starts lost after reset.

Bytes are packed into 64-bit words as on the E1 side. The store holds 16 words per group, even words in one RAM
and odd words in the other, so the two bytes at the read position are always read in one cycle. With W bytes
written, bytes 8 floor(W / 8) - 120 to W - 1 are held. The published entry (mode, write count, last stamp,
loss and unfinished word) is written at every visit of the group. A byte offered in cycle v can be read for
every C-3 byte that ``tm_i`` presents in cycle v - 3 or later. After reset the engine clears its RAMs for 3N
cycles and ignores the bus meanwhile.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``loss_rotations_i``
     - in
     - Passes without a byte that declare loss
   * - ``mode_idx_o``, ``mode_i``
     - out, in
     - Group of a pass's first cycle, and its mode in the table, one cycle later
   * - ``commit_i``
     - in
     - Frame start at which the groups take their modes
   * - ``trib_slot_i``, ``trib_valid_i``, ``trib_data_i``, ``trib_stamp_i``
     - in
     - Tributary ingress visit
   * - ``rd_en_i``, ``rd_group_i``, ``rd_byte_i``
     - in
     - Builder read of a group at a byte position
   * - ``rd_mode_o``, ``rd_wcnt_o``, ``rd_stamp_o``, ``rd_loss_o``, ``rd_window_o``
     - out
     - Published entry and the two bytes from the read position, one cycle after the read

C-3 builder
~~~~~~~~~~~

The builder looks up the TUG-3 of every TUG-3 byte (``tug3_idx_o``) two cycles after ``tm_i`` presents it
and takes the structure ``st.add``, ``add_en``, ``add_group`` and ``add_mode`` from the answer. A TUG-3 is
equipped when it is TU-3-structured and an enabled add address of a group in E3 or DS3 mode names it. Until the
first frame after reset every TUG-3 counts as TUG-2-structured. ``j1_len64_i`` is taken ``CFG_TAKE`` cycles
after the frame start of the builder's own stream (0 unless set, and at most 12N). Every TU-3 carries pointer 595 (H1 0x6A, H2 0x53, H3
0x00), which puts the VC-3 in rows 0 to 8 of TUG-3 columns 1 to 85. H1 is 0x9A in the frame in which the TU-3
appears or becomes equipped. Column 0 rows 3 to 8 carry fixed stuff.

.. list-table:: VC-3 overhead
   :header-rows: 1

   * - Byte
     - Equipped
     - Unequipped
   * - J1
     - Trace byte ``tm.frame`` mod 16 (mod 64 with ``j1_len64_i``) of the group, read through ``j1_rd_*``
     - 0x00
   * - B3
     - BIP-8 over the previous VC-3 as sent, 0x00 in the frame in which the TU-3 appears
     - The same
   * - C2
     - 0x04
     - 0x00
   * - G1
     - REI and RDI from the G1 source
     - 0x00
   * - F2, H4, F3, K3, N1
     - 0x00
     - 0x00

The C-3 layouts are those of ITU-T G.707, 10.1.2.1 (DS3, one subframe per row) and 10.1.2.2 (E3, three
subframes of three rows). Fixed stuff and O bits are 0, a justification bit that carries no data is 0, and
all five control bits of an opportunity are sent equal. Every data bit of a byte lies at its least significant
end, so a byte takes its data bits straight from the store window at the read position.

The opportunities of a subframe are decided at its first byte, which is fixed stuff. The fill is measured in
sixteenths of a UI as for an E1, ::

   e = 128 (W - 1) + D - 16 R - 4608

where W is the published write count, D the age of the last byte on the group time base (0 when negative,
clamped to 4095) and R the read position in bits, so the centre is 288 bits. A DS3 sends S as data when
e >= 0. An E3 sends S1 and S2 as data when e > 8, neither when e < -8, and S2 alone otherwise. The centre
covers a byte that waits a whole rotation for its visit (about 193 DS3 bits) and the dip of a row, and the
store holds 120 bytes, far more than the centre needs.

The state of each TUG-3 is one RAM word: the read side (read position, decisions of the subframe, AIS,
starvation and slip count), the overhead block's path identity and B3, and the G1 source, count seen, pending
count, REI and RDI. The word is read 3 cycles after ``tm_i`` presents the byte and written back 6 cycles after
it. A TUG-3 comes back every 3N cycles at the soonest, so at N = 1 the next byte of a TUG-3 is read in the
cycle of the write-back of the previous one and takes the written word, and at N = 16 the write is long done.
The RAM is flops at N = 1 and tiles at N = 16. After reset it is cleared for 3N cycles, and a byte read
meanwhile sees the cleared word. Decisions and re-centres only happen at fixed stuff bytes, so the position
that addressed the store is still valid when the byte is built.

Loss, unequipped and slips
~~~~~~~~~~~~~~~~~~~~~~~~~~

Loss is sampled at each decision. A lost group sends all ones in its data bits with the nominal
opportunities (S2 of each E3 subframe, S of DS3 rows 2, 5 and 8), which gives 4,296 and 5,592 bits per C-3,
and a valid POH. A newly equipped TU-3, and one whose group or rate changes, starts in AIS. A path in AIS
restarts at the first decision of a VC-3 at which the group is not lost and its published mode is the rate
of the path, and the read position is then set 288 bits behind the arrived bit count 8 (W - 1) + round(D / 16).
The builder takes a new mode at its frame start, but the engine takes it at the group's first pass after the
commit, up to a rotation later, so the mode check keeps a new path from restarting on the old mode's entry.
A running path whose entry shows another mode goes to AIS as on loss.

An underflow sends ones in the byte's data bits and keeps the read position, and it counts once per episode
unless D >= 3584, which means that the tributary has stopped. An overflow sends ones in that byte and moves the
read position to the centre. Each slip pulses ``slip_o`` and increments the path's slip count, which starts at
0 when the path starts.

At the first decision of every equipped VC-3 the builder writes the status of its group, 7 cycles after
``tm_i`` presents that byte. ``sts_loss_o`` is set while the group is lost or its entry shows another mode,
and ``sts_slips_o`` is the path's slip count modulo 256. The status gives entry 21g of ``TBL_MAPPER`` for a
group in E3 or DS3 mode, in the layout of the E1 entry.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``tm_i``, ``gtb_e3_i``, ``gtb_ds3_i``
     - in
     - Add timing and the group time bases of the same cycle
   * - ``tug3_idx_o``, ``tug3_i``
     - out, in
     - TUG-3 lookup, structure and add group of every TUG-3 byte
   * - ``j1_len64_i``
     - in
     - 64-byte J1 traces
   * - ``g1_en_o``, ``g1_idx_o``, ``g1_grp_i``
     - out, in
     - Group lookup of the G1 source, needed when ``g1_en_o`` is set
   * - ``pub_a_idx_o``, ``pub_a_i``, ``pub_b_idx_o``, ``pub_b_i``
     - out, in
     - VC-3 count and defect lookups of the G1 source
   * - ``grp_rd_*``, ``grp_*_i``
     - out, in
     - Read of the group engine
   * - ``j1_rd_en_o``, ``j1_rd_group_o``, ``j1_rd_pos_o``, ``j1_rd_data_i``
     - out, in
     - Trace read, answered one cycle later
   * - ``beat_o``
     - out
     - Add stream with the TUG-3 byte in every TUG-3 column, ``tm_i.pos`` delayed ``MAP_LAT`` cycles
   * - ``tu3_o``, ``tug3_o``
     - out
     - The byte belongs to TUG-3 ``tug3_o``, which is TU-3-structured, with ``beat_o``
   * - ``slip_o``
     - out
     - Pulse on a store slip
   * - ``sts_valid_o``, ``sts_group_o``, ``sts_loss_o``, ``sts_slips_o``
     - out
     - Status write of a group, once per frame

Verification of the E3 and DS3 path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/test_mapper_c3.py`` drives the four blocks through ``dv/unit/cpd_mapper_c3_tb.sv``, which answers
the trace read from a fixed function of group and position, and the group, TUG-3 and VC-3 lookups from
tables that the test drives, the TUG-3 table taking effect 3 cycles after each frame start as the add bank
does. The test generates each tributary on its own
clock, stamps every byte from its first bit, offers it at a random allowed visit after its last bit and obeys
the sequence rule. It keeps its own visit count and pass boundaries, parses ``beat_o`` with its own pointer
interpreter and C-3 demapper and checks every bit against the source. It expects a group to be lost until 48
of its bytes can be seen at a decision and to restart at the first VC-3 whose first decision sees them, and it
checks every status write against that rule and against the slip pulses of the TUG-3.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``test_mapper_c3_traffic``
     - N = 1, 26 frames
     - E3 at -20 ppm and DS3 at +20 ppm beside an E1-mode group with bytes on its visits, every bit once and
       in order, each decision against the fill rule, true fill within 2 bits of the centre, equal control
       bits, zero fixed bits, pointer and NDF, fixed stuff, J1, B3, C2, G1 REI and RDI from the counts of both
       copies against the G1 source rule with a carried count, an SNCP switch and a disabled drop, an unequipped
       TU-3 that later becomes TUG-2-structured, slot breaks on a first and a last visit, an E3 stop with AIS
       at the nominal rate and a restart on fresh bytes at the first VC-3 allowed, a status write that sees
       between 16 and 48 fresh bytes and reports loss, and both time bases every cycle and over every frame
   * - ``test_mapper_c3_equip``
     - N = 1, 16 frames
     - E3 at +20 ppm and DS3 at 0 ppm with 64-byte traces, a DS3 equipped in frame 8 with NDF and a re-centred
       first VC-3, a DS3 stop with the DS3 nominal rows in its AIS, and an E3 at +25,000 ppm whose two
       overflows are counted in the status
   * - ``test_mapper_c3_modes``
     - N = 1, 28 frames
     - 21 mode changes (E1 to E3, E3 to DS3 and DS3 to E1 in turn), each committed at a frame start that falls
       at a different visit 0 to 20 of the changed group's pass. The bus skips a slot at the first visit of one
       group and at the last visit of another, which moves the phase by one slot between the three runs of
       seven frames. Every group is checked bit-exact in every frame, the changed group starts in AIS and
       resumes at the first VC-3 allowed, and an E1-mode group sends an unequipped VC-3
   * - ``test_mapper_c3_underflow``
     - N = 1, 12 frames
     - An E3 and a DS3 at -25,000 ppm, below the justification range, whose stores run dry in every rotation.
       Each byte is checked against the fill of the bytes offered, carrying ones and keeping the read position
       when the store lacks its data bits, every slip pulse falls on the first byte of an underflow episode,
       and the status counts them
   * - ``test_mapper_c3_large``
     - N = 16, 8 frames
     - An E3 in TUG-3 47 and a DS3 in TUG-3 4 (slots 15 and 1) from groups 10 and 40 among E1-mode groups,
       every bit once and in order, decisions, pointer, POH, G1 from both copies and the status writes, which
       runs the state RAMs in tiles
