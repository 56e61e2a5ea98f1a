import numpy as np

from .sdh import (
    A1, A2, ADD_AU4_PTR, AU4_OFFSETS, C2_TUG, D_MASK, H1_CONCAT, H2_CONCAT, I_MASK, NDF_ENABLE, NDF_NORMAL,
    ROWS, SS_TU12, VC4_BYTES, VC4_COLS, Y_BYTE, Geometry, PointerInterpreter, bip8, bip24n, bip2,
    pointer_word, popcount8, trace_frame,
)
from .vc12 import (
    TU12_PTR_OFFSETS, TU12_VC4_INDEX, VC12_BYTES, Vc12Source, c12_demap, v5_fields,
)


class Stream:
    """Containers laid end to end, made on demand, read out in order."""

    def __init__(self, size, make, index=0):
        self.size = size
        self.make = make
        self.number = 0
        self.index = index
        self.current = make(0)

    def _advance(self):
        self.number += 1
        self.current = self.make(self.number)
        self.index = 0

    def take(self, count):
        parts = []
        while count > 0:
            step = min(count, self.size - self.index)
            parts.append(self.current[self.index:self.index + step])
            self.index += step
            count -= step
            if self.index == self.size:
                self._advance()
        return np.concatenate(parts) if parts else np.zeros(0, np.uint8)

    def restart(self, offset):
        """New data flag: the next container starts offset bytes from here."""
        self._advance()
        self.index = (self.size - offset) % self.size


class Tu12Placer:
    """One TU-12 of a VC-4 in the upstream multiplexer, with scripted pointer events."""

    def __init__(self, vc12, pointer=0, phase=0):
        self.vc12 = vc12
        self.pointer = pointer
        # a VC-4 that starts in mid-multiframe starts the VC-12 as far into it, so V5 still sits at the pointer
        self.stream = Stream(VC12_BYTES, lambda k: vc12.next(), (105 - pointer + 35 * phase) % VC12_BYTES)
        self.event = None
        self.pending = []
        self.word = pointer_word(pointer, NDF_NORMAL, SS_TU12, 0)
        self.new_value = pointer
        self.ais = False
        self.after_ais = False

    def script(self, event, value=None):
        self.pending.append((event, value))

    def frame(self, phase):
        """36 bytes of this TU-12 in one VC-4 frame of the given multiframe phase."""
        out = np.zeros(36, np.uint8)
        if self.ais:
            self.stream.take(35)
            out[:] = 0xFF
            self.after_ais = True
            return out
        if phase == 0:
            self.event = None
            ndf = NDF_NORMAL
            invert = 0
            value = self.pointer
            if self.pending:
                self.event, new_value = self.pending.pop(0)
                if self.event == "inc":
                    invert = I_MASK
                elif self.event == "dec":
                    invert = D_MASK
                elif self.event == "ndf":
                    ndf = NDF_ENABLE
                    value = new_value
            elif self.after_ais:
                self.event = "ndf"
                ndf = NDF_ENABLE
            self.after_ais = False
            self.word = pointer_word(value, ndf, SS_TU12, invert)
            self.new_value = value
            out[0] = self.word[0]
            out[1:] = self.stream.take(35)
        elif phase == 1:
            out[0] = self.word[1]
            if self.event == "ndf":
                self.pointer = self.new_value
                self.stream.restart(self.pointer)
            out[1:] = self.stream.take(35)
        elif phase == 2:
            if self.event == "dec":
                out[0] = self.stream.take(1)[0]
                out[1:] = self.stream.take(35)
                self.pointer = (self.pointer - 1) % TU12_PTR_OFFSETS
            elif self.event == "inc":
                out[1] = 0x00
                out[2:] = self.stream.take(34)
                self.pointer = (self.pointer + 1) % TU12_PTR_OFFSETS
            else:
                out[1:] = self.stream.take(35)
        else:
            out[1:] = self.stream.take(35)
        return out


class Vc4Source:
    """VC-4 with POH and 63 TU-12s, one container per call."""

    def __init__(self, tu12s, j1_text="CPD VC4", c2=C2_TUG, phase=0):
        self.tu12s = tu12s
        self.j1 = trace_frame(j1_text)
        self.c2 = c2
        self.phase = phase
        self.number = 0
        self.last_b3 = 0
        self.g1 = 0
        self.h4_error = set()
        self.stuff = {}

    def phase_of(self, number):
        return (self.phase + number) % 4

    def place(self, vc4, phase):
        for local, placer in enumerate(self.tu12s):
            if placer is not None:
                vc4[TU12_VC4_INDEX[local]] = placer.frame(phase)

    def next(self):
        vc4 = np.zeros(VC4_BYTES, np.uint8)
        phase = self.phase_of(self.number)
        self.place(vc4, phase)
        for index, value in self.stuff.items():
            vc4[index] = value
        poh = np.zeros(9, np.uint8)
        poh[0] = self.j1[self.number % 16]
        poh[1] = self.last_b3
        poh[2] = self.c2
        poh[3] = self.g1
        h4_next = self.phase_of(self.number + 1)
        if self.number in self.h4_error:
            h4_next = (h4_next + 2) % 4
        poh[5] = 0xFC | h4_next
        vc4[np.arange(9) * VC4_COLS] = poh
        self.last_b3 = bip8(vc4)
        self.number += 1
        return vc4


class Vc4cSource:
    """VC-4-Xc of random payload: POH in column 0, fixed stuff in columns 1 to X - 1."""

    def __init__(self, width, seed=1, c2=0x12):
        self.width = width
        self.rng = np.random.default_rng(seed)
        self.j1 = trace_frame("CPD VC4-XC")
        self.c2 = c2
        self.number = 0
        self.last_b3 = 0

    def next(self):
        cols = VC4_COLS * self.width
        vc4 = self.rng.integers(0, 256, (ROWS, cols), dtype=np.uint8)
        vc4[:, 1:self.width] = 0
        vc4[:, 0] = [self.j1[self.number % 16], self.last_b3, self.c2, 0, 0, 0xFC, 0, 0, 0]
        flat = vc4.reshape(-1)
        self.last_b3 = bip8(flat)
        self.number += 1
        return flat


def group_positions(geo, width, slot):
    """Payload line indexes of an AU-4 (width 1) or of the AU-4-Nc group (width N), offset 0 first."""
    if width == 1:
        return geo.payload_positions[slot], geo.h3(slot)
    idx = []
    for row in list(range(3, ROWS)) + list(range(0, 3)):
        idx.extend(row * geo.cols + geo.soh_cols + np.arange(VC4_COLS * width))
    h3 = [geo.at(3, c) for c in range(6 * geo.n, 9 * geo.n)]
    return np.array(idx), h3


class PointerPlacer:
    """A container behind an H1, H2, H3 pointer with scripted pointer events, as the AU-4 and TU-3 use them."""

    def __init__(self, source, pointer, size, unit, split, offsets):
        self.size = size
        self.unit = unit
        self.split = split
        self.offsets = offsets
        self.pointer = pointer
        self.stream = Stream(size, lambda k: source.next(), (split - unit * pointer) % size)
        self.pending = []
        self.ais = False
        self.after_ais = False

    def script(self, event, value=None):
        self.pending.append((event, value))

    def place(self, frame, positions, h1, h2, h3, followers=()):
        """One frame: positions are the payload indexes in offset order, followers the concatenated H1/H2."""
        split = self.split
        if self.ais:
            self.stream.take(self.size)
            frame[positions] = 0xFF
            for at in [h1, h2] + [at for pair in followers for at in pair]:
                frame[at] = 0xFF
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
        ndf = NDF_NORMAL
        invert = 0
        word_value = self.pointer
        if event == "inc":
            invert = I_MASK
        elif event == "dec":
            invert = D_MASK
        elif event == "ndf":
            ndf = NDF_ENABLE
            word_value = value
        elif event == "invalid":
            word_value = 1000
        frame[h1], frame[h2] = pointer_word(word_value, ndf, 0b10, invert)
        for at1, at2 in followers:
            frame[at1] = H1_CONCAT
            frame[at2] = H2_CONCAT
        frame[h3] = 0x00
        if event == "dec":
            frame[h3] = self.stream.take(self.unit)
            frame[positions[:split]] = self.stream.take(split)
            self.pointer = (self.pointer - 1) % self.offsets
        elif event == "inc":
            frame[positions[:self.unit]] = 0x00
            frame[positions[self.unit:split]] = self.stream.take(split - self.unit)
            self.pointer = (self.pointer + 1) % self.offsets
        else:
            if event == "ndf":
                self.pointer = value
                self.stream.restart(self.unit * self.pointer)
            frame[positions[:split]] = self.stream.take(split)


class Au4Placer(PointerPlacer):
    """One AU-4, or the AU-4-Nc group, of the upstream line with scripted pointer events."""

    def __init__(self, vc4, pointer=ADD_AU4_PTR, width=1):
        super().__init__(vc4, pointer, VC4_BYTES * width, 3 * width, 1566 * width, AU4_OFFSETS)
        self.vc4 = vc4
        self.width = width

    def frame(self, frame, geo, slot):
        positions, h3 = group_positions(geo, self.width, slot)
        followers = [(geo.h1(s), geo.h2(s)) for s in range(slot + 1, slot + self.width)]
        self.place(frame, positions, geo.h1(slot), geo.h2(slot), h3, followers)


class StmBuilder:
    """Upstream multiplexer: STM-N frames with VC-4s of asynchronously mapped E1s."""

    def __init__(self, n, sources, pointers=None, tu_pointers=None, j0_text="CPD WEST", phase=0, concat=False):
        self.geo = Geometry(n)
        self.n = n
        self.vc12s = {}
        self.tu12s = {}
        self.vc4s = []
        self.au4s = []
        if concat:
            self.vc4s.append(Vc4cSource(n))
            self.au4s.append(Au4Placer(self.vc4s[0], ADD_AU4_PTR if pointers is None else pointers[0], width=n))
        for slot in range(0 if concat else n):
            placers = []
            for local in range(63):
                pos = slot * 63 + local
                if pos in sources:
                    vc12 = Vc12Source(sources[pos], j2_text=f"CPD E1 {pos}")
                    pointer = 70 if tu_pointers is None else tu_pointers.get(pos, 70)
                    placer = Tu12Placer(vc12, pointer, phase)
                    self.vc12s[pos] = vc12
                    self.tu12s[pos] = placer
                    placers.append(placer)
                else:
                    placers.append(None)
            vc4 = self.vc4_source(slot, placers, phase)
            pointer = ADD_AU4_PTR if pointers is None else pointers[slot]
            self.vc4s.append(vc4)
            self.au4s.append(Au4Placer(vc4, pointer))
        self.j0 = trace_frame(j0_text)
        self.number = 0
        self.last_b1 = 0
        self.last_b2 = np.zeros(3 * n, np.uint8)
        self.k1 = 0x00
        self.k2 = 0x00
        self.s1 = 0x0F
        self.m1 = 0
        self.e1_byte = 0
        self.f1 = 0
        self.e2 = 0
        self.dcc_r = []
        self.dcc_m = []
        self.los = False
        self.ms_ais = False
        self.errors = []
        self.error_plan = {}
        self.false_word = None

    def vc4_source(self, slot, placers, phase):
        return Vc4Source(placers, j1_text=f"CPD VC4 {slot}", phase=phase)

    def script_au(self, slot, event, value=None):
        self.au4s[slot].script(event, value)

    def script_tu(self, pos, event, value=None):
        self.tu12s[pos].script(event, value)

    def add_errors(self, positions_bits):
        """Bit errors for the next frame: list of (line index, xor mask), applied after scrambling."""
        self.errors.extend(positions_bits)

    def place_false_word(self, row, bit_shift):
        """Make the line carry the framing word at bit offset bit_shift from the true byte grid.

        The word lands in VC-4 fixed stuff columns 1 to 8 of the add pointer, so no payload is hit.
        """
        geo = self.geo
        count = 2 * geo.hunt
        bits = np.unpackbits(np.array([A1] * geo.hunt + [A2] * geo.hunt, np.uint8))
        region = np.zeros(8 * (count + 1), np.uint8)
        region[bit_shift:bit_shift + bits.size] = bits
        line = np.packbits(region)
        start = geo.at(row, geo.soh_cols + geo.n)
        self.false_word = (start, line)
        for slot, vc4 in enumerate(self.vc4s):
            assert self.au4s[slot].pointer == ADD_AU4_PTR
        mask = geo.scramble_mask
        for i, value in enumerate(line):
            index = start + i
            col = index % geo.cols - geo.soh_cols
            slot = col % geo.n
            vc4_col = col // geo.n
            assert vc4_col in range(1, 9)
            self.vc4s[slot].stuff[row * VC4_COLS + vc4_col] = int(value ^ mask[index])

    def next_frame(self):
        geo = self.geo
        frame = np.zeros(geo.frame_bytes, np.uint8)
        if self.los:
            self.number += 1
            for au4 in self.au4s:
                au4.stream.take(VC4_BYTES)
            return frame
        grid = frame.reshape(ROWS, geo.cols)
        grid[0, 0:geo.col_a2] = A1
        grid[0, geo.col_a2:geo.col_j0] = A2
        grid[0, geo.col_j0] = self.j0[self.number % 16]
        grid[0, geo.col_j0 + 1:geo.soh_cols] = 0xCC
        grid[1, 0] = self.last_b1
        grid[1, 3 * self.n] = self.e1_byte
        grid[1, 6 * self.n] = self.f1
        for i, index in enumerate(geo.dcc_r()):
            frame[index] = self.dcc_r[i] if i < len(self.dcc_r) else 0
        grid[3, self.n:3 * self.n] = Y_BYTE
        grid[3, 4 * self.n:6 * self.n] = 0xFF
        for index, au4 in enumerate(self.au4s):
            au4.frame(frame, geo, index * au4.width)
        if self.ms_ais:
            grid[3:, :] = 0xFF
            grid[0:3, geo.soh_cols:] = 0xFF
        else:
            frame[geo.b2()] = self.last_b2
            frame[geo.k1()] = self.k1
            frame[geo.k2()] = self.k2
            frame[geo.s1()] = self.s1
            frame[geo.m1()] = self.m1
            frame[geo.e2()] = self.e2
            for i, index in enumerate(geo.dcc_m()):
                frame[index] = self.dcc_m[i] if i < len(self.dcc_m) else 0
        self.last_b2 = bip24n(frame, geo)
        line = frame ^ geo.scramble_mask
        self.last_b1 = bip8(line)
        for index, mask in self.errors + self.error_plan.pop(self.number, []):
            line[index] ^= mask
        self.errors = []
        self.number += 1
        return line


class BitShifter:
    """Delays a byte stream by a number of bits, so the receiver sees it off the byte grid."""

    def __init__(self, shift):
        self.shift = shift
        self.carry = np.zeros(shift, np.uint8)

    def feed(self, data):
        bits = np.unpackbits(np.asarray(data, np.uint8))
        joined = np.concatenate([self.carry, bits])
        self.carry = joined[bits.size:]
        return np.packbits(joined[:bits.size])


class Assembler:
    """Cuts a continuous container byte stream; a new data flag or a new pointer resynchronizes it."""

    def __init__(self, size):
        self.size = size
        self.parts = []
        self.fill = 0
        self.synced = False
        self.target = None
        self.resyncs = 0

    def want(self, offset):
        self.target = offset

    def feed(self, data, first_offset):
        """Feed bytes whose first one sits at first_offset of its pointer window; returns full containers."""
        if self.target is not None:
            at = self.target - first_offset
            if 0 <= at < data.size:
                self.parts = []
                self.fill = 0
                self.synced = True
                self.target = None
                self.resyncs += 1
                data = data[at:]
        if not self.synced:
            return []
        self.parts.append(data)
        self.fill += data.size
        done = []
        if self.fill >= self.size:
            joined = np.concatenate(self.parts)
            count = joined.size // self.size
            done = [joined[i * self.size:(i + 1) * self.size] for i in range(count)]
            rest = joined[count * self.size:]
            self.parts = [rest]
            self.fill = rest.size
        return done

    def reset(self):
        self.parts = []
        self.fill = 0
        self.synced = False
        self.target = None


class Tu12Receiver:
    """TU-12 pointer interpretation, VC-12 assembly, V5 and C-12 demapping for one position."""

    def __init__(self):
        self.interp = PointerInterpreter(TU12_PTR_OFFSETS, SS_TU12)
        self.assembler = Assembler(VC12_BYTES)
        self.v1 = None
        self.event = None
        self.last_bip = None
        self.bits = []
        self.bip_errors = []
        self.v5 = []
        self.events = []
        self.frames = []
        self.now = 0
        self.ais = False

    def restart(self):
        """The TU-12 bytes stopped being contiguous, so the VC-12 restarts at the next V5 of the held pointer."""
        self.assembler.reset()
        self.last_bip = None
        self.v1 = None
        if self.interp.state == "NORM":
            self.assembler.want(self.interp.value)

    def frame(self, phase, data):
        if np.all(data == 0xFF):
            self.ais = True
            self.assembler.reset()
            self.last_bip = None
            self.v1 = None
            return
        self.ais = False
        payload = data[1:]
        if phase == 0:
            self.v1 = int(data[0])
            self._feed(payload, 105)
        elif phase == 1:
            if self.v1 is None:
                return
            before = self.interp.value
            self.event = self.interp.frame(self.v1, int(data[0]))
            if self.event:
                self.events.append((self.event, before, self.interp.value))
            if self.interp.state != "NORM":
                self.assembler.reset()
                return
            if self.event in ("ndf", "new") or not self.assembler.synced:
                # an adjustment moves only the bytes from V3 on, so a V5 before V3 is still at the old pointer
                target = before if self.event in ("inc", "dec") and before < 35 else self.interp.value
                self.assembler.want(target)
            self._feed(payload, 0)
        elif phase == 2:
            if self.event == "dec":
                self._feed(np.concatenate([data[:1], payload]), 34)
            elif self.event == "inc":
                self._feed(payload[1:], 36)
            else:
                self._feed(payload, 35)
        else:
            self._feed(payload, 70)

    def _feed(self, data, first_offset):
        for vc12 in self.assembler.feed(data, first_offset):
            self._container(vc12)

    def _container(self, vc12):
        fields = v5_fields(int(vc12[0]))
        errors = None
        if self.last_bip is not None:
            errors = bin(fields["bip"] ^ self.last_bip).count("1")
        self.bip_errors.append(errors)
        self.v5.append(fields)
        self.frames.append(self.now)
        self.last_bip = bip2(vc12)
        self.bits.append(c12_demap(vc12))


class StmParser:
    """Downstream multiplexer: checks and takes apart aligned STM-N frames."""

    def __init__(self, n, tu12=True, positions=None, concat=False):
        self.geo = Geometry(n)
        self.n = n
        self.width = n if concat else 1
        self.concat_ok = []
        self.prev_line = None
        self.prev_frame = None
        self.records = []
        self.au = [PointerInterpreter(AU4_OFFSETS) for _ in range(n)]
        self.vc4 = [Assembler(VC4_BYTES * self.width) for _ in range(n)]
        self.au_event = [None] * n
        self.vc4_count = [0] * n
        self.last_b3 = [None] * n
        self.phase = [None] * n
        self.broken = [False] * n
        self.h4_errors = [0] * n
        self.b3_errors = [[] for _ in range(n)]
        self.c2 = [[] for _ in range(n)]
        self.g1 = [[] for _ in range(n)]
        self.vc4_frames = [[] for _ in range(n)]
        self.tu12 = tu12 and not concat
        wanted = range(63 * n) if positions is None else positions
        self.tu = {pos: Tu12Receiver() for pos in wanted}

    @staticmethod
    def find_alignment(data, geo):
        word = bytes([A1] * geo.hunt + [A2] * geo.hunt)
        start = geo.col_a2 - geo.hunt
        at = bytes(np.asarray(data, np.uint8)).find(word)
        if at < 0:
            return -1
        return (at - start) % geo.frame_bytes

    def frame(self, line):
        """Parse one aligned scrambled frame and return its record."""
        geo = self.geo
        line = np.asarray(line, np.uint8)
        frame = line ^ geo.scramble_mask
        grid = frame.reshape(ROWS, geo.cols)
        rec = {
            "a1a2_ok": bool(np.all(grid[0, :geo.col_a2] == A1) and np.all(grid[0, geo.col_a2:geo.col_j0] == A2)),
            "j0": int(grid[0, geo.col_j0]),
            "b1": int(grid[1, 0]),
            "b2": frame[geo.b2()].copy(),
            "k1": int(frame[geo.k1()]),
            "k2": int(frame[geo.k2()]),
            "s1": int(frame[geo.s1()]),
            "m1": int(frame[geo.m1()]),
            "y_ok": bool(np.all(grid[3, self.n:3 * self.n] == Y_BYTE)
                         and np.all(grid[3, 4 * self.n:6 * self.n] == 0xFF)),
            "b1_errors": None,
            "b2_errors": None,
            "soh": grid[:, :geo.soh_cols].copy(),
            "frame": frame,
        }
        if self.prev_line is not None:
            rec["b1_errors"] = popcount8(bip8(self.prev_line) ^ rec["b1"])
            rec["b2_errors"] = popcount8(bip24n(self.prev_frame, geo) ^ rec["b2"])
        self.prev_line = line
        self.prev_frame = frame
        rec["pointers"] = []
        for slot in range(0, self.n, self.width):
            rec["pointers"].append(self._au4(frame, slot))
        if self.width > 1:
            followers = [(int(frame[geo.h1(s)]), int(frame[geo.h2(s)])) for s in range(1, self.n)]
            self.concat_ok.append(all(f == (H1_CONCAT, H2_CONCAT) for f in followers))
        self.records.append(rec)
        return rec

    def _au4(self, frame, slot):
        geo = self.geo
        positions, h3 = group_positions(geo, self.width, slot)
        split = 1566 * self.width
        unit = 3 * self.width
        self._vc4_feed(slot, frame[positions[split:]], split)
        h1 = int(frame[geo.h1(slot)])
        h2 = int(frame[geo.h2(slot)])
        before = self.au[slot].value
        event = self.au[slot].frame(h1, h2)
        state = self.au[slot].state
        if state != "NORM":
            self.vc4[slot].reset()
            self.phase[slot] = None
            return {"h1": h1, "h2": h2, "state": state, "event": event, "value": None}
        value = self.au[slot].value
        if event in ("ndf", "new") or not self.vc4[slot].synced:
            if event in ("ndf", "new") and self.vc4[slot].synced and value != before:
                self._tu_break(slot)
            self.vc4[slot].want(unit * value)
            self.last_b3[slot] = None
        if event == "dec":
            self._vc4_feed(slot, np.concatenate([frame[h3], frame[positions[:split]]]), -unit)
        elif event == "inc":
            self._vc4_feed(slot, frame[positions[unit:split]], unit)
        else:
            self._vc4_feed(slot, frame[positions[:split]], 0)
        return {"h1": h1, "h2": h2, "state": state, "event": event, "value": value, "before": before}

    def _tu_break(self, slot):
        """A jump of the AU-4 pointer drops the VC-4s around it, so no TU-12 byte stream runs on across it."""
        self.broken[slot] = True
        self.phase[slot] = None
        for local in range(63):
            if slot * 63 + local in self.tu:
                self.tu[slot * 63 + local].restart()

    def _vc4_feed(self, slot, data, first_offset):
        for vc4 in self.vc4[slot].feed(data, first_offset):
            self._vc4(slot, vc4)

    def _vc4(self, slot, vc4):
        poh = vc4[np.arange(9) * VC4_COLS * self.width]
        errors = None
        if self.last_b3[slot] is not None:
            errors = popcount8(self.last_b3[slot] ^ poh[1])
        self.b3_errors[slot].append(errors)
        self.last_b3[slot] = bip8(vc4)
        self.c2[slot].append(int(poh[2]))
        self.g1[slot].append(int(poh[3]))
        self.vc4_frames[slot].append(len(self.records))
        h4 = int(poh[5])
        phase = self.phase[slot]
        # the first VC-4 after a jump takes its phase from its own H4, which announces the next one
        if phase is None and self.broken[slot]:
            phase = (h4 - 1) % 4
            self.broken[slot] = False
        if phase is not None and self.tu12:
            for local in range(63):
                pos = slot * 63 + local
                if pos in self.tu:
                    self.tu[pos].now = len(self.records)
                    self.tu[pos].frame(phase, vc4[TU12_VC4_INDEX[local]])
        next_phase = h4 & 3
        if phase is not None and next_phase != (phase + 1) % 4:
            self.h4_errors[slot] += 1
        self.phase[slot] = next_phase
        self.vc4_count[slot] += 1

    def e1_bits(self, pos):
        parts = self.tu[pos].bits
        return np.concatenate(parts) if parts else np.zeros(0, np.uint8)
