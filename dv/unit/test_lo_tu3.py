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
CR, LF = 0x0D, 0x0A
BLOCK = 128
# beats reach the lane about this many cycles after the timing generator, whose frame end flips the settings
LANE_LAG = 24

NORM, AIS, LOP = "NORM", "AIS", "LOP"

# latency windows in cycles from the deciding input byte to the output that shows it
STS_WINDOW = (1, 12)
EVENT_WINDOW = (1, 12)
DEFECT_WINDOW = (1, 24)
# the reset lasts 4 beats, and outputs caused up to the longest latency before it may be lost
RESET_MARGIN = 4 + DEFECT_WINDOW[1]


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


def trace_long(text):
    return [ord(ch) & 0x7F for ch in text.ljust(62)[:62]] + [CR, LF]


TRACE = trace_message("copepod vc3")
TRACE_OTHER = trace_message("foreign path")
TRACE_BAD_CRC = TRACE_OTHER[:5] + [TRACE_OTHER[5] ^ 0x02] + TRACE_OTHER[6:]
TRACE_LONG = trace_long("copepod vc3 long trace, sixty-two characters of it")
TRACE_LONG_OTHER = trace_long("a foreign sixty-four byte trace")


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
            trace = script.get("trace", TRACE)
            data[0] = trace[(m + script.get("trace_phase", 0)) % len(trace)]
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
    """Bit fields of the harness stream word: the lane's other inputs above cpd_tx_beat_t, most significant first."""

    def __init__(self, n):
        col_w = max(1, (270 * n - 1).bit_length())
        slot_w = (n - 1).bit_length() if n > 1 else 1
        fields = [("rst", 1), ("frame", 7), ("len64", 1), ("ho_squelch", n), ("line", n), ("arm", 3 * n),
                  ("fs", 1), ("row", 4), ("col", col_w), ("slot", slot_w), ("soh", 1), ("hptr", 1), ("pl", 1),
                  ("j1", 1), ("data", 8), ("au_ais", 1), ("squelch", 1), ("renew", 1), ("mf_valid", 1), ("mf", 2),
                  ("vc4_col", 9), ("vc4_row", 4), ("group", 2)]
        self.width = sum(w for _, w in fields)
        self.shift = {}
        pos = self.width
        for name, w in fields:
            pos -= w
            self.shift[name] = pos


class Line:
    """Line beats of N slots frame by frame, with a record of every TUG-3 byte for the reference receiver.

    plan(f, slot) gives per slot: au_ais, squelch (the slot's HO squelch other than LOM, also set in the side
    band), lom (side band squelch alone), renew, line (source is a line), cut (row, col), arm (row, col, TUG-3
    numbers k) and reset (row, col, beats), the last for every slot alike.
    """

    def __init__(self, n, slots, frame0=0, len64=0):
        self.n = n
        self.slots = slots
        self.frame0 = frame0
        self.len64 = len64
        self.layout = Layout(n)
        self.beats = []
        # per beat: None (SOH), ("reset",), ("ais", slot), ("hptr", slot) or
        # (slot, renew, line, vc4_row, vc4_col, data, k, tug3 info)
        self.record = []
        # index of each frame start with its transmit frame count, and the stream index of each arm pulse
        self.starts = []
        self.arms = {}

    def frame(self, f, plan):
        n = self.n
        sh = self.layout.shift
        beats = self.beats
        record = self.record
        plans = [plan(f, slot) for slot in range(n)]
        count = (f + self.frame0) % BLOCK
        common = (count << sh["frame"]) | (self.len64 << sh["len64"])
        for slot, p in enumerate(plans):
            common |= p.get("squelch", 0) << (sh["ho_squelch"] + slot)
            common |= p.get("line", 0) << (sh["line"] + slot)
        reset = plans[0].get("reset")
        arm = plans[0].get("arm")
        for row in range(ROWS):
            row_bits = row << sh["row"]
            for col in range(270 * n):
                slot = col % n
                p = plans[slot]
                base = common | row_bits | (col << sh["col"]) | (slot << sh["slot"])
                if row == 0 and col == 0:
                    base |= 1 << sh["fs"]
                    self.starts.append((len(beats), count))
                if arm and (row, col) == arm[:2]:
                    for k in arm[2]:
                        base |= 1 << (sh["arm"] + 3 * slot + k)
                    self.arms[len(beats)] = [3 * slot + k for k in arm[2]]
                in_reset = reset is not None and row == reset[0] and reset[1] <= col < reset[1] + reset[2]
                if in_reset:
                    base |= 1 << sh["rst"]
                au_ais = p.get("au_ais", 0)
                squelch = p.get("squelch", 0) | p.get("lom", 0)
                slot_ais = au_ais or p.get("squelch", 0)
                renew = p.get("renew", 0)
                if col < 9 * n:
                    if row == 3:
                        beats.append(base | (1 << sh["hptr"]) | (0x6A << sh["data"]) | (au_ais << sh["au_ais"])
                                     | (squelch << sh["squelch"]) | (renew << sh["renew"]))
                        record.append(("ais", slot) if slot_ais else ("hptr", slot))
                    else:
                        beats.append(base | (1 << sh["soh"]) | (0x6A << sh["data"]))
                        record.append(None)
                    if in_reset:
                        record[-1] = ("reset",)
                    continue
                if au_ais:
                    beats.append(base | (0xFF << sh["data"]) | (1 << sh["au_ais"]) | (renew << sh["renew"]))
                    record.append(("reset",) if in_reset else ("ais", slot))
                    continue
                if p.get("cut") == (row, col):
                    self.slots[slot].cut()
                vrow, vcol, (data, k, info) = self.slots[slot].next()
                beats.append(base | (1 << sh["pl"]) | (int(vrow == 0 and vcol == 0) << sh["j1"]) | (data << sh["data"])
                             | (squelch << sh["squelch"]) | (renew << sh["renew"]) | (vcol << sh["vc4_col"])
                             | (vrow << sh["vc4_row"]))
                if in_reset:
                    record.append(("reset",))
                elif slot_ais:
                    record.append(("ais", slot))
                else:
                    record.append((slot, renew, p.get("line", 0), vrow, vcol, data, k, info))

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
        self.live = self.hold = self.fast = self.lost = self.quiet = False
        self.marks = set()
        self.renew_seen = False
        self.next_seq = None

    def force_ais(self):
        self.state = AIS
        self.new_count = self.ais_count = self.inv_count = 0
        self.h1_seen = False
        self.pend = None
        self.live = self.hold = self.fast = self.lost = self.quiet = False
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
            self.pend, self.live, self.hold, self.quiet = None, False, False, False
        elif to_norm or realign or (self.hold and ev in ("norm", "inc", "dec")):
            self.pend, self.hold, self.quiet = "align", False, False
        elif event in ("inc", "dec"):
            self.pend = event
        else:
            self.pend = None
        self.fast = self.lost = False
        return event

    def byte(self, kind, offset, seq, data, renew, line=False, arm=False):
        """Returns (beat or None, pointer event or None); a beat is (offset used, pointer, marks)."""
        gap = self.next_seq is not None and seq != self.next_seq
        self.next_seq = (seq + 1) % (ROWS * TUG3_COLS)
        was_holding = self.hold
        broken = gap and self.state == NORM
        if broken:
            self.lost = self.hold = True
            self.quiet = False
        renew_now = renew and not self.renew_seen
        if renew_now or arm:
            self.fast = self.hold = True
            self.quiet = bool(renew_now and line and not arm and not broken)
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
        """Selector view, then host view, which does not show the wait after a change to a line source."""
        shown = self.hold and not self.quiet
        return (int(slot_ais or self.state == AIS or self.hold),
                int(not slot_ais and not self.hold and self.state == LOP),
                int(slot_ais or self.state == AIS or shown),
                int(not slot_ais and not shown and self.state == LOP))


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
        self.cr = False
        self.mis = False
        self.bad = self.good = 0
        self.tim = False
        self.tim_en = True
        self.block = 0
        self.levels = (0, 0)

    def block_end(self, cfg):
        exc = int(cfg["exc_thr"] != 0 and self.block >= cfg["exc_thr"])
        deg = int(cfg["deg_thr"] != 0 and self.block >= cfg["deg_thr"])
        self.block = 0
        self.levels = (exc, deg)

    def beat(self, row, col, data, ndf, expected, tim_en, len64):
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
            self.block = min(255, self.block + count[1])
        if col == 0 and row == 2:
            self.c2.step(data)
        if col == 0 and row == 3:
            self.rdi.step((data >> 3) & 1)
            rei = data >> 4
            count = (0, 0, 1, rei if rei <= 8 else 0)
        if j1:
            last = 63 if len64 else 15
            if not len64 and data & 0x80:
                self.idx = 0
            elif len64 and self.cr and data == LF:
                self.idx = 63
            else:
                self.idx = (self.idx + 1) & last
            self.cr = data == CR
            period_mis = self.mis or data != expected[self.idx]
            self.mis = period_mis and self.idx != last
            if self.idx == last:
                self.bad = self.bad + 1 if period_mis else 0
                self.good = 0 if period_mis else self.good + 1
                if self.bad >= 3:
                    self.tim = True
                if self.good >= 3:
                    self.tim = False
        return cont, count, j1, self.idx

    def squelch(self, cfg):
        return (self.tim and cfg["tim_en"] and cfg["ais_on_tim"]) or (self.c2.valid and self.c2.value == 0 and cfg["ais_on_uneq"])

    def defects(self, shown):
        uneq = self.c2.valid and self.c2.value == 0
        plm = self.c2.valid and self.c2.value not in (0x00, 0x01, C2_C3)
        return tuple(int(shown and x) for x in (self.tim and self.tim_en, uneq, plm, self.rdi.value))


class RefTrace:
    """Accepted trace of one VC-3: three identical whole periods in a row, whatever the CRC-7."""

    def __init__(self):
        self.open = False
        self.next = 0
        self.diff = False
        self.period = [0] * 64
        self.repeats = 0
        self.accepted = None
        self.long = False
        self.history = []
        self.accepts = 0

    def hold(self):
        self.open = False
        self.repeats = 0

    def byte(self, index, data, len64):
        last = 63 if len64 else 15
        if not (index == 0 or (self.open and index == self.next)):
            self.hold()
            return
        if index == 0 and self.open:
            self.repeats = 0
        differs = self.period[index] != data
        self.period[index] = data
        self.diff = differs or (index != 0 and self.diff)
        self.next, self.open = index + 1, True
        if index != last:
            return
        self.open = False
        if self.diff or self.repeats == 0:
            self.repeats = 1
        elif self.repeats + 1 >= 3:
            self.accepts += self.repeats == 2
            self.repeats = 3
            kept = list(self.period) if len64 else self.period[:16] + [0] * 48
            if self.accepted != kept or self.long != bool(len64):
                self.accepted, self.long = kept, bool(len64)
                self.history.append(kept[:last + 1])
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


def reference(line, n, expected, cfg, trace_sel, flips=()):
    """Runs the reference receiver over the line record.

    Outputs are split into segments at each reset of the lane. Within a segment, every list holds what the
    receiver produces in order; the last outputs before a reset may be lost in the unit's pipeline. Each
    flip (index, settings) applies the settings from that beat of the input stream on.
    """
    changes = dict(flips)
    segments = []
    starts = dict(line.starts)
    arm_at = {}
    for index, targets in line.arms.items():
        # an arm pulse reaches the interpreter two bytes before the byte presented with it
        arm_at.setdefault(index - 2, []).extend(targets)

    def fresh(first):
        seg = {"V": [], "M": [], "E": [], "S": [], "C": [], "D": [], "B": [], "truth": [], "first": first}
        seg["tus"] = [RefTu3() for _ in range(3 * n)]
        seg["mons"] = [RefMon() for _ in range(3 * n)]
        seg["trace"] = RefTrace()
        seg["slot_ais"] = [False] * n
        seg["armed"] = [False] * (3 * n)
        seg["sts"] = [(0, 1, 0, 1)] * (3 * n)
        seg["defects"] = [(0, 0, 0, 0)] * (3 * n)
        segments.append(seg)
        return seg

    seg = fresh(0)
    in_reset = False

    def update(index, t, poh=False):
        now = seg["tus"][t].status(seg["slot_ais"][t // 3])
        if now != seg["sts"][t]:
            seg["sts"][t] = now
            seg["S"].append((index, t) + now)
        elif not poh:
            return
        shown = not now[0] and not now[1]
        d = seg["mons"][t].defects(shown)
        if d != seg["defects"][t]:
            seg["defects"][t] = d
            seg["D"].append((index, t) + d)

    # forcing AIS again while it holds changes nothing, so only the edges of a slot's flag are handled
    for index, rec in enumerate(line.record):
        if rec == ("reset",):
            in_reset = True
            continue
        if in_reset:
            # every output returns to its reset value, and the interpreters start again in LOP
            in_reset = False
            seg = fresh(index)
            seg["sts"] = [(0, 0, 0, 0)] * (3 * n)
            for t in range(3 * n):
                update(index, t)
        cfg = changes.get(index, cfg)
        for t in arm_at.get(index, []):
            seg["armed"][t] = True
        if index in starts and starts[index] == 0:
            for t, mon in enumerate(seg["mons"]):
                before = mon.levels
                mon.block_end(cfg)
                if mon.levels != before:
                    seg["B"].append((index, t) + mon.levels)
        if rec is None:
            continue
        tus, mons = seg["tus"], seg["mons"]
        slot_ais = seg["slot_ais"]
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
        slot, renew, source_line, vrow, vcol, data, k_src, info = rec
        if vcol < 3:
            continue
        k, kind, offset, seq = locate(vrow, vcol)
        assert k == k_src
        t = slot * 3 + k
        arm = seg["armed"][t]
        seg["armed"][t] = False
        result, event = tus[t].byte(kind, offset, seq, data, renew, source_line, arm)
        if event:
            seg["E"].append((index, t, event))
        if result:
            used, ptr, marks = result
            v = (used - ptr) % OFFSETS
            row, col = divmod(v, VC3_COLS)
            beat = (t, row, col, data, int("inc" in marks), int("dec" in marks), int("ndf" in marks), ptr)
            seg["V"].append((index,) + beat)
            seg["truth"].append((t, row, col, data, int("ndf" in marks), info))
            cont, count, j1, j1_index = mons[t].beat(row, col, data, "ndf" in marks, expected[t], cfg["tim_en"],
                                                     line.len64)
            if count:
                seg["C"].append((index, t) + count)
            if t == trace_sel:
                if not cont:
                    seg["trace"].hold()
                elif j1:
                    seg["trace"].byte(j1_index, data, line.len64)
            if not mons[t].squelch(cfg):
                seg["M"].append((index, t, row, col, data))
            update(index, t, col == 0)
        else:
            update(index, t)
    for seg in segments:
        seg["c2"] = [(m.c2.value if m.c2.valid else None) for m in seg["mons"]]
    return segments


# ----------------------------------------------------------------------------------------------------------
# scenarios
# ----------------------------------------------------------------------------------------------------------

CFG = {"tim_en": 1, "ais_on_tim": 1, "ais_on_uneq": 1, "exc_thr": 255, "deg_thr": 10}


def scenario_n1(rng):
    """16-byte traces, pointer actions, B3 blocks and the slot events."""

    def poh_1(m):
        s = {}
        if 6 <= m < 15:
            s["rei"] = [0, 1, 8, 9, 15, 3, 7, 12, 2][m - 6]
        if m in (16, 17, 18):
            s["b3_mask"] = {16: 0x01, 17: 0xFF, 18: 0x81}[m]
        # 36 frames of 8 errors saturate the block sum at 255
        if 60 <= m < 96:
            s["b3_mask"] = 0xFF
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
        # a message with a bad CRC-7 is accepted like any other
        if 64 <= m < 112:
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
    events = {"lom": (112, 115), "squelch": (118, 121), "au_ais": (122, 126), "cut": 130, "renew": (136, 139),
              "arm": 142}
    # AU-AIS holds the containers back by its length and the cut moves them one ahead, so these are the
    # first pointer words after the cut and after the arm. Each new value differs from the active pointer
    # (201 and 83) in one I and one D bit, so it is neither an increment nor a decrement.
    lag = events["au_ais"][1] - events["au_ais"][0] - 1
    script_0[events["cut"] - lag] = ("new", 201 ^ 0x003)
    script_2 = {8: ("dec",), 12: ("inc",), 16: ("ndf", 84), 20: ("inc",), 24: ("dec",), 28: ("dec",),
                29: ("dec",), 30: ("inc",), events["arm"] - lag: ("new", 83 ^ 0x003)}
    placers = [
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), 100, script_0),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32)), poh_1), 595, {}),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), 0, script_2),
    ]

    def plan(f, slot):
        p = {}
        for name in ("lom", "squelch", "au_ais", "renew"):
            if events[name][0] <= f < events[name][1]:
                p[name] = 1
        if events["renew"][0] <= f < events["renew"][1]:
            p["line"] = 1
        if f == events["cut"]:
            p["cut"] = (4, 100)
        if f == events["arm"]:
            p["arm"] = (4, 50, (0, 2))
        return p

    # windows whose bytes the receiver places under an older pointer, or takes from AIS, by design
    return {"slots": [SlotSource(placers)], "plan": plan, "frames": 150, "exempt": {0: {40, 41, 45, 46}},
            "events": events, "frame0": BLOCK - 20, "len64": 0, "trace_sel": 1, "expected": [TRACE] * 3}


def scenario_long_trace(rng):
    """64-byte traces at fixed pointers, then a reset of the lane in mid-traffic."""
    phase = 59

    def poh(trace):
        return lambda m: {"trace": trace, "trace_phase": phase}

    # TUG-3 2 carries all-zero pointer words and stays in LOP, which keeps the run short
    events = {"reset": 200}
    frames = 210
    placers = [
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32)), poh(TRACE_LONG)), 200, {}),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32)), poh(TRACE_LONG_OTHER)), 595, {}),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), 10, {f: ("word", 0, 0) for f in range(frames + 2)}),
    ]

    def plan(f, slot):
        return {"reset": (4, 100, 4)} if f == events["reset"] else {}

    return {"slots": [SlotSource(placers)], "plan": plan, "frames": frames, "exempt": {}, "events": events,
            "frame0": 0, "len64": 1, "trace_sel": 1, "expected": [TRACE_LONG] * 3,
            "trace_read": events["reset"] * 2430}


def scenario_n16(rng, n):
    slots = []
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
        p = {"au_ais": 1} if slot == 3 and f == 4 else {}
        if slot == 5 and f == 6:
            p["squelch"] = 1
        if slot == 7 and f == 6:
            p["lom"] = 1
        return p

    return {"slots": slots, "plan": plan, "frames": 9, "exempt": {}, "events": {}, "frame0": 0, "len64": 0,
            "trace_sel": 1, "expected": [TRACE] * (3 * n)}


def scenario_own_frame(rng):
    """TIM on TUG-3 0 and UNEQ on TUG-3 1 at fixed pointers, for settings changed while the lane lags."""
    placers = [
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32)), lambda m: {"trace": TRACE_OTHER}), 0, {}),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32)), lambda m: {"c2": 0x00}), 380, {}),
        Tu3Placer(Vc3Source(random.Random(rng.getrandbits(32))), 764, {}),
    ]
    # TIM on TUG-3 0 is declared in frame 63
    flips = {68: {"ais_on_tim": 1, "ais_on_uneq": 0}, 70: {"ais_on_tim": 0}, 71: {"ais_on_uneq": 1}}
    return {"slots": [SlotSource(placers)], "plan": lambda f, slot: {}, "frames": 74, "exempt": {}, "events": {},
            "frame0": 0, "len64": 0, "trace_sel": 1, "expected": [TRACE] * 3,
            "cfg": {"tim_en": 1, "ais_on_tim": 0, "ais_on_uneq": 1, "exc_thr": 255, "deg_thr": 10},
            "flips": flips}


def build(scenario):
    line = Line(len(scenario["slots"]), scenario["slots"], scenario["frame0"], scenario["len64"])
    for f in range(scenario["frames"]):
        line.frame(f, scenario["plan"])
    return line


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
    cap = {key: [] for key in "VMESCDBTXLR"}
    with open(path) as fh:
        for line in fh:
            key = line[0]
            if key == "E":
                parts = line.split()
                cap[key].append((int(parts[1]), int(parts[2]), parts[3]))
            else:
                cap[key].append(tuple(map(int, line[2:].split())))
    return cap


def split(entries, starts):
    """Captured entries (played index first) by the reset segment they were seen in."""
    parts = [[] for _ in starts]
    for e in entries:
        parts[max(i for i, first in enumerate(starts) if e[0] >= first)].append(e)
    return parts


def matched(name, expected, got, last):
    """Both lists hold (index, key...), got equals expected in its keys, and a segment that ends in a reset
    may stop early, though not before the entries caused RESET_MARGIN beats ahead of the end of the reset."""
    if last is None:
        assert len(got) == len(expected), f"{name}: {len(got)} seen against {len(expected)} expected"
    else:
        needed = len([e for e in expected if e[0] < last - RESET_MARGIN])
        assert needed <= len(got) <= len(expected), f"{name}: {len(got)} seen, {needed} at least"
    for i, (g, e) in enumerate(zip(got, expected)):
        assert g[1:] == e[1:], f"{name} {i}: {g[1:]} at {g[0]}, expected {e[1:]} from {e[0]}"


def matched_in_window(name, expected, got, window, last):
    """Both lists hold (index, key...) in order, and each got entry lands within the window after its cause."""
    if last is None:
        assert len(got) == len(expected), f"{name}: {len(got)} seen against {len(expected)} expected"
    else:
        needed = len([e for e in expected if e[0] < last - RESET_MARGIN])
        assert needed <= len(got) <= len(expected), f"{name}: {len(got)} seen, {needed} at least"
    for (i_exp, *rest_exp), (i_got, *rest_got) in zip(expected, got):
        assert rest_exp == rest_got, f"{name}: {rest_got} at {i_got}, expected {rest_exp} after {i_exp}"
        lag = i_got - i_exp
        assert window[0] <= lag <= window[1], f"{name}: {rest_got} came {lag} cycles after its cause at {i_exp}"


def per_tug3(entries, t_pos=1):
    result = {}
    for e in entries:
        result.setdefault(e[t_pos], []).append(e)
    return result


def check(scenario, cap, segments, n):
    starts = [seg["first"] for seg in segments]
    ends = starts[1:] + [None]
    exempt = scenario["exempt"]

    # the monitor's beats and counts carry no index, so each is tagged with the beat index it was seen at
    parts = {key: split(cap[key], starts) for key in "VMCESDB"}
    for number, (seg, last) in enumerate(zip(segments, ends)):
        # every VC-3 byte with its position and marks, in order
        matched("VC-3 beats", seg["V"], parts["V"][number], last)
        matched("monitor beats", seg["M"], parts["M"][number], last)
        matched("B3 and REI counts", seg["C"], parts["C"][number], last)
        matched_in_window("pointer events", seg["E"], parts["E"][number], EVENT_WINDOW, last)
        matched_in_window("TU-3 status", seg["S"], parts["S"][number], STS_WINDOW, last)
        matched_in_window("VC-3 defects", seg["D"], parts["D"][number], DEFECT_WINDOW, last)
        matched_in_window("B3 blocks", seg["B"], parts["B"][number], DEFECT_WINDOW, last)

        # the reference against the builder: the right bytes at the right place, once and in order
        prev = {}
        placed = 0
        for t, row, col, data, ndf, info in seg["truth"]:
            truth, window = info
            if window in exempt.get(t, set()):
                prev.pop(t, None)
                continue
            assert truth is not None, f"TUG-3 {t}: a byte without VC-3 data was issued (window {window})"
            m, v = truth
            assert (row, col) == divmod(v, VC3_COLS), f"TUG-3 {t}: byte {truth} issued at row {row} column {col}"
            if t in prev and not ndf:
                pm, pv = prev[t]
                assert (m, v) == ((pm, pv + 1) if pv < OFFSETS - 1 else (pm + 1, 0)), \
                    f"TUG-3 {t}: byte {truth} follows {prev[t]} without an ndf mark"
            prev[t] = (m, v)
            placed += 1
        assert placed > 0.8 * len(seg["truth"])

    # the first read after each reset finds the reset values
    assert len(cap["R"]) == len(segments) - 1
    for played, addr, c2, c2_valid, trace_byte, trace_valid in cap["R"]:
        assert (c2, c2_valid, trace_byte, trace_valid) == (0, 0, 0, 0), f"read at {played} after the reset"

    # accepted labels, read through the port at the end
    final = segments[-1]
    got_c2 = {t: (c2 if valid else None) for t, c2, valid in cap["L"]}
    assert len(got_c2) == 3 * n
    for t in range(3 * n):
        assert got_c2[t] == final["c2"][t], f"TUG-3 {t}: accepted C2 {got_c2[t]}, expected {final['c2'][t]}"


def check_trace(cap, trace):
    """The selected trace as read through its port, and one change pulse per new accepted trace."""
    got = {i: (b, valid, long) for i, b, valid, long in cap["X"]}
    assert len(got) == 64
    assert all(valid == int(trace.accepted is not None) for _, valid, _ in got.values())
    if trace.accepted is not None:
        assert [got[i][0] for i in range(64)] == trace.accepted
        assert all(long == int(trace.long) for _, _, long in got.values())


def frame_flips(scenario, line, lag):
    """The settings of each flip from the beat `lag` cycles ahead of the lane's frame start."""
    cfg = dict(scenario.get("cfg", CFG))
    flips = []
    for frame, change in sorted(scenario.get("flips", {}).items()):
        cfg = {**cfg, **change}
        flips.append((line.starts[frame][0] - lag, dict(cfg)))
    return flips


def run(scenario_name, n, seed, name):
    import cpd_sim
    rng = random.Random(seed)
    scenario = {"n1": scenario_n1, "long_trace": scenario_long_trace,
                "own_frame": scenario_own_frame}[scenario_name](rng) if n == 1 else scenario_n16(rng, n)
    line = build(scenario)
    cfg = scenario.get("cfg", CFG)
    work = cpd_sim.BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    exp_path = work / "expected.hex"
    capture = work / "capture.txt"
    flips_path = work / "flips.txt"
    line.write(beats)
    flips = frame_flips(scenario, line, LANE_LAG)
    with open(flips_path, "w") as fh:
        for index, values in flips:
            fh.write(f"{index} " + " ".join(str(values[key]) for key in CFG) + "\n")
    expected = scenario["expected"]
    with open(exp_path, "w") as fh:
        for index in range(1 << ((3 * n - 1).bit_length() + 6)):
            t, byte = divmod(index, 64)
            fh.write(f"{expected[t][byte % len(expected[t])] if t < 3 * n else 0:02x}\n")
    sources = cpd_sim.rtl_files("lorx/cpd_lo_tug3_store.sv", "lorx/cpd_lo_tu3_place.sv", "lorx/cpd_lo_tu3_locate.sv",
                                "lorx/cpd_lo_tu3_entry.sv", "lorx/cpd_lo_tu3.sv", "lorx/cpd_lo_vc3_j1.sv",
                                "lorx/cpd_lo_vc3_mon.sv", "lorx/cpd_lo_vc3_pub.sv") + \
        [HERE / "cpd_lo_tu3_tb.sv"]
    plusargs = [f"+beats={beats}", f"+expected={exp_path}", f"+capture={capture}",
                f"+trace_sel={scenario['trace_sel']}", f"+trace_read={scenario.get('trace_read', 0)}"]
    plusargs += [f"+{key}={value}" for key, value in cfg.items()] + [f"+flips={flips_path}"]
    cpd_sim.run("cpd_lo_tu3_tb", sources, "test_lo_tu3", name, n=n, seed=seed, testcase="lo_tu3_run",
                plusargs=plusargs, test_dir=HERE, public=[])
    # the settings change at the lane's own frame start, not at the beat where the bench flips them
    segments = reference(line, n, expected, cfg, scenario["trace_sel"], frame_flips(scenario, line, 0))
    cap = parse(capture)
    check(scenario, cap, segments, n)
    return scenario, segments, cap


def test_lo_tu3_small():
    scenario, segments, cap = run("n1", 1, 3, "lo_tu3_n1")
    ref = segments[0]
    events = scenario["events"]
    frame = 2430

    # the scenario reaches what it is meant to reach
    states = {t: [(i // frame,) + tuple(rest) for i, _, *rest in entries] for t, entries in per_tug3(ref["S"]).items()}
    assert any(lop for _, _, lop, _, _ in states[0]), "TUG-3 0 never reached LOP"
    events_0 = [e for _, t, e in ref["E"] if t == 0]
    assert events_0.count("inc") >= 5 and events_0.count("dec") >= 4 and events_0.count("ndf") >= 9
    decs = [v for v in ref["V"] if v[6]]
    assert len(decs) >= 6, "too few decrements carried data in H3"
    counts_1 = [c for c in ref["C"] if c[1] == 1 and c[2]]
    assert sum(c[3] for c in counts_1) == 1 + 8 + 2 + 36 * 8
    assert all(c[3] == 0 for c in ref["C"] if c[1] == 2), "B3 errors on a clean TU-3"
    assert len([c for c in ref["C"] if c[1] == 0 and c[3]]) <= 3
    assert len([c for c in ref["C"] if c[1] == 2 and c[2]]) > 120
    assert sum(c[5] for c in ref["C"] if c[1] == 1 and c[4]) == 21
    defects_1 = [d[2:] for d in ref["D"] if d[1] == 1]
    for name, bit in (("TIM", 0), ("UNEQ", 1), ("PLM", 2), ("RDI", 3)):
        assert any(d[bit] for d in defects_1), f"{name} never declared on TUG-3 1"

    # degraded from the first block, excessive only from the saturated second one
    blocks_1 = [(i // frame, exc, deg) for i, t, exc, deg in ref["B"] if t == 1]
    assert blocks_1 == [(20, 0, 1), (148, 1, 1)], blocks_1

    # traces are accepted without a CRC-7 check, the corrupted one included
    trace = ref["trace"]
    assert trace.history == [TRACE, TRACE_BAD_CRC], trace.history
    assert len(cap["T"]) == trace.accepts
    check_trace(cap, trace)

    # LOM alone leaves the slot alone, the other events put every TU-3 into a wait
    lom = [e for e in ref["S"] if events["lom"][0] * frame <= e[0] < events["lom"][1] * frame]
    assert not lom, "LOM changed a TU-3"
    for start in (events["squelch"][0], events["cut"], events["renew"][0]):
        waits = [t for i, t, ais, lop, _, _ in ref["S"] if ais and start * frame <= i < (start + 1) * frame]
        assert sorted(waits) == [0, 1, 2], f"no wait on every TU-3 at frame {start}"

    # after the change to a line source only the selector sees the wait, after the arm both do
    renew = [e for e in ref["S"] if events["renew"][0] * frame <= e[0] < (events["renew"][0] + 1) * frame]
    assert sorted(t for _, t, ais, _, host_ais, _ in renew if ais and not host_ais) == [0, 1, 2]
    arm = [e for e in ref["S"] if events["arm"] * frame <= e[0] < (events["arm"] + 1) * frame]
    assert sorted(t for _, t, ais, _, host_ais, _ in arm if ais and host_ais) == [0, 2]

    # the new pointers after the cut and after the arm are taken at once
    ndf_after = [v for v in ref["V"] if v[7] and v[0] > events["cut"] * frame]
    assert {(v[1], v[8]) for v in ndf_after if v[1] != 1} >= {(0, 201 ^ 0x003), (2, 83 ^ 0x003)}
    assert not [e for e in ref["E"] if e[0] > events["cut"] * frame and e[2] != "ndf"]


def test_lo_tu3_long_trace():
    scenario, segments, cap = run("long_trace", 1, 7, "lo_tu3_n1_long")
    assert len(segments) == 2
    before, after = segments
    frame = 2430

    # a matching 64-byte trace raises no TIM, a foreign one does and is accepted in 64-byte mode
    tim = {t: any(d[2] for d in entries) for t, entries in per_tug3(before["D"]).items()}
    assert not tim.get(0) and tim.get(1), tim
    trace = before["trace"]
    assert trace.history == [TRACE_LONG_OTHER] and trace.long
    assert len(cap["T"]) == trace.accepts == 1
    check_trace(cap, trace)

    # after the reset every TU-3 acquires again and issues bytes
    assert after["first"] > scenario["events"]["reset"] * frame
    assert {v[1] for v in after["V"]} == {0, 1}
    assert len(after["V"]) > 2 * 765 * 6


def test_lo_tu3_own_frame():
    scenario, segments, cap = run("own_frame", 1, 29, "lo_tu3_own_frame")
    [ref] = segments
    frame = 2430

    # a reading of the settings as the bench flips them would pass or drop other bytes of the frames before
    line = build(scenario_own_frame(random.Random(29)))
    early = reference(line, 1, scenario["expected"], scenario["cfg"], scenario["trace_sel"],
                      frame_flips(scenario, line, LANE_LAG))[0]
    moved = set(early["M"]) ^ set(ref["M"])
    assert {m[1] for m in moved} == {0, 1}, "the flips decide no byte of the run"
    assert all(m[0] % frame >= frame - LANE_LAG for m in moved), "a flip decides bytes away from a frame end"

    # TUG-3 0 is dropped only in frames 68 and 69, TUG-3 1 passes only in frames 68 to 70
    for t, frames in ((0, set(range(20, 74)) - {68, 69}), (1, {68, 69, 70})):
        passed = {i // frame for i, tug3, *_ in ref["M"] if tug3 == t and i >= 20 * frame}
        assert passed == frames, f"TUG-3 {t} passes in frames {sorted(passed)}"
    tim = [d for d in ref["D"] if d[1] == 0 and d[2]]
    uneq = [d for d in ref["D"] if d[1] == 1 and d[3]]
    assert tim and tim[0][0] < 67 * frame and uneq and uneq[0][0] < 10 * frame


# the large harness build alone takes about 30 CPU seconds, so CI leaves this run to make test-release
@pytest.mark.release
def test_lo_tu3_large():
    run("n16", 16, 5, "lo_tu3_n16")
