from fractions import Fraction

import numpy as np

CHUNK_BITS = 1 << 16
TTB_MOD = 1215
TTB_WRAP = 1 << 16
UI = 16


class E1Source:
    """Random E1 bit stream at a frequency offset, addressed by bit number."""

    def __init__(self, seed, ppm=0.0):
        self.seed = seed
        self.ppm = Fraction(ppm).limit_denominator(1000000)
        self.rate = 1 + self.ppm / 1000000
        self.chunks = {}
        self.cursor = 0

    def _chunk(self, number):
        if number not in self.chunks:
            rng = np.random.default_rng([self.seed, number])
            self.chunks[number] = rng.integers(0, 2, CHUNK_BITS, dtype=np.uint8)
        return self.chunks[number]

    def bits(self, start, count):
        out = []
        while count > 0:
            number, offset = divmod(start, CHUNK_BITS)
            step = min(count, CHUNK_BITS - offset)
            out.append(self._chunk(number)[offset:offset + step])
            start += step
            count -= step
        return np.concatenate(out) if out else np.zeros(0, np.uint8)

    def byte(self, index):
        return int(np.packbits(self.bits(8 * index, 8))[0])

    def take(self, count):
        out = self.bits(self.cursor, count)
        self.cursor += count
        return out

    def bits_for_multiframe(self, number):
        """Justification of one C-12 multiframe against a line running at exactly nominal rate."""
        def total(k):
            return int(Fraction(1024) * k * self.rate + Fraction(1, 2))
        return max(1023, min(1025, total(number + 1) - total(number)))


class TtbModel:
    """Tributary time base against the harness cycle count, fitted from observed trib_time values."""

    def __init__(self, n):
        self.n = n
        self.step = 2048 // n
        self.low = None
        self.high = None
        self.base = None

    def observe(self, cycle, value):
        """Constrain base so that floor((base + cycle*step)/1215) = value modulo 2^16."""
        offset = cycle * self.step
        if self.base is None and self.low is None:
            low = value * TTB_MOD - offset
            self.low, self.high = low, low + TTB_MOD - 1
            return
        reference = self.low + offset
        full = reference // TTB_MOD
        wraps = (full - value + TTB_WRAP // 2) // TTB_WRAP
        unwrapped = value + wraps * TTB_WRAP
        low = unwrapped * TTB_MOD - offset
        self.low = max(self.low, low)
        self.high = min(self.high, low + TTB_MOD - 1)
        assert self.low <= self.high, "trib_time is not a 2048/(1215 N) time base"

    def fitted(self):
        return self.low is not None and self.high - self.low < 2 * self.step

    def time(self, cycle):
        """Unwrapped TTB instant in sixteenths of a UI at a harness cycle."""
        return (self.low + cycle * self.step) / TTB_MOD

    def value(self, cycle):
        return ((self.low + cycle * self.step) // TTB_MOD) % TTB_WRAP


class IngressE1:
    """Arrival schedule of one E1 on the tributary bus."""

    def __init__(self, source, start_time):
        self.source = source
        self.byte_time = Fraction(8 * UI) / source.rate
        self.start = Fraction(start_time).limit_denominator(1 << 20)
        self.next_byte = 0
        self.offered = []

    def arrival(self, index):
        return self.start + index * self.byte_time


class IngressScheduler:
    """Per-cycle tributary ingress bus contents for the harness buffers."""

    def __init__(self, n, ttb, sources, start_cycle, seed=1):
        self.n = n
        self.e1s = 63 * n
        self.ttb = ttb
        rng = np.random.default_rng(seed)
        start = ttb.time(start_cycle)
        self.lanes = {e: IngressE1(src, start + float(rng.uniform(0, 128))) for e, src in sources.items()}
        self.enabled = {e: True for e in sources}

    def fill(self, first_cycle, length, slot_origin=0):
        slot = ((np.arange(length) + first_cycle - slot_origin) % self.e1s).astype(np.int64)
        valid = np.zeros(length, np.uint8)
        data = np.zeros(length, np.uint8)
        stamp = np.zeros(length, np.int64)
        for e, lane in self.lanes.items():
            if not self.enabled[e]:
                continue
            first = (e - (first_cycle - slot_origin)) % self.e1s
            for i in range(first, length, self.e1s):
                now = self.ttb.time(first_cycle + i)
                arrival = lane.arrival(lane.next_byte)
                if arrival + lane.byte_time > now:
                    continue
                valid[i] = 1
                data[i] = lane.source.byte(lane.next_byte)
                stamp[i] = int(arrival) % TTB_WRAP
                lane.offered.append((first_cycle + i, lane.next_byte))
                lane.next_byte += 1
        return slot, valid, data, stamp


def find_bits(haystack, needle):
    """First index of bit pattern needle in bit array haystack, or -1."""
    haystack = np.asarray(haystack, np.uint8)
    needle = np.asarray(needle, np.uint8)
    if needle.size == 0 or haystack.size < needle.size:
        return -1
    for shift in range(8):
        usable = (haystack.size - shift) // 8 * 8
        hay = np.packbits(haystack[shift:shift + usable]).tobytes()
        usable_needle = needle.size // 8 * 8
        head = np.packbits(needle[:usable_needle]).tobytes()
        pos = hay.find(head)
        while pos >= 0:
            index = shift + 8 * pos
            if np.array_equal(haystack[index:index + needle.size], needle):
                return index
            pos = hay.find(head, pos + 1)
    return -1


def match_stream(received, source, search_limit, probe=64):
    """Align received bits to the source past any leading all-ones, and count bits delivered in order.

    Returns (start_in_received, start_in_source, matched, first_error) where first_error is the
    received index of the first bit that breaks the sequence, or None.
    """
    received = np.asarray(received, np.uint8)
    if received.size < probe:
        return None
    ones = np.packbits(received[:received.size // 8 * 8]) == 0xFF
    data_bytes = np.nonzero(~ones)[0]
    if data_bytes.size == 0:
        return None
    begin = 8 * int(data_bytes[0])
    if begin + probe > received.size:
        return None
    reference = source.bits(0, search_limit + received.size)
    at = find_bits(reference[:search_limit + probe], received[begin:begin + probe])
    if at < 0:
        return (begin, -1, 0, begin)
    length = received.size - begin
    expected = reference[at:at + length]
    diff = np.nonzero(expected != received[begin:begin + length])[0]
    if diff.size:
        return (begin, at, int(diff[0]), begin + int(diff[0]))
    return (begin, at, length, None)
