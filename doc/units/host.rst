Performance and host unit
=========================

The host unit (``cpd_host``) is the APB4 slave of the block. It holds the configuration struct in a shadow
and an active copy, commits it at a transmit frame start, routes indirect table accesses to the units that
own the tables, accumulates the one-second performance counters, runs the alarm tree that drives ``irq``,
and holds the transmit DCC FIFOs. It runs on ``tx_clk`` and is reset by the synchronized ``tx_rst_n``. The
module ``cpd_cfg_cdc`` carries the committed configuration into each receive domain.

APB access
----------

Addresses are byte addresses of 32-bit registers. ``paddr[1:0]`` must be zero. ``pstrb`` and ``pprot`` are
ignored, so every write updates the whole register. Every access has exactly one wait state: ``pready`` is
low in the first cycle of the access phase and high in the second, unless stated otherwise below. ``pready``
is held low while the unit is in reset, so an access started in the first cycle after ``tx_rst_n`` rises
completes once the synchronized reset has released.

``pslverr`` is asserted with ``pready`` for an access that is refused. A refused access changes nothing. The
refusals are:

* an address that is not in the map below, including a configuration register of a slot at or above ``N``;
* a write to a read-only register or a read of a write-only register;
* a write to a configuration register or to ``COMMIT`` while a commit is pending;
* a write to ``TBL_CTRL``, ``TBL_INDEX`` or ``TBL_WDATA`` while a table access is busy;
* a read of ``TBL_RDATA`` when the last table access was refused;
* a write to a DCC data register whose FIFO is full.

Unused bits read as zero and are ignored on write.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - Fixed identification 0x43504441
   * - 0x0004
     - ``BUILD``
     - RO
     - ``N`` in bits 7:0, number of E1s (63 x ``N``) in bits 25:16
   * - 0x0008
     - ``SCRATCH``
     - RW
     - Free for software, reset 0
   * - 0x0010
     - ``COMMIT``
     - RW
     - Write bit 0 = 1 to commit. Reads pending (bit 0), frame flip pending (bit 1) and the busy bits of
       the table owners (bits 13:8, bit 8 + table port)
   * - 0x0014
     - ``COMMIT_COUNT``
     - RO
     - Number of configuration flips since reset, bits 15:0, wrapping
   * - 0x0020
     - ``TBL_CTRL``
     - RW
     - Table number (bits 4:0), write (bit 8), go (bit 16, write only). Reads busy (bit 17), error (bit 18)
       and done (bit 19)
   * - 0x0024
     - ``TBL_INDEX``
     - RW
     - Table index, bits 15:0
   * - 0x0028
     - ``TBL_WDATA``
     - RW
     - Data for a table write
   * - 0x002C
     - ``TBL_RDATA``
     - RO
     - Result of the last table read. The read waits while busy
   * - 0x0040 + 16p + 8k
     - ``DCC_TX_DATA``
     - WO
     - Pushes bits 7:0 into the transmit DCC FIFO of port p (0 west, 1 east), k = 0 DCCR, k = 1 DCCM
   * - 0x0044 + 16p + 8k
     - ``DCC_TX_LEVEL``
     - RO
     - Number of bytes in that FIFO, 0 to 32
   * - 0x0100 to 0x02FC
     - configuration
     - RW
     - Shadow copy of the configuration, see below
   * - 0x0500 to 0x06FC
     - configuration, active
     - RO
     - Active copy, same layout at offset + 0x0400
   * - 0x0800
     - ``IRQ_SUMMARY``
     - RO
     - One bit per alarm group, set while the group has an event that is enabled by its mask
   * - 0x0804
     - ``IRQ_ENABLE``
     - RW
     - One enable per alarm group, reset 0
   * - 0x0810 + 16l
     - ``LINE_STS``
     - RO
     - Line l status levels (0 west, 1 east)
   * - 0x0814 + 16l
     - ``LINE_EVT``
     - W1C
     - Line l events
   * - 0x0818 + 16l
     - ``LINE_MASK``
     - RW
     - Line l event mask, 1 enables, reset 0
   * - 0x0830
     - ``GLOBAL_STS``
     - RO
     - Global status levels
   * - 0x0834
     - ``GLOBAL_EVT``
     - W1C
     - Global events
   * - 0x0838
     - ``GLOBAL_MASK``
     - RW
     - Global event mask, 1 enables, reset 0
   * - 0x0840
     - ``HO_SUMMARY``
     - RO
     - Bit s = west slot s has an enabled event, bit 16 + s = east slot s
   * - 0x0844 + 4l
     - ``HO_MASK``
     - RW
     - Event mask applied to every slot of line l, bits 8:0, reset 0
   * - 0x0900 + 64l + 4s
     - ``HO_STS``
     - RO
     - High-order path status of line l, slot s
   * - 0x0980 + 64l + 4s
     - ``HO_EVT``
     - W1C
     - High-order path events of line l, slot s
   * - 0x0A00 + 64l
     - ``RX_K``
     - RO
     - Accepted K1 (bits 7:0) and K2 (bits 15:8) of line l
   * - 0x0A04 + 64l
     - ``RX_S1``
     - RO
     - Accepted S1 bits 5 to 8 of line l, bits 3:0
   * - 0x0A08 + 64l
     - ``RX_OW``
     - RO
     - Received E1 (bits 7:0), F1 (bits 15:8) and E2 (bits 23:16) of line l
   * - 0x0A10 + 64l + 4w
     - ``RX_J0``
     - RO
     - Accepted J0 trace of line l, bytes 4w to 4w + 3, byte 4w + b in bits 8b + 7:8b
   * - 0x0A80 + 4w
     - ``J2_RX``
     - RO
     - Accepted J2 trace of the VC-12 selected by ``LO_J2_SEL``, same byte layout
   * - 0x0A90
     - ``J2_RX_STS``
     - RO
     - Bit 0 is set while ``J2_RX`` holds an accepted trace
   * - 0x0C00
     - ``CNT_STATUS``
     - RO
     - Completed one-second intervals since reset (bits 15:0), snapshot valid (bit 16), update running
       (bit 17)

Configuration
-------------

The configuration struct ``cpd_cfg_t`` exists twice. The host writes and reads the shadow copy at
0x0100 to 0x02FC. The units see only the active copy, which can be read at the same offsets plus 0x0400.
Both copies leave reset with the values in the table below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Offset
     - Register
     - Bits
     - Reset
     - Field
   * - 0x0100
     - ``FRAMER``
     - 3:0
     - 4
     - ``framer.oof_bad``
   * -
     -
     - 7:4
     - 2
     - ``framer.if_good``
   * -
     -
     - 15:8
     - 24
     - ``framer.lof_set``
   * -
     -
     - 23:16
     - 24
     - ``framer.lof_clr``
   * -
     -
     - 31:24
     - 255
     - ``framer.los_bits``
   * - 0x0104
     - ``RXSOH_B2``
     - 9:0
     - 100
     - ``rxsoh.b2_exc_thr``
   * -
     -
     - 25:16
     - 10
     - ``rxsoh.b2_deg_thr``
   * - 0x0108
     - ``RXSOH_CTRL``
     - 3:0
     - 8
     - ``rxsoh.b2_window``
   * -
     -
     - 8
     - 0
     - ``rxsoh.j0_tim_en``
   * - 0x0110 + 16l + 4w
     - ``J0_EXP``
     - 31:0
     - 0
     - ``rxline[l].j0_exp`` bytes 4w to 4w + 3, byte 4w + b in bits 8b + 7:8b
   * - 0x0140 + 64p
     - ``TX_CTRL``
     - 0
     - 0
     - ``txport[p].force_ms_ais``
   * -
     -
     - 1
     - 0
     - ``txport[p].force_ms_rdi``
   * -
     -
     - 2
     - 1
     - ``txport[p].auto_ms_rdi``
   * -
     -
     - 3
     - 0
     - ``txport[p].b1_inv``
   * -
     -
     - 4
     - 0
     - ``txport[p].b2_inv``
   * -
     -
     - 11:8
     - 0xF
     - ``txport[p].s1``
   * - 0x0144 + 64p
     - ``TX_K``
     - 7:0
     - 0
     - ``txport[p].k1``
   * -
     -
     - 15:8
     - 0
     - ``txport[p].k2``, K2 bit 1 in bit 15
   * - 0x0148 + 64p
     - ``TX_OW``
     - 7:0
     - 0
     - ``txport[p].e1``
   * -
     -
     - 15:8
     - 0
     - ``txport[p].f1``
   * -
     -
     - 23:16
     - 0
     - ``txport[p].e2``
   * - 0x0150 + 64p + 4w
     - ``TX_J0``
     - 31:0
     - 0
     - ``txport[p].j0`` bytes 4w to 4w + 3, byte 4w + b in bits 8b + 7:8b
   * - 0x01C0
     - ``HO_CTRL``
     - 7:0
     - 0x02
     - ``ho.c2_tx``
   * -
     -
     - 15:8
     - 0x02
     - ``ho.c2_exp``
   * -
     -
     - 16
     - 0
     - ``ho.tim_en``
   * -
     -
     - 17
     - 0
     - ``ho.ais_on_tim``
   * -
     -
     - 18
     - 0
     - ``ho.ais_on_uneq``
   * -
     -
     - 19
     - 0
     - ``ho.j1_len64``
   * - 0x01C4
     - ``HO_B3_INV``
     - N-1:0
     - 0
     - ``ho.b3_inv``, one bit per add slot
   * - 0x01D0
     - ``MSP``
     - 0
     - 0
     - ``msp.enable``
   * -
     -
     - 1
     - 0
     - ``msp.work_east``
   * -
     -
     - 2
     - 0
     - ``msp.revertive``
   * -
     -
     - 6:4
     - 0
     - ``msp.cmd`` (0 clear, 1 lockout, 2 forced to protection, 3 forced to working, 4 manual to
       protection, 5 manual to working)
   * - 0x01E4
     - ``MSP_WTR``
     - 23:0
     - 2400000
     - ``msp.wtr_frames``, the wait-to-restore time in frames (2,400,000 is 5 minutes)
   * - 0x01D4
     - ``LO``
     - 2:0
     - 0b010
     - ``lo.v5_label_exp``
   * -
     -
     - 4
     - 0
     - ``lo.tim_en``
   * -
     -
     - 5
     - 0
     - ``lo.ais_on_tim``
   * -
     -
     - 6
     - 0
     - ``lo.ais_on_uneq``
   * -
     -
     - 15:8
     - 8
     - ``lo.exc_thr``
   * -
     -
     - 23:16
     - 2
     - ``lo.deg_thr``
   * - 0x01D8
     - ``SNCP``
     - 8
     - 0
     - ``sncp.revertive``
   * -
     -
     - 9
     - 0
     - ``sncp.sd_enable``
   * -
     -
     - 10
     - 0
     - ``sncp.tim_sf``
   * - 0x01E8
     - ``SNCP_HOLDOFF``
     - 19:0
     - 0
     - ``sncp.holdoff_frames``
   * - 0x01EC
     - ``SNCP_WTR``
     - 23:0
     - 40000
     - ``sncp.wtr_frames``
   * - 0x01DC
     - ``DESYNC``
     - 2:0
     - 0
     - ``desync.leak_rate``
   * -
     -
     - 15:8
     - 16
     - ``desync.acq_frames``, frames of E1 acquisition, and of group acquisition where above 180
   * -
     -
     - 19:16
     - 6
     - ``desync.kp_shift``
   * -
     -
     - 23:20
     - 12
     - ``desync.ki_shift``
   * -
     -
     - 27:24
     - 3
     - ``desync.acq_kp_shift``, E1 only
   * -
     -
     - 31:28
     - 8
     - ``desync.acq_ki_shift``, E1 only
   * - 0x01E0
     - ``MAPPER``
     - 7:0
     - 32
     - ``mapper.loss_visits``
   * - 0x01F0
     - ``LO_J2_SEL``
     - 1:0
     - 0
     - ``lo.j2_sel.m``, M (TU-12) 1 to 3
   * -
     -
     - 4:2
     - 0
     - ``lo.j2_sel.l``, L (TUG-2) 1 to 7
   * -
     -
     - 6:5
     - 0
     - ``lo.j2_sel.k``, K (TUG-3) 1 to 3
   * -
     -
     - 11:8
     - 0
     - ``lo.j2_sel.slot``, VC-4 slot
   * -
     -
     - 16
     - 0
     - ``lo.j2_sel.lane`` (0 copy A, 1 copy B)
   * - 0x01F4
     - ``VC3``
     - 0
     - 0
     - ``vc3.j1_len64``, 64-byte VC-3 traces
   * - 0x0200 + 4s
     - ``XC_TX``
     - 2:0
     - 3 (add)
     - ``xc_tx[s].src`` (0 unequipped, 1 west, 2 east, 3 add, 4 MSP-selected line)
   * -
     -
     - 11:8
     - s
     - ``xc_tx[s].slot``, source slot
   * - 0x0240 + 4s
     - ``XC_A``
     - 2:0, 11:8
     - 1 (west), s
     - ``xc_a[s]``, drop copy A, same fields
   * - 0x0280 + 4s
     - ``XC_B``
     - 2:0, 11:8
     - 2 (east), s
     - ``xc_b[s]``, drop copy B, same fields

The slot registers exist for s from 0 to ``N`` - 1. The slot field is one bit wide in the small build and
four bits wide in the large build, and a source code above 4 is stored as written and treated by the
cross-connect as unequipped. J0 byte 0 of a transmit port is sent in the frame whose frame counter is a
multiple of 16. ``LO_J2_SEL`` stores every field as written. It selects the position
slot x 63 + (K - 1) x 21 + (L - 1) x 3 + (M - 1) only when K, L and M are in range and the slot is below
``N``, and otherwise selects no VC-12.

Commit
------

A write of 1 to ``COMMIT`` bit 0 is a commit. The host answers it in the same access and, in the cycle the
access completes, pulses ``commit_o`` to the table owners and sets the pending and frame flip pending bits.
The active copy takes the whole shadow copy on the clock edge that begins the next transmit frame, so
``cfg_o`` shows the new values from the cycle in which ``tm_i.pos.fs`` is 1 and never changes inside a
frame. ``COMMIT_COUNT`` increments on the same edge and the frame flip pending bit clears. The pending bit
stays set until the flip has happened and every ``commit_busy_i`` bit is clear. It then clears and the
commit-done event is raised.

While a commit is pending, writes to the configuration registers and to ``COMMIT`` are refused. Table
writes are not refused by the host. Their owners hold them until their own bank flip and copy-back are done,
so a table write issued during a pending commit simply takes longer. A commit with no change in the shadow
copy is allowed and still flips every table bank.

The receive domains get the active copy as ``cfg_snap_o`` together with ``cfg_toggle_o``, which changes one
cycle after every flip.

Receive-domain copy
~~~~~~~~~~~~~~~~~~~

``cpd_cfg_cdc`` keeps each receive domain's own copy. A change of the synchronized toggle captures the
snapshot into a staging register, and the staged copy is applied on the clock edge after the first receive
frame start (``rx_fs``) that comes at least three cycles after the capture. ``tx_rst_n`` reaches the
receive domain only as a level from ``cpd_rst_level``, which stays high for two cycles after the release
has been seen. While the level is high the toggle is ignored, the last-seen value follows the synchronized
toggle and a staged copy is discarded. A transmit reset clears the toggle and the snapshot, and a capture made during that clear can
come up to two cycles before the level is seen. The three-cycle wait lets the level discard such a capture
before it can be applied. A transmit reset alone therefore leaves the receive configuration unchanged until
the first commit after it, whatever the number of commits before it.

When the domain leaves reset, its copy holds the reset configuration. After three cycles of its own clock,
which let the toggle synchronizer settle, the first cycle with the level low captures the snapshot into the
staging register as the start-up load. It is applied five cycles later, without waiting for ``rx_fs``. The
level is high for the first four cycles after the receive reset releases, so without a transmit reset or a
commit the copy is loaded on the tenth clock edge. If the level rises before the start-up load is applied,
the capture is discarded, and the start-up load is made again once the level has fallen, from the snapshot
then held. After a transmit reset that is the reset configuration. A toggle change during the start-up load
captures the newer snapshot, which is then applied in the same way, so a commit delays the load by at most
five cycles. The receive copy is therefore never loaded from a snapshot that a transmit reset may be
clearing. A receive reset alone returns the receive copy to the current active configuration, whatever the
commit history.

The toggle carries only the parity of the commits. A receive domain whose clock is stopped across two
commits sees no change when the clock returns, and across a transmit reset it sees the first commit's toggle
change together with the level and ignores it. Its copy then stays behind the active configuration until the
next commit, which software makes once the receive clock stopped bit has cleared.

The start-up capture is not announced by the toggle, so it can sample a snapshot that a commit is changing.
The toggle changes one transmit cycle after the snapshot, and only that toggle change replaces the capture,
two receive edges after the first edge that samples it. At equal clocks that first edge is at most the
second receive edge after the start-up capture, so the new capture is made by the fourth. With the receive
clock twice as fast as the transmit clock, the bound stated under Resets in :doc:`../interface`, it is at
most the third, and the new capture comes at the fifth edge. The start-up capture is therefore held for
four cycles, where a staged copy is held for two, so a capture that met a commit is replaced before it can
be applied.

Indirect table access
---------------------

Tables, status RAMs and counters live in the units and are reached through four registers. A write is done
by writing ``TBL_INDEX`` and ``TBL_WDATA`` and then ``TBL_CTRL`` with the table number, write = 1 and
go = 1. A read is the same with write = 0, followed by a read of ``TBL_RDATA``. A read of ``TBL_RDATA``
issued while busy is 1 holds ``pready`` low until the access finishes, so software can skip polling. The
go write itself completes with the usual single wait state.

Go sets busy and clears done and error. The request is held on the owning unit's port until that unit
answers with ``ready``. Busy then clears, done is set, error takes the unit's ``err`` bit, and a read
result is kept in ``TBL_RDATA``. A table number that no unit serves sets error and done at once, and no
request is issued. Table writes that a unit holds during its commit copy-back keep busy set for that time.

.. list-table:: Table routing
   :header-rows: 1

   * - Table
     - Number
     - Port
     - Owner
   * - ``TBL_VC12_XC``
     - 0
     - 0
     - VC-12 cross-connect
   * - ``TBL_SNCP_CMD``
     - 1
     - 0
     - VC-12 cross-connect
   * - ``TBL_J2_TX``
     - 2
     - 1
     - mapper
   * - ``TBL_J2_EXP``
     - 3
     - 2 if index bit 15 is 0, else 3
     - low-order lane A or B
   * - ``TBL_LO_STS_A``
     - 4
     - 2
     - low-order lane A
   * - ``TBL_LO_STS_B``
     - 5
     - 3
     - low-order lane B
   * - ``TBL_J1_TX``
     - 6
     - 4
     - HO POH generator
   * - ``TBL_J1_EXP``
     - 7
     - 4
     - HO POH generator
   * - ``TBL_J1_RX``
     - 8
     - none
     - host, read only
   * - ``TBL_GROUP``
     - 9
     - 0
     - VC-12 cross-connect
   * - ``TBL_DESYNC``
     - 10
     - 5
     - desynchronizer
   * - ``TBL_MAPPER``
     - 11
     - 1
     - mapper
   * - ``TBL_COUNTERS``
     - 12
     - none
     - host counters, read only
   * - ``TBL_HO_STS``
     - 13
     - 4
     - HO POH generator
   * - ``TBL_TUG3``
     - 14
     - 0
     - VC-12 cross-connect
   * - ``TBL_VC3_STS``
     - 15
     - 2 if index bit 15 is 0, else 3
     - low-order lane A or B
   * - ``TBL_VC3_J1_TX``
     - 16
     - 1
     - mapper
   * - ``TBL_VC3_J1_EXP``
     - 17
     - 2 if index bit 15 is 0, else 3
     - low-order lane A or B
   * - ``TBL_VC3_J1_RX``
     - 18
     - 2 if index bit 15 is 0, else 3
     - low-order lane A or B

The index is passed to the owner unchanged, bit 15 included. Numbers 19 to 31 are refused. The
layout of each unit's tables is given in that unit's document, and that of the group, TUG-3 and VC-3
tables in :doc:`../interface`.

Performance counters
--------------------

Every counter is 32 bits and sits in a counter RAM with three banks: the snapshot of the last complete
one-second interval, the interval in progress, and a running total since reset. They are read through
``TBL_COUNTERS`` with the counter number in index bits 13:0 and the bank in bits 15:14 (0 snapshot,
1 current, 2 total). Bank 3, a counter number beyond the list, and any write are refused.

An interval begins at a cycle with ``tm_i.sec`` = 1 and ends before the next one. The first interval
begins when the unit leaves reset. A contribution belongs to the interval in which its ``rpt_valid_i``,
``ho_cnt_valid_i`` or status pulse arrives, and VC-3 counts to the interval in which their own beat arrives
(see below). Contributions gathered during a transmit frame are added to the current bank and to the total
in one pass that starts at the next frame start and takes 2 x (15 + 42N) + 3 cycles (117 in the small build
and 1,377 in the large build, against frames of 2,430 and 38,880 cycles). The pass reads one counter per
cycle and writes it back two cycles later, because the word read is registered before the add. At a second boundary that pass closes the interval, then the
snapshot and current banks swap, the new current bank reads as zero, and ``CNT_STATUS`` increments and sets
snapshot valid. ``CNT_STATUS`` bit 17 is set from the cycle after the frame start to the last write of the
pass. A counter read that arrives during a pass waits for it to finish. Until the first boundary the
snapshot bank reads as zero.

With ``C`` = 3 + 5N counters per line, ``E`` = 15 + 12N and ``T`` = 3N TUG-3s per lane, the counters are
numbered as follows. Lane l is 0 for copy A and 1 for copy B, and t is the TUG-3 number of
:doc:`../interface` (3 x slot + k).

.. list-table::
   :header-rows: 1

   * - Number
     - Counter
     - Added per event
   * - lC + 0
     - B1 errors of line l
     - ``rpt_i[l].b1_err``
   * - lC + 1
     - B2 errors of line l
     - ``rpt_i[l].b2_err``
   * - lC + 2
     - M1 REI of line l
     - ``rpt_i[l].m1_rei``
   * - lC + 3 + s
     - AU-4 pointer increments, line l, slot s
     - ``rpt_i[l].ptr_inc[s]``
   * - lC + 3 + N + s
     - AU-4 pointer decrements, line l, slot s
     - ``rpt_i[l].ptr_dec[s]``
   * - lC + 3 + 2N + s
     - AU-4 NDF events, line l, slot s
     - ``rpt_i[l].ptr_ndf[s]``
   * - lC + 3 + 3N + s
     - B3 errors, line l, slot s
     - ``ho_cnt_i[l][s].b3_err``
   * - lC + 3 + 4N + s
     - G1 REI, line l, slot s
     - ``ho_cnt_i[l][s].g1_rei``
   * - 2C + lN + s
     - HO elastic store slips, line l, slot s
     - 1 per ``hopp_slip`` pulse
   * - 2C + 2N + 0
     - MSP switches
     - 1 per pulse
   * - 2C + 2N + 1
     - SNCP switches
     - 1 per pulse
   * - 2C + 2N + 2
     - Tributary sequence errors
     - 1 per pulse
   * - 2C + 2N + 3
     - Desynchronizer slips
     - 1 per pulse
   * - 2C + 2N + 4
     - Mapper slips
     - 1 per pulse
   * - 2C + 2N + 5 + 2l + k
     - Received DCC overflows, line l, k = 0 DCCR, k = 1 DCCM
     - 1 per pulse
   * - E + 5Tl + t
     - VC-3 B3 errors, lane l, TUG-3 t
     - ``vc3_cnt_i[l].cnt.b3_err`` of a beat with ``tug3`` = t
   * - E + 5Tl + T + t
     - VC-3 received G1 REI, lane l, TUG-3 t
     - ``vc3_cnt_i[l].cnt.rei`` of that beat
   * - E + 5Tl + 2T + t
     - TU-3 pointer increments, lane l, TUG-3 t
     - ``vc3_cnt_i[l].cnt.inc`` of that beat
   * - E + 5Tl + 3T + t
     - TU-3 pointer decrements, lane l, TUG-3 t
     - ``vc3_cnt_i[l].cnt.dec`` of that beat
   * - E + 5Tl + 4T + t
     - TU-3 NDF events, lane l, TUG-3 t
     - ``vc3_cnt_i[l].cnt.ndf`` of that beat

The list has 15 + 42N counters (57 in the small build, 687 in the large build).

VC-3 counts
~~~~~~~~~~~

Each low-order lane sends its VC-3 counts on ``vc3_cnt_i[l]`` (``cpd_vc3_cnt_ev_t``), one TUG-3 per beat
and one beat per TUG-3 and frame of the lane's stream. The beats of one frame are spread over several
cycles, and each is counted on its own. A beat belongs to the transmit frame, and therefore to the
interval, of the cycle in which its ``valid`` is set, so the beats of one frame of the lane can fall in two
intervals when they straddle a second boundary. A beat in the frame-start cycle belongs to the new frame.
At most two beats of one lane and TUG-3 may fall in one transmit frame, which holds because the lane's
frames are as long as the transmit frames. Two beats of one TUG-3 in consecutive cycles are allowed.

The per-frame sums of each lane are not kept in flops. Each lane has two banks of ``T`` words, one RAM per
bank, and the bank of a frame alternates at every frame start. A beat reads its TUG-3's word in the cycle
it arrives and writes the sum back in the next. A beat whose read meets the write of the beat before it,
on the same word, takes that written sum from a forwarding register instead of the RAM. The update pass
reads the closed bank, which no beat writes, once per counter and clears each word after its last read in
the total half. In the large build the banks are RAM tiles, and in the small build flops behind the same
wrapper.

The banks hold no defined value after reset, so for ``T`` cycles after the unit leaves reset they are
cleared and every VC-3 beat of those cycles is ignored. The lanes leave reset with the host, and the first
run of beats that they send after it carries zeros, so no count is lost in the block.

Alarm tree
----------

Each source has a status level (where it is a level) and an event bit. An event bit is set on every change
of its level, in either direction, or on every pulse of a pulse source. It is cleared by writing 1 to it. If
a write of 1 meets a new change in the same cycle, the bit stays set. Levels that are already 1 when the
unit leaves reset raise their events in the first cycles after reset. A group summary bit is set while any
event of the group is set and enabled by its mask, and ``irq`` is high while any summary bit enabled in
``IRQ_ENABLE`` is set.

.. list-table:: Alarm groups
   :header-rows: 1

   * - Summary bit
     - Group
     - Registers
   * - 0
     - West line
     - ``LINE_*`` at 0x0810
   * - 1
     - East line
     - ``LINE_*`` at 0x0820
   * - 2
     - West high-order paths
     - ``HO_EVT`` at 0x0980, ``HO_MASK`` at 0x0844
   * - 3
     - East high-order paths
     - ``HO_EVT`` at 0x09C0, ``HO_MASK`` at 0x0848
   * - 4
     - Global
     - ``GLOBAL_*`` at 0x0830

.. list-table:: Line status and event bits
   :header-rows: 1

   * - Bit
     - Source
     - Kind
   * - 0
     - LOS (includes a stopped receive clock and a receive reset)
     - level
   * - 1
     - OOF
     - level
   * - 2
     - LOF
     - level
   * - 3
     - MS-AIS
     - level
   * - 4
     - MS-RDI
     - level
   * - 5
     - B2 excessive
     - level
   * - 6
     - B2 degraded
     - level
   * - 7
     - J0 TIM
     - level
   * - 8
     - Receive domain in reset
     - level
   * - 9
     - Receive clock stopped
     - level
   * - 16
     - K1/K2 accepted value changed (a report that changes ``RX_K``, or ``rpt_i[l].k_change``)
     - pulse
   * - 17
     - S1 accepted value changed
     - pulse
   * - 18
     - J0 accepted trace changed
     - pulse
   * - 19
     - Received DCCR overflow
     - pulse
   * - 20
     - Received DCCM overflow
     - pulse
   * - 21
     - Received orderwire changed
     - pulse

Pulse sources read as 0 in ``LINE_STS``.

.. list-table:: High-order path status and event bits (per line and slot)
   :header-rows: 1

   * - Bit
     - Source
     - Kind
   * - 0
     - AU-AIS
     - level
   * - 1
     - AU-LOP
     - level
   * - 2
     - HP-TIM
     - level
   * - 3
     - HP-UNEQ
     - level
   * - 4
     - HP-PLM
     - level
   * - 5
     - HP-RDI
     - level
   * - 6
     - LOM
     - level
   * - 7
     - Concatenation indication
     - level
   * - 8
     - Elastic store slip
     - pulse

.. list-table:: Global status and event bits
   :header-rows: 1

   * - Bit
     - Source
     - Kind
   * - 0
     - MSP selects east
     - level
   * - 8
     - MSP switch
     - pulse
   * - 9
     - SNCP switch
     - pulse
   * - 10
     - Tributary sequence error
     - pulse
   * - 11
     - Low-order lane A status change
     - pulse
   * - 12
     - Low-order lane B status change
     - pulse
   * - 13
     - Desynchronizer slip
     - pulse
   * - 14
     - Mapper slip
     - pulse
   * - 15
     - Commit done
     - pulse
   * - 16
     - Accepted J2 of the selected VC-12 changed
     - pulse
   * - 17
     - VC-3 status change, low-order lane A (``status_i.vc3_change[0]``)
     - pulse
   * - 18
     - VC-3 status change, low-order lane B (``status_i.vc3_change[1]``)
     - pulse

Receive section status
----------------------

Each frame report of line l updates ``RX_K``, ``RX_S1`` and ``RX_J0`` of that line on the clock edge that
ends the cycle in which ``rpt_valid_i[l]`` is set. The change events of the same report are set one cycle
later, so a read made after a K1/K2, S1 or J0 event returns the new value. In ``RX_K`` bits 15:11 are K2 bits 1 to 5, which
are accepted together with K1, and bits 10:8 are K2 bits 6 to 8 from their own filter. A report updates
``RX_OW`` only when it carries the E1, F1 and E2 bytes of its frame (``ow_valid``), and the orderwire event
is raised when the new set differs from the one held. No report arrives while a line has no frame
alignment, and the registers then keep their last values. They are zero after a transmit reset. The K1/K2
event is raised by a report whose K1 and K2 differ from ``RX_K`` as well as by one with ``k_change``, so the
first report after a receive reset raises it when it clears a non-zero ``RX_K``.

``RX_J0`` and ``J2_RX`` each have a read buffer. A read of word 0 copies the whole current trace into the
buffer and returns bytes 0 to 3, and reads of words 1 to 3 return bytes of the buffer. Software that reads
word 0 first and then words 1 to 3 therefore always gets one accepted trace, even when a new trace is
accepted between the reads. The buffers are zero after reset.

Both low-order lanes accept the J2 trace of the position selected by ``LO_J2_SEL``, and ``J2_RX`` shows
the trace of the lane named by the lane bit. A flip that changes the slot or the triple clears both lanes'
traces and starts acceptance again, while a change of the lane bit alone switches to the other lane's
trace at once. ``J2_RX_STS`` bit 0 follows the selected lane's accepted flag, and global event bit 16 is
raised when the selected lane accepts a new trace.

J1 traces
~~~~~~~~~

The host keeps the accepted J1 trace of every slot of both lines. The POH monitor passes each J1 byte it
checks to the host with its slot and trace position, numbered as described in :doc:`hopath`. A period is
the run of positions 0 to 15 of one slot (0 to 63 with ``ho.j1_len64``), each byte at the position after
the one before. A period that breaks this sequence is discarded. A trace is accepted when three
consecutive periods are identical, and it replaces the previous one at the end of the third. AU-AIS and
concatenation members deliver no J1 bytes, so the accepted trace is kept through them. A change of
``ho.j1_len64`` restarts the count of every slot.

``TBL_J1_RX`` is read-only and returns one byte per access.

.. list-table::
   :header-rows: 1

   * - Index bits
     - Field
   * - 5:0
     - Byte, 0 to 63
   * - 9:6
     - Slot, 0 to ``N`` - 1
   * - 10
     - Line (0 west, 1 east)

The result holds the byte in bits 7:0, bit 8 is set when the path has an accepted trace, and bit 9 when
that trace was accepted in 64-byte mode. Bytes beyond the accepted length and every byte of a path with no
accepted trace read as zero. A read of byte 0 fixes the trace that later reads of bytes 1 to 63 of the same
path return, until byte 0 of any path is read again. A read of another byte of a path that was not fixed
this way returns its current accepted trace. A write, a set bit in 15:11 and a slot at or above ``N`` are
refused. A read waits while J1 bytes of that line are being stored and takes a few cycles otherwise.

Transmit DCC
------------

Each transmit port has a DCCR FIFO and a DCCM FIFO of 32 bytes, written through ``DCC_TX_DATA`` and read by
the transmit SOH unit at the D byte positions (D1 to D3 from DCCR, D4 to D12 from DCCM), one byte per D
byte in transmission order. When a FIFO is empty at a D byte, the idle byte 0x7E is sent instead. A write
to a full FIFO is refused.

Verification
------------

``dv/unit/test_host.py`` runs the unit in a harness with the timing generator (one-second interval
shortened to 3 frames), both ``cpd_cfg_cdc`` instances on their own receive clocks, and table owners,
status sources and DCC consumers played by the test. Expected values come from the register tables above
and from sums of the stimulus kept by the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``apb_basics``
     - Identification, one wait state, every refusal rule, ``pready`` low through reset and an access
       started in the first cycle after reset
   * - ``config_registers``
     - Reset value and field mask of every configuration register in both copies, refusal while pending,
       ``vc3.j1_len64`` on ``cfg_o`` after each commit
   * - ``commit_at_frame_start``
     - The active copy changes only in a frame-start cycle, once per commit, ``commit_o`` and toggle
       timing, pending held by an owner's busy bit, commit-done event
   * - ``table_access``
     - Routing of all 32 table numbers with index bit 15 clear and set, request held until ready, read
       data, refusals, waiting read of ``TBL_RDATA``, writes refused while busy
   * - ``counters``
     - Snapshot banks over three one-second intervals (two in the large build) against the stimulus sums,
       the VC-3 counters of both lanes among them from beats spread over a frame, some straddling a second
       boundary and some repeating the TUG-3 of the beat before, the length of the update pass, the current
       and total banks once the stimulus stops, totals carried across 2^32 from words moved close to it by
       the testbench, refused indices, clearing by a transmit reset, and beats on every cycle across a
       further reset, of which those in the first ``T`` cycles are ignored
   * - ``alarm_tree``
     - Levels, edge and pulse events, W1C, a clear meeting a new event, masks and their implemented bits,
       summaries and ``irq``, the VC-3 status change events of both lanes
   * - ``receive_status``
     - ``RX_K``, ``RX_S1``, ``RX_OW`` and ``RX_J0`` against the reports played, the orderwire event, the
       K1/K2 event for reports that change ``RX_K`` without ``k_change`` (to zero among them) and none for an
       unchanged one, the read buffer across a trace change between word reads, ``J2_RX`` lane selection
   * - ``j1_traces``
     - Acceptance after three identical periods in both modes, a broken period, the fixed trace across an
       acceptance between byte reads, refusals
   * - ``transmit_dcc``
     - Byte order through the four FIFOs, refusal when full, level register
   * - ``cfg_cdc_resets``
     - Each reset alone after 1, 2, 3 and 2 further commits, an APB access in the first cycle after the
       transmit reset, a flip that lands while a receive domain is in reset
