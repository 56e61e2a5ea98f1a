Receive line units
==================

Each line port has a framer (``cpd_rx_framer``) and a receive section overhead unit (``cpd_rx_soh``) on its
own recovered clock. A clock activity detector (``cpd_clk_activity``) and a line status crossing
(``cpd_line_sts_cdc``) of the line sit in the transmit domain. The framer finds the byte and bit alignment of
the unaligned byte stream, descrambles it and labels every byte with its row and column. The receive SOH unit
checks and extracts the section overhead, passes the stream on to the AU-4 pointer interpreter two cycles
later, and sends a report of every frame and the DCC bytes to the transmit domain. The line status of both
units reaches the transmit domain through the line status crossing. The sources are in ``rtl/rxline``. The J0
trace monitor inside ``cpd_rx_soh`` is ``cpd_trace16`` from ``rtl/common``, which the low-order lanes also use
for the J2 trace that the host reads.

Bit order on ``data_i`` is the line order, first bit in the MSB. The framer looks at the byte stream through
a 16-bit window of the current and previous byte, which gives one candidate byte at each of the 8 bit
offsets.

Ports
-----

.. list-table:: ``cpd_rx_framer`` (receive clock)
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``cfg_i``
     - in
     - ``cpd_cfg_framer_t``: ``oof_bad``, ``if_good``, ``lof_set``, ``lof_clr``, ``los_bits``
   * - ``data_i``
     - in
     - Unaligned line byte, one per cycle
   * - ``beat_o``
     - out
     - ``cpd_rx_beat_t``. ``valid`` while the framer holds an alignment, with ``pos`` of the byte, ``scr``
       as received and ``data`` descrambled
   * - ``los_o``, ``oof_o``, ``lof_o``
     - out
     - Line defects, registered levels

.. list-table:: ``cpd_rx_soh`` (receive clock unless marked tx)
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_i``, ``cfg_line_i``
     - in
     - ``b2_exc_thr``, ``b2_deg_thr``, ``b2_window``, ``j0_tim_en`` and the expected trace ``j0_exp``
   * - ``beat_i``, ``los_i``, ``lof_i``
     - in
     - Framer output, LOS and LOF
   * - ``ptr_inc_i``, ``ptr_dec_i``, ``ptr_ndf_i``
     - in
     - Per-slot pointer event pulses from the AU-4 pointer interpreter
   * - ``beat_o``
     - out
     - ``beat_i`` delayed by exactly 2 cycles
   * - ``sts_o``
     - out
     - ``ms_ais``, ``ms_rdi``, ``b2_exc``, ``b2_deg``, ``j0_tim``. The ``los``, ``oof`` and ``lof`` fields are
       zero and are filled in at the top level
   * - ``rpt_valid_o``, ``rpt_o`` (tx)
     - out
     - One-cycle pulse with the ``cpd_rx_report_t`` of one frame
   * - ``dccr_*``, ``dccm_*`` (tx)
     - out/in
     - ``valid``/``data``/``ready`` byte streams of D1 to D3 and D4 to D12
   * - ``dccr_ovf_o``, ``dccm_ovf_o`` (tx)
     - out
     - One pulse for every DCC byte dropped at a full FIFO

.. list-table:: ``cpd_clk_activity``
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``rx_clk``, ``rx_rst_n``
     - in
     - Receive clock and its synchronized reset
   * - ``clk``, ``rst_n``
     - in
     - Transmit clock and its synchronized reset
   * - ``dead_o``
     - out
     - The receive clock has stopped (tx domain)

.. list-table:: ``cpd_line_sts_cdc``
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``rx_rst_n``
     - in
     - Synchronized receive reset of the line, which asserts with the reset input and releases when the
       receive domain leaves reset
   * - ``rx_sts_i``
     - in
     - ``cpd_line_sts_t`` of the framer and the receive SOH unit (rx domain)
   * - ``clk``, ``rst_n``
     - in
     - Transmit clock and its synchronized reset
   * - ``rx_reset_o``
     - out
     - The receive reset as a level (tx domain)
   * - ``sts_o``
     - out
     - ``rx_sts_i`` in the tx domain, with ``los`` also set while ``rx_reset_o`` is high

Frame alignment
---------------

Hunt
~~~~

The hunt pattern is the last ``HUNT_BYTES`` A1 bytes followed by the first ``HUNT_BYTES`` A2 bytes, where
``HUNT_BYTES`` is min(3N, 8). That is 3 + 3 bytes at STM-1 and 8 + 8 bytes at STM-16. The last byte of the
pattern is row 0, column 3N + ``HUNT_BYTES`` - 1. The pattern is compared at all 8 bit offsets in every
cycle.

Every bit offset has four candidate slots. A candidate holds its frame phase (the cycle of its pattern,
modulo one frame), the number of times its pattern has been seen in a row, and the BIP-8 of the last frame
between two sightings. A sighting at a phase that no candidate of that offset holds takes the lowest free
slot of that offset. A sighting is ignored when all four slots are taken. A candidate is freed as soon as
its pattern is missing one frame later.

A candidate is confirmed when its pattern has been seen ``if_good`` times in a row (at least twice). From
then on the BIP-8 of the bytes between its last two sightings is compared with its B1 byte, descrambled,
in the same frame. Row 0 is unscrambled and its hunted bytes are identical in every frame, so this window
gives the same BIP-8 as the frame before the B1 byte.

A confirmed candidate is declared when either of these holds at its B1 byte:

* the B1 byte matches its BIP-8;
* its pattern has been seen at least 4 times in a row and it is the only candidate at any offset.

A candidate whose B1 byte mismatches stays in its slot and is checked again in the next frame. The second
rule lets a line with bit errors in every frame come up, because such errors spoil B1 almost always. On
declaration all candidates are freed and hunting stops.

The framer declares at the B1 byte, so the first aligned byte on ``beat_o`` is row 1, column 1 of that
frame. The first ``fs`` follows at the next row 0, column 0.

Declaration time
~~~~~~~~~~~~~~~~

On a clean stream the true pattern is first seen within one frame of the start and is declared at the B1
byte of the next frame, so declaration takes at most 2 frames and 1 row. Recurring framing words in the
payload do not delay it while there are at most three of them at the bit offset of the true word, because
the true word always finds a free slot and the false candidates fail B1. A framing word at another bit
offset uses the slots of that offset. On a line with bit errors and no rival candidate, declaration takes at
most 4 frames and 1 row.

The following cases are not resolved:

* A false candidate passes B1 when the payload byte at its B1 position happens to equal its BIP-8. With a
  payload that changes from frame to frame this has a probability of 1/256 per frame and false candidate,
  and with a frozen payload it either always or never happens.
* With a recurring payload framing word and bit errors in every frame, two candidates stay active and fail
  B1, so no frame is declared. If errors also hit the true framing word so that its candidate is freed, the
  payload candidate can be declared by the second rule.
* Four or more recurring payload words at the offset of the true word can fill its slots until one of them
  is freed.

In frame, OOF and LOF
~~~~~~~~~~~~~~~~~~~~~

In frame, the hunt pattern is checked at its expected position once per frame. OOF is declared at the
``oof_bad``-th errored pattern in a row (4 after reset). A pattern is errored when any of its bits differs.
During OOF the alignment is kept and ``beat_o`` stays valid. The framer returns in frame at the
``if_good``-th correct pattern in a row at the kept alignment (2 after reset), or when the hunt, which runs
during OOF, declares a new alignment. A new alignment starts at row 1, column 1 as above. A declaration on
the alignment already held does not interrupt ``beat_o``.

Frame periods are counted on a free-running counter of ``FRAME_CYCLES`` cycles. LOF is declared at the end
of the ``lof_set``-th frame period of continuous OOF and cleared at the end of the ``lof_clr``-th frame
period of continuous in-frame (both 24 after reset). A return to OOF restarts the in-frame count. When LOF
is declared the alignment is dropped, ``beat_o.valid`` goes low, and only a new declaration ends the hunt.
After reset the framer is out of frame with no alignment, and LOF is clear.

LOS
~~~

LOS is declared when a run of equal bits (all zeros or all ones) reaches ``los_bits`` bits (255 after
reset). Runs are counted exactly, across byte boundaries, and any length up to 255 can be set. LOS is
cleared after two frame periods (2 x ``FRAME_CYCLES`` cycles) without such a run. ``los_bits`` = 0
disables LOS. LOS does not act on framing.

Descrambler
~~~~~~~~~~~

``data`` is ``scr`` XORed with the frame-synchronous scrambler sequence (1 + x^6 + x^7, seeded with all ones
at row 0, column 9N). The first 9N bytes of row 0 are passed unchanged.

Receive section overhead
------------------------

Parity
~~~~~~

B1 is the BIP-8 of all bytes of the previous frame as received (``scr``), compared with the descrambled B1
byte. B2 is the BIP-24N of all descrambled bytes of the previous frame except rows 0 to 2 of columns 0 to
9N - 1, compared with the 3N descrambled B2 bytes. B2 byte j covers the columns c with c modulo 3N = j. The
count of a frame is the number of mismatching bits (0 to 8 for B1, 0 to 24N for B2). A check is made only
when the previous frame was received completely, with every byte valid and in sequence, so the first two
reports after a declaration carry zero counts.

M1 is decoded as G.707 specifies for the build. At STM-1 bits 2 to 8 carry 0 to 24, and 25 to 127 read as
0. At STM-16 the whole byte is the count.

B2 excessive and degraded
~~~~~~~~~~~~~~~~~~~~~~~~~

The B2 counts of ``b2_window`` consecutive frames (1 when set to 0) are summed, saturating at 2047. At the end
of each window ``b2_exc`` is set if the sum is at least ``b2_exc_thr`` and cleared otherwise, and ``b2_deg``
likewise with ``b2_deg_thr``. A threshold of 0 holds its flag clear. Windows follow each other without
overlap and count the frame starts on ``beat_i``.

Server signal fail (SSF) is LOS, LOF or the accepted K2 code 111 (MS-AIS). A frame in which SSF is present
in any cycle reports a B2 count of zero. While SSF is present both flags are clear and the window is held at
its start. A frame touched by SSF is not counted in any window, so the first window after SSF begins with the
first frame that is free of it. B1 is checked in every frame.

A received K2 code 111 that is not yet accepted does not stop B2 counting, so an errored K2 costs no B2
count. The first two frames of an MS-AIS episode are therefore counted. The first of them normally shows B2
errors, because its all-ones B2 bytes do not match the parity of the frame before it. The second shows only
line errors, because every B2 byte then covers 801 all-ones bytes, whose parity is all ones.

K1, K2 and S1
~~~~~~~~~~~~~

K1 together with K2 bits 1 to 5 is accepted when the same value has been received in 3 consecutive frames.
K2 bits 6 to 8 are filtered separately with the same rule. MS-AIS is asserted while the accepted code is 111
and MS-RDI while it is 110. S1 bits 5 to 8 are accepted after 8 consecutive equal frames, with
``s1_change`` in the report. The accepted values reset to zero. LOF restarts the repetition counts and
clears MS-AIS and MS-RDI.

``k_change`` is set in every report whose accepted K1 and K2 differ from those of the previous report. A
change of either filter therefore raises it, and so does the clear of the code by LOF. After a receive reset
the previous report counts as all zeros.

E1 and F1 (row 1, columns 3N and 6N) and E2 (row 8, column 6N) are captured descrambled in every frame while
LOF is clear, and the report of the frame carries them with ``ow_valid`` set when all three were captured.

J0
~~

J0 carries a 16-byte trace frame, one byte per frame. The first byte has its MSB set and carries the CRC-7
in bits 2 to 8. The other 15 bytes have their MSB clear. The CRC-7 (x^7 + x^3 + 1) is computed over the
16 bytes with the CRC bits of the first byte set to zero. A trace frame starts at a byte with the MSB set,
and a new marker before the 16th byte restarts it. A frame with a wrong CRC is discarded and breaks the
sequence. A trace is accepted after 3 consecutive identical frames with correct CRC, and ``j0_change`` is set
in the report of the frame in which the accepted trace changes. TIM is asserted when ``j0_tim_en`` is set, a
trace has been accepted, and its 15 characters differ from bytes 1 to 15 of ``j0_exp``. Byte 0 of
``j0_exp`` (bits 7:0) is not compared. LOF restarts the trace frame and the repetition count but keeps the
accepted trace, which every report carries.

Frame report
~~~~~~~~~~~~

A report is written at every frame start on ``beat_i`` and describes the frame that ends there. It crosses to
the transmit domain through a 4-entry FIFO that is read every cycle, so it appears as a one-cycle
``rpt_valid_o`` pulse a few transmit cycles later. No report is written while ``beat_i`` is invalid.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Contents
   * - ``b1_err``, ``b2_err``
     - Counts of the B1 and B2 checks made in this frame, 0 when no check was made. ``b2_err`` is also 0
       in a frame touched by SSF
   * - ``m1_rei``
     - Decoded M1 of this frame
   * - ``k1``, ``k2``
     - Accepted K1 and K2 bits 1 to 5, with the accepted K2 bits 6 to 8
   * - ``k_change``
     - The accepted K1 or K2 differs from the previous report
   * - ``s1_change``, ``j0_change``
     - The accepted value changed in this frame
   * - ``s1``
     - Accepted S1 bits 5 to 8
   * - ``j0``
     - Accepted J0 trace, byte k in ``j0[k]``, zero until a trace is accepted
   * - ``e1``, ``f1``, ``e2``, ``ow_valid``
     - Orderwire bytes of this frame, valid when all three were captured
   * - ``ptr_inc``, ``ptr_dec``, ``ptr_ndf``
     - Per slot, a pointer event pulse arrived during this frame (up to and including the cycle of the
       next frame start)

Received DCC
~~~~~~~~~~~~

D1 to D3 (row 2) go to the DCCR FIFO and D4 to D12 (rows 5 to 7), at columns 0, 3N and 6N, go to the DCCM
FIFO, in line order, descrambled, while ``beat_i`` is valid and LOF is clear. The FIFOs are asynchronous, 32
bytes for DCCR and 64 bytes for DCCM. A byte that finds its FIFO full is dropped and pulses the overflow
output once.

Each side of the three FIFOs (``cpd_async_fifo``) takes only its own domain's reset. The other domain's
reset reaches it through ``cpd_rst_level`` as a level on its own clock. On the read side the level drops
``rvalid_o`` in the cycle it is seen, and at the following edges the read pointer is set to the write
pointer, which empties the FIFO whichever side was reset. The write side refuses pushes while its level is
high, and such a refused byte does not flip the overflow toggle. The level on the write side is held for
10 cycles after the transmit reset has been seen to release, and on the read side for 2, so no push can
land while the read side is still catching up. Each crossing pointer passes one more flop than the level,
so a pointer value sampled while the other side clears it is always masked. The overflow edge is taken
one flop behind as well and masked by the same level. What either side sees of a reset of the other is
therefore as described under Resets in the interface document.

Clock activity
--------------

A two-bit counter on the receive clock is sampled through a two-flop synchronizer. ``dead_o`` is set after
64 transmit cycles without a change of the counter MSB and cleared after 8 further changes. A receive
domain held in reset stops the counter, so it also reads as dead.

Line status crossing
--------------------

Every bit of ``rx_sts_i`` is a level and passes two synchronizer flops on its own and then one more flop, so
a change reaches ``sts_o`` at the third or fourth transmit edge after it. The receive reset reaches the
transmit domain through ``cpd_rst_level`` with a hold of 2 cycles and sets ``los``. The level follows the
synchronized receive reset, so it stays high while the receive domain is held in reset by a stopped clock. The first flop of that
level can resolve one edge late, which is why the status takes one flop more. A status sampled while the
receive reset clears it therefore reaches ``sts_o`` no earlier than the LOS that masks it, and the
transmit side never sees a partly cleared status without LOS. The ``line_sts_cdc`` proof of ``syn/formal``
shows this with a synchronizer model whose bits resolve late at any edge.

Verification
------------

The testbench ``dv/unit/cpd_rxline_tb.sv`` chains the framer, the clock activity detector and the receive
SOH unit. The line is built in Python (``dv/unit/rxline_model.py``) from G.707 with its own scrambler, B1,
B2, CRC-7 and trace rules, shifted by a bit offset and cut into bytes. Each byte on ``beat_o`` is checked
against the model for position, scrambled value and descrambled value. Tests run with assertions on and from
random initial state (``pytest dv/unit/test_rx_framer.py dv/unit/test_rx_soh.py dv/unit/test_rx_soh_persist.py``).

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Test
     - Build
     - Checks
   * - ``clean_every_offset``
     - 1, 16
     - Declaration within 4 frames at each of the 8 bit offsets, every later byte correct. Measured 1.18 to
       1.98 frames in both builds
   * - ``false_word_adjacent_offset``
     - 1, 16
     - A framing word one bit from the true alignment, recurring every frame and met first. Measured 1.67
       frames
   * - ``false_word_same_offset``
     - 1, 16
     - One and three recurring payload framing words at the true bit offset, met first. Measured 1.77
       frames
   * - ``errored_line``
     - 1, 16
     - Bit errors in every frame. Measured 3.70 frames (STM-1) and 4.09 frames (STM-16)
   * - ``oof_persistence``
     - 1
     - Three errored patterns keep the frame, the fourth declares OOF, the second good pattern ends it
   * - ``lof_persistence``
     - 1
     - LOF timing against ``lof_set`` and ``lof_clr``, output invalid during LOF, recovery
   * - ``los_runs``
     - 1
     - Runs of 220, 254 and 255 bits and longer runs of zeros and ones, clear time
   * - ``reset_mid_traffic``
     - 1
     - Receive reset in traffic, declaration again within 4 frames of release
   * - ``parity_counts``
     - 1, 16
     - B1, B2 and M1 of every report against the model, B2 excessive and degraded levels in every frame
   * - ``k_and_s_filters``
     - 1
     - K1/K2, K2 bits 6 to 8 and S1 filters, change flags, MS-AIS and MS-RDI levels, accepted values and
       orderwire bytes in every report
   * - ``k2_code_event``
     - 1
     - Changes of K2 bits 6 to 8 alone (000 to 101 and back, 000 to 110 and back) raise ``k_change``, and a
       code seen in two frames does not
   * - ``k_change_across_lof``
     - 1
     - LOF while MS-RDI is accepted: the first report after it carries code 000 with ``k_change``, and the
       code accepted again raises it once more
   * - ``b2_during_ssf``
     - 1
     - Errored B2 before, during and after an MS-AIS episode: zero counts in the frames the rule names,
       flags clear, window restart, B1 still counted
   * - ``b2_unaccepted_ais_code``
     - 1
     - K2 code 111 in one frame and in two frames keeps their B2 counts, three frames stop counting
   * - ``b2_during_los``
     - 1
     - A run of zeros declares LOS in three frames, which report no B2 count and clear the flags, B1 still
       counted
   * - ``j0_trace``
     - 1
     - Acceptance, ``j0_change``, TIM, frames with a bad CRC ignored, the accepted trace in the report
   * - ``k2_code_at_k2_byte``
     - 1
     - K2 codes 111 and 110 sent for two frames and for three, and 000 for two and three frames after each.
       MS-AIS and MS-RDI must hold their level from 4 cycles after each K2 byte to the next, as accepted
       after that frame (``test_rx_soh_persist.py``)
   * - ``j0_two_repeats``
     - 1
     - A J0 trace sent in two whole trace frames between two others is never accepted, and the next one,
       sent in three, is accepted in the report of the frame that carries its last byte
       (``test_rx_soh_persist.py``)
   * - ``dcc_with_backpressure``
     - 1
     - DCC bytes complete and in order under random ``ready``, pointer events in the report of their frame
   * - ``dcc_overflow``
     - 1
     - Drop count equals the bytes offered to a full FIFO, the kept bytes drain in order
   * - ``receive_reset_inside_tx_period``
     - 1
     - Five receive resets at 0.13 to 0.93 of a ``tx_clk`` period with DCC bytes waiting. No transmit-side
       output changes away from a ``tx_clk`` edge, nothing is offered from the fourth edge of a reset, one
       report per frame end, DCC runs only skip forward and no overflow is counted
   * - ``reset_each_domain``
     - 1
     - Receive reset and transmit reset alone with DCC bytes waiting, outputs idle in and right after reset
   * - ``clock_activity``
     - 1
     - Stopped receive clock seen in 62 to 70 transmit cycles, cleared on restart, receive and transmit resets
