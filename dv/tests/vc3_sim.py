import math
import sys
from pathlib import Path

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))

import regs  # noqa: E402
from model import IngressScheduler, StmParser, match_stream, tpos_triple  # noqa: E402
from model.e1 import TTB_WRAP  # noqa: E402
from model.sdh import bip8  # noqa: E402
from model.vc3 import TUG3_COLS, VC3_COLS, Tu3Receiver, Vc3Source, Vc3StmParser  # noqa: E402
from model.vc3_bus import GROUP_SLOTS, GTB_MOD, GTB_STEP, GroupBus, GroupIngress, GroupSink, GroupTimeBase  # noqa: E402

TBL_GROUP = 9
TBL_TUG3 = 14
TBL_VC3_STS = 15
TBL_VC3_J1_TX = 16
TBL_VC3_J1_EXP = 17
VC3 = 0x01F4

MODES = {"E1": 0, "E3": 1, "DS3": 2}
SIDE_BITS = {"add": 1, "a": 2, "b": 4}
LANE_BIT = 1 << 15

def address_byte(slot, k, enable=True):
    return int(enable) << 7 | slot << 2 | k


def group_word(mode, add=None, a=None, b=None):
    """TBL_GROUP entry; each address is (slot, k) or None for a disabled address."""
    word = MODES[mode]
    for shift, where in ((8, add), (16, a), (24, b)):
        if where is not None:
            word |= address_byte(*where) << shift
    return word


def e1_word(pos, enable):
    slot, k, l, m = tpos_triple(pos)
    return (int(enable) << 31) | (slot << 8) | ((k + 1) << 5) | ((l + 1) << 2) | (m + 1)


def strip_ones(bits):
    """Bits from the first zero on, so that a run of all-ones ending inside a byte is not taken as data."""
    bits = np.asarray(bits, np.uint8)
    zeros = np.flatnonzero(bits == 0)
    return bits[zeros[0]:] if zeros.size else bits[:0]


def check_in_order(bits, source, name, min_bits, search):
    """Every bit after the leading all-ones is the next source bit; returns match_stream's result."""
    bits = strip_ones(bits)
    result = match_stream(bits, source, search)
    assert result is not None, f"{name}: no data beyond all-ones ({bits.size} bits)"
    begin, at, matched, error = result
    assert at >= 0, f"{name}: received bits are not in the first {search} bits of the source"
    assert error is None, f"{name}: sequence broken after {matched} bits in order"
    assert matched >= min_bits, f"{name}: only {matched} bits in order, {min_bits} expected"
    return result


# group time bases

class GroupTimes:
    """E3 and DS3 time bases on the harness cycle count, with the origin found from the two ports."""

    def __init__(self, n):
        self.n = n
        self.origin = None
        self.bases = {}

    async def learn(self, dut, cycles=64):
        seen = []
        for _ in range(cycles):
            await RisingEdge(dut.tx_clk)
            await ReadOnly()
            seen.append((int(dut.cycle.value), int(dut.trib_time_e3.value), int(dut.trib_time_ds3.value)))
        await RisingEdge(dut.tx_clk)
        self.fit(seen)
        return self

    def fit(self, seen):
        """Most recent origin, within one period of the unwrapped time, that gives every sample exactly."""
        steps = {name: GTB_STEP[name] // self.n for name in ("E3", "DS3")}
        period = max(GTB_MOD * TTB_WRAP // math.gcd(step, GTB_MOD * TTB_WRAP) for step in steps.values())
        last = seen[-1][0]
        ages = np.arange(period, dtype=np.int64)
        for cycle, e3, ds3 in seen:
            since = ages + (cycle - last)
            keep = since >= 0
            keep &= (since * steps["E3"] // GTB_MOD) % TTB_WRAP == e3
            keep &= (since * steps["DS3"] // GTB_MOD) % TTB_WRAP == ds3
            ages = ages[keep]
        assert ages.size, "trib_time_e3 and trib_time_ds3 fit no common origin of the group time bases"
        self.origin = last - int(ages[0])
        self.bases = {name: GroupTimeBase(name, self.n, self.origin) for name in ("E3", "DS3")}

    def __getitem__(self, name):
        return self.bases[name]


# register set-up of a group

async def write_table(host, table, index, value, what):
    accepted = await host.table_write(table, index, value)
    assert accepted, f"{what}: write of table {table} index 0x{index:x} = 0x{value:08x} refused"


async def set_up_group(host, group, mode, add=True, drop=True, trace=None):
    """Hands the TUG-3 of group g (slot 0 at N = 1) from its 21 E1s to one E3 or DS3; commit left to the caller."""
    t = group
    slot, k = divmod(t, 3)
    for e in range(GROUP_SLOTS * group, GROUP_SLOTS * (group + 1)):
        for word in range(3):
            await write_table(host, regs.TBL_VC12_XC, 4 * e + word, e1_word(e, False), f"E1 {e} word {word}")
    sides = (SIDE_BITS["add"] if add else 0) | ((SIDE_BITS["a"] | SIDE_BITS["b"]) if drop else 0)
    await write_table(host, TBL_TUG3, t, sides, f"TUG-3 {t}")
    where = (slot, k)
    await write_table(host, TBL_GROUP, group,
                      group_word(mode, where if add else None, where if drop else None, where if drop else None),
                      f"group {group}")
    if trace is not None:
        for index, byte in enumerate(trace):
            await write_table(host, TBL_VC3_J1_TX, 64 * group + index, byte, f"group {group} J1")


async def expect_trace(host, t, trace):
    for lane in (0, 1):
        for index, byte in enumerate(trace):
            await write_table(host, TBL_VC3_J1_EXP, lane * LANE_BIT + 64 * t + index, byte, f"lane {lane} TUG-3 {t} J1")


def mask_groups(dut, groups):
    """Leaves the E1 stamp-lead check of the harness off for the slots of these groups."""
    dut.egress_group_mask.value = sum(1 << g for g in groups)


# ingress

class MixedIngress:
    """Ingress bus with E1s on their slots and one E3 or DS3 on each listed group."""

    def __init__(self, n, ttb, e1_sources, groups, times, start_cycle, seed=1):
        self.e1 = IngressScheduler(n, ttb, e1_sources, start_cycle, seed=seed)
        self.lanes = self.e1.lanes
        bus = GroupBus(n)
        self.groups = {g: GroupIngress(source, times[name], bus, g, start_cycle=start_cycle, seed=seed + 7 * g)
                       for g, (name, source) in groups.items()}
        for e in e1_sources:
            assert e // GROUP_SLOTS not in groups, f"E1 {e} sits in a group of another mode"

    def fill(self, first_cycle, length):
        slot, valid, data, stamp = self.e1.fill(first_cycle, length)
        for ingress in self.groups.values():
            group_valid, group_data, group_stamp = ingress.fill(first_cycle, length)
            hit = group_valid.astype(bool)
            valid[hit] = 1
            data[hit] = group_data[hit]
            stamp[hit] = group_stamp[hit]
        return slot, valid, data, stamp


def play_mixed_ingress(h, e1_sources, groups, times, seed=1):
    def make(start):
        return MixedIngress(h.n, h.ttb, e1_sources, groups, times, start, seed=seed)
    return h.play_ingress(e1_sources, seed=seed, scheduler=make)


# egress

def egress_slot_origin(h):
    record = h.tx_frames[0]
    origin = (record["base"] - int(record["slot"][0])) % h.e1s
    for record in h.tx_frames:
        cycles = record["base"] + np.arange(record["slot"].size)
        assert np.all((cycles - origin) % h.e1s == record["slot"]), "trib_out_slot does not step by one"
    return origin


def group_sink(h, group, source, timebase, from_cycle=0):
    """Model sink holding the egress bytes of one group issued at or after from_cycle."""
    origin = egress_slot_origin(h)
    bus = GroupBus(h.n, slot_origin=origin)
    sink = GroupSink(source, timebase, bus, group)
    records = []
    for record in h.tx_frames:
        cycles = record["base"] + np.arange(record["slot"].size)
        hits = np.flatnonzero(record["valid"] & (record["slot"] // GROUP_SLOTS == group) & (cycles >= from_cycle))
        records += [(int(cycles[i]), int(record["data"][i]), int(record["stamp"][i])) for i in hits]
    sink.take(records)
    return sink


def check_sink(sink, name, min_bits, search):
    faults = sink.rule_faults()
    assert not faults, (f"{name}: {len(faults)} of {len(sink.records)} egress bytes break the egress rule, "
                        f"first {faults[0]} at {sink.records[faults[0][0]]}")
    _, data, _ = sink.arrays()
    return check_in_order(np.unpackbits(data), sink.source, name, min_bits, search)


# transmit line

class RecordingReceiver(Tu3Receiver):
    """TU-3 receiver that also keeps the raw 9 x 86 TUG-3 of every frame."""

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.tug3s = []

    def frame(self, tug3):
        self.tug3s.append(np.asarray(tug3, np.uint8).reshape(9, TUG3_COLS).copy())
        super().frame(tug3)


def parse_tx_vc3(h, port, receivers, positions=(), first=0):
    stream = h.tx_stream(port, first)
    at = StmParser.find_alignment(stream, h.geo)
    assert at >= 0, f"no A1/A2 word on tx_{port}"
    parser = Vc3StmParser(h.n, receivers, positions=positions)
    for index in range((stream.size - at) // h.frame_cycles):
        parser.frame(stream[at + index * h.frame_cycles:at + (index + 1) * h.frame_cycles])
    parser.alignment = at
    return parser


def check_add_tu3(receiver, name, trace, g1=None):
    """Fixed-pointer TU-3 from the frame in which it appears: pointer bytes, fixed stuff and VC-3 POH.

    Returns the index of that frame. g1 gives the expected G1 of each VC-3 after the first, or None to skip.
    """
    frames = receiver.tug3s
    first = next((i for i, f in enumerate(frames) if f[1, 0] == 0x53), None)
    assert first is not None, f"{name}: no TU-3 pointer (H2 0x53) in {len(frames)} frames"
    assert first > 0, f"{name}: TU-3 present from the first frame captured, its NDF frame unseen"
    vc3s = [f[:, 1:] for f in frames[first:]]
    for index, tug3 in enumerate(frames[first:]):
        where = f"{name} frame {first + index}"
        h1 = 0x9A if index == 0 else 0x6A
        assert (tug3[0, 0], tug3[1, 0], tug3[2, 0]) == (h1, 0x53, 0), (
            f"{where}: H1 H2 H3 {tug3[:3, 0].tolist()}, expected 0x{h1:02x} 0x53 0x00")
        assert not tug3[3:, 0].any(), f"{where}: fixed stuff {tug3[3:, 0].tolist()}"
        vc3 = vc3s[index]
        b3 = 0 if index == 0 else bip8(vc3s[index - 1].reshape(-1))
        assert vc3[1, 0] == b3, f"{where}: B3 0x{vc3[1, 0]:02x}, BIP-8 of the VC-3 before is 0x{b3:02x}"
        assert vc3[2, 0] == 0x04, f"{where}: C2 0x{vc3[2, 0]:02x}"
        assert not vc3[4:, 0].any(), f"{where}: F2 to N1 {vc3[4:, 0].tolist()}"
        if g1 is not None and index:
            assert vc3[3, 0] == g1[first + index], f"{where}: G1 0x{vc3[3, 0]:02x}, expected 0x{g1[first + index]:02x}"

    # the trace repeats from wherever the frame count stood
    # trace bytes recur, and only the whole run fixes the phase
    j1 = bytes(int(v[0, 0]) for v in vc3s)
    turns = [bytes(trace[(phase + i) % len(trace)] for i in range(len(j1))) for phase in range(len(trace))]
    assert j1 in turns, f"{name}: J1 bytes {j1[:20].hex()} are not the written trace {trace.hex()} in turn"
    assert receiver.interp.state == "NORM" and receiver.interp.offset == 595, (
        f"{name}: model interpreter {receiver.interp.state} at {receiver.interp.offset}")
    b3 = [e for e in receiver.monitor.b3_errors[1:] if e is not None]
    assert b3 and not any(b3), f"{name}: B3 errors in the model monitor {b3}"
    return first


def nominal_data(mapping):
    """Opportunities that carry data at the nominal rate: S2 of each E3 subframe, S of DS3 rows 2, 5 and 8."""
    if mapping.per_subframe == 2:
        return np.array([False, True] * mapping.subframes)
    return np.array([row % 3 == 2 for row in range(mapping.subframes)])


def check_c3_plan(receiver, first, mapping, name, appears=True):
    """Fixed stuff and O bits 0 and the five control bits of each opportunity equal in every C-3 from first.

    With appears, first is the frame in which the TU-3 appears, whose C-3 carries all-ones at the nominal rate.
    """
    fixed = (mapping.kinds == "R") | (mapping.kinds == "O")
    for index, tug3 in enumerate(receiver.tug3s[first:]):
        bits = np.unpackbits(tug3[:, 2:].reshape(-1))
        where = f"{name} frame {first + index}"
        assert not bits[fixed].any(), f"{where}: {int(bits[fixed].sum())} fixed stuff or O bits set"
        votes = np.bincount(mapping.control_group, weights=bits[mapping.control], minlength=mapping.opportunities)
        assert np.all((votes == 0) | (votes == 5)), f"{where}: control bits not all equal, ones per opportunity {votes}"
        if appears and index == 0:
            data = votes == 0
            nominal = nominal_data(mapping)
            assert np.array_equal(data, nominal), f"{where}: opportunities {data.astype(int)}, not nominal"
            assert bits[mapping.carriers(data)].all(), f"{where}: first C-3 is not all-ones"


# VC-3 counters

class Vc3Counters:
    """TBL_VC3_STS word 1 of the given (lane, TUG-3) pairs, read once a frame."""

    def __init__(self, host, pairs):
        self.host = host
        self.pairs = pairs
        self.reads = {pair: [] for pair in pairs}

    async def poll(self, h, frames):
        target = h.cycle()
        for _ in range(frames):
            for lane, t in self.pairs:
                value = await self.host.table_read(TBL_VC3_STS, lane * LANE_BIT + 2 * t + 1)
                self.reads[(lane, t)].append((h.cycle(), value & 0xFFFF, value >> 16))
            target += h.frame_cycles
            await h.cycles(max(target - h.cycle(), 1))


async def vc3_status(host, lane, t, pointer, name):
    """TBL_VC3_STS word 0 of one lane and TUG-3, with what check_vc3_status expects of it."""
    return await host.table_read(TBL_VC3_STS, lane * LANE_BIT + 2 * t), pointer, name


def check_vc3_status(word, pointer, name):
    """A clean TU-3 in NORM: no defect, C2 0x04 accepted, the line's pointer active."""
    defects = {label: word >> bit & 1 for bit, label in enumerate(("AIS", "LOP", "UNEQ", "TIM", "PLM"))}
    defects["RDI"] = word >> 7 & 1
    assert not any(defects.values()), f"{name}: word 0 0x{word:08x}, defects {defects}"
    assert (word >> 8 & 0xFF, word >> 18 & 3, word >> 20 & 0x3FF) == (0x04, 0, pointer), (
        f"{name}: word 0 0x{word:08x}, C2 0x{word >> 8 & 0xFF:02x} state {word >> 18 & 3} "
        f"pointer {word >> 20 & 0x3FF}, expected C2 0x04 in NORM at {pointer}")


def cumulative(values):
    return np.concatenate([[0], np.cumsum([v or 0 for v in values])]).astype(np.int64) % TTB_WRAP


def check_frame_for_frame(reads, model, name):
    """Each read equals the model's running count after some VC-3, one VC-3 further per read, give or take one.

    reads are the block's counts read once a frame, and model the model's running count after each VC-3
    (model[0] before the first). A read that falls on the counter's update may see either neighbour. Reads
    taken before the model's first VC-3 arrived, while the line was still being acquired, must equal model[0].
    """
    reads = np.asarray(reads, np.int64)
    assert reads.size, f"{name}: no reads"
    model = np.asarray(model, np.int64)
    best = None
    for offset in range(-reads.size, model.size):
        index = offset + np.arange(reads.size)
        ok = True
        for j, value in enumerate(reads):
            near = [model[max(i, 0)] for i in (index[j], index[j] + 1) if i < model.size]
            if value not in near:
                ok = False
                break
        if ok:
            best = offset
            break
    assert best is not None, (f"{name}: block counts {reads.tolist()} follow the model's running count "
                              f"{model.tolist()} at no fixed frame offset")
    return best


def rei_values(receiver):
    return receiver.monitor.rei


def g1_rei(receiver, first):
    """REI field of the G1 of each VC-3 of a recording receiver, from frame first on."""
    return [int(f[3, 1]) >> 4 for f in receiver.tug3s[first:]]


class ScriptedVc3(Vc3Source):
    """VC-3 source with a G1 REI per VC-3 number."""

    def __init__(self, c3s, rei=None, **options):
        super().__init__(c3s, **options)
        self.rei_script = dict(rei or {})

    def next(self):
        self.rei = self.rei_script.get(self.number, 0)
        return super().next()


def stuff_errors(mapping, numbers, seed):
    """Bit errors confined to fixed stuff bits of the C-3, {VC-3 number: [(index in the VC-3, mask)]}.

    Each VC-3 listed gets 1 to 8 flipped bits, so B3 counts them and no tributary bit changes.
    """
    rng = np.random.default_rng(seed)
    kinds = mapping.kinds.reshape(9, 84, 8)
    stuff = [(row, col) for row in range(9) for col in range(84) if np.all(kinds[row, col] == "R")]
    errors = {}
    for number in numbers:
        count = int(rng.integers(1, 9))
        row, col = stuff[int(rng.integers(0, len(stuff)))]
        bits = rng.choice(8, count, replace=False)
        errors[number] = [(row * VC3_COLS + 1 + col, int(sum(1 << int(b) for b in bits)))]
    return errors
