from fractions import Fraction

import numpy as np

from .e1 import TTB_WRAP, UI, IngressE1, match_stream

GTB_MOD = 405
GTB_STEP = {"E3": 11456, "DS3": 14912}
GROUP_SLOTS = 21
GROUP_EGRESS_LEAD = 4096
FRAME_CYCLES = 2430


class GroupTimeBase:
    """E3 or DS3 time base of the transmit domain in sixteenths of a UI, zero at cycle origin.

    Each cycle adds step to a modulo-405 accumulator and its carry to the 16-bit time.
    """

    def __init__(self, name, n, origin=0):
        assert GTB_STEP[name] % n == 0
        self.name = name
        self.n = n
        self.step = GTB_STEP[name] // n
        self.origin = origin

    def units(self, cycle):
        return (np.asarray(cycle, np.int64) - self.origin) * self.step

    def time(self, cycle):
        """Unwrapped time at a cycle, exact."""
        return Fraction(int(self.units(cycle)), GTB_MOD)

    def times(self, cycles):
        return self.units(cycles) / GTB_MOD

    def value(self, cycle):
        return (self.units(cycle) // GTB_MOD) % TTB_WRAP

    def value_of(self, cycle):
        """value() of one integer cycle, without numpy."""
        return (cycle - self.origin) * self.step // GTB_MOD % TTB_WRAP

    def accumulator(self, cycle):
        return self.units(cycle) % GTB_MOD

    def first_cycle_at(self, time):
        """First cycle whose unwrapped time is time or later."""
        return self.origin - int(-Fraction(time) * GTB_MOD // self.step)

    @property
    def per_frame(self):
        return FRAME_CYCLES * self.n * self.step // GTB_MOD


class GroupBus:
    """Visits of the tributary groups: group g owns bus slots 21g to 21g + 20 of each rotation of 63 N."""

    def __init__(self, n, slot_origin=0):
        self.n = n
        self.rotation = 63 * n
        self.slot_origin = slot_origin

    def slot(self, cycle):
        return (np.asarray(cycle) - self.slot_origin) % self.rotation

    def visits(self, group, first_cycle, length):
        """Cycles of the group's visits in [first_cycle, first_cycle + length)."""
        cycles = np.arange(first_cycle, first_cycle + length)
        return cycles[self.slot(cycles) // GROUP_SLOTS == group]

    def rotation_of(self, cycle):
        return (np.asarray(cycle) - self.slot_origin) // self.rotation

    def pass_start(self, group, cycle):
        """First visit of the group's first pass that begins at cycle or later."""
        head = self.slot_origin + GROUP_SLOTS * group
        return cycle + (head - cycle) % self.rotation


class GroupIngress:
    """Bytes of one E3 or DS3 offered on its group's visits, each stamped with the instant of its first bit.

    A byte is offered at the first free visit after its last bit has arrived, one byte per visit.
    """

    def __init__(self, source, timebase, bus, group, start_cycle=0, seed=1):
        self.source = source
        self.timebase = timebase
        self.bus = bus
        self.group = group
        rng = np.random.default_rng(seed)
        self.lane = IngressE1(source, timebase.time(start_cycle) + Fraction(int(rng.integers(0, 128 * 64)), 64))
        self.offer_cycles = np.zeros(0, np.int64)
        self.offer_times = np.zeros(0)
        self.stamps = np.zeros(0, np.int64)
        self.until = None

    def run(self, first_cycle, length):
        """Schedules every byte that can be offered in [first_cycle, first_cycle + length)."""
        assert self.until is None or first_cycle == self.until
        self.until = first_cycle + length
        visits = self.bus.visits(self.group, first_cycle, length)
        if visits.size == 0:
            return
        times = self.timebase.times(visits)
        done = self.offer_cycles.size
        count = int((times[-1] - float(self.lane.start)) / float(self.lane.byte_time)) + 2 - done
        edges = float(self.lane.start) + (done + np.arange(count + 1)) * float(self.lane.byte_time)

        # first visit after each byte's last bit, pushed on so that no two bytes share a visit
        earliest = np.searchsorted(times, edges[1:], side="left")
        order = np.arange(count)
        place = np.maximum.accumulate(np.maximum(earliest - order, 0)) + order
        keep = place < visits.size
        place = place[keep]
        self.offer_cycles = np.concatenate([self.offer_cycles, visits[place]])
        self.offer_times = np.concatenate([self.offer_times, times[place]])
        self.stamps = np.concatenate([self.stamps, np.floor(edges[:-1][keep]).astype(np.int64) % TTB_WRAP])

    def fill(self, first_cycle, length):
        """Bus contents of the group's slots for one buffer: (valid, data, stamp) per cycle."""
        self.run(first_cycle, length)
        valid = np.zeros(length, np.uint8)
        data = np.zeros(length, np.uint8)
        stamp = np.zeros(length, np.int64)
        index = np.nonzero((self.offer_cycles >= first_cycle) & (self.offer_cycles < first_cycle + length))[0]
        at = self.offer_cycles[index] - first_cycle
        valid[at] = 1
        stamp[at] = self.stamps[index]
        if index.size:
            data[at] = np.packbits(self.source.bits(8 * int(index[0]), 8 * index.size))
        return valid, data, stamp

    def records(self):
        """(cycle, byte index, stamp) of every offer so far."""
        return [(int(c), i, int(s)) for i, (c, s) in enumerate(zip(self.offer_cycles, self.stamps))]


def ingress_faults(records, data, source, start, timebase, bus, group):
    """Every way the offers break the ingress rule, as (byte index, reason); empty when they keep it.

    records holds (cycle, stamp) per offered byte in bus order, data the bytes, and start is the unwrapped
    time base instant of the first bit of byte 0.
    """
    faults = []
    byte_time = Fraction(8 * UI) / source.rate
    last_cycle = None
    for index, ((cycle, stamp), byte) in enumerate(zip(records, data)):
        if bus.slot(cycle) // GROUP_SLOTS != group:
            faults.append((index, "not a visit of the group"))
        if last_cycle is not None and cycle <= last_cycle:
            faults.append((index, "shares or precedes the visit of the byte before"))
        last_cycle = cycle
        if byte != source.byte(index):
            faults.append((index, "not the next byte of the tributary"))
        first_bit = Fraction(start) + index * byte_time
        if stamp != int(first_bit) % TTB_WRAP:
            faults.append((index, "stamp is not the instant of the first bit"))
        arrived = timebase.first_cycle_at(first_bit + byte_time)
        if cycle < arrived:
            faults.append((index, "offered before its last bit arrived"))
        elif cycle > bus.pass_start(group, arrived) + GROUP_SLOTS - 1:
            faults.append((index, "offered after the first pass that begins after its last bit"))
    return faults


class GroupEgress:
    """Issues a byte stream at the group's visits by the egress rule, from a stamp per byte.

    At a visit, the next byte goes out when its stamp is less than GROUP_EGRESS_LEAD ahead of the time
    base at the first visit of the pass, at most 21 a pass.
    """

    def __init__(self, timebase, bus, group):
        self.timebase = timebase
        self.bus = bus
        self.group = group
        self.records = []
        self.rotation = None
        self.head = 0
        self.count = 0

    def run(self, data, stamps, first_cycle, length):
        """Issues bytes of data, with unwrapped stamps, from the first one not yet issued; returns the count."""
        issued = len(self.records)
        visits = self.bus.visits(self.group, first_cycle, length)
        rotations, starts = np.unique(self.bus.rotation_of(visits), return_index=True)
        for rotation, cycles in zip(rotations.tolist(), np.split(visits, starts[1:])):
            if rotation != self.rotation:
                head = self.bus.slot_origin + rotation * self.bus.rotation + GROUP_SLOTS * self.group
                self.rotation = rotation
                self.head = int(self.timebase.value(head))
                self.count = 0
            for cycle in cycles.tolist():
                if issued == len(data) or self.count == GROUP_SLOTS:
                    break
                stamp = int(stamps[issued]) % TTB_WRAP
                if (stamp - self.head) % TTB_WRAP >= GROUP_EGRESS_LEAD:
                    break
                self.records.append((cycle, int(data[issued]), stamp))
                issued += 1
                self.count += 1
        return issued


def _window_ptp(cycles, values, window):
    """Largest max - min of values over any run of entries spanning at most window cycles."""
    size = values.size
    levels = [(values, values)]
    span = 1
    while 2 * span <= size:
        high, low = levels[-1]
        levels.append((np.maximum(high[:-span], high[span:]), np.minimum(low[:-span], low[span:])))
        span *= 2
    end = np.arange(size)
    start = np.searchsorted(cycles, cycles - window, side="left")
    level = np.floor(np.log2(end - start + 1)).astype(int)
    worst = 0.0
    for k in np.unique(level):
        pick = level == k
        high, low = levels[k]
        first, last = start[pick], end[pick] - (1 << k) + 1
        top = np.maximum(high[first], high[last])
        bottom = np.minimum(low[first], low[last])
        worst = max(worst, float((top - bottom).max()))
    return worst


class GroupSink:
    """Egress side of one E3 or DS3: bits against the source, the egress rule, and the output phase."""

    def __init__(self, source, timebase, bus, group):
        self.source = source
        self.timebase = timebase
        self.bus = bus
        self.group = group
        self.records = []

    def take(self, records):
        self.records.extend(records)

    def arrays(self):
        cycles = np.array([r[0] for r in self.records], np.int64)
        data = np.array([r[1] for r in self.records], np.uint8)
        stamps = np.array([r[2] for r in self.records], np.int64)
        return cycles, data, stamps

    def rule_faults(self):
        """Records that break the egress rule, as (record index, reason)."""
        cycles, _, stamps = self.arrays()
        if cycles.size == 0:
            return []
        faults = {}

        def flag(where, reason):
            for index in np.nonzero(where)[0]:
                faults.setdefault(int(index), reason)

        flag(self.bus.slot(cycles) // GROUP_SLOTS != self.group, "not a visit of the group")
        flag(np.concatenate([[False], np.diff(cycles) <= 0]), "two bytes at one visit")
        rotations = self.bus.rotation_of(cycles)
        heads = self.bus.slot_origin + rotations * self.bus.rotation + GROUP_SLOTS * self.group
        ahead = (stamps - self.timebase.value(heads)) % TTB_WRAP
        advance = self.timebase.value(heads) - self.timebase.value(heads - self.bus.rotation)
        flag(ahead >= GROUP_EGRESS_LEAD, "stamp not within the lead of the pass's first visit")
        flag(ahead < GROUP_EGRESS_LEAD - advance % TTB_WRAP, "issued a pass late")
        steps = np.diff(stamps) % TTB_WRAP
        flag(np.concatenate([[False], (steps == 0) | (steps >= GROUP_EGRESS_LEAD)]), "stamp not after the previous one")
        return sorted(faults.items())

    def check(self, search):
        """(first received bit, first source bit, bits in order, first break or None) past leading all-ones."""
        _, data, _ = self.arrays()
        return match_stream(np.unpackbits(data), self.source, search)

    def residual(self, result):
        """Cycles and output phase of each byte in sixteenths of a UI, against the source's own bit clock."""
        cycles, _, stamps = self.arrays()
        first = result[0] // 8
        unwrapped = np.unwrap(stamps[first:].astype(float), period=TTB_WRAP)
        index = result[1] + 8 * np.arange(unwrapped.size)
        residual = unwrapped - index * UI / float(self.source.rate)
        return cycles[first:], residual - residual[0]

    def phase(self, result, from_cycle, window_frames=32):
        """Largest peak-to-peak phase over any window and largest step between bytes, both in UI."""
        cycles, residual = self.residual(result)
        keep = cycles >= from_cycle
        cycles, residual = cycles[keep], residual[keep]
        if residual.size < 2:
            return 0.0, 0.0
        worst = _window_ptp(cycles, residual, window_frames * FRAME_CYCLES * self.bus.n)
        step = float(np.abs(np.diff(residual)).max())
        return worst / UI, step / UI
