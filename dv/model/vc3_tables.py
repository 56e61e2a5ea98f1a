"""Shadow and active banks of the cross-connect, group and TUG-3 tables, with the host's refusal rules.

The checks scan the tables instead of keeping counts, so the model does not share the design's bookkeeping.
"""

TBL_VC12_XC = 0
TBL_GROUP = 9
TBL_TUG3 = 14

TRIB_E1 = 0
TRIB_E3 = 1
TRIB_DS3 = 2

SIDES = ("add", "a", "b")
ENABLE = 1 << 31


def e1_word(pos, enable=True):
    """Address word of TBL_VC12_XC for a flat TU-12 position."""
    slot, local = divmod(pos, 63)
    k, rest = divmod(local, 21)
    l, m = divmod(rest, 3)
    return (ENABLE if enable else 0) | (slot << 8) | ((k + 1) << 5) | ((l + 1) << 2) | (m + 1)


def group_address(slot, k, enable=True):
    return (0x80 if enable else 0) | (slot << 2) | k


def group_word(mode=TRIB_E1, add=0, a=0, b=0):
    return mode | (add << 8) | (a << 16) | (b << 24)


def tug3_word(add=False, a=False, b=False):
    return int(add) | (int(a) << 1) | (int(b) << 2)


class GroupTables:
    def __init__(self, n):
        self.n = n
        self.e1s = 63 * n
        self.tug3s = 3 * n
        self.reset()

    def reset(self):
        """State after a transmit reset: identity E1 map, E1 modes, TUG-2 structure everywhere."""
        self.xc = [[e1_word(e)] * 3 for e in range(self.e1s)]
        self.group = [0] * self.tug3s
        self.tug3 = [0] * self.tug3s
        self.commit()

    def commit(self):
        self.active = ([list(words) for words in self.xc], list(self.group), list(self.tug3))

    # field decoding

    def _e1_tug3(self, word):
        """TUG-3 of an enabled, well-formed address word, None when disabled, False when malformed."""
        if word & ~(ENABLE | 0xF7F):
            return False
        slot, k, l, m = (word >> 8) & 0xF, (word >> 5) & 3, (word >> 2) & 7, word & 3
        if slot >= self.n or not 1 <= k <= 3 or not 1 <= l <= 7 or not 1 <= m <= 3:
            return False
        if not word & ENABLE:
            return None
        return 3 * slot + k - 1

    def _e1_pos(self, word):
        slot, k, l, m = (word >> 8) & 0xF, (word >> 5) & 3, (word >> 2) & 7, word & 3
        return slot * 63 + (k - 1) * 21 + (l - 1) * 3 + m - 1

    def _group_fields(self, word):
        """Mode and the three TUG-3s (None when disabled) of a group word, or None when it is malformed."""
        mode = word & 3
        if word & 0xFC or mode == 3:
            return None
        tug3s = []
        for side in range(3):
            byte = (word >> (8 + 8 * side)) & 0xFF
            slot, k = (byte >> 2) & 0xF, byte & 3
            if byte & 0x40 or slot >= self.n or k == 3:
                return None
            tug3s.append(3 * slot + k if byte & 0x80 else None)
        return mode, tug3s

    def _structure(self, t, side):
        return (self.tug3[t] >> side) & 1

    def _e1_refs(self, t, side):
        return sum(1 for words in self.xc if self._e1_tug3(words[side]) == t)

    def _group_refs(self, t, side):
        return sum(1 for word in self.group if self._group_fields(word)[1][side] == t)

    # host accesses, each returning True when accepted

    def write(self, table, index, value):
        if table == TBL_VC12_XC:
            return self._write_e1(index, value)
        if table == TBL_GROUP:
            return self._write_group(index, value)
        if table == TBL_TUG3:
            return self._write_tug3(index, value)
        raise ValueError(table)

    def read(self, table, index):
        """Shadow value, or None for a refused read."""
        if table == TBL_VC12_XC:
            e1, word = divmod(index, 4)
            if e1 >= self.e1s:
                return None
            if word < 3:
                return self.xc[e1][word]
            owner = [e for e, words in enumerate(self.xc) if words[0] & ENABLE and self._e1_pos(words[0]) == e1]
            return ENABLE | owner[0] if owner else 0
        if index >= self.tug3s:
            return None
        return (self.group if table == TBL_GROUP else self.tug3)[index]

    def _write_e1(self, index, value):
        e1, word = divmod(index, 4)
        if e1 >= self.e1s or word == 3:
            return False
        t = self._e1_tug3(value)
        if t is False:
            return False
        if t is not None:
            if self._structure(t, word):
                return False
            if word == 0:
                pos = self._e1_pos(value)
                if any(words[0] & ENABLE and self._e1_pos(words[0]) == pos
                       for e, words in enumerate(self.xc) if e != e1):
                    return False
        self.xc[e1][word] = value
        return True

    def _write_group(self, g, value):
        if g >= self.tug3s:
            return False
        fields = self._group_fields(value)
        if fields is None:
            return False
        mode, tug3s = fields
        for side, t in enumerate(tug3s):
            if t is not None and not self._structure(t, side):
                return False
        others = [self._group_fields(word) for h, word in enumerate(self.group) if h != g]
        if tug3s[0] is not None and any(other[1][0] == tug3s[0] for other in others):
            return False
        if mode != TRIB_E1:
            clash = TRIB_DS3 if mode == TRIB_E3 else TRIB_E3
            for side in (1, 2):
                if tug3s[side] is not None and any(
                        other[0] == clash and other[1][side] == tug3s[side] for other in others):
                    return False
        self.group[g] = value
        return True

    def _write_tug3(self, t, value):
        if t >= self.tug3s or value & ~7:
            return False
        for side in range(3):
            old, new = self._structure(t, side), (value >> side) & 1
            if new and not old and self._e1_refs(t, side):
                return False
            if old and not new and self._group_refs(t, side):
                return False
        self.tug3[t] = value
        return True
