Transmit timing and section overhead
====================================

The transmit section contains the timing generator ``cpd_tx_timing``, which paces every unit on
``tx_clk``, and ``cpd_tx_soh``, which builds the two transmit line signals from the cross-connect's
transmit stream. Both ports carry the same AU-4 payload and pointer bytes. Their section overhead differs
only where a port's own settings or its own receiver's status do.

Timing generator
----------------

The generator starts at row 0, column 0 of frame 0 in the first cycle after reset and produces one
``cpd_tx_time_t`` per cycle. With ``c`` the number of cycles since reset, the fields are as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``pos.col``
     - c mod 270N
   * - ``pos.row``
     - (c div 270N) mod 9
   * - ``pos.fs``
     - 1 at row 0, column 0
   * - ``pos.slot``
     - column mod N
   * - ``frame``
     - (c div 2430N) mod 2^16
   * - ``mf``
     - frame mod 4
   * - ``sec``
     - 1 in the frame-start cycle of frames 8000, 16000 and so on (never in frame 0)
   * - ``ttb``
     - (c x 2048/N) div 1215, mod 2^16
   * - ``ttb_tick``
     - 1 when ``ttb`` differs from its value in the previous cycle
   * - ``trib_slot``
     - c mod 63N

The time base uses a modulo-1215 accumulator and adds 0, 1 or 2 to ``ttb`` each cycle, chosen by two
comparisons, so no divider is needed. The accumulator is zero at every frame start and ``ttb`` advances by
exactly 4,096 per frame. The module parameter ``SECOND_FRAMES`` (default 8,000) sets the length of the
one-second interval. Only the unit tests override it.

Section overhead
----------------

``cpd_tx_soh`` decodes the byte position from ``beat_i.pos`` itself. Row 3 of the SOH columns and every
column from 9N on are taken from ``beat_i.data``. The other SOH bytes are generated as listed below, with
columns counted from 0.

The port settings on ``cfg_i`` are sampled in the cycle in which ``beat_i.pos.fs`` is set and hold for the
whole frame that starts there, from row 0, column 0 to the last byte of row 8. The beats arrive behind the
cross-connect, 23 cycles after the timing generator at STM-1 and 38 at STM-16, while the host flips the
active copy at the timing generator's frame start. Sampling at the unit's own frame start therefore makes
a commit take effect exactly at the next frame on the line. Only the J0 byte of the frame is kept, not
the whole trace. The receiver status on ``line_sts_i`` is used as it arrives.

.. list-table::
   :header-rows: 1

   * - Byte
     - Position (row, column)
     - Content
   * - A1, A2
     - (0, 0 to 3N - 1), (0, 3N to 6N - 1)
     - 0xF6, 0x28
   * - J0
     - (0, 6N)
     - Byte ``frame mod 16`` of ``cfg_i[p].j0``
   * - Rest of row 0
     - (0, 6N + 1 to 9N - 1)
     - 0xCC
   * - B1
     - (1, 0)
     - BIP-8 of the previous frame as sent, inverted when ``b1_inv`` is set
   * - E1, F1
     - (1, 3N), (1, 6N)
     - ``cfg_i[p].e1``, ``cfg_i[p].f1``
   * - D1 to D3
     - (2, 0), (2, 3N), (2, 6N)
     - DCCR FIFO of the port
   * - B2
     - (4, 0 to 3N - 1)
     - BIP-24N of the previous frame before scrambling, inverted when ``b2_inv`` is set
   * - K1
     - (4, 3N)
     - ``cfg_i[p].k1``
   * - K2
     - (4, 6N)
     - ``cfg_i[p].k2``, with bits 6 to 8 replaced by 110 while MS-RDI is sent
   * - D4 to D12
     - (5 to 7, 0), (5 to 7, 3N), (5 to 7, 6N)
     - DCCM FIFO of the port
   * - S1
     - (8, 0)
     - ``cfg_i[p].s1`` in bits 5 to 8, bits 1 to 4 zero
   * - M1
     - (8, ``COL_M1``)
     - Pending B2 error count of the port's own receiver
   * - E2
     - (8, 6N)
     - ``cfg_i[p].e2``
   * - Others
     - rows 1, 2 and 4 to 8 of the SOH columns
     - 0x00

B2 byte j (column j of row 4) covers every byte whose column is j modulo 3N, in all rows except the RSOH
(rows 0 to 2 of the SOH columns).

Parity covers the frames from the second frame after reset on, so the B1 and B2 bytes of the first two
frames after reset are 0x00 before inversion. The frames are counted by the frame starts on ``beat_i``. Upstream
units fill the first frame partly from data registers and RAMs that leave reset undefined, so its parity
would be undefined too, and the bytes before the first frame start are pipeline reset values. A receiver
will count B1 and B2 errors in the second frame after a transmit reset.

MS-RDI is sent while ``force_ms_rdi`` is set, or while ``auto_ms_rdi`` is set and the port's receiver shows
LOS, LOF or MS-AIS in ``line_sts_i[p]``. K2 bits 6 to 8 are then 110, and otherwise they are bits 2:0 of
``cfg_i[p].k2``. Forced MS-AIS overrides both, as below.

Each ``rpt_valid_i[p]`` adds ``rpt_i[p].b2_err`` to a pending count, which is limited to 24 at STM-1 and
255 at STM-16. The M1 byte sends the pending count and clears it, and an M1 with no report since the
previous one carries 0. The count is cleared at the M1 byte also while forced MS-AIS sends that byte as
all-ones, so the reports counted into it are never sent. Outside forced MS-AIS every report is sent once.

At every D byte of a port, a byte is taken from the head of that port's DCCR (row 2) or DCCM (rows 5 to 7)
FIFO with ``dcc_pop_o`` when ``dcc_avail_i`` is set. When the FIFO is empty the idle byte 0x7E is sent.

While ``force_ms_ais`` is set, every byte outside the RSOH is all-ones before scrambling. That includes
the MSOH, the pointer row and the payload, so K2 reads 111.

The result is scrambled with the frame-synchronous scrambler of G.707 (x^7 + x^6 + 1, reset to all ones at
row 0, column 9N). Row 0 of the SOH columns is sent in clear.

Latency
~~~~~~~

``tx_w_data_o`` and ``tx_e_data_o`` are registered. The byte for the beat presented on ``beat_i`` in
cycle t appears on both outputs in cycle t + 3.

Verification
------------

``dv/unit/test_tx_soh.py`` compares every output byte of both ports with an independent frame model
written from G.707 (SOH content, B1, B2, scrambler, K1 and all of K2, MS-RDI, M1, MS-AIS and DCC), with
every K2 override set and released on each port, configuration changes, receiver defects, report pulses
and a reset in mid-traffic. The test ``settings_on_own_frame`` delays the beats behind the timing generator
(by the lag of each build, and in the small build also by a frame less three cycles) and changes forced MS-AIS, forced MS-RDI
and the other settings in the cycle in which the host would flip them. Every byte is compared with the
model, which applies the settings of timing frame k to frame k of the delayed stream. It also checks every timing field
cycle by cycle over the first frames, around the 16-frame wrap of ``ttb`` and around three one-second
marks with ``SECOND_FRAMES`` reduced. The test ``first_frames_after_reset`` lets the testbench payload
source keep its random initial value through reset and checks B1 and B2 of the first three frames on both
ports, one of them with ``b1_inv`` and ``b2_inv`` set.
