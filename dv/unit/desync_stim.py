"""E1 sources, an asynchronous C-12 mapper and TU-12 placement for the desynchronizer testbench.

Written from ITU-T G.707 (asynchronous mapping of 2048 kbit/s into C-12, TU-12 pointer and TUG
multiplexing into a VC-4 placed with AU-4 pointer 522), independently of the RTL.
"""

from dataclasses import dataclass, field

import numpy as np

SNCP_LAT = 8
TTB_MOD = 1215


def vc4_col_info(c):
    """(k, l, m, tucol) of a TU-12 column of the VC-4, or None for POH and fixed stuff."""
    if c < 3:
        return None
    kk = c - 3
    t = kk // 3
    if t < 2:
        return None
    g = (t - 2) // 7
    return kk % 3, (t - 2) % 7, g % 3, g // 3


def c12_data_bits(j):
    """Nominal data bits of VC-12 byte j; S1 stuff and S2 data."""
    q = j % 35
    if 2 <= q <= 33:
        return 8
    return 0


def offset_of(frame_phase, idx):
    """TU-12 pointer offset of a non-V byte (frame phase 0 is the frame with V1)."""
    return ((frame_phase + 3) % 4) * 35 + idx - 1


@dataclass
class Path:
    """One TU-12 position on one lane."""

    e1: int
    ptr: int = 0
    events: dict = field(default_factory=dict)   # multiframe number -> "inc" or "dec"
    gaps: list = field(default_factory=list)     # (first cycle, last cycle) without beats
    c_errors: bool = True


class E1Source:
    """An E1 bit stream at an offset from nominal and the C-12 justification decisions for it."""

    def __init__(self, ppm, rng, buffer_bits=48):
        self.ratio = 1.0 + ppm * 1e-6
        self.bits = rng.integers(0, 2, size=1 << 16, dtype=np.uint8)
        self.buffer_bits = buffer_bits
        self.phase = None
        self.sent = 0

    def start(self, ttb):
        """The first multiframe begins at TTB; the source has run long enough to fill the buffer."""
        self.phase = ttb - 16.0 * self.buffer_bits / self.ratio

    def bit_time(self, k):
        """TTB instant at which source bit k leaves the source."""
        return self.phase + 16.0 * k / self.ratio

    def arrived(self, ttb):
        return int(np.floor((ttb - self.phase) * self.ratio / 16.0))

    def take(self, n):
        if self.sent + n > len(self.bits):
            self.bits = np.concatenate([self.bits, np.random.default_rng(len(self.bits)).integers(
                0, 2, size=len(self.bits), dtype=np.uint8)])
        b = self.bits[self.sent:self.sent + n]
        self.sent += n
        return b


def bits_to_int(bits):
    v = 0
    for b in bits:
        v = (v << 1) | int(b)
    return v


def build_c12(src, start_ttb, rng, c_error):
    """The 140 bytes of one VC-12 multiframe, the first source bit it carries and its data bit count."""
    if src.phase is None:
        src.start(start_ttb)
    fill = src.arrived(start_ttb) - src.sent
    want = fill - src.buffer_bits + 1024.0 * src.ratio
    n = int(min(1025, max(1023, round(want))))
    c1 = 0 if n == 1025 else 1
    c2 = 1 if n == 1023 else 0
    first = src.sent
    out = rng.integers(0, 256, size=140).astype(np.int64)
    for block in range(3):
        for q in range(2, 34):
            out[35 * block + q] = bits_to_int(src.take(8))
    s1 = int(src.take(1)[0]) if c1 == 0 else int(rng.integers(0, 2))
    s2 = int(src.take(1)[0]) if c2 == 0 else int(rng.integers(0, 2))
    out[107] = (s2 << 7) | bits_to_int(src.take(7))
    for j in range(108, 139):
        out[j] = bits_to_int(src.take(8))
    cbits = [[c1, c2] for _ in range(3)]
    if c_error:
        cbits[int(rng.integers(0, 3))][int(rng.integers(0, 2))] ^= 1
    for i, j in enumerate((36, 71, 106)):
        out[j] = (out[j] & 0x3F) | (cbits[i][0] << 7) | (cbits[i][1] << 6)
    out[106] = (out[106] & 0xFE) | s1
    return out, first, n


class Lane:
    """Beats of one low-order lane, one optional beat per cycle."""

    def __init__(self, cycles):
        self.valid = np.zeros(cycles, dtype=np.int64)
        self.pos = np.zeros(cycles, dtype=np.int64)
        self.mfi = np.zeros(cycles, dtype=np.int64)
        self.data = np.zeros(cycles, dtype=np.int64)
        self.inc = np.zeros(cycles, dtype=np.int64)
        self.dec = np.zeros(cycles, dtype=np.int64)
        self.ptr = np.zeros(cycles, dtype=np.int64)


class Stimulus:
    """Line geometry, tributary time base and the beats of both lanes for a run of whole frames."""

    def __init__(self, n, frames, seed=1):
        self.n = n
        self.e1s = 63 * n
        self.frame_cycles = 2430 * n
        self.frames = frames
        self.cycles = frames * self.frame_cycles
        self.rng = np.random.default_rng(seed)
        self.lanes = [Lane(self.cycles), Lane(self.cycles)]
        self.sources = {}
        # tu slots of every position inside one frame, in time order: (cycle offset, tu index)
        slots = [[] for _ in range(self.e1s)]
        for row in range(9):
            for col in range(9 * n, 270 * n):
                c, s = divmod(col - 9 * n, n)
                info = vc4_col_info(c)
                if info is None:
                    continue
                k, l, m, tucol = info
                tpos = s * 63 + k * 21 + l * 3 + m
                slots[tpos].append((row * 270 * n + col, row * 4 + tucol))
        self.slots = slots
        self.tpos_of = {}   # e1 -> (tpos) per lane
        self.records = {}   # (lane, e1) -> list of (multiframe first source bit, start ttb)

    def ttb(self, cycle):
        """Tributary time base at a cycle, as an exact real number."""
        return cycle * 2048.0 / (TTB_MOD * self.n)

    def ttb_int(self, cycle):
        return (cycle * 2048 // (TTB_MOD * self.n)) & 0xFFFF

    def add_source(self, e1, ppm):
        self.sources[e1] = E1Source(ppm, self.rng)
        return self.sources[e1]

    def place(self, lane, tpos, path, src):
        """Place the VC-12 of SRC on LANE at TPOS with PATH's pointer, events and gaps.

        The first lane to carry an E1 maps it; a second copy replays the same multiframes, so the two
        copies differ only in pointer and timing, as two routes of one path do.
        """
        beats = self.lanes[lane]
        p = path.ptr
        mf_bytes = None
        mf_number = -1
        mark = None
        mf_start = None
        replay = self.records.get(path.e1)
        record = {} if replay is None else None
        rng = np.random.default_rng(1000 + 2 * tpos + lane)
        gaps = sorted(path.gaps)
        self.tpos_of[(lane, path.e1)] = tpos
        for frame in range(self.frames):
            phase = frame % 4
            tu_mf = frame // 4
            base = frame * self.frame_cycles
            for off, idx in self.slots[tpos]:
                cycle = base + off
                if idx == 0:
                    if phase != 2 or path.events.get(tu_mf) != "dec":
                        continue
                    j = (35 - p) % 140
                    p = (p - 1) % 140
                    mark = "dec"
                else:
                    if phase == 2 and idx == 1 and path.events.get(tu_mf) == "inc":
                        p = (p + 1) % 140
                        mark = "inc"
                        continue
                    j = (offset_of(phase, idx) - p) % 140
                if j == 0 or mf_bytes is None:
                    if j == 0:
                        mf_number += 1
                        if mf_start is None:
                            mf_start = self.ttb(cycle)
                    if mf_number < 0:
                        # bytes before the first V5 carry no source bits
                        mf_bytes = rng.integers(0, 256, size=140)
                    elif record is not None:
                        # the mapper keeps its own multiframe timing, so a later pointer move does not
                        # reach its justification decisions
                        mf_bytes, _, _ = build_c12(src, mf_start + 16384.0 * mf_number, rng, path.c_errors)
                        record[mf_number] = mf_bytes
                    else:
                        mf_bytes = replay.get(mf_number)
                        if mf_bytes is None:
                            mf_bytes = rng.integers(0, 256, size=140)
                if any(a <= cycle <= b for a, b in gaps):
                    mark = None
                    continue
                beats.valid[cycle] = 1
                beats.pos[cycle] = tpos
                beats.mfi[cycle] = j
                beats.data[cycle] = mf_bytes[j]
                beats.ptr[cycle] = p
                if mark == "inc":
                    beats.inc[cycle] = 1
                elif mark == "dec":
                    beats.dec[cycle] = 1
                mark = None
        if record is not None:
            self.records[path.e1] = record

    def selection(self, sel_b=None, squelch=None, pos_a=None, pos_b=None):
        """Per-cycle selector stream: E1 rotation SNCP_LAT behind the timing, positions and flags.

        sel_b and squelch map an E1 to a list of (first cycle, last cycle) intervals in which the flag is 1.
        """
        c = np.arange(self.cycles, dtype=np.int64)
        valid = (c >= SNCP_LAT).astype(np.int64)
        e1 = (c - SNCP_LAT) % self.e1s
        pa = np.array([e if pos_a is None else pos_a.get(e, e) for e in range(self.e1s)], dtype=np.int64)[e1]
        pb = np.array([e if pos_b is None else pos_b.get(e, e) for e in range(self.e1s)], dtype=np.int64)[e1]
        flags = []
        for table in (sel_b, squelch):
            f = np.zeros(self.cycles, dtype=np.int64)
            for e, spans in (table or {}).items():
                for a, b in spans:
                    f[a:b + 1] |= (e1[a:b + 1] == e)
            flags.append(f)
        return valid, e1, pa, pb, flags[0], flags[1]

    def write(self, path, rst_n, sel):
        """One line per cycle: reset, lane A beat, lane B beat, selector, as hex fields."""
        valid, e1, pa, pb, sb, sq = sel
        cols = [rst_n]
        for beats in self.lanes:
            cols += [beats.valid, beats.pos, beats.mfi, beats.data, beats.inc, beats.dec, beats.ptr]
        cols += [valid, e1, pa, pb, sb, sq]
        table = np.stack(cols, axis=1)
        np.savetxt(path, table, fmt="%x", delimiter=" ")
        return path
