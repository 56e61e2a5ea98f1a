import numpy as np

from .sdh import (
    AU4_OFFSETS, D_MASK, H1_CONCAT, H2_CONCAT, I_MASK, NDF_ENABLE, NDF_NORMAL, ROWS, VC4_BYTES, VC4_COLS,
    PointerInterpreter, bip8, pointer_word, popcount8, trace_frame,
)
from .stm import Assembler, Au4Placer, Stream, Vc4cSource


def group_slots(n, leader, width):
    """Slots of an AU-4-Xc in line order, leader first (AUG-4 a is a, a + 4, a + 8, a + 12 at N = 16)."""
    stride = n // width
    return [leader + stride * i for i in range(width)]


def group_layout(geo, leader, width):
    """Line indexes of the group's payload from offset 0, and of its 3 x width H3 bytes."""
    stride = geo.n // width
    cols = geo.soh_cols + leader + stride * np.arange(VC4_COLS * width)
    rows = np.array(list(range(3, ROWS)) + list(range(0, 3)))
    positions = (rows[:, None] * geo.cols + cols[None, :]).reshape(-1)
    h3 = [geo.at(3, 6 * geo.n + leader + stride * m) for m in range(3 * width)]
    return positions, h3


class ConcatSource(Vc4cSource):
    """VC-4-Xc of random payload that keeps every container it made."""

    def __init__(self, width, seed=1, c2=0x12, text="CPD VC4-XC"):
        super().__init__(width, seed, c2)
        self.j1 = trace_frame(text)
        self.made = []

    def next(self):
        vc4 = super().next()
        self.made.append(vc4.copy())
        return vc4


class MemberSlot:
    """Member entry of a builder's per-slot list. The group's leader writes its bytes."""

    width = 1

    def __init__(self):
        self.stream = Stream(VC4_BYTES, lambda k: np.zeros(VC4_BYTES, np.uint8))
        self.pending = []

    def script(self, event, value=None):
        raise ValueError("pointer events of a group go to its leader")

    def frame(self, frame, geo, slot):
        pass


class GroupPlacer(Au4Placer):
    """AU-4-Xc of the upstream line at any AUG-4 or AUG-16 position, with scripted pointer events."""

    def __init__(self, vc4, leader, width, pointer, ndf=False):
        super().__init__(vc4, pointer, width)
        self.leader = leader
        if ndf:
            self.pending.append(("ndf", pointer))

    def frame(self, frame, geo, slot=None):
        positions, h3 = group_layout(geo, self.leader, self.width)
        slots = group_slots(geo.n, self.leader, self.width)
        split = 1566 * self.width
        if self.ais:
            self.stream.take(self.size)
            frame[positions] = 0xFF
            for s in slots:
                frame[geo.h1(s)] = 0xFF
                frame[geo.h2(s)] = 0xFF
            frame[h3] = 0xFF
            self.after_ais = True
            return
        frame[positions[split:]] = self.stream.take(self.size - split)
        event, value = (None, None)
        if self.pending:
            event, value = self.pending.pop(0)
        elif self.after_ais:
            event, value = ("ndf", self.pointer)
        self.after_ais = False
        ndf = NDF_ENABLE if event == "ndf" else NDF_NORMAL
        invert = {"inc": I_MASK, "dec": D_MASK}.get(event, 0)
        word_value = value if event == "ndf" else self.pointer
        h1, h2 = pointer_word(word_value, ndf, 0b10, invert)
        frame[geo.h1(self.leader)] = h1
        frame[geo.h2(self.leader)] = h2
        for s in slots[1:]:
            frame[geo.h1(s)] = H1_CONCAT
            frame[geo.h2(s)] = H2_CONCAT
        frame[h3] = 0x00
        if event == "dec":
            frame[h3] = self.stream.take(self.unit)
            frame[positions[:split]] = self.stream.take(split)
            self.pointer = (self.pointer - 1) % AU4_OFFSETS
        elif event == "inc":
            frame[positions[:self.unit]] = 0x00
            frame[positions[self.unit:split]] = self.stream.take(split - self.unit)
            self.pointer = (self.pointer + 1) % AU4_OFFSETS
        else:
            if event == "ndf":
                self.pointer = value
                self.stream.restart(self.unit * self.pointer)
            frame[positions[:split]] = self.stream.take(split)


def form_group(builder, leader, width, source, pointer, ndf=True):
    """Put an AU-4-Xc on a model line from its next frame on, in place of the single AU-4s it covers."""
    slots = group_slots(builder.n, leader, width)
    placer = GroupPlacer(source, leader, width, pointer, ndf)
    builder.au4s[leader] = placer
    for s in slots[1:]:
        builder.au4s[s] = MemberSlot()
    return placer


class GroupMonitor:
    """Pointer, concatenation indication, VC-4-Xc assembly and B3 of one group on a parsed line."""

    def __init__(self, geo, leader, width):
        self.geo = geo
        self.leader = leader
        self.width = width
        self.slots = group_slots(geo.n, leader, width)
        self.positions, self.h3 = group_layout(geo, leader, width)
        self.interp = PointerInterpreter(AU4_OFFSETS)
        self.assembler = Assembler(VC4_BYTES * width)
        self.now = 0
        self.last_b3 = None
        self.containers = []
        self.b3_errors = []
        self.pointers = []
        self.members_ok = []
        self.ais = []

    def frame(self, frame):
        geo = self.geo
        split = 1566 * self.width
        unit = 3 * self.width
        self._feed(frame[self.positions[split:]], split)
        h1 = int(frame[geo.h1(self.leader)])
        h2 = int(frame[geo.h2(self.leader)])
        members = [(int(frame[geo.h1(s)]), int(frame[geo.h2(s)])) for s in self.slots[1:]]
        self.members_ok.append(all(m == (H1_CONCAT, H2_CONCAT) for m in members))
        self.ais.append([h1 == 0xFF and h2 == 0xFF] + [m == (0xFF, 0xFF) for m in members])
        event = self.interp.frame(h1, h2)
        state = self.interp.state
        self.pointers.append((state, event, self.interp.value))
        if state != "NORM":
            self.assembler.reset()
            self.last_b3 = None
        else:
            if event in ("ndf", "new") or not self.assembler.synced:
                self.assembler.reset()
                self.assembler.want(unit * self.interp.value)
                self.last_b3 = None
            if event == "dec":
                self._feed(np.concatenate([frame[self.h3], frame[self.positions[:split]]]), -unit)
            elif event == "inc":
                self._feed(frame[self.positions[unit:split]], unit)
            else:
                self._feed(frame[self.positions[:split]], 0)
        self.now += 1

    def _feed(self, data, first_offset):
        for vc4 in self.assembler.feed(data, first_offset):
            b3 = int(vc4[VC4_COLS * self.width])
            self.b3_errors.append(None if self.last_b3 is None else popcount8(self.last_b3 ^ b3))
            self.last_b3 = bip8(vc4)
            self.containers.append((self.now, vc4))


def parse_groups(geo, frames, groups, first=0):
    """Run aligned scrambled frames through one GroupMonitor per (leader, width)."""
    monitors = {leader: GroupMonitor(geo, leader, width) for leader, width in groups}
    for line in frames[first:]:
        frame = np.asarray(line, np.uint8) ^ geo.scramble_mask
        for monitor in monitors.values():
            monitor.frame(frame)
    return monitors


def container_order(received, expected):
    """Index in expected of every received container, or -1 where it matches none."""
    where = {}
    for index, (_, vc4) in enumerate(expected):
        where.setdefault(vc4.tobytes(), index)
    return [where.get(vc4.tobytes(), -1) for _, vc4 in received]


def broken_slots(n, table, groups):
    """Output slots that must send AU-AIS because each takes a slot of a group that the map does not carry.

    table gives per output slot the (line, slot) it takes, or None for the add input and unequipped slots.
    groups gives per line the (leader, width) of every group on it.
    """
    broken = set()
    for out, taken in enumerate(table):
        if taken is None:
            continue
        line, slot = taken
        for leader, width in groups.get(line, ()):
            if slot not in group_slots(n, leader, width):
                continue
            if width == n:
                carried = all(table[k] == (line, k) for k in range(n))
            else:
                stride = n // width
                base = out % stride
                carried = all(table[base + stride * i] == (line, leader + stride * i) for i in range(width))
            if not carried:
                broken.add(out)
    return broken


def au_ais_frames(geo, frames, slot):
    """Per aligned scrambled frame, whether the slot is AU-AIS: H1, H2 and its columns outside row 3 all ones."""
    cols = geo.soh_cols + slot + geo.n * np.arange(VC4_COLS)
    rows = np.array([r for r in range(ROWS) if r != 3])
    payload = (rows[:, None] * geo.cols + cols[None, :]).reshape(-1)
    out = []
    for line in frames:
        frame = np.asarray(line, np.uint8) ^ geo.scramble_mask
        pointer = (int(frame[geo.h1(slot)]), int(frame[geo.h2(slot)]))
        out.append(pointer == (0xFF, 0xFF) and bool(np.all(frame[payload] == 0xFF)))
    return out


def concat_indicated(geo, frames, slot):
    """Per aligned scrambled frame, whether the slot's H1 and H2 carry the concatenation indication."""
    out = []
    for line in frames:
        frame = np.asarray(line, np.uint8) ^ geo.scramble_mask
        out.append((int(frame[geo.h1(slot)]), int(frame[geo.h2(slot)])) == (H1_CONCAT, H2_CONCAT))
    return out
