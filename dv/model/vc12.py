import numpy as np

from .sdh import VC4_COLS, bip2, trace_frame

VC12_BYTES = 140
TU12_FRAME_BYTES = 36
TU12_PTR_OFFSETS = 140
NOMINAL_BITS = 1024

# multiframe index of the overhead bytes
MFI_V5 = 0
MFI_J2 = 35
MFI_N2 = 70
MFI_K4 = 105
MFI_C_BYTES = (36, 71, 106)
MFI_S2_BYTE = 107


def _data_layout():
    """Multiframe index of every always-data byte, in transmission order, split at S1 and S2."""
    head = list(range(2, 34)) + list(range(37, 69)) + list(range(72, 104))
    tail = list(range(108, 139))
    return np.array(head), np.array(tail)


DATA_HEAD, DATA_TAIL = _data_layout()


def vc4_column_info(col):
    """(kind, k, l, m, tucol) of one VC-4 column, kind in poh, stuff, tu."""
    if col == 0:
        return ("poh", 0, 0, 0, 0)
    if col < 3:
        return ("stuff", 0, 0, 0, 0)
    rel = col - 3
    k = rel % 3
    tug3_col = rel // 3
    if tug3_col < 2:
        return ("stuff", k, 0, 0, 0)
    group = tug3_col - 2
    l = group % 7
    tug2_col = group // 7
    return ("tu", k, l, tug2_col % 3, tug2_col // 3)


def _tu12_columns():
    table = np.zeros((63, 4), np.int64)
    for col in range(VC4_COLS):
        kind, k, l, m, tucol = vc4_column_info(col)
        if kind == "tu":
            table[k * 21 + l * 3 + m, tucol] = col
    return table


TU12_COLUMNS = _tu12_columns()


def tu12_vc4_index(local):
    """VC-4 byte index (row * 261 + col) of the 36 bytes of one TU-12 frame, in TU order."""
    cols = TU12_COLUMNS[local]
    return np.array([row * VC4_COLS + cols[tucol] for row in range(9) for tucol in range(4)])


TU12_VC4_INDEX = np.stack([tu12_vc4_index(i) for i in range(63)])


def tpos(slot, k, l, m):
    return slot * 63 + k * 21 + l * 3 + m


def tpos_triple(pos):
    slot, local = divmod(pos, 63)
    k, rest = divmod(local, 21)
    l, m = divmod(rest, 3)
    return slot, k, l, m


def c12_map(bits, count):
    """One VC-12 payload (140 bytes, overhead bytes zero) carrying count (1023..1025) E1 bits."""
    assert 1023 <= count <= 1025
    bits = np.asarray(bits, np.uint8)
    assert bits.size == count
    c1 = 0 if count == 1025 else 1
    c2 = 0 if count >= 1024 else 1
    vc12 = np.zeros(VC12_BYTES, np.uint8)
    vc12[DATA_HEAD] = np.packbits(bits[:768])
    pos = 768
    s1 = 0
    if not c1:
        s1 = int(bits[pos])
        pos += 1
    s2 = 0
    if not c2:
        s2 = int(bits[pos])
        pos += 1
    seven = bits[pos:pos + 7]
    pos += 7
    vc12[MFI_S2_BYTE] = np.packbits(np.concatenate([[s2], seven]).astype(np.uint8))[0]
    vc12[DATA_TAIL] = np.packbits(bits[pos:pos + 248])
    pos += 248
    assert pos == count
    cbyte = (c1 << 7) | (c2 << 6)
    vc12[MFI_C_BYTES[0]] = cbyte
    vc12[MFI_C_BYTES[1]] = cbyte
    vc12[MFI_C_BYTES[2]] = cbyte | s1
    return vc12


def c12_demap(vc12):
    """E1 bits carried by one VC-12 multiframe, C bits decided by majority."""
    vc12 = np.asarray(vc12, np.uint8)
    cbytes = [int(vc12[i]) for i in MFI_C_BYTES]
    c1 = sum((b >> 7) & 1 for b in cbytes) >= 2
    c2 = sum((b >> 6) & 1 for b in cbytes) >= 2
    parts = [np.unpackbits(vc12[DATA_HEAD])]
    if not c1:
        parts.append(np.array([cbytes[2] & 1], np.uint8))
    s2byte = np.unpackbits(vc12[MFI_S2_BYTE:MFI_S2_BYTE + 1])
    if not c2:
        parts.append(s2byte[:1])
    parts.append(s2byte[1:])
    parts.append(np.unpackbits(vc12[DATA_TAIL]))
    return np.concatenate(parts)


def v5_byte(bip, rei=0, rfi=0, label=0b010, rdi=0):
    return ((bip & 3) << 6) | ((rei & 1) << 5) | ((rfi & 1) << 4) | ((label & 7) << 1) | (rdi & 1)


def v5_fields(v5):
    return {
        "bip": (v5 >> 6) & 3,
        "rei": (v5 >> 5) & 1,
        "rfi": (v5 >> 4) & 1,
        "label": (v5 >> 1) & 7,
        "rdi": v5 & 1,
    }


class Vc12Source:
    """Asynchronously mapped E1 as a sequence of VC-12 multiframes with V5 BIP-2 and J2."""

    def __init__(self, e1, label=0b010, j2_text="CPD VC12"):
        self.e1 = e1
        self.label = label
        self.j2 = trace_frame(j2_text)
        self.number = 0
        self.last_bip = 0
        self.rei = 0
        self.rdi = 0
        self.counts = []

    def next(self):
        count = self.e1.bits_for_multiframe(self.number)
        bits = self.e1.take(count)
        vc12 = c12_map(bits, count)
        vc12[MFI_V5] = v5_byte(self.last_bip, self.rei, 0, self.label, self.rdi)
        vc12[MFI_J2] = self.j2[self.number % 16]
        self.last_bip = bip2(vc12)
        self.counts.append(count)
        self.number += 1
        return vc12
