VC-12 cross-connect and SNCP
============================

The VC-12 cross-connect (``cpd_vc12_xc``) holds the per-E1 connection table and the add inverse table (their
banks, bank flips and add lookup are in ``cpd_vc12_xc_banks``), answers the mapper's add lookups, and runs the per-E1 SNCP selector (``cpd_sncp_sel``). It also holds the
group and TUG-3 tables of the E3 and DS3 tributaries (``cpd_grp_tables``, with the banks that the lookups
read in ``cpd_grp_views`` and ``cpd_grp_bank``) and runs one SNCP selector per group (``cpd_grp_sncp``). It runs on ``tx_clk``. Each E1 ``e`` (0 to 63 x ``N`` - 1) has an add address,
a working drop address in copy A and a protection drop address in copy B. Each address is a VC-4 slot with a
TUG-3, TUG-2, TU-12 triple and its own enable. After reset every E1 ``e`` is added at position ``e`` and dropped from position ``e`` of both
copies, all enabled.

Both tables have two banks. The host writes and reads the shadow bank, and a commit flips each table at the
frame start of its reader: the drop side at ``tm_i.pos.fs``, the add inverse table at ``add_fs_i``. The group
and TUG-3 tables flip with them, and the other units read them, and the group selections, through lookup ports.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``cpd_cfg_sncp_t``
     - Active SNCP settings
   * - ``tm_i``
     - in
     - ``cpd_tx_time_t``
     - Stage-0 timing. ``trib_slot`` picks the E1 evaluated in this cycle, ``frame`` drives the timers.
   * - ``add_fs_i``
     - in
     - ``logic``
     - The mapper's frame start on its own stream
   * - ``add_req_i``, ``add_rsp_o``
     - in, out
     - ``cpd_add_lookup_req_t``, ``cpd_add_lookup_rsp_t``
     - Position to E1 lookup, answered exactly ``ADD_LOOKUP_LAT`` (2) cycles later
   * - ``sts_a_addr_o``, ``sts_a_i``
     - out, in
     - ``tpos_t``, ``cpd_lo_sts_t``
     - Status of the copy A drop position, one cycle after the address
   * - ``sts_b_addr_o``, ``sts_b_i``
     - out, in
     - ``tpos_t``, ``cpd_lo_sts_t``
     - The same for copy B
   * - ``sel_o``
     - out
     - ``cpd_sncp_sel_t``
     - Selection of ``sel_o.e1`` = ``tm_i.trib_slot`` delayed ``SNCP_LAT`` (8) cycles
   * - ``grp_add_idx_i``, ``grp_add_o``
     - in, out
     - ``tug3_t``, ``cpd_grp_view_t``
     - Group entry of the active add bank and the group's selection, for the mapper's ingress and builder
   * - ``grp_g1_idx_i``, ``grp_g1_o``
     - in, out
     - ``tug3_t``, ``cpd_grp_view_t``
     - The same, for the mapper's G1
   * - ``tug3_add_idx_i``, ``tug3_add_o``
     - in, out
     - ``tug3_t``, ``cpd_tug3_view_t``
     - TUG-3 view of the active add bank, for the mapper
   * - ``grp_drop_idx_i``, ``grp_drop_o``
     - in, out
     - ``tug3_t``, ``cpd_grp_view_t``
     - Group entry of the active drop bank and the group's selection, for the desynchronizer
   * - ``tug3_drop_idx_i``, ``tug3_drop_o``
     - in, out
     - ``tug3_t``, ``cpd_tug3_view_t``
     - TUG-3 view of the active drop bank, for the desynchronizer
   * - ``tug3_a_idx_i``, ``tug3_a_o``, ``tug3_b_idx_i``, ``tug3_b_o``
     - in, out
     - ``tug3_t``, ``cpd_tug3_view_t``
     - The same, for the copy A and copy B lanes
   * - ``vc3_sts_a_idx_o``, ``vc3_sts_a_i``
     - out, in
     - ``tug3_t``, ``cpd_vc3_def_t``
     - VC-3 path defects of a copy A TUG-3, one cycle after the index
   * - ``vc3_sts_b_idx_o``, ``vc3_sts_b_i``
     - out, in
     - ``tug3_t``, ``cpd_vc3_def_t``
     - The same for copy B
   * - ``commit_i``, ``commit_busy_o``
     - in, out
     - ``logic``
     - Commit pulse and busy
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``cpd_reg_req_t``, ``cpd_reg_rsp_t``
     - Host table port for ``TBL_VC12_XC``, ``TBL_SNCP_CMD``, ``TBL_GROUP`` and ``TBL_TUG3``
   * - ``switch_o``
     - out
     - ``logic``
     - Pulse with ``sel_o.switched`` and with every group switch

Connection table
----------------

``TBL_VC12_XC`` is addressed with index = E1 x 4 + word. Words 0, 1 and 2 are the add, copy A drop and copy
B drop addresses of the E1. Word 3 is the add inverse entry of the position whose number is the E1 field of
the index, and it is read-only.

.. list-table:: Address word (words 0 to 2)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31
     - Enable
   * - 11:8
     - VC-4 slot, 0 to ``N`` - 1
   * - 6:5
     - K (TUG-3), 1 to 3
   * - 4:2
     - L (TUG-2), 1 to 7
   * - 1:0
     - M (TU-12), 1 to 3

All other bits must be zero. Position = slot x 63 + (K - 1) x 21 + (L - 1) x 3 + (M - 1). Word 3 reads the
owning E1 in its low bits with bit 31 set, or zero when no E1 is added at that position.

A write is refused with ``err`` when the index is at or above 4 x 63 x ``N``, when it targets word 3, when
any field is out of range or a reserved bit is set (also with the enable clear), for word 0 with the
enable set when the shadow inverse table already gives the position to another E1, and for any of words 0
to 2 with the enable set when the TUG-3 of the position (position div 21) is TU-3-structured on that side
in the shadow TUG-3 table. The shadow inverse table holds every accepted write, so a second E1 asking for a
position already taken in the same frame is refused. An accepted word 0 write updates the shadow inverse table as well: the E1's previous position is
released and the new one is taken. Rewriting an E1's own position is accepted.

Two E1s swap their add positions with three writes before one commit: disable the first, move the second
to the first's position, then move the first, enabled, to the second's position. A direct swap is refused at
its first write. Drop addresses are not checked for duplicates, so two E1s may drop the same position.

Reads return the shadow bank.

Commit
------

``commit_busy_o`` rises in the cycle of ``commit_i`` and stays high until both tables have flipped and both
copy-backs are done. While it is high, every table write and every ``TBL_VC12_XC`` read waits with
``ready`` low. Reads of ``TBL_SNCP_CMD`` do not wait for the commit.

The drop banks flip at the edge that ends the first ``tm_i.pos.fs`` cycle after the commit, so the E1
evaluated in the cycle after the frame start is the first to use the new bank. The add inverse banks flip at
the edge that ends the first ``add_fs_i`` cycle after the commit. A lookup presented in the ``add_fs_i``
cycle reads the old bank and every later one the new bank. If a write is still being applied at a frame
start (the few cycles between its acceptance and its last RAM write), that table flips at its next frame
start instead. A group or TUG-3 write in its check cycle or while it moves references holds both flips in the
same way, and the group and TUG-3 tables flip in exactly the cycles in which the banks of ``TBL_VC12_XC``
flip: the drop views (``grp_drop_o``, ``tug3_drop_o``, ``tug3_a_o``, ``tug3_b_o``) with the drop banks and
the add views (``grp_add_o``, ``grp_g1_o``, ``tug3_add_o``) with the add inverse banks. The three tables
therefore always take a commit in the same frame.

After a flip the new active bank is copied into the shadow bank. The drop side copies the entry that the
selector reads in each cycle, so it takes exactly 63 x ``N`` cycles. The inverse side copies in cycles with
no lookup, which the mapper leaves at every SOH, POH and fixed stuff column, so it takes well under a frame.
The group and TUG-3 banks are copied from their master RAMs as described below.

Group and TUG-3 tables
----------------------

``TBL_GROUP`` and ``TBL_TUG3`` have the word layouts, reset values and rules of the Group configuration
section of the interface specification, with 3 x ``N`` entries each. Their shadow bank is held in master RAMs
that only the host side reads: one for the group entries and one per side (add, copy A, copy B) for the
TUG-3 rows. The row of TUG-3 t on a side holds the structure of t on that side, its reference counts and the
fields of the TUG-3 view that the side owns. All counts are kept for the shadow bank.

.. list-table:: TUG-3 row of each side
   :header-rows: 1
   :widths: 16 24 12 48

   * - Side
     - Field
     - Width at ``N`` = 16
     - Contents
   * - All
     - Structure
     - 1 bit
     - ``TUG3_TUG2`` or ``TUG3_TU3``. Reset value ``TUG3_TUG2``.
   * - All
     - E1 references
     - 10 bits
     - Enabled ``TBL_VC12_XC`` words of that side (word 0, 1 or 2) whose position lies in t. Reset value 21.
   * - Add
     - Owner, owner group, owner mode
     - 1, 6 and 2 bits
     - The group whose enabled add address names t, with its mode. There is at most one, because a second
       is refused. Reset value none, with group and mode zero.
   * - Copy A, copy B
     - Group references
     - 6 bits
     - Enabled addresses of that copy in group entries of any mode that name t. Reset value 0.
   * - Copy A, copy B
     - Rated references
     - 6 bits
     - The same, counting only groups in E3 or DS3 mode. Reset value 0.
   * - Copy A, copy B
     - Rate
     - 2 bits
     - The mode of the rated groups, ``TRIB_E1`` while there are none. Reset value ``TRIB_E1``.

Views
~~~~~

A TUG-3 view (``cpd_tug3_view_t``) holds the structure of all three sides (``st``), the add owner
(``add_en``, ``add_group`` and ``add_mode``, the last two zero while ``add_en`` is clear) and the copy A and
copy B rates (``rate_a``, ``rate_b``). It is taken from the three rows of the TUG-3 and written into the
shadow banks whenever a group or TUG-3 write changes one of them, so no reader searches the group table. A
group view (``cpd_grp_view_t``) is the group entry with the group's present selection (see Group selector).

Each lookup port has its own RAM in each bank, and the RAMs of one bank are written together:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Bank
     - RAMs
     - Readers
   * - Add, group entries
     - 2
     - ``grp_add_o``, ``grp_g1_o``
   * - Drop, group entries
     - 3
     - ``grp_drop_o``, the group selector, the ``TBL_SNCP_CMD`` readback
   * - Add, TUG-3 views
     - 1
     - ``tug3_add_o``
   * - Drop, TUG-3 views
     - 3
     - ``tug3_drop_o``, ``tug3_a_o``, ``tug3_b_o``

A lookup presented in cycle c is answered in cycle c + 1 from the bank that is active in cycle c, so a lookup
presented in the cycle of a flip still returns the old bank and one presented in the next cycle the new bank.
A selection written in cycle c is forwarded to a lookup of that group presented in cycle c. Only the command
readback reads the bank of the cycle after its index, because it stands for a register read in that cycle. An index at or above 3 x ``N`` reads entry 0. While the start-up clear runs and in the cycle after
it, every lookup answers the reset values: each group in E1 mode with its addresses disabled and copy A
selected and squelched, each TUG-3 ``TUG3_TUG2`` on all sides with no owner and both rates ``TRIB_E1``.

Host access
~~~~~~~~~~~

An index at or above 3 x ``N`` is refused at once. A read is answered two cycles after the request from the
master RAMs and does not wait for a commit. A write waits while ``commit_busy_o`` is high. In the cycle in
which it is taken the unit reads the old group entry and, for a group word, the row of each side at the
TUG-3 named by the new address of that side, or for a TUG-3 word, the three rows of that TUG-3. The check
cycle that follows decides the write from these reads alone, so every refusal is answered in the cycle after
the check, three cycles after the request. An accepted TUG-3 word writes its rows and view in the check cycle
and is answered in the same way.

An accepted group word writes the entry into the master and both shadow banks in the check cycle and then
moves its references. Each side whose enable, TUG-3 or mode changes gives up its old reference and takes its
new one, the old references first. A move reads the three rows of one TUG-3 in one cycle and writes the
changed row and the view in the next, so the write is answered between 3 and 15 cycles after the request. An
accepted E1 word moves its E1 reference in the same way after it has been answered, and the next
``TBL_VC12_XC`` write waits until that is done. Rewriting the present values moves nothing.

Every check is a single look at one structure bit, one owner or the counts of one TUG-3, selected by the
written value, with the entry's old value read beside it, and no search:

.. list-table:: Refusals
   :header-rows: 1
   :widths: 60 40

   * - Write refused
     - Pulse in ``u_vc12_xc``
   * - ``TBL_VC12_XC``, ``TBL_SNCP_CMD``: index out of range or another table number
     - ``refuse_index``
   * - ``TBL_VC12_XC``: field out of range, reserved bit set, or a write to word 3
     - ``refuse_field``
   * - ``TBL_SNCP_CMD``: command above 5 or a reserved bit set
     - ``refuse_cmd``
   * - Word 0 with the enable set at a position another E1 takes
     - ``refuse_dup``
   * - An enabled E1 word into a TU-3-structured TUG-3 on its side
     - ``refuse_tu3``
   * - ``TBL_GROUP``, ``TBL_TUG3``: index at or above 3 x ``N``
     - ``u_grp_tables.refuse_index``
   * - A group or TUG-3 word with a reserved bit set or a field out of range (mode 3, slot of ``N`` or more,
       k = 3), whatever the enables
     - ``u_grp_tables.refuse_field``
   * - An enabled group address into a TUG-2-structured TUG-3
     - ``u_grp_tables.refuse_grp_tug2``
   * - An enabled add address into a TUG-3 that another group owns
     - ``u_grp_tables.refuse_add_taken``
   * - An enabled drop address of an E3 entry into a TUG-3 whose rate on that copy is DS3 while its rated
       references, less the entry's own old reference, are not zero, and the same with E3 and DS3 exchanged
     - ``u_grp_tables.refuse_rate``
   * - A TUG-3 word that makes a side ``TUG3_TU3`` while its E1 count is not zero
     - ``u_grp_tables.refuse_to_tu3``
   * - A TUG-3 word that makes a side ``TUG3_TUG2`` while it has an owner (add) or group references (copies)
     - ``u_grp_tables.refuse_to_tug2``

Each pulse is high in the cycle that decides the refusal. A refused write changes neither the shadow bank nor
any count. Because the counts are kept for the shadow bank and the banks only ever receive accepted writes and
copies of the master, the rules hold in every active bank.

Copy-back
~~~~~~~~~

After a flip of either side the master RAMs are copied into the shadow banks of both sides, one entry per
cycle, so the copy takes 3 x ``N`` cycles. The copy rewrites the values that a side's shadow bank already
holds, and it is what brings the bank that the flip retired up to date. Every flip restarts it from entry 0,
and a side whose copy has not finished does not flip again. A write in the cycle of a flip is dropped,
because either bank may then be read at the written address, and the restart rewrites it. The copy pauses
in any cycle in which a host access reads the master RAMs, and ``commit_busy_o`` stays high until it ends.

Add lookup
----------

A request presented in cycle t (``add_req_i.valid`` and ``pos``) is answered in cycle t + 2 by
``add_rsp_o.equipped`` and ``add_rsp_o.e1`` from the active inverse bank. A cycle with no request answers
``equipped`` = 0 two cycles later.

SNCP selector
-------------

The selector evaluates one E1 per cycle, in the order of ``tm_i.trib_slot``, so every E1 is evaluated once
every 63 x ``N`` cycles. It reads the E1's active drop entry, asks both lanes for the status of the two drop
positions, and delivers the result on ``sel_o`` exactly ``SNCP_LAT`` cycles after the evaluation slot, which
is ahead of that E1's egress visit.

Per copy, with the copy's drop enable:

* SF = drop disabled, or TU-AIS, TU-LOP, UNEQ, PLM, or TIM while ``cfg_i.tim_sf`` is set (slot AIS and HO
  squelch arrive as TU-AIS). PLM is a signal fail because the destuffer cannot read C and S bits of another
  mapping, so an E1 whose copies both show PLM carries all-ones;
* SD = BIP-2 excessive while ``cfg_i.sd_enable`` is set.

Hold-off applies to both SF and SD of a copy. The first evaluation that sees the defect records the frame
count. The defect is acted on once the frame count has advanced by ``cfg_i.holdoff_frames`` or more since
then, so a hold-off of h frames lasts between h - 1 and h frames. A value of 0 acts at once. A disabled drop
is acted on at once. The defect must stay present at every evaluation, or the hold-off starts again.

.. list-table:: Request priority, highest first
   :header-rows: 1
   :widths: 35 65

   * - Request
     - Selection
   * - Lockout (command 1)
     - A
   * - SF on B
     - A
   * - Forced to B (command 2)
     - B
   * - Forced to A (command 3)
     - A
   * - SF on A
     - B
   * - SD on A only
     - B
   * - SD on B only
     - A
   * - SD on both
     - Unchanged
   * - Manual to B (command 4)
     - B
   * - Manual to A (command 5)
     - A
   * - None, on B, non-revertive
     - B
   * - None, on B, revertive
     - A at once after a clear command, otherwise B while wait-to-restore runs, then A
   * - None, on A
     - A

Wait-to-restore starts at the first evaluation on B with no request and runs for ``cfg_i.wtr_frames``
frames counted like the hold-off (between ``wtr_frames`` - 1 and ``wtr_frames``). Any request stops it. A
``wtr_frames`` of 0 reverts at once. A clear command (0) that finds a revertive selection on B with no
request returns it to A at the next evaluation, with no wait-to-restore. This covers
the clear that ends a forced or manual switch to B and a clear written while wait-to-restore runs.

An evaluation reads ``cfg_i`` once, in the cycle in which the lanes' status arrives, and carries
``revertive``, ``wtr_frames`` and whether a hold-off is set to the decision a cycle later. An evaluation in
flight when the host flips the active copy therefore uses the old or the new settings throughout, never a mix
of both. The group selector of each TUG-3 follows the same rule.

Timers
~~~~~~

No timer is decremented. Each E1's selector state keeps the frame count at which its two hold-offs and its
wait-to-restore started, and every evaluation of that E1 compares the modular difference between the current
frame count and the start with the setting. This costs one subtraction per evaluation, however many timers
run.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Timer
     - Setting width
     - Largest setting
     - Start kept
   * - Hold-off, per copy
     - 20 bits
     - 1,048,575 frames (131 s)
     - Low 21 bits of the frame count
   * - Wait-to-restore
     - 24 bits
     - 16,777,215 frames (35 min)
     - 25-bit frame count

Operators set hold-off up to 10 s (80,000 frames) and wait-to-restore up to 12 minutes (5,760,000 frames),
so both fit with room to spare.

The 25-bit frame count is ``tm_i.frame`` extended by a count of its wraps, so it wraps every 2^25 frames
(70 minutes). A difference taken modulo 2^k is exact while the true elapsed time is below 2^k frames. Every E1
is evaluated once every 63 x ``N`` cycles, about 38 times per frame, so the elapsed count grows by at most 1
between two evaluations. The first evaluation at which it reaches the setting ends the timer, which is
therefore at most 2^20 - 1 frames for a hold-off and 2^24 - 1 for wait-to-restore. Both are below the
modulus of their difference (2^21 and 2^25), so no running timer can see its difference wrap. An expired
hold-off keeps an expired flag and stops comparing, so a defect that lasts longer than the modulus stays
expired.

``sel_o.sel_b`` is the selection, ``sel_o.pos_a`` and ``sel_o.pos_b`` are the two drop positions, and
``sel_o.switched`` is set on the evaluation where the selection changes. ``sel_o.squelch`` is set when the
selected copy has SF without hold-off, which includes a disabled drop, so an E1 with neither drop enabled is
always squelched. While both copies fail the selection is A and squelched.

``TBL_SNCP_CMD`` is addressed by E1. A write of 0 to 5 in bits 2:0 (all other bits zero) sets the E1's
command, which stays until the next command write. Other values are refused. The command takes effect at the
E1's next evaluation. A read returns the selector's view from its last evaluation:

.. list-table:: TBL_SNCP_CMD read
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 2:0
     - Command seen
   * - 7
     - Toggles with every command write the selector has seen
   * - 8
     - Copy B selected
   * - 9
     - Wait-to-restore running
   * - 12
     - SF on A after hold-off
   * - 13
     - SD on A after hold-off
   * - 14
     - SF on B after hold-off
   * - 15
     - SD on B after hold-off

A command write reads the selector's toggle and writes its complement, and it waits while that E1 is being
evaluated, so it never meets the selector's read of the same entry. A read waits in the same way, because
the readback RAM returns undefined data when it is read in the cycle in which the selector writes the same
entry. Either access therefore waits at most 4 cycles.

Group selector
--------------

Each group g has a selector with the rules, settings, commands, timers and readback of the E1 selector. It is
a second ``cpd_sncp_sel`` with 3 x ``N`` entries, so the state, command and readback RAMs hold one entry per
group, in tiles at ``N`` = 16. The group is evaluated once per rotation, in the cycle in which
``tm_i.trib_slot`` is 21g, which the unit finds by following the rotation with a group and visit count rather
than by dividing the slot number. In every cycle the selector reads the entry of the slot's group from its own
RAM of the drop bank. This read uses the bank of its own cycle, so an evaluation in the cycle of a drop flip
still sees the old entry. One cycle after the evaluation the two drop TUG-3s go out on ``vc3_sts_a_idx_o``
and ``vc3_sts_b_idx_o``, and the lanes' defects arrive in the cycle after.

Per copy, SF is a disabled drop address, ``ais``, ``lop``, ``uneq`` or ``plm``, or ``tim`` while
``cfg_i.tim_sf`` is set. SD is ``exc`` while ``cfg_i.sd_enable`` is set. ``deg`` and ``rdi_tx`` are not used.
The result is written into the selection RAMs, one per port that carries a group view, ``SNCP_LAT`` - 1
cycles after the evaluation. The selection seen by a lookup therefore changes only in the cycle ``SNCP_LAT``
cycles after the evaluation, the cycle in which ``sel_o`` carries E1 21g, and holds until the same cycle of
the next rotation. ``squelch`` is set when the selected copy has SF without hold-off, which includes a
disabled address.

A group comes back every 63 x ``N`` cycles, and its last state write (the selection) lands ``SNCP_LAT`` - 1
cycles after its evaluation, so every read of a group's state follows the write of its previous evaluation
and no forwarding is needed. An elaboration check holds 63 x ``N`` above ``SNCP_LAT``, and the assertion
``a_revisit_past_pipeline`` that no group is evaluated while an evaluation of it is in the pipeline.

A group in E1 mode is parked. Its selector writes a cleared state (copy A, no timer) at every evaluation,
raises no switch and shows copy A squelched. The E1 selector parks the 21 E1s of a group in E3 or DS3 mode in
the same way, so an E1 whose group returns to E1 mode starts on copy A with no timer running and its command
kept. When a drop flip gives a group a new mode other than E1, or new drop addresses in E3 or DS3 mode, the
group's next evaluation starts from the cleared state, so the new path starts on copy A with no timer
running. The selector finds this without looking at the flip: it keeps the mode and drop addresses of each
group's last evaluation in a RAM and starts from the cleared state when the entry it reads differs. Flips are
a frame apart and every group is evaluated once per rotation, so this gives the same evaluations as a
comparison of the two banks at the flip.

Two named signals of the group selector ``u_grp_sncp.u_sel`` mark its timers: ``holdoff_expire`` is high at
an evaluation in which a running hold-off of either copy reaches its setting, and ``wtr_expire`` at an
evaluation in which a running wait-to-restore reaches its setting and the group returns to copy A. The E1
selector ``u_sel`` has the same signals.

While group g is in E3 or DS3 mode in the active drop bank, a read of entry 21g of ``TBL_SNCP_CMD`` returns
the group selector's readback in the layout of the E1 readback. The unit finds g, and whether the index is
21g, as (index x 3,121) >> 16, which equals the index divided by 21 for every E1 index of both builds, and it
reads the group's mode from a third RAM of the drop bank. A command written to entry 21g goes to both the
E1 selector of E1 21g and the group selector, each with its own toggle, so it applies to whichever selector
the slot has next. The group is evaluated in the same cycle as E1 21g, so the wait for an evaluation in
flight covers both.

A group switch pulses ``switch_o`` in the cycle ``SNCP_LAT`` cycles after the evaluation. In that cycle
``sel_o`` carries E1 21g, which is parked whenever the group is not, so an E1 switch and a group switch never
fall in the same cycle.

Reset
-----

After ``rst_n`` rises the unit writes the identity map into all banks, clears every command and selector
state, and answers no host access for 63 x ``N`` cycles. ``sel_o`` shows copy A squelched and add lookups
answer unequipped during that time. The same sweep writes the reset values of the group and TUG-3 tables
into their master RAMs and both banks: every group in E1 mode with its addresses disabled, every TUG-3
``TUG3_TUG2`` on all sides with 21 E1 references per side, no owner, no group reference and both rates
``TRIB_E1``. It also clears the group selectors' state, kept paths and selections, so each group shows copy A
squelched until its first evaluation.

Verification
------------

``dv/unit/test_vc12_xc.py`` runs the unit in the harness ``dv/unit/cpd_vc12_xc_tb.sv``, which generates the
timing and ``add_fs_i`` seven cycles after each frame start, answers the status ports from tables the test
writes, records the last selection of every E1, and counts any ``sel_o.e1`` that is not ``trib_slot``
delayed ``SNCP_LAT``. It also answers the VC-3 defect lookups from tables the test writes, counts every
``switch_o`` pulse, and lets the test drive every view lookup. While the test leaves it alone, the
``grp_g1`` port sweeps the groups one a cycle, and the harness counts any selection that changed since the
last look at that group without a cycle ``SNCP_LAT`` after ``trib_slot`` = 21g in between. A Python model of
the shadow and active tables gives the expected refusals, readbacks and lookups. Its group model finds every
reference, owner and rate by searching all entries, which the unit never does, so the counts and views are
checked against an independent implementation. The active tables are read back through every port of a side,
which must agree.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Contents
   * - ``vc12_xc_tables``
     - Access in the first cycle after reset, identity readback and lookups, every refusal, the same add
       address twice in one frame, a direct swap refused and the three-step swap accepted, back-to-back
       lookups across the flip (old map up to the ``add_fs_i`` cycle, new map after it), a write held by the
       commit that lands in the shadow bank only, drop changes on ``sel_o``, and a reset in mid-traffic
   * - ``sncp_selector``
     - SF on A within one rotation, non-revertive hold, SF on B, both copies failed, wait-to-restore and its
       cancellation by clear, hold-off with a short and a long defect, forced, lockout and manual commands
       against SF, SD enable, SD on both copies, TIM with and without ``tim_sf``, disabled drops
   * - ``sncp_timers``
     - Hold-off of 80,000 frames and wait-to-restore of 5,760,000 frames, then the largest setting of each
       started so that the frame count wraps while it runs, and a hold-off restarted by a defect that cleared.
       Each timer must end between its setting and its setting plus one rotation. The harness input
       ``frame_step`` advances the frame count by that many frames every cycle, so a run of 10^8 frames takes
       a few thousand cycles, and the last rotations before each expiry run at one frame per cycle.
   * - ``sncp_settings_in_flight``
     - An E1 on B with SD on A, while the settings change between SD ignored and non-revertive and SD
       enabled and revertive with no wait-to-restore, once in every cycle of the rotation. Either copy keeps
       B, and only the requests of the first with the revert rule of the second would select A, so the E1
       must never leave B.
   * - ``sncp_timer_requests``
     - A 3-frame hold-off started and ended by SD alone, an 8-frame hold-off on A started under forced to B
       and still running under manual to A, lockout and a clear, then ending on A's SF, and wait-to-restore
       stopped by SD on A, by SD on B and by each command. After each step the selection and squelch
       are checked against a model of the request table and the hold-off, and the readback against its SF,
       SD and wait-to-restore flags.
   * - ``group_tables``
     - Access in the first cycle after reset and the reset readback. Every refusal of the group and TUG-3
       rules and of the E1 rule into a TU-3-structured TUG-3, each followed by a readback of both tables and
       of the E1 words involved, and by a write that the model accepts or refuses. Counts through E1 moves,
       a group moving between TUG-3s, mode changes and rewrites of present values. Lookups held on a changed
       group and TUG-3 on all six view ports across a commit: a lookup presented in the first
       ``tm_i.pos.fs`` or ``add_fs_i`` cycle after the commit returns the old bank of its side and one
       presented in the next cycle the new bank, with the values of the model. A
       group write held by a commit that lands in the shadow bank only, a group write moving a reference at a
       drop frame start that holds the drop views for one frame while the add views flip at their own frame
       start, the active tables and views after each commit, and a transmit reset with the reset views and
       selection
   * - ``group_views``
     - Eight batches of random group and TUG-3 writes over six TUG-3s (fewer at ``N`` = 1), each batch
       committed and the active group entries, owners and rates of both sides compared with the model, then
       the shadow readback
   * - ``group_selector``
     - A group in E3 mode on TU-3-structured TUG-3s: parked groups and E1s, SF on A moving within one
       rotation with one ``switch_o`` pulse, non-revertive hold, SF on B, both copies failed, PLM, TIM with
       and without ``tim_sf``, SD with and without ``sd_enable``, degraded and RDI ignored, hold-off,
       wait-to-restore, forced, lockout and manual commands through entry 21g and its readback, entry 0 of a
       group in E1 mode staying with E1 0, a change to DS3 and a change of drop addresses each restarting on
       copy A with no timer, and a command kept across the return to E1 mode

Measured at ``N`` = 1, where a rotation is 63 cycles and so 63 frames of the fast count:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Timer
     - Setting (frames)
     - Ended after (frames)
     - Start
   * - Hold-off
     - 80,000
     - 80,046
     - frame count 0
   * - Wait-to-restore
     - 5,760,000
     - 5,760,037
     - frame count 80,048
   * - Hold-off
     - 1,048,575
     - 1,048,606
     - frame count 33,029,903, across the wrap at 2^25
   * - Wait-to-restore
     - 16,777,215
     - 16,777,278
     - frame count 61,516,221, across the wrap at 2^26

Timing estimate
---------------

Mapped at ``N = 16`` by Yosys and ABC onto the ASAP7 RVT slow-corner libraries, with the RAM wrappers as
black boxes, buffering and sizing, and no wire load, the longest path between registers and RAM ports is
910 ps for ``cpd_sncp_sel`` mapped alone and 863 ps for the whole ``cpd_vc12_xc`` flattened. This is an
estimate, not a sign-off, and no layout has been run. The figures were taken before the group and TUG-3
tables and the group selector were added, and the unit has not been mapped since.


Size
----

Generic cells of the unit at ``N`` = 16 by ``make cells CELLS_UNIT=cpd_vc12_xc``, each RAM tile counted as one
cell:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Tree
     - Cells
     - Flip-flops
     - RAMs
   * - Group and TUG-3 tables, counts and group selections in registers
     - 72,187
     - 8,981
     - 60
   * - Held in RAMs as described here
     - 17,040
     - 1,086
     - 87

At ``N`` = 1 the unit has 11,782 cells and 838 flip-flops, so the flip-flops no longer grow with the number of
TUG-3s.
