"""TU-3 pointer interpreters and VC-3 monitor of one lane against an independent TUG-3 builder and receiver."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

N = int(os.environ.get("CPD_N", "1"))

ROWS = 9
VC4_COLS = 261
VC4_BYTES = ROWS * VC4_COLS
TUG3_COLS = 86
VC3_COLS = 85
OFFSETS = ROWS * VC3_COLS
PTR_MAX = OFFSETS - 1
I_BITS = 0x2AA
D_BITS = 0x155
NDF_ENABLE = 0b1001
NDF_NORMAL = 0b0110
SS = 0b10
C2_C3 = 0x04
FILTER = 5

NORM, AIS, LOP = "NORM", "AIS", "LOP"

# latency windows in cycles from the deciding input byte to the output that shows it
STS_WINDOW = (1, 12)
EVENT_WINDOW = (1, 12)
DEFECT_WINDOW = (1, 24)


def crc7(message):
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
    message = [0x80] + [ord(ch) & 0x7F for ch in text.ljust(15)[:15]]
    message[0] |= crc7(message)
    return message


TRACE = trace_message("copepod vc3")
TRACE_OTHER = trace_message("foreign path")
TRACE_BAD_CRC = TRACE_OTHER[:5] + [TRACE_OTHER[5] ^ 0x02] + TRACE_OTHER[6:]


def parity(data):
    value = 0
    for byte in data:
        value ^= byte
    return value


# ----------------------------------------------------------------------------------------------------------
# builder: VC-3 frames, TU-3 placement by scripted pointer actions, TUG-3 and VC-4 interleaving, line beats
# ----------------------------------------------------------------------------------------------------------

class Vc3Source:
    """Successive 9 x 85 VC-3 frames with J1, B3, C2 and G1 from a per-frame script."""

    def __init__(self, rng, poh=None):
        self.rng = rng
        self.poh = poh or (lambda m: {})
        self.frames = {}
        self.m = 0
        self.v = 0

    def frame(self, m):
        if m not in self.frames:
            script = self.poh(m)
            data = list(self.rng.randbytes(OFFSETS))
            for row in range(ROWS):
                data[row * VC3_COLS] = 0
            data[0] = script.get("trace", TRACE)[m % 16]
            prev = self.frame(m - 1) if m > 0 else None
            data[VC3_COLS] = (parity(prev) if prev else 0) ^ script.get("b3_mask", 0)
            data[2 * VC3_COLS] = script.get("c2", C2_C3)
            data[3 * VC3_COLS] = (script.get("rei", 0) << 4) | (script.get("rdi", 0) << 3)
            self.frames[m] = data
        return self.frames[m]

    def next(self):
        truth = (self.m, self.v)
        byte = self.frame(self.m)[self.v]
        self.v += 1
        if self.v == OFFSETS:
            self.m, self.v = self.m + 1, 0
        return byte, truth

    def realign(self, ptr):
        """The next byte placed at offset 0 belongs to a new frame whose J1 falls at offset ptr."""
        self.m += 1
        self.v = (OFFSETS - ptr) % OFFSETS


def pointer_word(ndf, value):
    return ((ndf << 4) | (SS << 2) | (value >> 8), value & 0xFF)


class Tu3Placer:
    """One TU-3 in its TUG-3. Window f runs from offset 0 after H3 of TUG-3 frame f to row 1 of frame f + 1."""

    def __init__(self, source, ptr, script=None):
        self.source = source
        self.ptr = ptr
        self.script = script or {}
        self.tail = [(0, None, -1)] * (2 * VC3_COLS)
        # the first window already holds J1 at the starting pointer
        source.m, source.v = (-1, OFFSETS - ptr) if ptr else (0, 0)

    def frame(self, f):
        action = self.script.get(f, ("norm",))
        kind = action[0]
        tug3 = [[(0, None, f)] * TUG3_COLS for _ in range(ROWS)]
        h3 = (0, None, f)
        skip0 = False
        if kind == "inc":
            mask = action[1] if len(action) > 1 else I_BITS
            h1, h2 = pointer_word(NDF_NORMAL, self.ptr ^ mask)
            self.ptr = (self.ptr + 1) % OFFSETS
            skip0 = True
        elif kind == "dec":
            h1, h2 = pointer_word(NDF_NORMAL, self.ptr ^ D_BITS)
            self.ptr = (self.ptr - 1) % OFFSETS
            byte, truth = self.source.next()
            h3 = (byte, truth, f)
        elif kind in ("ndf", "new"):
            ndf = action[2] if len(action) > 2 else (NDF_ENABLE if kind == "ndf" else NDF_NORMAL)
            self.ptr = action[1]
            self.source.realign(self.ptr)
            h1, h2 = pointer_word(ndf, self.ptr)
        elif kind == "word":
            # a corrupted or foreign word, the upstream keeps its pointer
            h1, h2 = action[1], action[2]
        else:
            h1, h2 = pointer_word(NDF_NORMAL, self.ptr)
        window = []
        for offset in range(OFFSETS):
            if offset == 0 and skip0:
                window.append((0, None, f))
                continue
            byte, truth = self.source.next()
            window.append((byte, truth, f))
        if kind == "ais":
            h1 = h2 = 0xFF
            h3 = (0xFF, None, f)
            window = [(0xFF, None, f)] * OFFSETS
        tug3[0][0] = (h1, None, f)
        tug3[1][0] = (h2, None, f)
        tug3[2][0] = h3
        for row in range(2):
            for col in range(VC3_COLS):
                tug3[row][col + 1] = self.tail[row * VC3_COLS + col]
        for offset in range(595):
            row, col = divmod(offset, VC3_COLS)
            tug3[row + 2][col + 1] = window[offset]
        self.tail = window[595:]
        return tug3


class SlotSource:
    """VC-4 containers of one slot, each carrying TUG-3 frame c of its three TU-3s."""

    def __init__(self, placers):
        self.placers = placers
        self.c = -1
        self.bytes = []
        self.pos = 0

    def _open(self):
        self.c += 1
        tug3s = [p.frame(self.c) for p in self.placers]
        vc4 = []
        for row in range(ROWS):
            for col in range(VC4_COLS):
                if col < 3:
                    vc4.append((0x5A if col == 0 else 0, None, None))
                else:
                    k = (col - 3) % 3
                    j = (col - 3) // 3
                    vc4.append((tug3s[k][row][j][0], k, tug3s[k][row][j][1:]))
        self.bytes = vc4
        self.pos = 0

    def next(self):
        if self.pos == len(self.bytes):
            self._open()
        item = self.bytes[self.pos]
        row, col = divmod(self.pos, VC4_COLS)
        self.pos += 1
        return row, col, item

    def cut(self):
        self.pos = len(self.bytes)


class Layout:
    """Bit fields of cpd_tx_beat_t, most significant first."""

    def __init__(self, n):
        col_w = max(1, (270 * n - 1).bit_length())
        slot_w = (n - 1).bit_length() if n > 1 else 1
        fields = [("fs", 1), ("row", 4), ("col", col_w), ("slot", slot_w), ("soh", 1), ("hptr", 1), ("pl", 1),
                  ("j1", 1), ("data", 8), ("au_ais", 1), ("squelch", 1), ("renew", 1), ("mf_valid", 1), ("mf", 2),
                  ("vc4_col", 9), ("vc4_row", 4), ("group", 2)]
        self.width = sum(w for _, w in fields)
        self.shift = {}
        pos = self.width
        for name, w in fields:
            pos -= w
            self.shift[name] = pos

    def pack(self, **f):
        shift = self.shift
        return sum(value << shift[name] for name, value in f.items())


class Line:
    """Line beats of N slots frame by frame, with a record of every TUG-3 byte for the reference receiver."""

    def __init__(self, n, slots):
        self.n = n
        self.slots = slots
        self.layout = Layout(n)
        self.beats = []
        # per beat: None (SOH), ("ais", slot), or (slot, renew, vc4_row, vc4_col, data, tug3 info)
        self.record = []

    def frame(self, f, plan):
        n = self.n
        sh = self.layout.shift
        beats = self.beats
        record = self.record
        plans = [plan(f, slot) for slot in range(n)]
        for row in range(ROWS):
            row_bits = row << sh["row"]
            for col in range(270 * n):
                slot = col % n
                p = plans[slot]
                base = row_bits | (col << sh["col"]) | (slot << sh["slot"])
                if row == 0 and col == 0:
                    base |= 1 << sh["fs"]
                au_ais = p.get("au_ais", 0)
                squelch = p.get("squelch", 0)
                renew = p.get("renew", 0)
                if col < 9 * n:
                    if row == 3:
                        beats.append(base | (1 << sh["hptr"]) | (0x6A << sh["data"]) | (au_ais << sh["au_ais"])
                                     | (squelch << sh["squelch"]) | (renew << sh["renew"]))
                        record.append(("ais", slot) if au_ais or squelch else ("hptr", slot))
                    else:
                        beats.append(base | (1 << sh["soh"]) | (0x6A << sh["data"]))
                        record.append(None)
                    continue
                if au_ais:
                    beats.append(base | (0xFF << sh["data"]) | (1 << sh["au_ais"]) | (renew << sh["renew"]))
                    record.append(("ais", slot))
                    continue
                if p.get("cut") == (row, col):
                    self.slots[slot].cut()
                vrow, vcol, (data, k, info) = self.slots[slot].next()
                beats.append(base | (1 << sh["pl"]) | (int(vrow == 0 and vcol == 0) << sh["j1"]) | (data << sh["data"])
                             | (squelch << sh["squelch"]) | (renew << sh["renew"]) | (vcol << sh["vc4_col"])
                             | (vrow << sh["vc4_row"]))
                if squelch:
                    record.append(("ais", slot))
                else:
                    record.append((slot, renew, vrow, vcol, data, k, info))

    def write(self, path):
        digits = (self.layout.width + 3) // 4
        with open(path, "w") as fh:
            for b in self.beats:
                fh.write(f"{b:0{digits}x}\n")


# ----------------------------------------------------------------------------------------------------------
# reference receiver, written from the unit's rules
# ----------------------------------------------------------------------------------------------------------

def near(bits, pattern):
    return bin(bits ^ pattern).count("1") <= 1


class RefTu3:
    """G.783 pointer interpreter of one TU-3, with the unit's placement of adjustments and waits."""

    def __init__(self):
        self.state = LOP
        self.off = self.act = 0
        self.new_off = self.new_count = self.ais_count = self.inv_count = 0
        self.h1 = 0
        self.h1_seen = False
        self.pend = None
        self.live = self.hold = self.fast = self.lost = False
        self.marks = set()
        self.renew_seen = False
        self.next_seq = None

    def force_ais(self):
        self.state = AIS
        self.new_count = self.ais_count = self.inv_count = 0
        self.h1_seen = False
        self.pend = None
        self.live = self.hold = self.fast = self.lost = False
        self.marks = set()

    def _word(self, h2):
        value = ((self.h1 & 3) << 8) | h2
        ndf = self.h1 >> 4
        flips = value ^ self.off
        normal = near(ndf, NDF_NORMAL)
        enable = near(ndf, NDF_ENABLE)
        i_count = bin(flips & I_BITS).count("1")
        d_count = bin(flips & D_BITS).count("1")
        norm = self.state == NORM
        if self.h1 == 0xFF and h2 == 0xFF:
            ev = "ais"
        elif normal and norm and flips == 0:
            ev = "norm"
        elif normal and norm and i_count >= 3 and d_count < 3:
            ev = "inc"
        elif normal and norm and d_count >= 3 and i_count < 3:
            ev = "dec"
        elif enable and value <= PTR_MAX:
            ev = "ndf"
        elif normal and value <= PTR_MAX:
            ev = "new"
        else:
            ev = "inv"

        self.ais_count = min(self.ais_count + 1, 3) if ev == "ais" else 0
        if ev == "new":
            if self.new_count and value == self.new_off:
                self.new_count = min(self.new_count + 1, 3)
            else:
                self.new_off, self.new_count = value, 1
        else:
            self.new_count = 0
        fast_new = self.lost and ev == "new"
        take_new = ev == "new" and (self.new_count == 3 or fast_new)

        old = self.state
        event = None
        realign = to_norm = to_ais = False
        if old == NORM:
            counted = ev not in ("norm", "ais") and not fast_new
            if not (counted and self.inv_count == 7 and not take_new):
                if ev == "inc":
                    self.off, event = (self.off + 1) % OFFSETS, "inc"
                elif ev == "dec":
                    self.off, event = (self.off - 1) % OFFSETS, "dec"
                elif ev == "ndf":
                    self.off, event, realign = value, "ndf", True
                elif take_new:
                    self.off, realign = value, True
            to_ais = self.ais_count == 3
        elif old == AIS:
            counted = ev in ("new", "inv")
            if ev == "ndf":
                self.off, event, to_norm = value, "ndf", True
            elif take_new:
                self.off, to_norm = value, True
        else:
            counted = False
            if take_new:
                self.off, to_norm = value, True
            to_ais = self.ais_count == 3
        to_lop = counted and self.inv_count == 7 and not to_norm and not take_new
        self.inv_count = self.inv_count + 1 if counted else 0
        if to_norm:
            self.state = NORM
        elif to_ais:
            self.state = AIS
        elif to_lop:
            self.state = LOP
        if self.state != old:
            self.ais_count = self.new_count = self.inv_count = 0
        if to_norm and ev == "ndf":
            self.inv_count = 1
        if self.fast and (enable or normal) and value <= PTR_MAX:
            self.state, self.off, realign = NORM, value, True
            self.ais_count = self.new_count = self.inv_count = 0
            event = "ndf" if enable else None

        if self.state != NORM:
            self.pend, self.live, self.hold = None, False, False
        elif to_norm or realign or (self.hold and ev in ("norm", "inc", "dec")):
            self.pend, self.hold = "align", False
        elif event in ("inc", "dec"):
            self.pend = event
        else:
            self.pend = None
        self.fast = self.lost = False
        return event

    def byte(self, kind, offset, seq, data, renew):
        """Returns (beat or None, pointer event or None); a beat is (offset used, pointer, marks)."""
        gap = self.next_seq is not None and seq != self.next_seq
        self.next_seq = (seq + 1) % (ROWS * TUG3_COLS)
        was_holding = self.hold
        if gap and self.state == NORM:
            self.lost = self.hold = True
        if renew and not self.renew_seen:
            self.fast = self.hold = True
        if self.hold and not was_holding:
            self.live = False
            self.pend = None
            self.h1_seen = False
            self.marks = set()
        self.renew_seen = bool(renew)

        event = None
        emit = False
        marks = set()
        used = offset
        if kind == "h1":
            self.h1, self.h1_seen = data, True
        elif kind == "h2":
            if self.h1_seen:
                self.h1_seen = False
                event = self._word(data)
        elif kind == "h3":
            if self.pend == "dec":
                emit = self.live and not self.hold and self.state == NORM
                if emit:
                    marks.add("dec")
                used = PTR_MAX
                self.act = self.off
                self.pend = None
        elif kind == "data":
            emit = True
            if offset == 0 and self.pend is not None:
                self.act = self.off
                if self.pend == "inc":
                    emit = False
                    if self.live:
                        self.marks.add("inc")
                    else:
                        self.marks.discard("inc")
                else:
                    self.live = self.state == NORM
                    self.marks.add("ndf")
                self.pend = None
            emit = emit and self.live and not self.hold and self.state == NORM
        if emit:
            marks |= self.marks
            self.marks = set()
            return (used, self.act, marks), event
        return None, event

    def status(self, slot_ais):
        return (int(slot_ais or self.state == AIS or self.hold),
                int(not slot_ais and not self.hold and self.state == LOP))


class Filter:
    def __init__(self, value):
        self.cand = value
        self.count = 0
        self.value = value
        self.valid = False

    def step(self, value):
        self.count = min(self.count + 1, FILTER) if value == self.cand else 1
        self.cand = value
        if self.count == FILTER:
            self.value, self.valid = value, True


class RefMon:
    """VC-3 path monitor of one VC-3."""

    def __init__(self):
        self.next = None
        self.bip = 0
        self.bip_prev = 0
        self.bip_run = self.bip_ok = False
        self.c2 = Filter(0)
        self.rdi = Filter(0)
        self.idx = 0
        self.mis = False
        self.bad = self.good = 0
        self.tim = False
        self.tim_en = True

    def beat(self, row, col, data, ndf, expected, tim_en):
        """Returns (continuous, count or None, whether a J1 byte)."""
        self.tim_en = tim_en
        cont = self.next is not None and not ndf and (row, col) == self.next
        self.next = (row, col + 1) if col < VC3_COLS - 1 else ((row + 1) % ROWS, 0)
        if not cont:
            self.bip_run = self.bip_ok = False
        count = None
        j1 = row == 0 and col == 0
        if j1:
            self.bip_prev, self.bip_ok, self.bip_run, self.bip = self.bip, self.bip_run, True, data
        else:
            self.bip ^= data
        if col == 0 and row == 1:
            checked = self.bip_ok
            count = (int(checked), bin(data ^ self.bip_prev).count("1") if checked else 0, 0, 0)
        if col == 0 and row == 2:
            self.c2.step(data)
        if col == 0 and row == 3:
            self.rdi.step((data >> 3) & 1)
            rei = data >> 4
            count = (0, 0, 1, rei if rei <= 8 else 0)
        if j1:
            self.idx = 0 if data & 0x80 else (self.idx + 1) % 16
            period_mis = self.mis or data != expected[self.idx]
            self.mis = period_mis and self.idx != 15
            if self.idx == 15:
                self.bad = self.bad + 1 if period_mis else 0
                self.good = 0 if period_mis else self.good + 1
                if self.bad >= 3:
                    self.tim = True
                if self.good >= 3:
                    self.tim = False
        return cont, count, j1

    def squelch(self, cfg):
        return (self.tim and cfg["tim_en"] and cfg["ais_on_tim"]) or (self.c2.valid and self.c2.value == 0 and cfg["ais_on_uneq"])

    def defects(self, shown):
        uneq = self.c2.valid and self.c2.value == 0
        plm = self.c2.valid and self.c2.value not in (0x00, 0x01, C2_C3)
        return tuple(int(shown and x) for x in (self.tim and self.tim_en, uneq, plm, self.rdi.value))


class RefTrace:
    """Accepted trace of one VC-3: 16 bytes from a marker, a correct CRC-7 and three identical messages."""

    def __init__(self):
        self.collecting = False
        self.window = []
        self.last = None
        self.repeats = 0
        self.accepted = None
        self.changes = 0

    def hold(self):
        self.collecting = False
        self.repeats = 0

    def byte(self, data):
        if data & 0x80:
            self.collecting = True
            self.window = [data]
        elif self.collecting:
            self.window.append(data)
            if len(self.window) == 16:
                self.collecting = False
                message = self.window
                good = crc7(message) == message[0] & 0x7F
                if not good:
                    self.repeats = 0
                elif message != self.last or self.repeats == 0:
                    self.last, self.repeats = message, 1
                elif self.repeats + 1 >= 3:
                    self.repeats = 3
                    if self.accepted != self.last:
                        self.accepted = self.last
                        self.changes += 1
                else:
                    self.repeats += 1


def locate(vrow, vcol):
    x = vcol - 3
    k, j = x % 3, x // 3
    if j == 0:
        kind = {0: "h1", 1: "h2", 2: "h3"}.get(vrow, "stuff")
        offset = 0
    else:
        kind = "data"
        offset = ((vrow - 2) % ROWS) * VC3_COLS + j - 1
    return k, kind, offset, vrow * TUG3_COLS + j


def reference(line, n, expected, cfg, trace_sel):
    """Runs the reference receiver over the line record."""
    tus = [RefTu3() for _ in range(3 * n)]
    mons = [RefMon() for _ in range(3 * n)]
    trace = RefTrace()
    slot_ais = [False] * n
    out = {"V": [], "M": [], "E": [], "S": [], "C": [], "D": [], "truth": []}
    sts = [(0, 1)] * (3 * n)
    defects = [(0, 0, 0, 0)] * (3 * n)

    def update(index, t, poh=False):
        now = tus[t].status(slot_ais[t // 3])
        if now != sts[t]:
            sts[t] = now
            out["S"].append((index, t) + now)
        elif not poh:
            return
        shown = not now[0] and not now[1]
        d = mons[t].defects(shown)
        if d != defects[t]:
            defects[t] = d
            out["D"].append((index, t) + d)

    # forcing AIS again while it holds changes nothing, so only the edges of a slot's flag are handled
    for index, rec in enumerate(line.record):
        if rec is None:
            continue
        if rec[0] == "ais":
            slot = rec[1]
            if not slot_ais[slot]:
                slot_ais[slot] = True
                for k in range(3):
                    tus[slot * 3 + k].force_ais()
                    update(index, slot * 3 + k)
            continue
        slot = rec[1] if rec[0] == "hptr" else rec[0]
        if slot_ais[slot]:
            slot_ais[slot] = False
            for k in range(3):
                update(index, slot * 3 + k)
        if rec[0] == "hptr":
            continue
        slot, renew, vrow, vcol, data, k_src, info = rec
        if vcol < 3:
            continue
        k, kind, offset, seq = locate(vrow, vcol)
        assert k == k_src
        t = slot * 3 + k
        result, event = tus[t].byte(kind, offset, seq, data, renew)
        if event:
            out["E"].append((index, t, event))
        if result:
            used, ptr, marks = result
            v = (used - ptr) % OFFSETS
            row, col = divmod(v, VC3_COLS)
            beat = (t, row, col, data, int("inc" in marks), int("dec" in marks), int("ndf" in marks), ptr)
            out["V"].append(beat)
            out["truth"].append((t, row, col, data, int("ndf" in marks), info))
            cont, count, j1 = mons[t].beat(row, col, data, "ndf" in marks, expected[t], cfg["tim_en"])
            if count:
                out["C"].append((t,) + count)
            if t == trace_sel:
                if not cont:
                    trace.hold()
                elif j1:
                    trace.byte(data)
            if not mons[t].squelch(cfg):
                out["M"].append((t, row, col, data))
            update(index, t, col == 0)
        else:
            update(index, t)
    out["c2"] = [(m.c2.value if m.c2.valid else None) for m in mons]
    out["trace"] = trace
    return out


# ----------------------------------------------------------------------------------------------------------
# scenarios
# ----------------------------------------------------------------------------------------------------------

def scenario_n1(rng):
    def poh_1(m):
        s = {}
        if 6 <= m < 15:
            s["rei"] = [0, 1, 8, 9, 15, 3, 7, 12, 2][m - 6]
        if m in (16, 17, 18):
            s["b3_mask"] = {16: 0x01, 17: 0xFF, 18: 0x81}[m]
        if 20 <= m < 32 or 34 <= m < 37:
            s["rdi"] = 1
        if 38 <= m < 49:
            s["c2"] = 0x00
        elif 50 <= m < 61:
            s["c2"] = 0x13
        elif m in (62, 63):
            s["c2"] = 0x01
        elif m in (64, 65, 66, 67):
            s["c2"] = 0x00
        # a message with a bad CRC-7 breaks the acceptance run but still mismatches for TIM
        if 48 <= m < 64 or 80 <= m < 128:
            s["trace"] = TRACE_OTHER
        elif 64 <= m < 80:
            s["trace"] = TRACE_BAD_CRC
        return s

    script_0 = {
        6: ("inc",), 9: ("dec",), 12: ("dec",), 13: ("inc",),
        16: ("ndf", 764), 19: ("inc",), 22: ("dec",), 25: ("ndf", 0), 28: ("dec",),
        31: ("ndf", 300, 0b1000),
        34: ("inc", I_BITS & ~0x200),
        37: ("word",) + pointer_word(NDF_NORMAL, 301 ^ 0x0FC),
        40: ("new", 400),
        50: ("ndf", 500),
        81: ("ndf", 200), 82: ("inc",),
        85: ("word",) + pointer_word(NDF_ENABLE, 800),
    }
    for f in range(45, 50):
        script_0[f] = ("ais",)
    for f in range(53, 63):
        script_0[f] = ("word",) + pointer_word(0b0000, 0x3FF)
    for i, f in enumerate(range(68, 76)):
        script_0[f] = ("ndf", 10 * (i + 1))
    script_2 = {8: ("dec",), 12: ("inc",), 16: ("ndf", 84), 20: ("inc",), 24: ("dec",), 28: ("dec",),
                29: ("dec",), 30: ("inc",)}
    placers = [
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), 100, script_0),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32)), poh_1), 595, {}),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), 0, script_2),
    ]
    # windows whose bytes the receiver places under an older pointer, or takes from AIS, by design
    exempt = {0: {40, 41, 45, 46}}
    events = {"squelch": (178, 180), "au_ais": (184, 187), "cut": 192, "renew": (200, 202)}

    def plan(f, slot):
        p = {}
        if events["squelch"][0] <= f < events["squelch"][1]:
            p["squelch"] = 1
        if events["au_ais"][0] <= f < events["au_ais"][1]:
            p["au_ais"] = 1
        if f == events["cut"]:
            p["cut"] = (4, 100)
        if events["renew"][0] <= f < events["renew"][1]:
            p["renew"] = 1
        return p

    return [SlotSource(placers)], plan, 207, exempt, events


def scenario_n16(rng, n):
    slots = []
    exempt = {}
    for s in range(n):
        placers = []
        for k in range(3):
            t = s * 3 + k
            script = {}
            if t % 5 == 1:
                script[3] = ("inc",)
            if t % 5 == 2:
                script[4] = ("dec",)
            if t % 7 == 3:
                script[5] = ("ndf", (t * 97) % OFFSETS)
            placers.append(Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), (t * 53) % OFFSETS, script))
        slots.append(SlotSource(placers))

    def plan(f, slot):
        return {"au_ais": 1} if slot == 3 and f == 4 else {}

    return slots, plan, 9, exempt, {}


def build(n, seed):
    rng = random.Random(seed)
    slots, plan, frames, exempt, events = scenario_n1(rng) if n == 1 else scenario_n16(rng, n)
    line = Line(n, slots)
    for f in range(frames):
        line.frame(f, plan)
    return line, exempt, events


# ----------------------------------------------------------------------------------------------------------
# cocotb side, which only plays the stream
# ----------------------------------------------------------------------------------------------------------

@cocotb.test()
async def lo_tu3_run(dut):
    dut.play.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1
    await ClockCycles(dut.clk, 4)
    dut.play.value = 1
    await RisingEdge(dut.done)
    await ClockCycles(dut.clk, 2)


# ----------------------------------------------------------------------------------------------------------
# checks
# ----------------------------------------------------------------------------------------------------------

def parse(path):
    cap = {key: [] for key in "VMESCDTXL"}
    for line in open(path):
        parts = line.split()
        key = parts[0]
        if key == "E":
            cap[key].append((int(parts[1]), int(parts[2]), parts[3]))
        else:
            cap[key].append(tuple(int(x) for x in parts[1:]))
    return cap


def matched_in_window(name, expected, got, window):
    """Both lists hold (index, key...) in order, and each got entry lands within the window after its cause."""
    assert len(got) == len(expected), f"{name}: {len(got)} seen against {len(expected)} expected"
    for (i_exp, *rest_exp), (i_got, *rest_got) in zip(expected, got):
        assert rest_exp == rest_got, f"{name}: {rest_got} at {i_got}, expected {rest_exp} after {i_exp}"
        lag = i_got - i_exp
        assert window[0] <= lag <= window[1], f"{name}: {rest_got} came {lag} cycles after its cause at {i_exp}"


def per_tug3(entries, t_pos=1):
    result = {}
    for e in entries:
        result.setdefault(e[t_pos], []).append(e)
    return result


def check(line, exempt, cap, ref, n, cfg, trace_sel, expected_traces):
    # every VC-3 byte with its position and marks, in order
    got_v = [v[1:] for v in cap["V"]]
    assert len(got_v) == len(ref["V"]), f"{len(got_v)} VC-3 beats against {len(ref['V'])} expected"
    for i, (g, e) in enumerate(zip(got_v, ref["V"])):
        assert tuple(g) == e, f"VC-3 beat {i}: {g}, expected {e}"

    # the reference against the builder: the right bytes at the right place, once and in order
    last = {}
    placed = 0
    for t, row, col, data, ndf, info in ref["truth"]:
        truth, window = info
        if window in exempt.get(t, set()):
            last.pop(t, None)
            continue
        assert truth is not None, f"TUG-3 {t}: a byte without VC-3 data was issued (window {window})"
        m, v = truth
        assert (row, col) == divmod(v, VC3_COLS), f"TUG-3 {t}: byte {truth} issued at row {row} column {col}"
        if t in last and not ndf:
            pm, pv = last[t]
            assert (m, v) == ((pm, pv + 1) if pv < OFFSETS - 1 else (pm + 1, 0)), \
                f"TUG-3 {t}: byte {truth} follows {last[t]} without an ndf mark"
        last[t] = (m, v)
        placed += 1
    assert placed > 0.8 * len(ref["truth"])

    got_m = [m[1:] for m in cap["M"]]
    assert got_m == ref["M"], "monitor output differs from the reference"

    matched_in_window("pointer events", ref["E"], cap["E"], EVENT_WINDOW)
    matched_in_window("TU-3 status", ref["S"], cap["S"], STS_WINDOW)
    matched_in_window("VC-3 defects", ref["D"], cap["D"], DEFECT_WINDOW)

    got_c = [c[1:] for c in cap["C"]]
    assert got_c == ref["C"], "B3 or REI counts differ from the reference"

    # accepted labels and the selected trace, read through the ports at the end
    got_c2 = {t: (c2 if valid else None) for t, c2, valid in cap["L"]}
    assert len(got_c2) == 3 * n
    for t in range(3 * n):
        assert got_c2[t] == ref["c2"][t], f"TUG-3 {t}: accepted C2 {got_c2[t]}, expected {ref['c2'][t]}"
    trace = ref["trace"]
    got_trace = {i: (b, valid) for i, b, valid in cap["X"]}
    assert len(got_trace) == 16
    assert all(valid == int(trace.accepted is not None) for _, valid in got_trace.values())
    if trace.accepted is not None:
        assert [got_trace[i][0] for i in range(16)] == trace.accepted
    assert len(cap["T"]) == trace.changes


def run(n, seed, name):
    import cpd_sim
    cfg = {"tim_en": 1, "ais_on_tim": 1, "ais_on_uneq": 1}
    trace_sel = 1
    line, exempt, events = build(n, seed)
    expected_traces = [TRACE] * (3 * n)
    work = cpd_sim.BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    exp_path = work / "expected.hex"
    capture = work / "capture.txt"
    line.write(beats)
    with open(exp_path, "w") as fh:
        for t in range(1 << ((3 * n - 1).bit_length() + 4)):
            fh.write(f"{expected_traces[t // 16][t % 16] if t // 16 < 3 * n else 0:02x}\n")
    sources = cpd_sim.rtl_files("lorx/cpd_lo_tu3.sv", "lorx/cpd_lo_vc3_mon.sv") + [HERE / "cpd_lo_tu3_tb.sv"]
    cpd_sim.run("cpd_lo_tu3_tb", sources, "test_lo_tu3", name, n=n, seed=seed, testcase="lo_tu3_run",
                plusargs=[f"+beats={beats}", f"+expected={exp_path}", f"+capture={capture}",
                          f"+tim_en={cfg['tim_en']}", f"+ais_on_tim={cfg['ais_on_tim']}",
                          f"+ais_on_uneq={cfg['ais_on_uneq']}", f"+trace_sel={trace_sel}"],
                test_dir=HERE, public=[])
    ref = reference(line, n, expected_traces, cfg, trace_sel)
    cap = parse(capture)
    check(line, exempt, cap, ref, n, cfg, trace_sel, expected_traces)
    return line, ref, events


def test_lo_tu3_small():
    line, ref, events = run(1, 3, "lo_tu3_n1")
    frame = 2430

    # the scenario reaches what it is meant to reach
    states = {t: [(i // frame, ais, lop) for i, _, ais, lop in entries] for t, entries in per_tug3(ref["S"]).items()}
    assert any(lop for _, _, lop in states[0]), "TUG-3 0 never reached LOP"
    events_0 = [e for _, t, e in ref["E"] if t == 0]
    assert events_0.count("inc") >= 5 and events_0.count("dec") >= 4 and events_0.count("ndf") >= 9
    decs = [v for v in ref["V"] if v[5]]
    assert len(decs) >= 6, "too few decrements carried data in H3"
    counts_1 = [c for c in ref["C"] if c[0] == 1 and c[1]]
    assert sum(c[2] for c in counts_1) == 1 + 8 + 2
    # TUG-3 2 only moves by justification, TUG-3 0 errs only after the misplaced windows and the AIS
    assert all(c[2] == 0 for c in ref["C"] if c[0] == 2), "B3 errors on a clean TU-3"
    assert len([c for c in ref["C"] if c[0] == 0 and c[2]]) <= 3
    assert len([c for c in ref["C"] if c[0] == 2 and c[1]]) > 150
    assert sum(c[4] for c in ref["C"] if c[0] == 1 and c[3]) == 21
    defects_1 = [d[2:] for d in ref["D"] if d[1] == 1]
    for name, bit in (("TIM", 0), ("UNEQ", 1), ("PLM", 2), ("RDI", 3)):
        assert any(d[bit] for d in defects_1), f"{name} never declared on TUG-3 1"
    assert ref["trace"].accepted == TRACE and ref["trace"].changes == 2
    # every TU-3 waits for a pointer after the cut and after the source change
    for start in (events["cut"], events["renew"][0]):
        waits = [t for i, t, ais, lop in ref["S"] if ais and start * frame <= i < (start + 1) * frame]
        assert sorted(waits) == [0, 1, 2], f"no wait on every TU-3 at frame {start}"


# the large harness build alone takes about 30 CPU seconds, so CI leaves this run to make test-release
@pytest.mark.release
def test_lo_tu3_large():
    run(16, 5, "lo_tu3_n16")
