Interface
=========

Copepod-ADM terminates two STM-N line ports (west and east) and adds and drops up to 63 x N asynchronously
mapped E1 tributaries through the VC-4, TUG-3, TUG-2, TU-12 path of ITU-T G.707. One RTL source serves two
builds, selected by the package parameter ``N`` through the ``CPD_N`` define.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - ``N``
     - Line rate
     - E1s
     - Clocks
     - File list
   * - Small
     - 1
     - STM-1
     - 63
     - 19.44 MHz
     - ``rtl/cpd_small.f``
   * - Large
     - 16
     - STM-16
     - 1,008
     - 311.04 MHz
     - ``rtl/cpd_large.f``

Every data path carries one byte per clock. A frame is 9 rows of 270 x N columns and lasts exactly
2,430 x N cycles. Rows and columns are counted from 0 in this document. The AU-4 slot of a line byte is its
column modulo N.

Clock domains
-------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Ports on it
   * - West receive
     - ``rx_w_clk``
     - ``rx_w_rst_n``
     - ``rx_w_data``
   * - East receive
     - ``rx_e_clk``
     - ``rx_e_rst_n``
     - ``rx_e_data``
   * - Transmit
     - ``tx_clk``
     - ``tx_rst_n``
     - everything else

The three clocks are plesiochronous with the same nominal frequency. Each reset is asserted asynchronously
and released inside the block through a two-flop reset synchronizer in its own domain, so the logic leaves
reset on the second rising edge of its clock after the reset input rises.

Ports
-----

``E1_W`` is 6 in the small build and 10 in the large build.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``rx_w_data``, ``rx_e_data``
     - in
     - 8
     - own receive clock
     - Line bytes from the SerDes, unaligned to the frame and to byte boundaries. Bit 7 is the first bit
       received. There is no valid strobe.
   * - ``tx_w_data``, ``tx_e_data``
     - out
     - 8
     - ``tx_clk``
     - Scrambled STM-N bytes, bit 7 first. Both ports carry the same AU-4 payload. Their SOH differs only
       where a port's own status does (K2 MS-RDI, M1, B1, B2).
   * - ``trib_in_slot``
     - in
     - ``E1_W``
     - ``tx_clk``
     - Slot visited in this cycle, which is E1 s in a group in E1 mode. It must advance by one every cycle
       modulo 63 x N.
   * - ``trib_in_valid``
     - in
     - 1
     - ``tx_clk``
     - The visit carries one ingress byte.
   * - ``trib_in_data``
     - in
     - 8
     - ``tx_clk``
     - Ingress byte, bit 7 first in time.
   * - ``trib_in_stamp``
     - in
     - 16
     - ``tx_clk``
     - Arrival instant of the byte's first bit on the tributary time base, or on the group time base of a
       group in E3 or DS3 mode.
   * - ``trib_out_slot``
     - out
     - ``E1_W``
     - ``tx_clk``
     - Slot visited in this cycle, advancing by one every cycle modulo 63 x N. Its value is free for the
       first 64 cycles after the transmit domain leaves reset, in which no byte is issued.
   * - ``trib_out_valid``
     - out
     - 1
     - ``tx_clk``
     - The visit carries one egress byte.
   * - ``trib_out_data``
     - out
     - 8
     - ``tx_clk``
     - Egress byte, bit 7 first in time.
   * - ``trib_out_stamp``
     - out
     - 16
     - ``tx_clk``
     - Departure instant of the byte's first bit on the tributary time base, or on the group time base of
       a group in E3 or DS3 mode.
   * - ``trib_time``
     - out
     - 16
     - ``tx_clk``
     - Current value of the tributary time base.
   * - ``trib_time_e3``, ``trib_time_ds3``
     - out
     - 16
     - ``tx_clk``
     - Current values of the E3 and DS3 group time bases.
   * - ``dccr_w_*``, ``dccm_w_*``, ``dccr_e_*``, ``dccm_e_*``
     - out/in
     - 1 + 8 + 1
     - ``tx_clk``
     - Received DCC bytes (``valid``, ``data`` out, ``ready`` in). DCCR carries D1 to D3 and DCCM carries D4
       to D12 of that line.
   * - ``psel`` ... ``pslverr``
     - in/out
     - APB4
     - ``tx_clk``
     - Host port. ``paddr`` is 16 bits, byte addressed, and ``pwdata``/``prdata`` are 32 bits.
   * - ``irq``
     - out
     - 1
     - ``tx_clk``
     - Level interrupt, the OR of every unmasked event bit. A change of a status level raises an event.

Tributary time base
-------------------

The stamps of an E1 are expressed in sixteenths of a nominal E1 unit interval (UI = 1/2.048 MHz) on one
tributary time base (TTB). The block derives the TTB from ``tx_clk`` exactly. Every cycle a modulo-1215
accumulator adds 2048/N, and the TTB advances by the integer part of the sum divided by 1215 while the
accumulator keeps the remainder. The TTB therefore advances by 2048/(1215 x N) per cycle, exactly 4,096 per
frame, and its 16 bits wrap every 16 frames in both builds. The accumulator and the TTB are zero when the
transmit domain leaves reset, and ``trib_time`` shows the TTB of the current cycle. Every comparison of two
stamps is a difference modulo 2^16.

Tributary ingress
-----------------

The ingress bus visits every slot once every 63 x N cycles, and in a group in E1 mode slot s carries E1 s.
``trib_in_slot`` must step by exactly one each cycle, wrapping from 63 x N - 1 to 0. A visit whose slot does
not follow the previous one is counted, raises the sequence-error event and is ignored together with the next
three visits, and the block resynchronizes on the new value. For 4 x 63 x N cycles after the transmit domain
leaves reset the mapper clears its RAMs and ignores every visit. A visit carries at most one byte. The byte
must be offered at the first visit after its last bit has arrived, and bytes of one E1 are offered in order.
A bit has arrived at the end of its bit period, so a byte stamped s is offered at the first visit after TTB
instant s + 128.

The ingress stamp of a byte is the TTB instant at which its first bit arrived on that E1's own clock. An E1
that runs fast therefore shows stamps advancing by slightly less than 128 per byte. The block uses the stamps
to measure store fill at sub-bit resolution. An E1 that offers no byte for a programmed number of visits is
declared lost, and its C-12 then carries all-ones at the nominal rate. Loss clears after 16 fresh bytes,
and every E1 starts lost when the transmit domain leaves reset.

Tributary egress
----------------

The egress bus visits every slot once every 63 x N cycles, ``trib_out_slot`` stepping by one each cycle, and
in a group in E1 mode slot s carries E1 s. A visit carries at most one byte. The byte's stamp is the TTB
instant at which its first bit must leave, and the byte is issued ahead of that instant by a lead of between
384 and 512 sixteenths of a UI, which is more than one visit period (about 106 sixteenths). Consecutive bytes
of one E1 have stamps about 128 apart. The stamps follow the desynchronizer's own NCO, and their phase obeys
the jitter targets below. While the selected path of an E1 is in defect, and until its store has refilled
after the defect clears, the E1 carries all-ones bytes at the nominal rate.

An upstream AU-4 NDF that moves J1 ends the VC-4 in progress early, and a TU-12 of that VC-4 loses the bytes
that the container would still have carried, possibly including its V1 and V2. The E1 then skips the bits of
the lost bytes once and carries all-ones from the skip until its store has refilled. At no time does it carry
bits of a TU-12 read at an offset other than the one that the upstream pointer words give. Every TU-12
increment and decrement that the G.783 interpreter accepts is followed, whichever frame it falls in after the
NDF, and an adjustment whose V1 or V2 was lost is followed from the first pointer word after the loss.
While the TU-12 cannot be located, its copy shows TU-AIS, which the SNCP selector treats as a signal fail
like any other.

Received DCC
------------

Each DCC output is a byte stream with a ``valid``/``ready`` handshake. A byte is transferred in a cycle in
which both are high. ``valid`` stays high and ``data`` stays stable until the transfer. A byte that finds
the internal FIFO full is dropped and counted, and raises the overflow event. While a receive domain is in
reset, its two DCC outputs show no valid byte and their FIFOs are flushed.

Section and path overhead
-------------------------

Each transmit port sends the K1 and K2 bytes of its ``TX_K`` register as written, with two exceptions. While
the port sends MS-RDI (forced, or automatic while the receiver of the same line has LOS, LOF or MS-AIS),
K2 bits 6 to 8 are 110. While MS-AIS is forced, K2 is all ones like every byte outside the RSOH, so bits 6
to 8 are 111 whatever MS-RDI says. Forced MS-RDI and forced MS-AIS follow the active configuration, which
changes only at a frame start. Automatic MS-RDI is decided at the K2 byte itself, so it appears in the
first K2 sent after the receive defect reaches the transmit domain (a few cycles) and is gone from the
first K2 sent after the defect clears. The written bits return in the first K2 without an override.

The host can read, per line, the accepted K1, all eight bits of the accepted K2, the accepted S1 bits 5 to
8, the accepted 16-byte J0 trace and the E1, F1 and E2 bytes of the last frame received. It can also read
the accepted J1 trace of every VC-4 of both lines and the accepted J2 trace of one VC-12 chosen by
``LO_J2_SEL``. The registers, the order of reads that returns one consistent trace and the acceptance of J1
traces are given in :doc:`units/host`. A K1/K2, S1 or J0 change event is raised after the register update,
so a read made after the event returns the new value. The K1/K2 event is raised by every report that
changes ``RX_K``, including a change of the accepted K2 bits 6 to 8 alone and a change brought by the first
report after a reset of either domain. A receive reset clears the accepted values, so a line whose ``RX_K``
was not zero reads zero from the first report after the reset, and that report raises the event. A report
that the receiver marks as a change of its own accepted values raises the event as well. That adds an
event only in the first report after a transmit reset, which can raise it while ``RX_K`` stays zero. The orderwire event is raised when a frame brings an E1, F1, E2 set that differs from the one held.

The J2 trace is a 16-byte message with a CRC-7 in byte 0, exactly as J0 is. A message whose CRC mismatches
is discarded. It counts as neither a matching nor a mismatching message for TIM, so TIM is judged only on
messages that pass, and it breaks the run of identical messages needed for acceptance.

LOS, LOF and MS-AIS of a line are its server signal fail (SSF). A frame during which SSF is present at any
time has a B2 count of zero. It adds nothing to the B2 error counter or to the M1 that the transmit port of
the same line sends, and it is not part of any B2 excessive or degraded window. While SSF is present, B2
excessive and degraded are clear. The first window after SSF starts with the first frame that is free of
it. B1 errors are counted during MS-AIS as in any other frame. A received K2 code 111 is MS-AIS only from
its acceptance (see the table below), so the frames before it are counted like any other. The rule is the
block's reading of the multiplex section trail termination sink function (MSn_TT_Sk) of ITU-T G.783,
Characteristics of synchronous digital hierarchy (SDH) equipment functional blocks.

Protection
----------

The MSP selector takes SF on a line from LOS, LOF, MS-AIS and B2 excessive, and SD from B2 degraded. It
moves at the first transmit frame start after the defect is declared, so always within one frame. A defect
counts as declared at the following instants on the receive line:

.. list-table::
   :header-rows: 1

   * - Defect
     - Declared
   * - LOS
     - At the bit with which a run of equal bits reaches ``los_bits``
   * - LOF
     - At the end of the ``lof_set``-th frame period of continuous OOF
   * - MS-AIS
     - At the K2 byte of the third consecutive frame whose K2 bits 6 to 8 are 111
   * - B2 excessive
     - At the frame start that ends the window whose sum reaches ``b2_exc_thr``
   * - B2 degraded
     - At the frame start that ends the window whose sum reaches ``b2_deg_thr``

The SNCP selector of an E1 moves at its first evaluation after its hold-off expires, which is within one
visit period of the expiry. The hold-off (``SNCP_HOLDOFF``, 0x01E8) and the two wait-to-restore times
(``MSP_WTR``, 0x01E4, and ``SNCP_WTR``, 0x01EC) are given in frames and follow the rules of
:doc:`units/hopath` and :doc:`units/vc12xc`. A defect that clears before its hold-off expires leaves the
selection where it was. A request that arrives while wait-to-restore runs stops it, and the full
wait-to-restore time starts again once no request is left.

A resume time is counted from the instant the defect is declared, or for a command or the end of
wait-to-restore from the instant the selector moves. From then until the E1 resumes it carries all-ones.
The MSP selector follows ITU-T G.841, Types and characteristics of SDH network protection architectures,
and takes its requests from section defects only. After LOS, LOF or MS-AIS of the working line, the end of
an MSP wait-to-restore can therefore return the selector before that line's AU-4 has left AU-AIS and its
TU-12 pointers have been taken. The 8-frame bound holds there only when ``wtr_frames`` is 24 or more. With a
shorter wait-to-restore the E1s resume once the line's pointers have recovered.

Every MSP switch is a hit, whatever moved the selector (forced or manual command, SD, SF or the end of
wait-to-restore). The VC-4s that it moves are the drop copy slots whose source is the MSP-selected line,
and the rule below applies to every E1 whose selected SNCP copy is dropped from one of them. A change of a
drop copy slot's source to a line VC-4 by a new slot map is a hit in the same way. The slot map left by a
transmit reset counts as a new slot map, so ``TBL_LO_STS`` word 0 bit 15 (and ``TBL_VC3_STS`` word 0 bit 16)
can show a hit for up to 5 frames after the reset.

* The E1 sends bits of the old line, in order, in no byte issued later than 3 x 63 x N cycles after the
  selector moves.
* From then until it resumes, every byte it issues is all-ones.
* It resumes within 8 frames with bits of the new line, in order. No bit that the old line delivered
  before the switch is sent after the all-ones, and the first bit sent after them comes later in the E1's
  source than the last bit sent before them, so a bit is skipped but never repeated.

The hit lasts 5 frames from the first byte of the moved VC-4 after the switch, which
the low-order lanes report to the SNCP selector as TU-AIS on all its positions. The desynchronizer counts
every byte written before the end of the hit as sent and restarts from the bytes written after it. The third
point therefore holds while the new line's copy of the E1 lags the old one by less than 1,280 UI (5 frames).
A larger lag repeats its excess once. An SNCP selector whose hold-off is shorter than the hit sees it as SF
on that copy and can move to its other copy.

A switch is a local event and no defect of the path, so the hit is kept from the far end and from the
host's view of the path:

* the V5 RDI that the mapper sends for an E1 is never set by the hit;
* ``TBL_LO_STS`` word 0 bit 7 (TU-AIS) is not set by the hit, and bit 15 (MSP hit) is set on every
  position of the moved VC-4 for exactly as long as the hit lasts;
* the hit sets neither ``GLOBAL_EVT`` bit 11 nor bit 12 (low-order lane A or B status change) and raises
  no interrupt, and neither does bit 15 when it changes.

Each position of the moved VC-4 also waits after the switch, while it has no pointer from the new line
yet, or has taken one and waits for its next V5. The selector sees that wait as TU-AIS, and the far end and
the host do not, whether or not the hit has ended. The same wait after a loss of the multiframe phase, or
after a drop copy slot's source changes to a VC-4 that is not a line's, is still shown as TU-AIS
everywhere.

A defect of the path during or after the hit is reported as at any other time. RDI is sent for a position
while its word 0 shows TU-AIS (bit 7), TU-LOP (bit 6), UNEQ (bit 5) or TIM (bit 4), and bit 7 is set while
the dropped VC-4 is in AU-AIS or AU-LOP or is squelched by its HO path monitor, or while the position's
interpreter is in its TU-AIS state. Around a switch that state is entered and left as follows:

* It is entered at the first byte of the position after the switch when the new line's latest pointer
  words on it are three or more consecutive AIS indications (V1 = V2 = 0xFF), with no AU-AIS, AU-LOP,
  HO squelch or loss of the multiframe phase on that VC-4 of the new line since the first of them.
* Otherwise it is entered at the V2 that completes three consecutive AIS indications, counted over the
  pointer words that the lane receives for the position. These are the old line's words up to the switch
  and the new line's after it. A V1 before the switch never pairs with a V2 after it, and that pair
  neither counts nor breaks a run. A pointer that the position takes from the new line at the switch
  starts every run afresh. An upstream TU-AIS that starts during the hit is therefore declared at its
  third AIS indication, as without a switch.
* A position that takes a pointer from the new line at the switch leaves the state at its first byte after
  the switch. One that takes none (the new line's tracker holds no pointer, for example in the first three
  multiframes after the line recovered) keeps the state it had until the new line's pointers end it with
  an NDF, a valid normal pointer as the first pointer word after the switch, or three equal pointers.
* Slot AIS on a byte of the position, or a slot AIS episode since its last byte, puts it into the state
  as at any other time. Away from a source change the state is left only by an NDF or three equal
  pointers.

TU-LOP is declared at the eighth consecutive invalid pointer, counted over the same pointer words and
restarted in the same way, and a TU-LOP from before the switch lasts until the new line's pointers end it, as
TU-AIS does. UNEQ and TIM keep their accepted values across the switch and are judged on the new line's V5 and
J2 bytes with the usual filters. The hit hides neither, and they are hidden only while bit 7 or bit 6 is set.

An SNCP switch between two copies whose delays differ makes the E1 skip or repeat that differential delay
once, and the bits on either side of the switch are each in order.

An SNCP hand-over changes the TU-12 pointer that the desynchronizer follows, so it counts as pointer
activity for the jitter target. Across a hand-over the egress phase moves only in steps of at most 1/8 UI
and by at most 8 UI in all, which is one TU-12 justification step. From 64 frames after the switch it is
again within 0.25 UI peak-to-peak over any 32 frames. These limits hold whichever copy is at the peak of
its fill ripple when the switch is made.

Concatenated AU-4s
------------------

In the large build a line can carry AU-4-4c and AU-4-16c groups. The block recognizes a group from the
received pointers alone. A slot whose H1 and H2 carry the concatenation indication (0x93, 0xFF) is a member
of a group, and the group's leader is the slot that carries the pointer, as given in :doc:`units/hopp`. With
the byte interleaving of G.707, member i (0 to 3) of the AU-4-4c in AUG-4 a (0 to 3) is slot a + 4i, and
member i (0 to 15) of an AU-4-16c is slot i. A group is handled as one path. Its pointer is interpreted and
regenerated once, its B3 is checked over the whole VC-4-Xc, and its pointer event and B3 counts and its path
status are reported on the leader only. Every member of a group sent on a transmit port carries the
concatenation indication in its H1 and H2.

Pointer increments and decrements of a group are carried without loss. An NDF on a received group is a
discontinuity. The transmit side sends its own NDF in the frame after the new J1 has entered its store, so
the VC-4-Xc that begins at the NDF can be lost, one VC-4-Xc can carry bytes of two, and every later VC-4-Xc
is carried byte-exact. When a group forms or its membership changes, its leader restarts and the group
comes back with an NDF.

Groups can form, change and dissolve at any time on the line, so a slot map of the VC-4 cross-connect is
never refused because of them. A group of one source (west, east or the MSP-selected line) is carried by an
output when the output takes the whole group in order onto the same grid:

* an AU-4-4c in source AUG-4 a is carried to output AUG-4 b when output slot b + 4i takes source slot
  a + 4i for every i from 0 to 3 (a and b may differ);
* an AU-4-16c is carried only when output slot i takes source slot i for every i from 0 to 15.

Every output slot that takes a member (leader included) of a group that is not carried in this way sends
AU-AIS, on the transmit output and on both drop copies alike. A map that carries a group whole can also send
one of its members to another output slot, and that slot sends AU-AIS. The configuration write is accepted in
every case.

The AU-AIS covers every byte of the group from the first one the block sends. The pointer processor of the
line marks each byte it passes on with the group that the slot belongs to, and the cross-connect replaces
each marked byte on an output slot that does not carry the group. No frame of a group therefore leaves on such
a slot, including the frame in which the group leaves AU-AIS, whether it forms from AU-AIS, from LOP or from
single AU-4s. While a group forms, its members and its leader send AU-AIS on every output, from the frame
whose H1 and H2 first carry the concatenation indication on a member until the pointer interpreter has
accepted every member that carries it, as given in :doc:`units/hopp`. A slot that carried a single AU-4
before therefore stops at that H1, and so does the AU-4 of the slot that will lead it. Only the bytes ahead
of that H1 (rows 0 to 2 of the frame) still leave as the last bytes of the old VC-4, because nothing marks
them as part of a group before the pointer arrives.

.. list-table:: Examples at N = 16, source AU-4-4c in AUG-4 1 (slots 1, 5, 9, 13)
   :header-rows: 1

   * - Output slots
     - Source slots
     - Result
   * - 1, 5, 9, 13
     - 1, 5, 9, 13
     - Carried
   * - 3, 7, 11, 15
     - 1, 5, 9, 13
     - Carried, moved to AUG-4 3
   * - 1, 5, 9, 13
     - 5, 1, 9, 13
     - AU-AIS on all four
   * - 3, 7, 11
     - 1, 5, 9
     - AU-AIS on all three
   * - 4, 8, 12, 0
     - 1, 5, 9, 13
     - AU-AIS on all four, because member 0 lands on slot 4, which is not the first slot of an AUG-4

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset alone
     - Effect
   * - ``rx_w_rst_n`` or ``rx_e_rst_n``
     - That line's framer, receive SOH and pointer interpreter return to their reset state. The transmit
       domain sees the line exactly as a line with LOS, so MS-RDI, AU-AIS on every slot sourced from it and
       MSP SF follow. Its elastic store slots are re-centred by the read side when writes resume, and its DCC
       outputs show no valid byte. When the domain leaves reset it loads the configuration snapshot that the
       transmit domain currently holds. A transmit reset that asserts three or more receive cycles before this
       load is applied delays it until the transmit reset has ended, and the domain then loads the reset
       configuration. One that asserts later leaves the snapshot from before it, as a transmit reset alone
       does.
   * - ``tx_rst_n``
     - Everything on ``tx_clk`` returns to its reset state, including all configuration and tables. The
       transmit lines restart at row 0, column 0. ``pready`` stays low, the DCC outputs show no valid byte
       and tributary ingress visits are ignored while the logic is in reset. The receive domains keep their
       last configuration, ignore the commit toggle while the transmit reset is asserted, and take the reset
       configuration on the first commit after it.

No port accepts a transfer while the logic behind it is in reset. The first APB access may start in the
first cycle after ``tx_rst_n`` rises and completes once the synchronized reset has released.

A reset clears asynchronously only the flops of its own domain. It reaches the other domains as a level
synchronized to their clocks, which first masks the outputs that cross and then clears them at clock edges.
The margins below hold because the three clocks have the same nominal frequency. They also hold for clocks
that are up to 2:1 apart.

On a receive reset the transmit side of that line sees the following. Edges are counted from the first
``tx_clk`` edge after the receive reset asserts.

* The DCC ``valid`` outputs fall without a transfer at edge 2 or 3, so they are low when sampled at
  edge 4 and later. Until they fall, ``data`` holds, and a transfer at edges 1 to 3 is an ordinary
  transfer. Every byte still held after that is discarded, and no overflow pulse is produced.
* A frame report that reaches the transmit side before the outputs fall is delivered once. One that does
  not is discarded, which can only happen to the report of a frame that ended within four ``tx_clk``
  cycles before the reset. No report is delivered twice, and the frame in which the reset asserts gives
  no report.
* LOS is seen at the same edges, so MS-RDI, AU-AIS and MSP SF follow as for a line with LOS. It stays
  set until at least two ``tx_clk`` edges after the synchronized receive reset has released, also while a
  stopped receive clock holds the domain in reset.
* The DCC outputs and the report strobe stay low until two ``tx_clk`` edges after the synchronized receive
  reset has released. Bytes and reports then come only from frames received after the reset.

On a transmit reset the DCC and report FIFOs discard what they hold. A byte or report written in the
receive cycle before the transmit reset asserts, or before the receive domain has seen it (at most three
cycles), can instead be delivered after the reset. Each receive domain stops writing to the FIFOs until
12 of its own cycles after the transmit reset releases, and the bytes it drops meanwhile are not counted
as overflow. A commit that a receive domain has captured but not yet applied when it sees the
transmit reset is discarded, and the receive configuration stays as it was.

A receive domain whose clock is stopped does not follow commits, and one whose clock stops across a transmit
reset also misses the first commit after it. Once the line's receive clock stopped bit (``LINE_STS`` bit 9)
has cleared, the receive configuration of that line is the active one after the next commit, so software
commits again then. A commit with no change is allowed for this.

Targets
-------

These figures are requirements of the block. The tests that measure them are listed in :doc:`results` with
the figures they measured.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
   * - Framing
     - A clean frame is declared within 4 frames of a clean unaligned stream at any of the 8 bit offsets.
   * - Protection
     - The MSP and SNCP selectors move within 1 frame of the defect being declared, and the protected E1s
       resume error-free within 8 frames.
   * - Pointer leak
     - With the leak at its fastest setting, a single TU-12 pointer adjustment reaches the E1 output as
       phase steps of at most 1/8 UI and is absorbed within 64 frames.
   * - Jitter
     - Without pointer activity, and with tributary offsets up to 50 ppm, output phase stays within 0.25 UI
       peak-to-peak over any 32 frames, from 256 frames after the first egress byte of tributary data that
       follows all-ones.
   * - SNCP hand-over
     - Egress phase steps of at most 1/8 UI and a total movement of at most 8 UI across a hand-over, and
       0.25 UI peak-to-peak over any 32 frames from 64 frames after it.

Registers
---------

The register map, the configuration commit and the indirect table access port are given in
:doc:`units/host`, and the tables of each unit in the unit documents under ``doc/units``.

E3 and DS3 tributaries
----------------------

Each group of 21 consecutive bus slots can carry one E3 (34,368 kbit/s) or one DS3 (44,736 kbit/s) in place of
its 21 E1s. The tributary is mapped asynchronously into a C-3 and carried as a VC-3 in a TU-3, which fills one
TUG-3 of a VC-4, as given in ITU-T G.707, Network node interface for the synchronous digital hierarchy (SDH).
The add side builds the TU-3 into a TUG-3 of an add VC-4. Each drop copy interprets the TU-3 pointer, monitors
the VC-3 path and destuffs the C-3, and the group's SNCP selector chooses copy A or copy B as it does for an
E1.

A block whose groups are all in E1 mode and whose TUG-3s are all structured as TUG-2s, which is its state
after a transmit reset, behaves as the sections above give. The only addition it shows is the pair of outputs
``trib_time_e3`` and ``trib_time_ds3``, which run in all modes.

Tributary groups
~~~~~~~~~~~~~~~~

Group g (0 to 3 x N - 1) is bus slots 21g to 21g + 20 on both halves of the tributary bus. Each group is in
one of three modes: ``TRIB_E1`` (21 E1s, as in release 1.0), ``TRIB_E3`` or ``TRIB_DS3``. In E3 or DS3 mode
the group's 21 visits of a rotation carry one byte stream of the tributary, at most one byte per visit, with
the bytes in order. The E1s of those slots then carry no traffic, although their table entries stay as written
(see Group configuration).

A pass of a group is a run of consecutive cycles in which the bus visits that group. On a clean bus a pass is
the group's 21 visits of one rotation. A group takes its mode and its group table entry at the first visit of
a pass and keeps them to the end of the pass. A commit that changes them applies from the first pass that
begins in or after the transmit frame start cycle at which the commit takes effect. That frame start is the
cycle in which ``trib_time`` changes to a multiple of 4,096. The pass in progress at the frame start finishes in the old
mode. Because 2,430 x N is not a multiple of 21, a frame start falls inside a pass of some group in at least
six frames out of seven.

On the ingress bus, passes follow the block's visit count, not ``trib_in_slot``. The visit count of a cycle is
the slot that the sequence rule expects in it, one more (modulo 63 x N) than the slot of the previous cycle,
whether that visit was ignored or not. A cycle with a sequence break therefore still belongs to the group of
the expected slot, and the cycle after it to the group of the new sequence, which starts a new pass if it is
another group. The sequence rule of Tributary ingress applies to the visits of all modes, and an ignored visit
delivers no byte to any group. A break thus costs a group only the bytes offered on its ignored visits, and it
cannot carry a byte or a mode from one group into another.

The egress bus has no breaks. The block evaluates each egress visit 21 cycles before it appears on
``trib_out_slot``, and on that bus a commit applies from the first pass whose first visit appears 22 or more
cycles after the frame start.

Group time bases
~~~~~~~~~~~~~~~~

The stamps of a group in E3 or DS3 mode are in sixteenths of the tributary's nominal UI (1/34.368 MHz or
1/44.736 MHz), on the group time base of its rate. The block derives both time bases from ``tx_clk`` exactly.
In each cycle a modulo-405 accumulator adds 11,456/N (E3) or 14,912/N (DS3), which are integers in both
builds, and the time base advances by the integer part of the sum divided by 405 while the accumulator keeps
the remainder. Both accumulators and both time bases are zero in the first cycle after the transmit domain
leaves reset. Counting that cycle as cycle 0, in cycle n ::

   trib_time_e3  = floor(11,456 n / (405 N)) mod 2^16
   trib_time_ds3 = floor(14,912 n / (405 N)) mod 2^16

and each output shows the value of the current cycle. A stamp is the same expression with n replaced by the
real-valued instant, in cycles, of the event that it marks.

.. list-table:: Group time bases
   :header-rows: 1

   * - Quantity
     - E3
     - DS3
   * - Accumulator step at N = 1 and N = 16
     - 11,456 and 716
     - 14,912 and 932
   * - Advance per frame
     - 68,736 (4,296 UI)
     - 89,472 (5,592 UI)
   * - Advance per rotation of 63 x N cycles
     - 1,782 or 1,783 (about 111.4 UI)
     - 2,319 or 2,320 (about 145.0 UI)
   * - Wrap of the 16 bits
     - after 0.953 frame
     - after 0.732 frame

The accumulators are zero at each frame start. Unlike the TTB, the time bases do not wrap on frame boundaries,
and all comparisons of group stamps in this section are differences modulo 2^16 read as signed numbers.

Group ingress
~~~~~~~~~~~~~

A visit of a group in E3 or DS3 mode carries at most one byte of the tributary, bit 7 first in time.
``trib_in_stamp`` is the group time base instant at which the byte's first bit arrived on the tributary's own
clock. A source that runs fast therefore shows stamps advancing by slightly less than 128 per byte. Bytes must
be offered in order. A byte may be offered at any visit of its group that comes after its last bit has
arrived, up to the last visit of the group's first pass that begins after that arrival. A pass offers 21
visits against about 14 (E3) or 18 (DS3) bytes arriving per rotation, so a source can always keep to this
rule, and which of the allowed visits it uses is free.

A group that offers no byte in ``mapper.loss_visits`` consecutive passes is declared lost, and a setting of 0
declares loss at each pass without a byte. Its C-3 then carries all-ones at the nominal rate (see Add path).
Loss clears once 48 bytes have arrived after it was declared, or after the group entered E3 or DS3 mode, which
is enough for the store to be re-centred on those bytes alone (see :doc:`units/mapper`). A group starts lost
when the transmit domain leaves reset and whenever it enters E3 or DS3 mode, from E1 mode or from the other
rate.

Group egress
~~~~~~~~~~~~

A visit of a group in E3 or DS3 mode carries at most one byte, bit 7 first in time, and ``trib_out_stamp`` is
the group time base instant at which the byte's first bit must leave. Let t0 be the value of the group's time
base (``trib_time_e3`` or ``trib_time_ds3``) in the cycle in which the first visit of a pass appears on
``trib_out_slot``. The pass issues each byte that has not been issued before and whose stamp s is less than
4,096 (``GROUP_EGRESS_LEAD``) ahead of t0, one byte per visit in stamp order, from the first visit of the pass
on. With R the advance of the time base since the previous pass of the group (1,782 or 1,783 for an E3,
2,319 or 2,320 for a DS3), each issued byte, including the first one of a path, satisfies ::

   4,096 - R <= (trib_out_stamp - t0) mod 2^16 < 4,096

Consecutive bytes have stamps about 128 apart. A pass therefore issues about 14 (E3) or 18 (DS3) bytes and at
most 21. The stamps follow the group's NCO, whose loop has the structure of the E1 loop. Its constants, the
settings that each rate takes, the centre fill of the store and the start of a path are given in
:doc:`units/desync`.

While the selected copy of the group is in defect, and until its store holds the centre fill of bytes written
since the defect cleared, the group issues all-ones bytes whose stamps advance by exactly 128, which is the
nominal rate. A store that runs out of bytes or overflows is a slip. The slip is counted, the store is
re-centred forward, and no byte is issued twice.

TUG-3 structure
~~~~~~~~~~~~~~~

A TUG-3 is numbered t = 3 x slot + k, where k (0 to 2) is its TUG-3 number within the VC-4 of that slot. The
add VC-4s and each drop copy (A and B) have a structure per TUG-3, which is either seven TUG-2s
(``TUG3_TUG2``, laid out as in release 1.0) or one TU-3 (``TUG3_TU3``). VC-4 column c (0 is the POH) belongs,
for c from 3 up, to TUG-3 k = (c - 3) mod 3 as its column j = (c - 3) div 3, from 0 to 85. In a
TU-3-structured TUG-3, column 0 holds H1, H2 and H3 in rows 0 to 2 and fixed stuff in rows 3 to 8, and columns
1 to 85 hold the 765 bytes of the TU-3.

Pointer offsets count along the rows from the byte after H3. The byte in row r and TUG-3 column j (1 to 85)
has offset ::

   o = 85 x ((r + 7) mod 9) + j - 1

so offset 0 is row 2, column 1 and offset 764 is row 1, column 85. The VC-3 byte at offset o under pointer p
has index i = (o - p) mod 765 and lies in VC-3 row i div 85, column i mod 85, where column 0 is the POH. H3 is
the negative justification opportunity and the byte at offset 0 of the same frame the positive one.

Add path
~~~~~~~~

Each add TU-3 carries the fixed pointer 595. It puts J1 in row 0, TUG-3 column 1. VC-3 row r, column i is
therefore frame row r, TUG-3 column i + 1, and each VC-3 lies within one transmit frame. H1 is 0x6A, H2 is
0x53 (NDF 0110, SS 10, pointer 595) and H3 is 0x00. H1 is 0x9A (NDF 1001) in the frame in which the TU-3
appears or becomes equipped. The pointer does not move, and the byte at offset 0 always carries VC-3 data.
Column 0 rows 3 to 8 are 0x00.

A TU-3 appears when its add TUG-3 becomes TU-3-structured. It is equipped while an enabled add address of a
group in E3 or DS3 mode names it. It becomes equipped in a frame in which it is equipped and was, in the frame
before, unequipped or equipped by another group or at the other rate. An unequipped TU-3 carries the same
pointer and an unequipped VC-3, whose bytes are all 0x00, J1 and C2 included, except B3. A TU-3 that stops
being equipped sends no NDF.

.. list-table:: VC-3 path overhead sent
   :header-rows: 1

   * - Byte
     - Value
   * - J1
     - Byte f mod 16 of the group's transmit trace in ``TBL_VC3_J1_TX``, or f mod 64 while
       ``vc3.j1_len64`` is set, where f is the transmit frame count. The trace is sent as written, and the
       host supplies the marker and the CRC-7 of a 16-byte trace.
   * - B3
     - BIP-8 over the 765 bytes of the previous VC-3 as sent, POH included. 0x00 in the frame in which the
       TU-3 appears.
   * - C2
     - 0x04, asynchronous mapping into the C-3
   * - G1
     - REI in bits 1 to 4, RDI in bit 5, bits 6 to 8 zero
   * - F2, H4, F3, K3, N1
     - 0x00

The C-3 follows the asynchronous mappings of ITU-T G.707, Network node interface for the synchronous digital
hierarchy (SDH), sections Asynchronous mapping of 34 368 kbit/s and Asynchronous mapping of 44 736 kbit/s. An
E3 C-3 has three subframes of three rows, each with two justification opportunities (S1 and S2) and five
control bits for each. A DS3 C-3 has nine subframes of one row, each with one opportunity (S) and five control
bits. All five control bits of an opportunity are sent equal, ones when the opportunity carries no data. The
fixed stuff bits and the DS3 O bits are sent as 0. The builder decides each opportunity from the fill of the
group's store, measured at sub-bit resolution from the write count and the last stamp, as for an E1. The
decision rule and the centre fill are given in :doc:`units/mapper`.

The nominal rate has S1 as justification and S2 as data in each E3 subframe, which gives 4,296 bits per C-3,
and S as data in rows 2, 5 and 8 of a DS3 C-3 and as justification in the others, which gives 5,592 bits.
While the group is lost, all data bits are 1 and the opportunities follow the nominal rate. The ones start at
a subframe boundary after the loss is declared and end at the start of the first VC-3 built after the loss has
cleared, where the store is re-centred on fresh bytes. A newly equipped TU-3 also starts with a re-centred
store. A group enters a new mode at its first pass after the commit, so the VC-3 of the frame in which a TU-3
becomes equipped or changes rate always carries all-ones, and the ones end only after the group has cleared
loss in its new mode. An overflow of the store skips bits forward, and an empty store sends ones without moving the read
position, so no bit is sent twice. Each of them is a slip.

G1 of the group's add VC-3 reports the drop TUG-3 that the group's SNCP selector selects, and this source is
the selection in force at the transmit frame start of the frame that carries the G1. RDI is set while the
selected TU-3 shows TU-3 AIS, TU-3 LOP, UNEQ or TIM in the host view (see Drop path). REI is drawn from a
pending count. The G1 of frame f + 1 adds to it the B3 errors that the source's monitor counted in frame f of
the drop copy stream (see the B3 check under Drop path), sends the smaller of the count and 8, and subtracts
what it sent. When the source differs from that of the previous G1, or the TU-3 has just become equipped, the
pending count is cleared and REI is 0, so that a switch does not show as errors. A selected copy whose drop
address is disabled is no source, and G1 then carries REI 0 and RDI 0.

An enabled add position of an E1 whose group is in E3 or DS3 mode carries an all-ones VC-12 at the nominal
rate, as for ingress loss, with REI, RDI and RFI at 0 in its V5.

Drop path
~~~~~~~~~

Each low-order lane handles each TUG-3 that is TU-3-structured on its copy, up to 3 x N of them, with a TU-3
pointer interpreter, a VC-3 path monitor and a C-3 destuffer that writes a store of that lane and TUG-3. Bytes
are located by their VC-4 column and row labels, as TU-12 bytes are. A TU-3 does not use the H4 multiframe,
and LOM, an H4 sequence error or a lost multiframe phase of the carrying VC-4 does not affect it.

The interpreter is the AU-4 interpreter of :doc:`units/hopp` with the pointer range 0 to 764, one byte per
pointer unit and no concatenation event. It follows the pointer interpreter of ITU-T G.783, Characteristics of
synchronous digital hierarchy (SDH) equipment functional blocks, with the single LOP run of the AU-4
interpreter. The pointer word is H1 of row 0 and H2 of row 1 of one VC-4 frame, and it is evaluated at H2. An
H2 whose H1 was not received is not evaluated. The NDF field is enabled when it is 1001 or one bit from it and
normal when it is 0110 or one bit from it, the SS bits are not checked, and an I or D majority is three of the
five bits inverted against the active pointer.

.. list-table:: TU-3 pointer events, in priority order
   :header-rows: 1

   * - Event
     - Condition
   * - AIS
     - H1 = H2 = 0xFF
   * - Normal
     - NORM, NDF normal, value equal to the active pointer
   * - Increment
     - NORM, NDF normal, I majority inverted and D majority not
   * - Decrement
     - NORM, NDF normal, D majority inverted and I majority not
   * - NDF
     - NDF enabled, value 0 to 764
   * - New pointer
     - NDF normal, value 0 to 764
   * - Invalid
     - Anything else

.. list-table:: TU-3 interpreter transitions
   :header-rows: 1

   * - State
     - Event
     - Action
   * - NORM
     - Increment, decrement
     - Pointer +1 or -1 modulo 765, with the justification in this frame
   * - NORM
     - NDF
     - Pointer taken at once
   * - NORM
     - 3 equal new pointers
     - Pointer taken at the third
   * - NORM
     - 8 frames in a row that are neither normal nor AIS
     - LOP, and the 8th frame takes no pointer
   * - NORM, LOP
     - 3 AIS
     - AIS
   * - AIS
     - NDF
     - NORM at that pointer
   * - AIS, LOP
     - 3 equal new pointers
     - NORM at that pointer
   * - AIS
     - 8 invalid
     - LOP

Any other event leaves the state as it is, and runs count consecutive frames as in the AU-4 interpreter. An
increment or decrement is accepted in any frame, including the frame after an NDF. On an increment the byte
at offset 0 of that frame carries no data, and on a decrement H3 carries the VC-3 byte ahead of offset 0. A
new pointer applies from offset 0 of the frame that carried it.

Slot AIS puts all TU-3s of the slot into AIS at once, and leaving AIS then takes an NDF or three equal new
pointers. It is AU-AIS or AU-LOP of the carrying VC-4, or one of the HO consequent actions that concern a TU-3:
TIM while ``ho.tim_en`` and ``ho.ais_on_tim`` are set, UNEQ while ``ho.ais_on_uneq`` is set, and PLM. LOM is a
consequent action for the TU-12s of the VC-4 only, so a TU-3 carries on through LOM whatever other defect its
VC-4 shows without the AIS enable of that defect. When the
drop copy slot's source changes (an MSP switch or a new slot map) and when a TUG-3 becomes TU-3-structured,
the interpreter arms fast acquisition. The first pointer word after that whose NDF is enabled or normal and
whose value is 0 to 764 puts it into NORM at that pointer from any state, as an NDF does, and any other word
disarms it. While armed, the TU-3 shows TU-3 AIS to the selector. Only a change of the copy's slot source to
a line VC-4 hides the armed state from the host, as for a TU-12 in the same wait. A structure change alone
shows TU-3 AIS to the host while armed.

An upstream AU-4 NDF that moves J1 ends the VC-4 in progress early, and its TU-3s lose the bytes that it would
still have carried, possibly including H1 or H2. The group then skips the bits of the lost bytes once and
carries all-ones from the skip until its store has refilled. At no time does it carry bits of a VC-3 read at
an offset other than the one that the pointer words give.

.. list-table:: VC-3 path monitor
   :header-rows: 1

   * - Check
     - Rule
   * - B3
     - BIP-8 over the 765 bytes from one J1 to the byte before the next (H3 of a decrement included, the
       offset-0 byte of an increment excluded), compared with the B3 byte of the next VC-3. The number of
       differing bits is counted only when the previous VC-3 and all bytes up to this B3 arrived without a
       break, in NORM and without an NDF. The errors belong to the frame of the drop copy stream in which the
       B3 byte arrives.
   * - REI, RDI
     - G1 REI values 0 to 8 are counted and 9 to 15 count as 0. G1 bit 5 (RDI) changes state after 5
       consecutive frames that carry the other value.
   * - C2, UNEQ, PLM
     - C2 is accepted after 5 consecutive equal frames. UNEQ is an accepted 0x00. PLM is an accepted value
       that is neither 0x00, 0x01 nor 0x04.
   * - J1, TIM
     - As the VC-4 J1 monitor of :doc:`units/hopath`, with 16 or 64 bytes per ``vc3.j1_len64`` and the
       expected trace of the lane and TUG-3 in ``TBL_VC3_J1_EXP``. TIM is reported while ``lo.tim_en`` is
       set. A trace is accepted after three identical periods, as the host accepts a VC-4 J1.
   * - B3 excessive, degraded
     - B3 errors are summed, saturating at 255, over blocks of 128 frames that begin at transmit frame counts
       that are multiples of 128. At the end of a block, excessive is set if the sum is at least
       ``lo.exc_thr`` and cleared otherwise, and degraded likewise with ``lo.deg_thr``. A threshold of 0
       disables that defect.

UNEQ, TIM, PLM and received RDI are reported only while the interpreter is in NORM and are hidden while TU-3
AIS or TU-3 LOP is shown. Accepted values are kept through AIS and LOP. Note that C2 is 0x04 for both rates,
so a far end that maps the other rate raises no PLM, and the group then carries whatever bits the destuffer
finds.

A TU-3 in AIS or LOP delivers no VC-3 bytes to the destuffer, and neither does one with TIM while
``lo.ais_on_tim`` is set or with UNEQ while ``lo.ais_on_uneq`` is set. The destuffer takes each opportunity by
a majority of its five control bits and appends the tributary bits to the store in order. It runs at the rate
of the groups in E3 or DS3 mode whose enabled drop addresses name the TUG-3 (see Group configuration), and a
TUG-3 that no such group names is not destuffed. The destuffer restarts at any break in the VC-3 byte
sequence, and the group carries all-ones from the break until its store has refilled. Two groups that drop one
TUG-3 read the same store.

Each TU-3 adjustment that the interpreter accepts is credited to the loop of each group that reads the TUG-3,
with its mean phase effect on the tributary's data bits (5.30 to 5.75 UI for an E3, 6.90 to 7.35 UI for a
DS3). The effect depends on where the data bits fall next to TUG-3 column 0 and next to the section overhead,
at the AU-4 pointer that the drop copy carries. That pointer is the block's own pointer generator's, which
moves away from any starting value whenever the line is off ``tx_clk``. An AU-4 adjustment of the carrying
VC-4, made by the generator, moves each TUG-3 of that VC-4 by one byte slot (5.30 to 5.57 E3 UI, 6.90 to
7.17 DS3 UI) and is credited in the same way, and a TU-3 and an AU-4 adjustment in one frame are credited
together. The leak returns each credited amount in steps of 1/16 UI, so an AU-4 adjustment reaches the output
like a TU-3 adjustment. The part of a credit that the leak leaves behind is less than 1/16 UI. The credits
are given in :doc:`units/desync`.

Group protection
~~~~~~~~~~~~~~~~

Each group in E3 or DS3 mode has an SNCP selector with the request priority, hold-off, wait-to-restore,
commands and settings of an E1 selector (see :doc:`units/vc12xc`). Per copy, SF is a disabled drop address,
TU-3 AIS, TU-3 LOP, UNEQ, PLM, or TIM while ``sncp.tim_sf`` is set, and SD is B3 excessive while
``sncp.sd_enable`` is set. Slot AIS arrives as TU-3 AIS. PLM is a signal fail for the reason it is one for an
E1. The selector is evaluated once per pass, ahead of the first egress visit of the pass, and its selection
holds for the whole pass. It moves at its first evaluation after its hold-off expires, which is within one
rotation of the expiry. While the group is in E3 or DS3 mode, entry 21g of ``TBL_SNCP_CMD`` belongs to the
group: a write sets the group's command and a read returns the group selector's view. A command written there
is kept across a mode change and applies to whichever selector the slot has next. Each switch pulses the SNCP
switch event and counter.

A hand-over between the copies follows the rule of an E1. The egress reads the other copy's store at the same
corrected fill when that copy holds at least the centre fill of bytes written since its last defect, and
otherwise carries all-ones until it does. The group has one discontinuity, equal to the differential delay of
the two copies. A hand-over counts as pointer activity for the jitter target.

MSP carries VC-3s as any VC-4 content. The hit rule of Protection applies to each group whose selected copy's
drop TUG-3 lies in a moved VC-4, with bytes of the tributary in place of E1 bits:

* the group sends bytes of the old line, in order, in no byte issued later than 3 x 63 x N cycles after the
  selector moves;
* from then until it resumes, all bytes it issues are all-ones;
* it resumes within 8 frames with bytes of the new line, in order, and no bit that the old line delivered
  before the switch is sent after the all-ones.

The third point holds while the new line's copy lags the old one by less than the 5 frames of the hit (21,480
E3 UI or 27,960 DS3 UI). The hit reaches the selector as TU-3 AIS on all TU-3s of the moved VC-4 and is kept
from the far end and the host. The G1 RDI of the group is not set by it, the TU-3 AIS bit of ``TBL_VC3_STS``
is not set by it, the MSP hit bit is set for as long as the hit lasts, and it raises no event.

Group configuration
~~~~~~~~~~~~~~~~~~~

A group's mode and addresses are held in the group table, and the structure of each TUG-3 in the TUG-3 table.
Both are two-bank tables of the VC-12 cross-connect, written and read through the indirect table access port
like ``TBL_VC12_XC``. Reads return the shadow bank, and writes wait while a commit is busy. These two tables
and ``TBL_VC12_XC`` take a commit in the same frame, each reader at the frame start of its own stream, and if
a write to any of them is still being applied at a frame start, all three wait for the next one. The add VC-4s
take a commit from the transmit frame that starts at the flip, the drop copies from their first byte of that
frame, and the bus as given in Tributary groups. The table numbers of this section are given in :doc:`units/host`.
``TBL_GROUP`` is indexed by g and ``TBL_TUG3`` by t, and an index at or above 3 x N is refused.

.. list-table:: ``TBL_GROUP`` word
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Mode
   * - 15:8
     - Add address
   * - 23:16
     - Copy A drop address
   * - 31:24
     - Copy B drop address

Each address byte holds the enable in bit 7, the VC-4 slot in bits 5:2 and k in bits 1:0, and its bit 6 is
reserved. ``TBL_TUG3`` holds the add structure in bit 0, the copy A structure in bit 1 and the copy B
structure in bit 2, each 1 for ``TUG3_TU3``. A write with a reserved bit set is refused, as one with a field
out of range is.

.. list-table:: Group table, one entry per group g
   :header-rows: 1

   * - Field
     - Values
     - Reset
   * - Mode
     - ``TRIB_E1`` (0), ``TRIB_E3`` (1), ``TRIB_DS3`` (2)
     - ``TRIB_E1``
   * - Add address
     - Enable, VC-4 slot (0 to N - 1), TUG-3 number k (0 to 2)
     - Disabled, 0, 0
   * - Copy A drop address
     - The same
     - Disabled, 0, 0
   * - Copy B drop address
     - The same
     - Disabled, 0, 0

.. list-table:: TUG-3 table, one entry per TUG-3 t
   :header-rows: 1

   * - Field
     - Values
     - Reset
   * - Add structure
     - ``TUG3_TUG2`` (0), ``TUG3_TU3`` (1)
     - ``TUG3_TUG2``
   * - Copy A structure
     - The same
     - ``TUG3_TUG2``
   * - Copy B structure
     - The same
     - ``TUG3_TUG2``

The configuration field ``vc3.j1_len64`` (bit 0 of the ``VC3`` register at 0x01F4) selects 64-byte VC-3 traces, for sending and for the monitors of both
lanes, and resets to 0.

An enabled address word of ``TBL_VC12_XC`` is an E1 reference to the TUG-3 that holds its position, on the add
side or on its copy. An enabled address of a group entry is a group reference to its TUG-3, whatever the
group's mode. The block counts the E1 references and the group references of each TUG-3, for the add side and
for each copy, in the shadow bank, and each accepted write updates the counts. A write is refused with ``err``
(the ``TBL_CTRL`` error bit, and ``pslverr`` on a following read of ``TBL_RDATA``) in the following cases,
after a single read of the structure or the counts, and a refused write changes neither bank nor any count:

* an E1 address word with its enable set whose TUG-3 is TU-3-structured on that side;
* a group entry with an enabled address whose TUG-3 is TUG-2-structured on that side;
* a group entry whose enabled add address names a TUG-3 that an enabled add address of another group already
  names;
* a group entry in E3 mode with an enabled drop address naming a TUG-3 that an enabled drop address of another
  group in DS3 mode already names on the same copy, or the same with E3 and DS3 exchanged;
* a TUG-3 entry that changes a side to ``TUG3_TU3`` while that side has an E1 reference to the TUG-3, or to
  ``TUG3_TUG2`` while it has a group reference;
* a group or TUG-3 entry with a field out of range (a slot of N or more, k = 3, a mode of 3), also with the
  enable clear.

An entry is accepted or refused as a whole, and rewriting an entry's present values is accepted. The E1 rules
of ``TBL_VC12_XC`` are unchanged, and the E1 entries of a group in E3 or DS3 mode keep their values and their
checks. Because the checks read the shadow bank, which holds all accepted writes, the active tables satisfy
these rules in all frames.

Requests that meet on a resource before one commit are settled as follows:

* The writes are checked in the order in which they are accepted. A TUG-3 can become TU-3-structured only
  after all E1 addresses into it have been disabled or moved, and a group can name it only after that. The
  reverse change needs the group addresses removed first. All accepted writes take effect at the same flip.
* A mode change and address changes of a group are fields of one entry and take effect together. So do a group
  entry and the structure change of its TUG-3 committed with it, and the group's first pass under the new
  entry finds the new structure in place.
* Two groups can name one drop TUG-3 when their rates agree. Both read the same store with separate selectors
  and NCOs, carry the same bits, and report the TUG-3's B3 errors each in its G1.
* A TUG-3 freed by one group and taken by another in the same commit needs the freeing write first.
* An SNCP command on entry 21g and a mode change of group g meet freely. The command takes effect at the next
  evaluation of the selector that the slot then has.

After a transmit reset E1 e is added at position e and dropped from position e of both copies, so E1s 21g to
21g + 20 refer to TUG-3 t = g on all three sides. Group g can then carry an E3 in TUG-3 g after these writes
and one commit: disable the 63 address words of those E1s, set the TUG-3 entry of g to ``TUG3_TU3`` on the
sides needed, and write the group entry with mode ``TRIB_E3`` and the addresses.

A group that enters E3 or DS3 mode starts a new path. Its ingress starts lost, its egress sends all-ones until
its store holds the centre fill, and its selector starts on copy A with no timer running. A change of its drop
addresses restarts its egress in the same way, as for an E1. A group that returns to E1 mode restarts its E1s.
Each E1 starts lost on ingress, begins on egress with a path start (see :doc:`units/desync`), and its selector
starts on copy A with no timer running, with its command kept.

Status, traces and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``TBL_VC3_STS`` is read only and holds two words per lane and TUG-3. A TUG-3 that is TUG-2-structured on that
copy reads as zero. The TU-12 positions of a TU-3-structured TUG-3 read as zero in ``TBL_LO_STS_A`` and
``TBL_LO_STS_B`` and raise no lane change event.

The index of ``TBL_VC3_STS`` is lane x 2^15 + 2t + word. Words 0 and 1 are laid out as follows.

.. list-table:: ``TBL_VC3_STS``
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 0
     - TU-3 AIS (slot AIS and squelch included, the hit excluded)
   * - 0
     - 1 to 7
     - TU-3 LOP, UNEQ, TIM, PLM, B3 excessive, B3 degraded, RDI received
   * - 0
     - 15:8
     - Accepted C2
   * - 0
     - 16
     - MSP hit on the carrying slot
   * - 0
     - 19:18
     - Interpreter state (0 NORM, 1 AIS, 2 LOP)
   * - 0
     - 29:20
     - Active pointer
   * - 1
     - 15:0
     - B3 error count, wrapping and never cleared
   * - 1
     - 31:16
     - Received REI count, wrapping and never cleared

A write and an index whose TUG-3 is at or above 3 x N are refused.

A change of the interpreter state, of bits 0 to 7 or of the accepted C2 in word 0 of any TU-3 of a lane
pulses that lane's VC-3 status change event, one global event bit per lane. A change of the active pointer
alone, as at an increment or a decrement, does not raise the event, and neither does the hit. Nor does a
cause that leaves those fields as they were, such as slot AIS on a TU-3 already in TU-3 AIS or a change of
``tim_en`` without a TIM. The event follows the change within 3 x N + 2 cycles, and a change that is undone
within that time may raise nothing.

.. list-table:: VC-3 trace tables
   :header-rows: 1

   * - Table
     - Index
     - Contents
   * - ``TBL_VC3_J1_TX``
     - 64g + byte
     - Transmit trace, two banks, reset 0x00
   * - ``TBL_VC3_J1_EXP``
     - lane x 2^15 + 64t + byte
     - Expected trace, two banks, reset 0x00
   * - ``TBL_VC3_J1_RX``
     - lane x 2^15 + 64t + byte
     - Accepted trace, read only, with the accepted and 64-byte flags, as ``TBL_J1_RX``

Each trace byte is in bits 7:0 of the word. ``TBL_VC3_J1_RX`` adds the accepted flag in bit 8 and the
64-byte flag in bit 9. An index whose group or TUG-3 is at or above 3 x N is refused, as is a write to
``TBL_VC3_J1_RX``.

A read of byte 0 of ``TBL_VC3_J1_RX`` fixes the trace that later reads of bytes 1 to 63 of the same TU-3
return, until byte 0 of any TU-3 is read again, as for ``TBL_J1_RX``.

While a group is in E3 or DS3 mode, entry 21g of ``TBL_MAPPER`` holds the group's ingress loss and its slip
count modulo 256, written at the first C-3 byte of each VC-3 of the group's add TU-3, and the entries of
its other slots keep their last values. A group without an equipped add TU-3 keeps its last values there.
The loss bit is also set while the group has not yet entered the mode of its TU-3, and the slip count
restarts at 0 when the TU-3 becomes equipped or changes rate. Entry 21g
of ``TBL_DESYNC`` holds the group's ``ais``, ``acq``, ``lane`` and ``avail`` fields with the meaning they have
for an E1, and the period field as given in :doc:`units/desync`. The other entries of the group read as zero.

The counter RAM gains, for each lane and TUG-3, a B3 error counter and a received G1 REI counter, each added
to once per frame, and counters of TU-3 pointer increments, decrements and NDF events. Their numbers follow
those of release 1.0, which keep their values, and are given in :doc:`units/host` with the bits of the VC-3
status change events. Group switches count as SNCP switches, and group slips as mapper or desynchronizer
slips, in the existing counters and events.

The NDF counter counts the accepted pointer words whose NDF is enabled, which are the NDF events of
ITU-T G.783. A fast acquisition at a word with a normal NDF after a structure or source change is not
counted. Each VC-3 count belongs to the frame of the drop copy stream in which its B3 or G1 byte, or the H2
that decided its pointer event, arrives. It is added to the one-second interval of the transmit frame in
which that drop copy frame ends or of the next transmit frame.

Resets of the group paths
~~~~~~~~~~~~~~~~~~~~~~~~~

A transmit reset alone returns all groups to E1 mode, all TUG-3s to TUG-2s on all sides and all group entries
to their reset values, and the block comes out of reset as the release 1.0 block. Both group time bases and
their accumulators are held at zero while the domain is in reset and start from zero, as the TTB does. The
group and TUG-3 tables answer no access until the VC-12 cross-connect has finished its clear, and an access in
the first cycle after the reset completes after the clear.

A receive reset alone makes its line look like a line with LOS. The TU-3s in VC-4s sourced from that line go
to TU-3 AIS at once through slot AIS, which is SF on that copy and sets G1 RDI for each group that selects it.
A group with a healthy other copy moves to it, and one without carries all-ones. When the line returns, each
TU-3 leaves AIS at an NDF or three equal new pointers, and the group resumes once its store holds the centre
fill of bytes written after the defect. No byte written before the reset leaves after it. The group
configuration is held in the transmit domain and is not changed by a receive reset.

E3 and DS3 targets
~~~~~~~~~~~~~~~~~~

These figures are requirements of the block for groups in E3 and DS3 mode. Each is measured in the tributary's
UI. Pointer activity is any TU-3 pointer adjustment or NDF, any AU-4 adjustment of the carrying VC-4 (those
that the block's pointer generator makes for a line offset included), and any SNCP hand-over or MSP switch.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
   * - Bit integrity
     - Every E3 or DS3 bit that enters leaves exactly once and in order while the path is free of defects.
   * - Pointer leak
     - With the leak at its fastest setting, a single TU-3 pointer adjustment reaches the output as phase
       steps of at most 1/8 UI and is absorbed within 64 frames.
   * - Jitter
     - Without pointer activity, and with tributary offsets up to 20 ppm, output phase stays within 0.25 UI
       peak-to-peak over any 32 frames, from 256 frames after the first egress byte of tributary data that
       follows all-ones.
   * - Protection
     - The SNCP selector of a group moves within 1 frame of the defect being declared, and the tributary
       resumes within 8 frames.
   * - BIP and REI counts
     - The B3 and G1 REI counts of each VC-3 match the model frame for frame.
