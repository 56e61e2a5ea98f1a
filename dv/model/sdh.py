import functools

import numpy as np

A1 = 0xF6
A2 = 0x28
Y_BYTE = 0x9B
ROWS = 9
STM1_COLS = 270
VC4_COLS = 261
VC4_BYTES = ROWS * VC4_COLS
AU4_OFFSETS = VC4_BYTES // 3
NDF_ENABLE = 0b1001
NDF_NORMAL = 0b0110
SS_AU4 = 0b10
SS_TU12 = 0b10
I_MASK = 0b1010101010
D_MASK = 0b0101010101
H1_CONCAT = 0x93
H2_CONCAT = 0xFF
ADD_AU4_PTR = 522
C2_TUG = 0x02
V5_LABEL_ASYNC = 0b010


class Geometry:
    def __init__(self, n):
        self.n = n
        self.cols = STM1_COLS * n
        self.soh_cols = 9 * n
        self.frame_bytes = ROWS * self.cols
        self.col_a2 = 3 * n
        self.col_j0 = 6 * n
        self.col_m1 = 5 if n == 1 else 5 * n + 2
        self.hunt = min(3 * n, 8)
        self.e1s = 63 * n

    def at(self, row, col):
        return row * self.cols + col

    def h1(self, slot):
        return self.at(3, slot)

    def h2(self, slot):
        return self.at(3, 3 * self.n + slot)

    def h3(self, slot):
        return [self.at(3, (6 + i) * self.n + slot) for i in range(3)]

    def b2(self):
        return [self.at(4, c) for c in range(3 * self.n)]

    def k1(self):
        return self.at(4, 3 * self.n)

    def k2(self):
        return self.at(4, 6 * self.n)

    def s1(self):
        return self.at(8, 0)

    def m1(self):
        return self.at(8, self.col_m1)

    def e2(self):
        return self.at(8, 6 * self.n)

    def dcc_r(self):
        return [self.at(2, c * self.n) for c in (0, 3, 6)]

    def dcc_m(self):
        return [self.at(r, c * self.n) for r in (5, 6, 7) for c in (0, 3, 6)]

    @functools.cached_property
    def scramble_mask(self):
        """Scrambler sequence laid over one frame, zero on row 0 of the SOH."""
        mask = np.zeros(self.frame_bytes, np.uint8)
        start = self.soh_cols
        mask[start:] = scrambler_sequence(self.frame_bytes - start)
        return mask

    @functools.cached_property
    def rsoh_mask(self):
        mask = np.zeros((ROWS, self.cols), bool)
        mask[0:3, 0:self.soh_cols] = True
        return mask.reshape(-1)

    @functools.cached_property
    def payload_positions(self):
        """Line index of AU-4 payload offset 0..2348 per slot, offset 0 at row 3 after H3."""
        table = np.zeros((self.n, VC4_BYTES), np.int64)
        for slot in range(self.n):
            idx = []
            for row in list(range(3, ROWS)) + list(range(0, 3)):
                base = row * self.cols + self.soh_cols + slot
                idx.extend(base + np.arange(VC4_COLS) * self.n)
            table[slot] = idx
        return table


@functools.lru_cache(maxsize=None)
def _scrambler_period():
    state = 0x7F
    bits = []
    for _ in range(127 * 8):
        bits.append((state >> 6) & 1)
        feedback = ((state >> 6) ^ (state >> 5)) & 1
        state = ((state << 1) | feedback) & 0x7F
    return np.packbits(np.array(bits, np.uint8))


def scrambler_sequence(count):
    period = _scrambler_period()
    reps = -(-count // len(period))
    return np.tile(period, reps)[:count]


def bip8(data):
    data = np.asarray(data, np.uint8)
    if data.size == 0:
        return 0
    return int(np.bitwise_xor.reduce(data.reshape(-1)))


def popcount8(values):
    values = np.asarray(values, np.uint8)
    return int(np.unpackbits(values.reshape(-1)).sum())


def bip24n(frame, geo):
    """B2 bytes over a descrambled frame, RSOH rows excluded."""
    grid = np.asarray(frame, np.uint8).reshape(ROWS, geo.cols).copy()
    grid[0:3, 0:geo.soh_cols] = 0
    width = 3 * geo.n
    return np.bitwise_xor.reduce(grid.reshape(-1, width), axis=0).astype(np.uint8)


def bip2(data):
    """V5 BIP-2: bit 1 over the odd bits, bit 2 over the even bits, both even parity."""
    folded = bip8(data)
    odd = bin(folded & 0xAA).count("1") & 1
    even = bin(folded & 0x55).count("1") & 1
    return (odd << 1) | even


def crc7(frame16):
    """CRC-7 (x^7 + x^3 + 1) of a 16-byte trace with the CRC field zeroed."""
    data = [int(b) for b in frame16]
    data[0] &= 0x80
    reg = 0
    for byte in data:
        for bit in range(7, -1, -1):
            top = ((reg >> 6) & 1) ^ ((byte >> bit) & 1)
            reg = (reg << 1) & 0x7F
            if top:
                reg ^= 0x09
    return reg


def trace_frame(text):
    """16-byte J0/J1/J2 trace frame: marker byte with CRC-7, then 15 T.50 characters."""
    chars = text.encode("ascii")[:15].ljust(15, b" ")
    frame = [0x80] + [c & 0x7F for c in chars]
    frame[0] = 0x80 | crc7(frame)
    return bytes(frame)


def pointer_word(value, ndf=NDF_NORMAL, ss=SS_AU4, invert=0):
    word = (value ^ invert) & 0x3FF
    return ((ndf << 4) | (ss << 2) | (word >> 8)) & 0xFF, word & 0xFF


def pointer_fields(h1, h2):
    return (h1 >> 4) & 0xF, (h1 >> 2) & 0x3, ((h1 & 0x3) << 8) | h2


def ndf_enabled(ndf):
    return bin(ndf ^ NDF_ENABLE).count("1") <= 1


def ndf_normal(ndf):
    return bin(ndf ^ NDF_NORMAL).count("1") <= 1


def majority_inverted(word, current, mask):
    """True when at least 3 of the 5 bits selected by mask differ from the current pointer."""
    return bin((word ^ current) & mask).count("1") >= 3


class PointerInterpreter:
    """G.783 style pointer interpreter for one AU-4 or TU-12 (NORM, AIS, LOP)."""

    def __init__(self, limit, ss=SS_AU4):
        self.limit = limit
        self.ss = ss
        self.state = "LOP"
        self.value = None
        self.candidate = None
        self.candidate_count = 0
        self.invalid = 0
        self.ndf_count = 0
        self.ais_count = 0

    def frame(self, h1, h2):
        """Interpret one pointer; returns the event (None, 'inc', 'dec', 'ndf', 'new')."""
        if h1 == 0xFF and h2 == 0xFF:
            self.ais_count += 1
            self.invalid = 0
            if self.ais_count >= 3:
                self.state = "AIS"
                self.value = None
            return None
        self.ais_count = 0
        ndf, ss, word = pointer_fields(h1, h2)
        in_range = word < self.limit
        if self.state == "NORM" and ndf_normal(ndf) and self.value is not None:
            if majority_inverted(word, self.value, I_MASK) and not majority_inverted(word, self.value, D_MASK):
                self.value = (self.value + 1) % self.limit
                self.invalid = 0
                return "inc"
            if majority_inverted(word, self.value, D_MASK) and not majority_inverted(word, self.value, I_MASK):
                self.value = (self.value - 1) % self.limit
                self.invalid = 0
                return "dec"
        if ndf_enabled(ndf) and in_range and ss == self.ss:
            self.value = word
            self.state = "NORM"
            self.candidate = None
            self.invalid = 0
            self.ndf_count = 0
            return "ndf"
        if ndf_normal(ndf) and in_range and ss == self.ss:
            if word == self.value and self.state == "NORM":
                self.invalid = 0
                self.candidate = None
                return None
            if word == self.candidate:
                self.candidate_count += 1
            else:
                self.candidate = word
                self.candidate_count = 1
            if self.candidate_count >= 3:
                self.value = word
                self.state = "NORM"
                self.invalid = 0
                self.candidate = None
                return "new"
        self.invalid += 1
        if self.invalid >= 8:
            self.state = "LOP"
            self.value = None
        return None


class Au4Interpreter:
    """Receive AU-4 pointer interpreter of the HO pointer processor, one slot (NORM, AIS, LOP, CONC).

    The SS bits are not checked. In NORM every frame that neither carries the active offset under a normal
    NDF nor is an AIS indication extends one run, whatever else it decodes to, and the eighth frame of the
    run declares LOP instead of taking its own event. The TU-3 uses the same rules over its own offsets.
    """

    def __init__(self, member=False, offsets=AU4_OFFSETS):
        self.member = member
        self.offsets = offsets
        self.state = "LOP"
        self.offset = 0
        self.candidate = 0
        self.candidate_count = 0
        self.ais_count = 0
        self.conc_count = 0
        self.run = 0

    def classify(self, h1, h2):
        ndf, _, word = pointer_fields(h1, h2)
        norm = self.state == "NORM" and ndf_normal(ndf)
        i_major = majority_inverted(word, self.offset, I_MASK)
        d_major = majority_inverted(word, self.offset, D_MASK)
        if h1 == 0xFF and h2 == 0xFF:
            return "ais", word
        if norm and word == self.offset:
            return "norm", word
        if norm and i_major and not d_major:
            return "inc", word
        if norm and d_major and not i_major:
            return "dec", word
        if ndf_enabled(ndf) and word < self.offsets:
            return "ndf", word
        if ndf_normal(ndf) and word < self.offsets:
            return "new", word
        if ndf_enabled(ndf) and word == 0x3FF and self.member:
            return "conc", word
        return "inv", word

    def frame(self, h1, h2):
        """Interpret one H1/H2 pair; returns the reported event ('inc', 'dec', 'ndf') or None."""
        event, word = self.classify(h1, h2)
        state = self.state
        self.ais_count = min(self.ais_count + 1, 3) if event == "ais" else 0
        self.conc_count = min(self.conc_count + 1, 3) if event == "conc" else 0
        if event == "new":
            if self.candidate_count and word == self.candidate:
                self.candidate_count = min(self.candidate_count + 1, 3)
            else:
                self.candidate = word
                self.candidate_count = 1
        else:
            self.candidate_count = 0
        taken = event == "new" and self.candidate_count == 3

        if state == "NORM":
            counted = event not in ("norm", "ais")
        elif state == "AIS":
            counted = event in ("new", "inv")
        elif state == "CONC":
            counted = event not in ("ais", "conc")
        else:
            counted = False
        lop = counted and self.run == 7 and not (state in ("NORM", "AIS", "LOP") and taken)
        lop = lop and not (state == "AIS" and event == "ndf")
        self.run = self.run + 1 if counted else 0

        report = None
        target = state
        if state == "NORM":
            if not lop:
                if event == "inc":
                    self.offset = (self.offset + 1) % self.offsets
                    report = "inc"
                elif event == "dec":
                    self.offset = (self.offset - 1) % self.offsets
                    report = "dec"
                elif event == "ndf":
                    self.offset = word
                    report = "ndf"
                elif taken:
                    self.offset = word
        elif state == "AIS":
            if event == "ndf":
                self.offset = word
                report = "ndf"
                target = "NORM"
            elif taken:
                self.offset = word
                target = "NORM"
        elif state == "LOP" and taken:
            self.offset = word
            target = "NORM"
        if target == state:
            if self.ais_count == 3 and state != "AIS":
                target = "AIS"
            elif self.conc_count == 3 and state in ("AIS", "LOP"):
                target = "CONC"
            elif lop:
                target = "LOP"
        if target != state:
            self.state = target
            self.ais_count = self.conc_count = self.candidate_count = 0
            # an NDF that ends AIS opens the run it may have to close
            self.run = 1 if (state == "AIS" and event == "ndf") else 0
        return report
