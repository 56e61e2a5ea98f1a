from dataclasses import dataclass, replace
from fractions import Fraction

import numpy as np

from .desync import LEAK_Q, P_MAX, P_MIN, P_NOM, T_MASK, DesyncConfig, sat_acc, signed
from .e1 import TTB_WRAP, E1Source
from .sdh import ADD_AU4_PTR, VC4_BYTES, Geometry
from .stm import Au4Placer, PointerPlacer
from .vc3 import (
    C3_COLS, MAPPINGS, TU3_ALIGNED_PTR, TU3_H1, TU3_H2, TU3_H3, TU3_OFFSETS, TU3_POSITIONS, TU3_SPLIT,
    TUG3_BYTES, TUG3_COLS, TUG3_VC4_INDEX, VC3_BYTES, VC3_COLS, C3Builder, MixedVc4Source, Tu3Placer, Vc3Source,
)
from .vc3_bus import GROUP_EGRESS_LEAD, GROUP_SLOTS, GroupBus, GroupSink, GroupTimeBase

CENTRE_BYTES = 56
AVAIL_MIN = 21
AVAIL_MAX = 96
KP_BASE = 11
KI_BASE = 20
ACQ_FRAMES = 180
GEAR_FRAMES = 32
GEARS = 4
PULL_FRAMES = 16
PULL_KP = 11
ACQ_KP = 12
ACQ_KI = 21
SMOOTH = 4
STORE_BYTES = 128
SINCE_MAX = 127
AU4_ROW_UNITS = 87
PHI_MASK = (1 << 20) - 1
STAMP_MASK = (1 << 12) - 1
PUBLISH_DELAY = 2


@dataclass(frozen=True)
class GroupRate:
    name: str
    start_lead: int
    fill_centre: int
    credit_pair: tuple
    credit_au: tuple
    columns: tuple
    empty: frozenset

    @property
    def credit_tu(self):
        """TU-3 credit by class with the section overhead after TUG-3 column 85, as at AU-4 pointer 522."""
        return tuple(self.credit_pair[c][c] for c in range(4))

    @property
    def box_mean(self):
        return self.credit_au[0]


# credit classes by the C-3 column j: class 2 and 3 are the columns named, class 0 the columns in empty and
# the POH, class 1 every other column. credit_pair is indexed by the class at TUG-3 column 85, then by the
# class of the column just ahead of the section overhead.
GROUP_RATES = {
    "E3": GroupRate("E3", 2378, 9546,
                    ((21724, 22816, 22475, 22793), (22452, 23544, 23203, 23522), (22225, 23317, 22976, 23294),
                     (22437, 23529, 23188, 23506)),
                    (21724, 22816, 22475, 22793), (81, 82),
                    frozenset([0, 4, 8, 12, 16, 17, 21, 25, 29, 33, 37, 38, 42, 46, 50, 54, 58, 59, 63, 67, 71, 75,
                               79, 80])),
    "DS3": GroupRate("DS3", 1840, 9008,
                     ((28278, 29370, 28960, 28323), (29006, 30098, 29688, 29051), (28733, 29825, 29415, 28778),
                      (28308, 29400, 28991, 28353)),
                     (28278, 29370, 28960, 28323), (2, 57),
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


def tug3_column_class(rate, pointer, column):
    """Class of the VC-3 column in TUG-3 column 1 to 85 under TU-3 pointer pointer, 0 for any other column."""
    if not 1 <= column <= 85:
        return 0
    return vc3_column_class(rate, (column - 1 - pointer) % VC3_COLS)


def column_class(rate, pointer):
    return vc3_column_class(rate, crossing_column(pointer))


def low_pointer(before, after):
    """The pointer that an increment leaves or a decrement reaches."""
    return before if (before + 1) % TU3_OFFSETS == after else after


def credit_class(rate, before, after):
    """Class at TUG-3 column 85 of a TU-3 adjustment."""
    return column_class(rate, low_pointer(before, after))


def soh_column(phase):
    """TUG-3 column just ahead of the section overhead at AU-4 pointer phase P mod 87."""
    return 85 - phase if 1 <= phase <= 84 else 85


def tu3_credit(rate, before, after, phase):
    """Credit of a TU-3 adjustment from pointer before to after, the carrying AU-4 at phase P mod 87."""
    low = low_pointer(before, after)
    return rate.credit_pair[column_class(rate, low)][tug3_column_class(rate, low, soh_column(phase))]


def au4_column_class(rate, pointer, au4_pointer):
    """Class of the VC-3 column that an AU-4 adjustment moves across the section overhead.

    au4_pointer is the AU-4 pointer that an increment leaves or a decrement reaches, and pointer the TU-3
    pointer in force.
    """
    return tug3_column_class(rate, pointer, TUG3_COLS - 1 - au4_pointer % AU4_ROW_UNITS)


def au4_credit(rate, step, pointer, phase):
    """Credit of an AU-4 adjustment (step +1 or -1) from phase P mod 87, the TU-3 pointer in force pointer."""
    low = phase if step > 0 else (phase - 1) % AU4_ROW_UNITS
    return rate.credit_au[au4_column_class(rate, pointer, low)]


def box(x):
    """Boxcar correction of x bits, 4096 x / 3 in 1/4096 UI."""
    return (x * 21845) >> 4


@dataclass
class C3Published:
    W: int = 0
    adj: int = 0
    phi: int = 0
    since: int = 0
    frame: int = 0
    last: int = 0
    prev: int = 0
    age: int = STAMP_MASK


class C3Credits:
    """Credit fields of one TUG-3 of a destuffer, beat by beat: the phase count, the AU-4 pointer phase of the
    last beat, and the bits of the last two beats."""

    def __init__(self, rate, n=1):
        self.rate = rate
        self.slot = 3 * n
        self.seen = False
        self.phi = 0
        self.phase = 0
        self.stamp = 0
        self.last = 0
        self.prev = 0

    def beat(self, cycle, ptr, inc, dec, bits, au_phase):
        """One beat: cycle of its presentation, pointer in force, adjustment marks, data bits that it added to the
        written count, and the AU-4 pointer phase that the lane gives its byte."""
        rate = self.rate
        gap = (cycle - self.stamp) & STAMP_MASK
        first = not self.seen

        # TU-3 adjustment, at the AU-4 phase of the beat before
        if inc or dec:
            before = (ptr - 1) % TU3_OFFSETS if inc else (ptr + 1) % TU3_OFFSETS
            credit = tu3_credit(rate, before, ptr, self.phase)
            self.phi = (self.phi + (credit if inc else -credit)) & PHI_MASK

        # AU-4 adjustment between the beat before and this one, with the TU-3 pointer of this beat
        step = (au_phase - self.phase) % AU4_ROW_UNITS
        if not first and step in (1, AU4_ROW_UNITS - 1):
            direction = 1 if step == 1 else -1
            credit = au4_credit(rate, direction, ptr, self.phase)
            self.phi = (self.phi + direction * credit) & PHI_MASK
        self.phase = au_phase

        self.prev = self.last if not first and gap == self.slot else 0
        self.last = bits
        self.stamp = cycle & STAMP_MASK
        self.seen = True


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
    acq: int = 0
    fbit: int = 0
    lbit: int = 0
    room: int = 0
    slips: int = 0
    deferred: int = 0
    avg: int = 0


class GroupLoop:
    """NCO and loop of one E3 or DS3 group, one call per pass, bit for bit."""

    def __init__(self, cfg=None, n=1):
        self.cfg = cfg or DesyncConfig()
        self.n = n
        self.nco = GroupNco()

    def _recentre(self, y, pos_y, pub):
        s = self.nco
        s.lane = y
        s.pos = pos_y
        if pub.since >= CENTRE_BYTES and ((pub.W >> 3) - s.I) % 8192 >= CENTRE_BYTES:
            s.I = ((pub.W >> 3) - CENTRE_BYTES) & 0x1FFF
            s.acc = 0
            s.avg = 0
            s.seen = pub.phi
            s.acq = max(ACQ_FRAMES, self.cfg.acq_frames)
            s.ais = 0
            return True
        s.ais = 1
        return False

    def rotation(self, mode, t, pos, sel_b, squelch, pubs, aus, frame_bit, leak_bit, read, frame=None):
        """One pass of group mode mode (1 E3, 2 DS3) at time base value t; returns [(stamp, byte)] of its visits.

        pos and pubs hold copy A and copy B, read(lane, I) returns store byte I of the copy's TUG-3. aus is
        not used, because the destuffer takes the AU-4 adjustments into its phase count.
        """
        s = self.nco
        cfg = self.cfg
        rate = GROUP_RATES["E3" if mode == 1 else "DS3"]
        y = int(sel_b)
        pub = pubs[y]
        if frame is not None and ((frame - pub.frame) & 0xFFFF) >= 2:
            pub = replace(pub, since=0)

        # path start
        if not s.run or s.mode != mode or s.pos != pos[s.lane]:
            s.T = ((t + rate.start_lead) << 24) & T_MASK
            s.P = P_NOM
            s.acc = 0
            s.seen = s.acq = 0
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
            self._recentre(y, pos[y], pub)
        elif y != s.lane:
            if not self._recentre(y, pos[y], pub):
                s.I = ((pub.W >> 3) - CENTRE_BYTES) & 0x1FFF

        # credit and slip
        data = not s.ais
        if data:
            s.acc = sat_acc(s.acc - signed(pub.phi - s.seen, 20))
            s.seen = pub.phi
            avail = ((pub.W >> 3) - s.I) % 8192
            # a store that the destuffer has restarted since the last re-centre drains what it holds, and its
            # running out of range is no slip
            if avail < AVAIL_MIN or avail > AVAIL_MAX:
                if pub.since < CENTRE_BYTES:
                    s.ais = 1
                    s.I = (pub.W >> 3) & 0x1FFF
                    data = False
                else:
                    s.slips += 1
                    data = self._recentre(y, pos[y], pub)

        # fill, error, loop filter, leak
        deferred = False
        if data:
            fill = signed(16 * pub.W - 128 * s.I, 20) + signed((s.T >> 24) - t, 16)
            n = self.n
            delay = pub.age - PUBLISH_DELAY
            x = pub.last * ((delay < 3 * n) + (delay < 6 * n)) + pub.prev * (delay < 3 * n)
            e = ((fill - rate.fill_centre) << 8) - s.acc - box(x) + rate.box_mean
            s.avg += (e - s.avg) >> SMOOTH
            big = s.avg << 16
            # proportional pull-in, then a fast integral, then gears down to tracking
            if s.acq > max(ACQ_FRAMES, cfg.acq_frames) - PULL_FRAMES:
                kp, ki = PULL_KP, None
            elif s.acq > GEARS * GEAR_FRAMES:
                kp, ki = ACQ_KP, ACQ_KI
            elif s.acq:
                gear = (s.acq - 1) // GEAR_FRAMES
                kp, ki = ACQ_KP + GEARS - gear, ACQ_KI + 2 * (GEARS - gear)
            else:
                kp = cfg.kp_shift + KP_BASE
                ki = cfg.ki_shift + KI_BASE
            if ki is not None:
                s.P = max(P_MIN, min(P_MAX, s.P - ((big + (1 << (ki - 1))) >> ki)))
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
            s.seen = pub.phi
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
    PUBLISH_DELAY = PUBLISH_DELAY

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
        self.phases = []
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
            before = self.index_au4.pointer
            self.index_au4.frame(index, self.geo, 0)
            beats = np.nonzero(index % 10000 >= 1000)[0]
            self.cycles.append(self.frames * self.FRAME + beats)
            self.tags.append(index[beats])
            self.data.append(data[beats])

            # a byte after the first H3 byte is placed at the pointer that the frame leaves
            moved = beats >= self.geo.h3(0)[0]
            self.phases.append(np.where(moved, self.index_au4.pointer, before) % AU4_ROW_UNITS)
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

        # TU-3 adjustment count, changed at the first VC-3 beat from H3 of the TUG-3 frame that adjusts
        self.adjust = np.zeros(cycles.size, np.int64)
        for number, (event, before, after) in sorted(self.index_tu3.events.items()):
            at = np.nonzero((tug3_frame == number) & (row >= 2))[0]
            if at.size:
                self.adjust[at[0]:] += 1 if event == "inc" else -1

        # AU-4 adjustment count of the slot, changed after the H3 bytes of the frame that adjusts
        self.au_cycles = np.array([f * self.FRAME + self.geo.h3(0)[-1] for f, _ in self.au_events], np.int64)
        self.au_steps = np.array([step for _, step in self.au_events], np.int64)

        # credit fields of the destuffer, beat by beat, with the pointer in force and the AU-4 pointer phase that
        # each beat carries
        pointers = np.array(self.index_tu3.pointers, np.int64)
        self.in_force = np.where(row >= 2, pointers[tug3_frame, 1], pointers[tug3_frame, 0])
        self.au_phases = np.concatenate(self.phases)
        step = np.diff(self.adjust, prepend=0)
        credits = C3Credits(GROUP_RATES[self.name], self.geo.n)
        self.credits = credits
        fields = np.zeros((cycles.size, 3), np.int64)
        for i in range(cycles.size):
            credits.beat(int(cycles[i]), int(self.in_force[i]), step[i] > 0, step[i] < 0, int(counts[i]),
                         int(self.au_phases[i]))
            fields[i] = credits.phi, credits.last, credits.prev
        self.fields = fields

    def _published(self, cycle):
        """Entry left by the beats presented at least PUBLISH_DELAY cycles before cycle, with the age of the
        last one at cycle, and the AU-4 adjustment count at cycle."""
        last = int(np.searchsorted(self.beat_cycles, cycle - self.PUBLISH_DELAY, side="right")) - 1
        au = int(self.au_steps[self.au_cycles < cycle].sum()) & 0xFF
        if last < 0:
            return C3Published(), au
        written = int(self.written[last])
        phi, bits, prev = (int(v) for v in self.fields[last])
        pub = C3Published(written & 0xFFFF, int(self.adjust[last]) & 0xFF, phi, min(SINCE_MAX, written // 8),
                          int(self.beat_frames[last]) & 0xFFFF, bits, prev,
                          (cycle - int(self.beat_cycles[last])) & STAMP_MASK)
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


def column_bits(mapping):
    """Mean data bits of each C-3 column over a frame, a justification bit at its nominal share."""
    share = Fraction(1, 2) if mapping.name == "E3" else Fraction(1, 3)
    kinds = mapping.kinds.reshape(9, C3_COLS, 8)
    return (kinds == "I").sum(axis=2) + share * (kinds == "S").sum(axis=2)


def adjustment_move(name, pointer, au4_pointer, events, at=3):
    """Mean phase move in UI that the adjustments of one frame give the data bits of the VC-3s after them,
    from the placers of a drop chain at TU-3 pointer pointer and AU-4 pointer au4_pointer. events holds TU-3
    "inc" or "dec" and AU-4 "au_inc" or "au_dec"; an increment moves the bits later."""
    def beats(schedule):
        chain = C3DropChain(name, E1Source(3, 0), pointer=pointer, au4_pointer=au4_pointer)
        chain.send(at + 6, schedule)
        return chain.beats()

    def script(chain):
        for event in events:
            if event.startswith("au_"):
                chain.script_au4(event[3:])
            else:
                chain.script_tu3(event)

    cycles, index = beats({at: script})
    reference, _ = beats({})
    first = np.nonzero((index == 0) & (cycles > (at + 2) * C3DropChain.FRAME))[0][0]
    window = slice(first, first + VC3_BYTES)
    bits = np.zeros((9, VC3_COLS), dtype=object)
    bits[:, 1:] = column_bits(MAPPINGS[name])
    weight = bits.reshape(-1)[index[window]]
    delay = (cycles[window] - reference[window]).astype(object)
    mean = Fraction(sum(weight * delay)) / sum(weight)
    return mean * MAPPINGS[name].nominal_bits / C3DropChain.FRAME


def moved_phase(name, pointer, au4_pointer, events, at, frames, cfg=None, group=0, k=0, slot_origin=0):
    """Cycle and move in UI of the stamp of every egress bit of a drop chain with the adjustments events at
    frame at, against the same chain without them."""
    def run(schedule):
        source = E1Source(7, 0)
        chain = C3DropChain(name, source, pointer=pointer, k=k, group=group, cfg=cfg, slot_origin=slot_origin,
                            au4_pointer=au4_pointer)
        chain.run(frames, schedule)
        sink = GroupSink(source, chain.timebase, chain.bus, group)
        sink.take(chain.records)
        result = sink.check(1 << 22)
        assert result is not None and result[3] is None, f"{name}: bits lost or out of order"
        cycles, _, stamps = sink.arrays()
        first = result[0] // 8
        bits = result[1] + 8 * np.arange(stamps.size - first)
        return cycles[first:], bits, np.unwrap(stamps[first:].astype(float), period=TTB_WRAP)

    def script(chain):
        for event in events:
            if event.startswith("au_"):
                chain.script_au4(event[3:])
            else:
                chain.script_tu3(event)

    cycles, bits, stamps = run({at: script})
    _, reference_bits, reference_stamps = run({})
    common, here, there = np.intersect1d(bits, reference_bits, return_indices=True)
    return cycles[here], (stamps[here] - reference_stamps[there]) / 16
