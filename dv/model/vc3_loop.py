from dataclasses import dataclass

import numpy as np

from .desync import LEAK_Q, P_MAX, P_MIN, P_NOM, T_MASK, DesyncConfig, sat_acc, signed
from .e1 import TTB_WRAP
from .sdh import ADD_AU4_PTR, VC4_BYTES, Geometry
from .stm import Au4Placer, PointerPlacer
from .vc3 import (
    C3_COLS, MAPPINGS, TU3_ALIGNED_PTR, TU3_H1, TU3_H2, TU3_H3, TU3_OFFSETS, TU3_POSITIONS, TU3_SPLIT,
    TUG3_BYTES, TUG3_COLS, TUG3_VC4_INDEX, VC3_BYTES, VC3_COLS, C3Builder, MixedVc4Source, Tu3Placer, Vc3Source,
)
from .vc3_bus import GROUP_EGRESS_LEAD, GROUP_SLOTS, GroupBus, GroupTimeBase

CENTRE_BYTES = 56
AVAIL_MIN = 21
AVAIL_MAX = 96
KP_BASE = 10
KI_BASE = 19
STORE_BYTES = 128
SINCE_MAX = 127
AU4_ROW_UNITS = 87


@dataclass(frozen=True)
class GroupRate:
    name: str
    start_lead: int
    fill_centre: int
    credit_tu: tuple
    credit_au: tuple
    columns: tuple
    empty: frozenset


# credit classes by the C-3 column j at TUG-3 column 85: class 2 and 3 are the columns named, class 0 the
# columns in empty and the POH, class 1 every other column
GROUP_RATES = {
    "E3": GroupRate("E3", 2378, 9546, (21724, 23544, 22976, 23506), (21724, 22816, 22475, 22793), (81, 82),
                    frozenset([0, 4, 8, 12, 16, 17, 21, 25, 29, 33, 37, 38, 42, 46, 50, 54, 58, 59, 63, 67, 71, 75,
                               79, 80])),
    "DS3": GroupRate("DS3", 1840, 9008, (28278, 30098, 29415, 28353), (28278, 29370, 28960, 28323), (2, 57),
                     frozenset([0, 1, 28, 29, 56])),
}


def crossing_column(pointer):
    """VC-3 column at TUG-3 column 85 under a pointer."""
    return (C3_COLS - pointer % VC3_COLS) % VC3_COLS


def vc3_column_class(rate, column):
    if column == 0:
        return 0
    j = column - 1
    if j in rate.columns:
        return 2 + rate.columns.index(j)
    return 0 if j in rate.empty else 1


def column_class(rate, pointer):
    return vc3_column_class(rate, crossing_column(pointer))


def credit_class(rate, before, after):
    """Class of a TU-3 adjustment, from the pointer that an increment leaves or a decrement reaches."""
    return column_class(rate, before if (before + 1) % TU3_OFFSETS == after else after)


def au4_column_class(rate, pointer, au4_pointer):
    """Class of the VC-3 column that an AU-4 adjustment moves across the section overhead.

    au4_pointer is the AU-4 pointer that an increment leaves or a decrement reaches, and pointer the TU-3
    pointer in force.
    """
    phase = au4_pointer % AU4_ROW_UNITS
    if phase >= TUG3_COLS - 1:
        return 0
    column = TUG3_COLS - 1 - phase
    return vc3_column_class(rate, (column - 1 - pointer) % VC3_COLS)


def au4_credit(rate, step, acls):
    """Credit of an AU-4 adjustment (step +1 or -1) as the loop applies it, for a carrying AU-4 pointer that is
    a multiple of 87 before the adjustment."""
    return rate.credit_au[acls] if step > 0 else rate.credit_au[0]


@dataclass
class C3Published:
    W: int = 0
    adj: int = 0
    cls: int = 0
    acls: int = 0
    since: int = 0
    frame: int = 0


@dataclass
class GroupNco:
    run: int = 0
    mode: int = 0
    ais: int = 1
    lane: int = 0
    pos: int = 0
    I: int = 0
    T: int = 0
    P: int = P_NOM
    acc: int = 0
    seen: int = 0
    seen_au: int = 0
    acq: int = 0
    fbit: int = 0
    lbit: int = 0
    room: int = 0
    slips: int = 0
    deferred: int = 0


class GroupLoop:
    """NCO and loop of one E3 or DS3 group, one call per pass, bit for bit."""

    def __init__(self, cfg=None):
        self.cfg = cfg or DesyncConfig()
        self.nco = GroupNco()

    def _recentre(self, y, pos_y, pub, au):
        s = self.nco
        s.lane = y
        s.pos = pos_y
        if pub.since >= CENTRE_BYTES and ((pub.W >> 3) - s.I) % 8192 >= CENTRE_BYTES:
            s.I = ((pub.W >> 3) - CENTRE_BYTES) & 0x1FFF
            s.acc = 0
            s.seen = pub.adj
            s.seen_au = au
            s.acq = self.cfg.acq_frames
            s.ais = 0
            return True
        s.ais = 1
        return False

    def rotation(self, mode, t, pos, sel_b, squelch, pubs, aus, frame_bit, leak_bit, read, frame=None):
        """One pass of group mode mode (1 E3, 2 DS3) at time base value t; returns [(stamp, byte)] of its visits.

        pos, pubs and aus hold copy A and copy B, read(lane, I) returns store byte I of the copy's TUG-3.
        """
        s = self.nco
        cfg = self.cfg
        rate = GROUP_RATES["E3" if mode == 1 else "DS3"]
        y = int(sel_b)
        pub = pubs[y]
        au = aus[y]
        if frame is not None and ((frame - pub.frame) & 0xFFFF) >= 2:
            pub = C3Published(pub.W, pub.adj, pub.cls, pub.acls, 0, pub.frame)

        # path start
        if not s.run or s.mode != mode or s.pos != pos[s.lane]:
            s.T = ((t + rate.start_lead) << 24) & T_MASK
            s.P = P_NOM
            s.acc = 0
            s.seen = s.seen_au = s.acq = 0
            s.fbit = s.lbit = s.room = 0
            s.run = 1
            s.mode = mode
            s.ais = 1
            s.lane = y
            s.pos = pos[y]
            s.I = ((pub.W >> 3) - CENTRE_BYTES) & 0x1FFF

        # squelch, AIS exit, copy change
        if squelch:
            s.ais = 1
            s.lane = y
            s.pos = pos[y]
            s.I = (pub.W >> 3) & 0x1FFF
        elif s.ais:
            self._recentre(y, pos[y], pub, au)
        elif y != s.lane:
            if not self._recentre(y, pos[y], pub, au):
                s.I = ((pub.W >> 3) - CENTRE_BYTES) & 0x1FFF

        # credit and slip
        data = not s.ais
        if data:
            d = (pub.adj - s.seen) & 0xFF
            a = (au - s.seen_au) & 0xFF
            change = {1: -rate.credit_tu[pub.cls], 255: rate.credit_tu[pub.cls]}.get(d, 0)
            change += {1: -au4_credit(rate, 1, pub.acls), 255: au4_credit(rate, -1, pub.acls)}.get(a, 0)
            s.acc = sat_acc(s.acc + change)
            s.seen = pub.adj
            s.seen_au = au
            avail = ((pub.W >> 3) - s.I) % 8192
            if avail < AVAIL_MIN or avail > AVAIL_MAX:
                s.slips += 1
                data = self._recentre(y, pos[y], pub, au)

        # fill, error, loop filter, leak
        deferred = False
        if data:
            fill = signed(16 * pub.W - 128 * s.I, 20) + signed((s.T >> 24) - t, 16)
            big = (((fill - rate.fill_centre) << 8) - s.acc) << 16
            if s.acq:
                kp = cfg.acq_kp_shift + KP_BASE
                ki = cfg.acq_ki_shift + KI_BASE
            else:
                kp = cfg.kp_shift + KP_BASE
                ki = cfg.ki_shift + KI_BASE
            s.P = max(P_MIN, min(P_MAX, s.P - (big >> ki)))
            period = max(P_MIN, min(P_MAX, s.P - (big >> kp)))
            # a step back waits for room, so the first byte of the next pass keeps the egress rule's lower bound
            if leak_bit != s.lbit:
                if s.acc >= LEAK_Q and s.room:
                    s.acc -= LEAK_Q
                    s.T = (s.T - (1 << 24)) & T_MASK
                elif s.acc >= LEAK_Q:
                    deferred = True
                    s.deferred += 1
                elif s.acc <= -LEAK_Q:
                    s.acc += LEAK_Q
                    s.T = (s.T + (1 << 24)) & T_MASK
        else:
            s.seen = pub.adj
            s.seen_au = au
            s.acc = 0
            period = P_NOM

        # issue
        issued = []
        for _ in range(GROUP_SLOTS):
            stamp = ((s.T + (1 << 23)) >> 24) & 0xFFFF
            if (stamp - t) % TTB_WRAP >= GROUP_EGRESS_LEAD:
                break
            if data:
                issued.append((stamp, read(s.lane, s.I)))
                s.I = (s.I + 1) & 0x1FFF
            else:
                issued.append((stamp, 0xFF))
            s.T = (s.T + period) & T_MASK

        # frame and leak bits, room
        if not deferred:
            s.lbit = leak_bit
        if frame_bit != s.fbit and s.acq:
            s.acq -= 1
        s.fbit = frame_bit
        s.room = int((((s.T + (1 << 23)) >> 24) - t) % TTB_WRAP > GROUP_EGRESS_LEAD)
        return issued


class _IndexVc3:
    """VC-3 whose bytes hold their own index, 1000 above zero so that pointer and stuff bytes stand apart."""

    def next(self):
        return np.arange(1000, 1000 + VC3_BYTES, dtype=np.int64)


class _IndexTu3(PointerPlacer):
    """TU-3 of index bytes beside the data TU-3, each tagged with its TUG-3 frame and row, and its events."""

    def __init__(self, pointer):
        super().__init__(_IndexVc3(), pointer, VC3_BYTES, 1, TU3_SPLIT, TU3_OFFSETS)
        self.number = 0
        self.events = {}
        self.pointers = []

    def frame(self):
        tug3 = np.zeros(TUG3_BYTES, np.int64)
        before = self.pointer
        event = self.pending[0][0] if self.pending else None
        self.place(tug3, TU3_POSITIONS, TU3_H1, TU3_H2, [TU3_H3])
        if event in ("inc", "dec"):
            self.events[self.number] = (event, before, self.pointer)
        self.pointers.append((before, self.pointer))
        rows = np.arange(TUG3_BYTES) // TUG3_COLS
        tug3 = np.where(tug3 >= 1000, tug3 + 10000 * rows + 100000 * self.number, 0)
        self.number += 1
        return tug3


class _IndexVc4:
    def __init__(self, tu3, k):
        self.tu3 = tu3
        self.k = k

    def next(self):
        vc4 = np.zeros(VC4_BYTES, np.int64)
        vc4[TUG3_VC4_INDEX[self.k]] = self.tu3.frame()
        return vc4


class C3DropChain:
    """One E3 or DS3 of the small build from source bits to egress stamps: C-3, VC-3, TU-3 in TUG-3 k of an
    AU-4, C-3 destuffer and group loop, on the cycle grid of the transmit domain.

    The line runs on the transmit cycle grid, so line byte i of frame f arrives in cycle 2430 f + i. Pass
    cycles are those of the port. A pass is presented to the engine 13 cycles before its first visit reaches
    the port, sees the beats presented at least two cycles before that, and takes t at the port.
    """

    FRAME = 2430
    HALF = 1215
    LATENCY = 13
    PUBLISH_DELAY = 2

    def __init__(self, name, source, pointer=TU3_ALIGNED_PTR, k=0, group=0, cfg=None, slot_origin=0,
                 au4_pointer=ADD_AU4_PTR):
        self.name = name
        self.mode = 1 if name == "E3" else 2
        self.mapping = MAPPINGS[name]
        self.source = source
        self.k = k
        self.group = group
        self.geo = Geometry(1)
        self.timebase = GroupTimeBase(name, 1)
        self.bus = GroupBus(1, slot_origin)
        self.loop = GroupLoop(cfg)

        self.data_tu3 = Tu3Placer(Vc3Source(C3Builder(self.mapping, source)), pointer)
        self.index_tu3 = _IndexTu3(pointer)
        self.data_au4 = Au4Placer(MixedVc4Source([None] * 63, {k: self.data_tu3}), au4_pointer)
        self.index_au4 = Au4Placer(_IndexVc4(self.index_tu3, k), au4_pointer)
        self.au_events = []

        self.cycles = []
        self.tags = []
        self.data = []
        self.frames = 0
        self.records = []
        self.accs = []
        self.store_faults = 0

    def script_tu3(self, event, value=None):
        self.data_tu3.script(event, value)
        self.index_tu3.script(event, value)

    def script_au4(self, event, value=None):
        self.data_au4.script(event, value)
        self.index_au4.script(event, value)
        if event in ("inc", "dec"):
            self.au_events.append((self.frames, 1 if event == "inc" else -1))

    def _line(self, frames):
        for _ in range(frames):
            data = np.zeros(self.geo.frame_bytes, np.uint8)
            index = np.zeros(self.geo.frame_bytes, np.int64)
            self.data_au4.frame(data, self.geo, 0)
            self.index_au4.frame(index, self.geo, 0)
            beats = np.nonzero(index % 10000 >= 1000)[0]
            self.cycles.append(self.frames * self.FRAME + beats)
            self.tags.append(index[beats])
            self.data.append(data[beats])
            self.frames += 1

    def _destuff(self):
        """Timeline of the published entry and the bits of the store, beat by beat."""
        cycles = np.concatenate(self.cycles)
        tags = np.concatenate(self.tags)
        data = np.concatenate(self.data)
        index = tags % 10000 - 1000
        tug3_frame = tags // 100000
        row = tags // 10000 % 10

        # the destuffer starts at the first J1 and takes whole VC-3s
        starts = np.nonzero(index == 0)[0]
        m = self.mapping
        info = m.info.reshape(-1, 8).sum(axis=1)
        opportunity_byte = np.nonzero(m.opportunity)[0] // 8
        opportunity_group = m.group[m.opportunity]
        counts = np.zeros(cycles.size, np.int64)
        bits = []
        for first in starts:
            if first + VC3_BYTES > cycles.size:
                break
            vc3 = data[first:first + VC3_BYTES]
            c3 = vc3.reshape(-1, VC3_COLS)[:, 1:].reshape(-1)
            carried, decided = m.demap(c3)
            per_byte = info.copy()
            np.add.at(per_byte, opportunity_byte, decided[opportunity_group])
            counts[first:first + VC3_BYTES].reshape(-1, VC3_COLS)[:, 1:] = per_byte.reshape(-1, C3_COLS)
            bits.append(carried)
        self.bits = np.concatenate(bits)
        self.store = np.packbits(self.bits[:self.bits.size // 8 * 8])
        self.beat_cycles = cycles
        self.written = np.cumsum(counts)
        self.beat_frames = cycles // self.FRAME

        # adjustment count and class, changed at the first VC-3 beat from H3 of the TUG-3 frame that adjusts
        rate = GROUP_RATES[self.name]
        self.adjust = np.zeros(cycles.size, np.int64)
        self.classes = np.zeros(cycles.size, np.int64)
        for number, (event, before, after) in sorted(self.index_tu3.events.items()):
            at = np.nonzero((tug3_frame == number) & (row >= 2))[0]
            if at.size:
                self.adjust[at[0]:] += 1 if event == "inc" else -1
                self.classes[at[0]:] = credit_class(rate, before, after)

        # class at the pointer in force, which changes at H3
        pointers = np.array(self.index_tu3.pointers, np.int64)
        in_force = np.where(row >= 2, pointers[tug3_frame, 1], pointers[tug3_frame, 0])
        self.au_classes = np.array([column_class(rate, p) for p in range(TU3_OFFSETS)], np.int64)[in_force]

        # AU-4 adjustment count, changed at the H3 bytes of the frame that adjusts
        self.au_cycles = np.array([f * self.FRAME + self.geo.h3(0)[-1] for f, _ in self.au_events], np.int64)
        self.au_steps = np.array([step for _, step in self.au_events], np.int64)

    def _published(self, cycle):
        last = int(np.searchsorted(self.beat_cycles, cycle - self.PUBLISH_DELAY, side="right")) - 1
        au = int(self.au_steps[self.au_cycles < cycle].sum()) & 0xFF
        if last < 0:
            return C3Published(), au
        written = int(self.written[last])
        pub = C3Published(written & 0xFFFF, int(self.adjust[last]) & 0xFF, int(self.classes[last]),
                          int(self.au_classes[last]), min(SINCE_MAX, written // 8),
                          int(self.beat_frames[last]) & 0xFFFF)
        return pub, au

    def _reader(self, cycle):
        last = int(np.searchsorted(self.beat_cycles, cycle - self.PUBLISH_DELAY, side="right")) - 1
        written = int(self.written[max(0, last)]) // 8

        def read(lane, index):
            behind = (written - index) % 8192
            unwrapped = written - behind
            if not 1 <= behind <= STORE_BYTES:
                self.store_faults += 1
                return 0
            return int(self.store[unwrapped])
        return read

    def send(self, frames, schedule=None):
        """Runs the line for frames, a schedule mapping a frame number to a callable on the chain."""
        schedule = schedule or {}
        for frame in range(frames):
            if frame in schedule:
                schedule[frame](self)
            self._line(1)

    def beats(self):
        """Cycle and VC-3 byte index of every beat so far."""
        return np.concatenate(self.cycles), np.concatenate(self.tags) % 10000 - 1000

    def run(self, frames, schedule=None, start=0):
        """Runs the line for frames, then the loop from the first pass presented at cycle start or later."""
        self.send(frames, schedule)
        self._destuff()

        # passes whose published entries are complete
        head = self.bus.pass_start(self.group, self.LATENCY + start)
        for first in range(head, int(self.beat_cycles[-1]) - self.FRAME, self.bus.rotation):
            presented = first - self.LATENCY
            pub, au = self._published(presented)
            frame = presented // self.FRAME
            half_frames = -(-presented // self.HALF)
            leak_bit = (half_frames >> self.loop.cfg.leak_rate) & 1
            issued = self.loop.rotation(self.mode, self.timebase.value_of(first), (self.k, self.k), 0, 0,
                                        (pub, pub), (au, au), frame & 1, leak_bit, self._reader(presented),
                                        frame & 0xFFFF)
            for visit, (stamp, byte) in enumerate(issued):
                self.records.append((first + visit, byte, stamp))
            self.accs.append((first, self.loop.nco.acc))
        return self.records
