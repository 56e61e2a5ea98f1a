import random

from .sdh import D_MASK, I_MASK, NDF_ENABLE, NDF_NORMAL, SS_TU12, VC4_BYTES, VC4_COLS, bip2
from .vc12 import MFI_J2, MFI_K4, VC12_BYTES, vc4_column_info

TU12_PER_VC4 = 63
TU_BYTES = 144

COLUMN_MAP = [info[1:] if info[0] == "tu" else None for info in map(vc4_column_info, range(VC4_COLS))]
BIP2_TABLE = [bip2([byte]) for byte in range(256)]


def crc7(message):
    """CRC-7 (x^7 + x^3 + 1) of a 16-byte trace, taken with the CRC bits of the first byte as zero."""
    reg = 0
    for index, byte in enumerate(message):
        byte = byte & 0x80 if index == 0 else byte
        for bit in range(7, -1, -1):
            top = ((reg >> 6) & 1) ^ ((byte >> bit) & 1)
            reg = (reg << 1) & 0x7F
            if top:
                reg ^= 0x09
    return reg


def trace_message(text):
    """16-byte trace, marker bit and CRC-7 in the first byte."""
    body = [ord(ch) & 0x7F for ch in text.ljust(15)[:15]]
    message = [0x80] + body
    message[0] |= crc7(message)
    return message


class Vc12Gen:
    """Generates successive VC-12 multiframes (140 bytes) with V5, J2, N2 and K4."""

    def __init__(self, rng, label=0b010, trace=None):
        self.rng = rng
        self.label = label
        self.rei = 0
        self.rfi = 0
        self.rdi = 0
        self.erdi = 0
        self.trace = trace or trace_message("copepod")
        self.bip_mask = 0
        self.count = 0
        self.prev_bip = 0

    def next(self):
        data = [self.rng.getrandbits(8) for _ in range(VC12_BYTES)]
        data[0] = (((self.prev_bip ^ self.bip_mask) << 6) | (self.rei << 5) | (self.rfi << 4) |
                   (self.label << 1) | self.rdi)
        self.bip_mask = 0
        data[MFI_J2] = self.trace[self.count % 16]
        data[70] = 0
        data[MFI_K4] = self.erdi << 1
        self.count += 1
        self.prev_bip = bip2(data)
        return data


def tu_offset(idx):
    if idx < 36:
        return idx + 104
    if idx < 72:
        return idx - 37
    if idx < 108:
        return idx - 38
    return idx - 39


class Tu12Tx:
    """One TU-12 on the sending side. Events are keyed by multiframe number."""

    def __init__(self, gen, ptr):
        self.gen = gen
        self.ptr = ptr
        self.cur = None
        self.cur_i = 0
        self.need_seek = True
        self.events = {}
        self.built = {}
        self.last = None

    def _seek(self, mfi):
        if self.cur is None or mfi < self.cur_i:
            self.cur = self.gen.next()
        self.cur_i = mfi

    def _data(self):
        if self.cur is None or self.cur_i == VC12_BYTES:
            self.cur = self.gen.next()
            self.cur_i = 0
        mfi = self.cur_i
        self.cur_i += 1
        return (self.cur[mfi], mfi)

    def multiframe(self, n):
        if n not in self.built:
            if self.last is not None:
                for missing in range(self.last + 1, n):
                    self._build(missing)
            self._build(n)
        return self.built[n]

    def _build(self, n):
        self.last = n
        event = self.events.get(n)
        if callable(event):
            event = event(self)
        if event == "ais":
            self.built[n] = [(0xFF, None)] * TU_BYTES
            self.need_seek = True
            return
        p = self.ptr
        ndf, ss, value, jump = NDF_NORMAL, SS_TU12, p, None
        if event == "inc":
            value = p ^ I_MASK
        elif event == "dec":
            value = p ^ D_MASK
        elif event == "inv":
            ss = 0b00
        elif isinstance(event, tuple) and event[0] == "err":
            value = p ^ event[1]
        elif isinstance(event, tuple):
            kind, jump = event
            value = jump
            ndf = {"ndf": NDF_ENABLE, "ndf1": 0b0001, "new": NDF_NORMAL}[kind]
        v1 = (ndf << 4) | (ss << 2) | (value >> 8)
        v2 = value & 0xFF
        if self.need_seek:
            self._seek((105 - p) % VC12_BYTES)
            self.need_seek = False
        out = [None] * TU_BYTES
        out[0] = (v1, None)
        for idx in range(1, 36):
            out[idx] = self._data()
        out[36] = (v2, None)
        if jump is not None:
            p = jump
            self._seek((0 - p) % VC12_BYTES)
        for idx in range(37, 72):
            out[idx] = self._data()
        if event == "dec":
            out[72] = self._data()
            p = (p - 1) % VC12_BYTES
        else:
            out[72] = (0, None)
        if event == "inc":
            out[73] = (0, None)
            p = (p + 1) % VC12_BYTES
        else:
            out[73] = self._data()
        for idx in range(74, 108):
            out[idx] = self._data()
        out[108] = (0, None)
        for idx in range(109, TU_BYTES):
            out[idx] = self._data()
        self.ptr = p
        self.built[n] = out


class Source:
    """One VC-4 source per slot: its AU-4 offset, TU multiframe phase and 63 TU-12s."""

    def __init__(self, rng, slot, au_offset, mf_phase, ptrs, label=0b010, trace=None):
        self.slot = slot
        self.au_offset = au_offset
        self.mf_phase = mf_phase
        self.tu = [Tu12Tx(Vc12Gen(random.Random(rng.getrandbits(32)), label, trace), ptrs[p])
                   for p in range(TU12_PER_VC4)]


class BeatLayout:
    """Bit layout of cpd_tx_beat_t for a build size, most significant field first."""

    def __init__(self, n):
        self.n = n
        self.col_w = max(1, (270 * n - 1).bit_length())
        self.slot_w = (n - 1).bit_length() if n > 1 else 1
        side = [("au_ais", 1), ("squelch", 1), ("renew", 1), ("mf_valid", 1), ("mf", 2),
                ("vc4_col", 9), ("vc4_row", 4), ("group", 2)]
        fields = [("fs", 1), ("row", 4), ("col", self.col_w), ("slot", self.slot_w), ("soh", 1),
                  ("hptr", 1), ("pl", 1), ("j1", 1), ("data", 8)] + side
        self.shift = {}
        pos = sum(w for _, w in fields)
        self.width = pos
        for name, w in fields:
            pos -= w
            self.shift[name] = pos

    def pack(self, **f):
        v = 0
        for name, value in f.items():
            v |= value << self.shift[name]
        return v


class SlotPlan:
    """What one slot carries in one line frame."""

    def __init__(self, source, au_ais=False, squelch=False, renew=False, mf_lost=False):
        self.source = source
        self.au_ais = au_ais
        self.squelch = squelch
        self.renew = renew
        self.mf_lost = mf_lost


class LineBuilder:
    """Builds the lane's input stream frame by frame and records every TU-12 byte it places."""

    def __init__(self, n):
        self.n = n
        self.layout = BeatLayout(n)
        self.beats = []
        self.events = {}
        self.slot_flag = [False] * n
        self.slot_gen = [0] * n
        self.slot_mf = [False] * n
        self.slot_sync = [0] * n

    def frame(self, f, plans):
        n = self.n
        lay = self.layout
        for row in range(9):
            for col in range(270 * n):
                slot = col % n
                plan = plans[slot]
                index = len(self.beats)
                fs = 1 if (row == 0 and col == 0) else 0
                if col < 9 * n:
                    hptr = 1 if row == 3 else 0
                    self.beats.append(lay.pack(fs=fs, row=row, col=col, slot=slot, soh=1 - hptr, hptr=hptr,
                                               au_ais=int(plan.au_ais) if hptr else 0,
                                               squelch=int(plan.squelch) if hptr else 0,
                                               renew=int(plan.renew) if hptr else 0))
                    if hptr:
                        self._slot_flag(slot, plan)
                    continue
                if plan.au_ais:
                    self.beats.append(lay.pack(row=row, col=col, slot=slot, data=0xFF, au_ais=1,
                                               squelch=int(plan.squelch), renew=int(plan.renew)))
                    continue
                src = plan.source
                j = row * VC4_COLS + (col - 9 * n) // n
                v = (j - src.au_offset) % VC4_BYTES
                vf = f if j >= src.au_offset else f - 1
                vrow, vcol = divmod(v, VC4_COLS)
                mfn, fr = divmod(vf + src.mf_phase, 4)
                info = COLUMN_MAP[vcol]
                data = 0
                if info is not None:
                    k, l, m, tucol = info
                    p = k * 21 + l * 3 + m
                    idx = fr * 36 + vrow * 4 + tucol
                    data, truth = src.tu[p].multiframe(mfn)[idx]
                    position = slot * TU12_PER_VC4 + p
                    # a TU-12 byte without a multiframe phase is not taken, and the first one after a labelled
                    # byte counts a loss of the phase for the slot
                    if not plan.squelch:
                        if plan.mf_lost and self.slot_mf[slot]:
                            self.slot_sync[slot] = (self.slot_sync[slot] + 1) % 4
                        self.slot_mf[slot] = not plan.mf_lost
                    if not plan.mf_lost:
                        self.events.setdefault(position, []).append(
                            (index, idx, data, truth, plan.renew, plan.squelch, self.slot_gen[slot],
                             self.slot_sync[slot]))
                self.beats.append(lay.pack(row=row, col=col, slot=slot, pl=1, j1=int(v == 0), data=data,
                                           squelch=int(plan.squelch), renew=int(plan.renew),
                                           mf_valid=int(not plan.mf_lost), mf=fr, vc4_col=vcol, vc4_row=vrow))

    def _slot_flag(self, slot, plan):
        flag = plan.au_ais or plan.squelch
        if flag and not self.slot_flag[slot]:
            self.slot_gen[slot] = (self.slot_gen[slot] + 1) % 4
        self.slot_flag[slot] = flag

    def write(self, path):
        digits = (self.layout.width + 3) // 4
        with open(path, "w") as fh:
            for b in self.beats:
                fh.write(f"{b:0{digits}x}\n")


class RefTu:
    """Reference TU-12 pointer interpreter and byte locator for one position."""

    NORM, AIS, LOP = 0, 1, 2

    def __init__(self):
        self.state = self.LOP
        self.ptr = 0
        self.new_ptr = 0
        self.new_count = 0
        self.inv_count = 0
        self.ais_count = 0
        self.age = 0
        self.v1 = None
        self.just = None
        self.mark_ndf = False
        self.mark_inc = False
        self.fast = False
        self.lost = False
        self.hold = False
        self.renew_prev = False
        self.gen = 0
        self.sync = 0
        self.last_idx = 0
        self.j2_idx = 0

    def _enter_norm(self, value, ndf, lost=False):
        # only an NDF restarts the spacing of adjustments, and after a loss of the multiframe phase a
        # normal pointer counts as one more pointer
        self.state = self.NORM
        self.ptr = value
        self.mark_ndf = True
        self.hold = False
        self.inv_count = self.ais_count = self.new_count = 0
        if ndf:
            self.age = 0
        elif lost:
            self.age = min(self.age + 1, 3)
        else:
            self.age = 3
        self.just = None

    def _pointer(self, v1, v2):
        value = ((v1 & 3) << 8) | v2
        ndf = v1 >> 4
        ss_ok = ((v1 >> 2) & 3) == SS_TU12
        in_range = value < VC12_BYTES
        near = lambda a, b: bin(a ^ b).count("1") <= 1
        enabled, normal = near(ndf, NDF_ENABLE), near(ndf, NDF_NORMAL)
        fast, self.fast = self.fast, False
        lost, self.lost = self.lost, False
        if v1 == 0xFF and v2 == 0xFF:
            self.inv_count = self.new_count = 0
            self.ais_count += 1
            if self.ais_count >= 3:
                self.ais_count = 2
                self.state = self.AIS
                self.hold = False
            return
        if ss_ok and in_range and (enabled or (fast and normal)):
            self._enter_norm(value, enabled, lost)
            return
        diff = value ^ self.ptr
        i_inv = bin(diff & I_MASK).count("1") >= 3
        d_inv = bin(diff & D_MASK).count("1") >= 3
        if self.state == self.NORM and normal and ss_ok and self.age == 3 and i_inv != d_inv:
            self.just = "inc" if i_inv else "dec"
            self.inv_count = self.ais_count = self.new_count = 0
            self.age = 0
            if lost:
                self.hold = False
                self.mark_ndf = True
            return
        if self.state == self.NORM and normal and ss_ok and in_range and value == self.ptr:
            self.hold = False
            self.inv_count = self.ais_count = self.new_count = 0
            self.age = min(self.age + 1, 3)
            return
        self.ais_count = 0
        self.age = min(self.age + 1, 3)
        if normal and ss_ok and in_range:
            if self.new_count and value == self.new_ptr:
                self.new_count += 1
            else:
                self.new_ptr, self.new_count = value, 1
        else:
            self.new_count = 0
        if self.new_count == 3:
            self._enter_norm(self.new_ptr, False)
            return
        if self.state != self.LOP:
            self.inv_count += 1
            if self.inv_count == 8:
                self.state = self.LOP
                self.inv_count = 0

    def byte(self, idx, data, renew, slot_ais, gen, sync=0):
        """(mfi, data, inc, dec, ndf, j2 index, early marker) for a VC-12 byte that leaves the lane.

        sync counts the slot's losses of the multiframe phase, during which bytes went by unlabelled.
        """
        if slot_ais or gen != self.gen:
            self.state = self.AIS
            self.inv_count = self.new_count = self.ais_count = 0
            self.v1 = None
            self.just = None
            self.mark_ndf = self.mark_inc = False
            self.lost = self.hold = False
            self.gen = gen
        if sync != self.sync and self.state == self.NORM:
            # a V1 or V2 may have gone by, so the pointer waits for the next pointer word
            self.fast = self.lost = self.hold = True
            self.v1 = None
            self.just = None
            self.mark_inc = False
            self.new_count = 0
            # the pointer words of the multiframes that went by count toward the spacing of adjustments,
            # taking the gap as less than one multiframe
            wrapped = idx <= self.last_idx
            words = int(wrapped and idx != 0) + int(self.last_idx < 36)
            self.age = min(self.age + words, 3)
        self.sync = sync
        self.last_idx = idx
        if renew and not self.renew_prev:
            self.fast = True
            self.lost = False
            self.hold = True
            self.v1 = None
            self.just = None
            self.mark_inc = False
        self.renew_prev = renew
        if slot_ais:
            return None
        norm = self.state == self.NORM
        out = None
        if idx == 0:
            self.v1 = data
            self.just = None
        elif idx == 36:
            if self.v1 is not None:
                self._pointer(self.v1, data)
                self.v1 = None
        elif idx == 72:
            if self.just == "dec":
                out = ((35 - self.ptr) % VC12_BYTES, False, True)
                self.ptr = (self.ptr - 1) % VC12_BYTES
                self.just = None
        elif idx == 108:
            pass
        elif idx == 73 and self.just == "inc":
            self.ptr = (self.ptr + 1) % VC12_BYTES
            self.just = None
            self.mark_inc = norm
        else:
            out = ((tu_offset(idx) - self.ptr) % VC12_BYTES, False, False)
        if out is None or not norm or self.hold:
            return None
        mfi, _, dec = out
        j2_idx, early = None, False
        if mfi == MFI_J2:
            early = bool(data & 0x80) and self.j2_idx != 15
            self.j2_idx = 0 if data & 0x80 else (self.j2_idx + 1) % 16
            j2_idx = self.j2_idx
        result = (mfi, data, self.mark_inc, dec, self.mark_ndf, j2_idx, early)
        self.mark_ndf = self.mark_inc = False
        return result


class RefMon:
    """Reference VC-12 path monitor for one position, fed with what the lane emits."""

    def __init__(self, exc_thr=8, deg_thr=2):
        self.exc_thr = exc_thr
        self.deg_thr = deg_thr
        self.last_mfi = 0
        self.bip_ok = False
        self.bip = 0
        self.bip_total = 0
        self.rei_total = 0
        self.filters = {"label": [0b010, 0, 0b010], "rdi": [0, 0, 0], "rfi": [0, 0, 0],
                        "erdi": [0, 0, 0]}
        self.win_count = 0
        self.win_err = 0
        self.exc = self.deg = False
        self.tim_en = False
        self.j2_sync = False
        self.j2_mis = False
        self.j2_message = []
        self.tim_run = 0
        self.tim = False

    def _filter(self, name, value):
        cand, count, acc = self.filters[name]
        count = min(count + 1, 5) if value == cand else 1
        if count == 5:
            acc = value
        self.filters[name] = [value, count, acc]

    def accepted(self, name):
        return self.filters[name][2]

    def lost(self):
        self.bip_ok = False
        self.j2_sync = False

    def byte(self, mfi, data, ndf, j2_idx=None, early=False, expected=None):
        cont = mfi == (self.last_mfi + 1) % VC12_BYTES
        self.last_mfi = mfi
        if not cont or ndf:
            self.bip_ok = False
            self.j2_sync = False
        if mfi == 0:
            errors = bin(((data >> 6) ^ self.bip) & 3).count("1") if self.bip_ok else 0
            self.bip_total += errors
            self.bip = BIP2_TABLE[data]
            self.bip_ok = True
            self.rei_total += (data >> 5) & 1
            self._filter("rfi", (data >> 4) & 1)
            self._filter("label", (data >> 1) & 7)
            self._filter("rdi", data & 1)
            self.win_err = min(self.win_err + errors, 255)
            if self.win_count == 31:
                self.exc = self.exc_thr != 0 and self.win_err >= self.exc_thr
                self.deg = self.deg_thr != 0 and self.win_err >= self.deg_thr
                self.win_err = 0
            self.win_count = (self.win_count + 1) % 32
        else:
            self.bip ^= BIP2_TABLE[data]
        if mfi == MFI_K4:
            self._filter("erdi", (data >> 1) & 7)
        if mfi == MFI_J2:
            done = mis = False
            miss = data != expected[j2_idx]
            if early and self.j2_sync:
                done = mis = True
            if j2_idx == 0:
                self.j2_sync = True
                self.j2_mis = miss
                self.j2_message = [data]
            else:
                self.j2_mis = self.j2_mis or miss
                self.j2_message.append(data)
            # a message whose CRC-7 fails is discarded without being judged
            if j2_idx == 15 and self.j2_sync and crc7(self.j2_message[-16:]) == self.j2_message[-16] & 0x7F:
                done, mis = True, self.j2_mis
            if not self.tim_en:
                self.tim, self.tim_run = False, 0
            elif done:
                if mis != self.tim:
                    self.tim_run += 1
                    if self.tim_run == 3:
                        self.tim, self.tim_run = mis, 0
                else:
                    self.tim_run = 0
