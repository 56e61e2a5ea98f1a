import copy
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import E1Source, match_stream, tpos, trace_frame  # noqa: E402
from model.desync import DesyncConfig  # noqa: E402
from model.sdh import ADD_AU4_PTR, VC4_BYTES, VC4_COLS, pointer_word  # noqa: E402
from model.stm import Tu12Placer, Vc4Source  # noqa: E402
from model.vc12 import TU12_VC4_INDEX, Vc12Source  # noqa: E402
from model.vc3 import (  # noqa: E402
    C2_ASYNC_C3, DS3, E3, MAPPINGS, TU3_H1, TU3_H2, TUG3_VC4_INDEX, BusFeed, C3Builder, C3Parser, MixedVc4Source,
    TraceMonitor, Tu3Interpreter, Tu3Placer, Tu3Receiver, Vc3Monitor, Vc3Source, Vc3StmBuilder, Vc3StmParser,
    b3_blocks, trace_frame64,
)
from model.vc3_bus import (  # noqa: E402
    GroupBus, GroupEgress, GroupIngress, GroupSink, GroupTimeBase, _window_ptp, ingress_faults,
)
from model.vc3_loop import (  # noqa: E402
    GROUP_RATES, PHI_MASK, C3DropChain, C3Published, GroupLoop, adjustment_move, au4_column_class, au4_credit,
    box, column_class, credit_class, crossing_column, tu3_credit,
)

# per subframe, as G.707 counts them: information, control, opportunity, overhead and fixed stuff bits
G707_COUNTS = {
    "E3": {"subframes": 3, "I": 1431, "C": 10, "S": 2, "O": 0, "R": 573},
    "DS3": {"subframes": 9, "I": 621, "C": 5, "S": 1, "O": 2, "R": 43},
}

# per row of an E3 subframe, from the byte plan of the figure: two rows with two C bytes each, then the row
# with one C byte and the S1 and S2 bytes
E3_ROW_COUNTS = [
    {"I": 480, "C": 4, "S": 0, "O": 0, "R": 188},
    {"I": 480, "C": 4, "S": 0, "O": 0, "R": 188},
    {"I": 471, "C": 2, "S": 2, "O": 0, "R": 197},
]

# bits of one tributary in 125 us at its nominal rate, and per frame of the group time base
NOMINAL_BITS = {"E3": 4296, "DS3": 5592}
TIME_PER_FRAME = {"E3": 68736, "DS3": 89472}

def _run_c3(mapping, ppm, frames, seed=5, corrupt=None):
    source = E1Source(seed, ppm)
    builder = C3Builder(mapping, source)
    parser = C3Parser(mapping)
    for number in range(frames):
        c3 = builder.next()
        if corrupt:
            c3 = corrupt(number, c3)
        parser.c3(c3)
    return source, builder, parser


@pytest.mark.parametrize("name", ["E3", "DS3"])
def test_bit_plan_counts(name):
    mapping = MAPPINGS[name]
    counts = G707_COUNTS[name]
    assert mapping.kinds.size == 9 * 84 * 8
    assert set(mapping.kinds) <= set("ICSOR")
    kinds = mapping.kinds.reshape(counts["subframes"], -1)
    for kind in "ICSOR":
        assert np.all((kinds == kind).sum(axis=1) == counts[kind]), kind

    rows = mapping.kinds.reshape(9, 84 * 8)
    row_counts = E3_ROW_COUNTS * 3 if name == "E3" else [{k: v for k, v in counts.items() if k != "subframes"}] * 9
    for row, expected in zip(rows, row_counts):
        assert {kind: int((row == kind).sum()) for kind in "ICSOR"} == expected

    # five C bits per opportunity, all ahead of its S bit, and in an E3 five C1 and five C2 per subframe
    group = mapping.group
    for j in range(mapping.opportunities):
        controls = np.nonzero(mapping.control & (group == j))[0]
        opportunity = np.nonzero(mapping.opportunity & (group == j))[0]
        assert controls.size == 5 and opportunity.size == 1
        assert controls.max() < opportunity[0]
        subframe = opportunity[0] // (mapping.rows_per_subframe * 84 * 8)
        assert controls.min() // (mapping.rows_per_subframe * 84 * 8) == subframe
    assert mapping.opportunities == counts["subframes"] * counts["S"]


@pytest.mark.parametrize("name", ["E3", "DS3"])
def test_nominal_bit_budget(name):
    mapping = MAPPINGS[name]
    counts = G707_COUNTS[name]
    nominal = NOMINAL_BITS[name]
    assert mapping.nominal_bits == nominal and mapping.frame_time == 16 * nominal
    assert mapping.fixed_bits == counts["subframes"] * counts["I"]

    # the nominal rate fills every fixed bit and three S bits a frame, and 20 ppm either way stays inside
    low, high = mapping.capacity
    assert (low, high) == (mapping.fixed_bits, mapping.fixed_bits + counts["subframes"] * counts["S"])
    assert nominal - low == 3
    assert low < nominal * (1 - 20e-6) and nominal * (1 + 20e-6) < high

    for n in (1, 4, 16):
        timebase = GroupTimeBase(name, n)
        assert timebase.per_frame == TIME_PER_FRAME[name] == 16 * nominal
        assert timebase.value(2430 * n) == TIME_PER_FRAME[name] % 65536


def test_e3_bytes():
    # S2 only, then S1 and S2, then neither
    data = np.array([False, True, True, True, False, False])
    c3 = E3.map(np.ones(3 * 1431 + 3, np.uint8), data).reshape(9, 84)
    for sub, (control, a, b) in enumerate([(0b10, 0x00, 0xFF), (0b00, 0x01, 0xFF), (0b11, 0x00, 0x7F)]):
        rows = c3[3 * sub:3 * sub + 3]
        assert list(rows[0, [38, 80]]) == [control] * 2 and list(rows[1, [38, 80]]) == [control] * 2
        assert rows[2, 38] == control and rows[2, 80] == 0x00
        assert rows[2, 81] == a and rows[2, 82] == b and rows[2, 83] == 0xFF
        for row in rows:
            assert np.all(row[[0, 4, 8, 12, 16, 17, 37, 58, 59, 79]] == 0x00)
            assert np.all(row[[1, 2, 3, 18, 19, 20, 39, 40, 41, 60, 61, 62]] == 0xFF)
    assert np.unpackbits(c3).sum() == 3 * 1431 + 3 + 5 * (1 + 0 + 2)


def test_ds3_bytes():
    data = np.array([True, False, False] * 3)
    c3 = DS3.map(np.ones(DS3.fixed_bits + 3, np.uint8), data).reshape(9, 84)
    for row, carries in zip(c3, data):
        assert row[0] == 0x00 and row[1] == 0x00 and row[28] == 0x00 and row[56] == 0x00
        assert row[2] == (0x1F if carries else 0x3F)
        assert row[29] == (0x00 if carries else 0xC0)
        assert row[57] == (0x01 if carries else 0xC0)
        assert np.all(row[3:28] == 0xFF) and np.all(row[30:56] == 0xFF) and np.all(row[58:] == 0xFF)


@pytest.mark.parametrize("name", ["E3", "DS3"])
@pytest.mark.parametrize("ppm", [-20, 0, 20])
def test_round_trip_and_justification_rate(name, ppm):
    mapping = MAPPINGS[name]
    counts = G707_COUNTS[name]
    frames = 300
    source, builder, parser = _run_c3(mapping, ppm, frames)
    bits = parser.bits()
    assert np.array_equal(bits, source.bits(0, bits.size))
    assert min(builder.margins) > 0

    # S bits carrying data, read from the C bits, against the tributary rate over the fixed capacity
    fixed = counts["subframes"] * counts["I"]
    nominal = mapping.kbit * 1000 // 8000
    expected = frames * (nominal * (1 + ppm * 1e-6) - fixed)
    decisions = np.array(parser.decisions)
    assert abs(decisions.sum() - expected) <= 3
    assert decisions.any() and not decisions.all()

    # data bits per subframe move away from nominal only in the direction of the offset
    per_subframe = decisions.reshape(frames * counts["subframes"], -1).sum(axis=1)
    if name == "E3":
        assert (per_subframe > 1).any() == (ppm > 0)
        assert (per_subframe < 1).any() == (ppm < 0)
    else:
        assert (decisions.sum() > 3 * frames) == (ppm > 0)
        assert (decisions.sum() < 3 * frames) == (ppm < 0)


@pytest.mark.parametrize("name", ["E3", "DS3"])
def test_control_bit_errors_corrected(name):
    mapping = MAPPINGS[name]
    rng = np.random.default_rng(11)
    controls = np.nonzero(mapping.control)[0]
    group = mapping.group[controls]

    def flip(count):
        def corrupt(number, c3):
            bits = np.unpackbits(c3)
            for j in range(mapping.opportunities):
                bits[rng.choice(controls[group == j], count, replace=False)] ^= 1
            return np.packbits(bits)
        return corrupt

    for count in (1, 2):
        source, builder, parser = _run_c3(mapping, 20, 40, corrupt=flip(count))
        bits = parser.bits()
        assert np.array_equal(bits, source.bits(0, bits.size))
        assert all(np.array_equal(a, b) for a, b in zip(builder.decisions, parser.decisions))

    # three of five flipped turn every decision over
    source, builder, parser = _run_c3(mapping, 20, 4, corrupt=flip(3))
    assert all(np.array_equal(a, ~b) for a, b in zip(builder.decisions, parser.decisions))


def test_vc3_overhead():
    source = Vc3Source(C3Builder(E3, E1Source(3)), j1_text="CPD E3 7")
    frames = [source.next().reshape(9, 85) for _ in range(20)]
    trace = trace_frame("CPD E3 7")
    for number, vc3 in enumerate(frames):
        poh = vc3[:, 0]
        assert poh[0] == trace[number % 16]
        assert poh[2] == 0x04 and poh[3] == 0x00
        assert not poh[4:].any()
        if number:
            assert poh[1] == np.bitwise_xor.reduce(frames[number - 1].reshape(-1))

    # G1: REI in bits 1 to 4, RDI in bit 5
    source.rei, source.rdi = 5, 1
    assert source.next()[3 * 85] == 0x58

    long = Vc3Source(C3Builder(DS3, E1Source(4)), j1_text="CPD DS3 LONG TRACE", long_trace=True)
    j1 = bytes(long.next()[0] for _ in range(128))
    assert j1[:64] == j1[64:] and j1[62:64] == b"\r\n"
    assert j1[:18] == b"CPD DS3 LONG TRACE" and all(c < 0x80 for c in j1)


def test_b3_and_rei_round_trip():
    rng = np.random.default_rng(21)
    west = Vc3Source(C3Builder(E3, E1Source(1)))
    east = Vc3Source(C3Builder(DS3, E1Source(2)))
    east_monitor = Vc3Monitor()
    west_monitor = Vc3Monitor()

    # errors in VC-3 n show in the B3 of VC-3 n + 1, one per bit position with an odd number of flips
    expected = [None]
    plan = {}
    for number in range(1, 40):
        hits = [(int(rng.integers(765)), int(rng.integers(1, 256))) for _ in range(int(rng.integers(0, 4)))]
        plan[number] = hits
        folded = 0
        for _, mask in hits:
            folded ^= mask
        expected.append(bin(folded).count("1"))
    west.errors = plan

    for number in range(41):
        east_monitor.vc3(west.next())
        counts = east_monitor.b3_errors[-1]
        east.rei = counts or 0
        west_monitor.vc3(east.next())
    measured = east_monitor.b3_errors
    assert measured[0] is None
    assert measured[2:41] == expected[1:40]
    assert any(measured[2:]) and east_monitor.b3_total() == sum(expected[1:40])
    assert west_monitor.rei[2:41] == measured[2:41]
    assert sum(west_monitor.rei) == east_monitor.b3_total()
    assert not any(west_monitor.b3_errors[1:])

    # REI codes above 8 read as no error
    east.rei = 9
    west_monitor.vc3(east.next())
    assert west_monitor.rei[-1] == 0


def test_rdi_and_signal_label_defects():
    source = Vc3Source(C3Builder(E3, E1Source(6)))
    monitor = Vc3Monitor()
    plan = [("rdi", 1)] * 4 + [("rdi", 0)] + [("rdi", 1)] * 5 + [("c2", 0x00)] * 5 + [("c2", 0x02)] * 5
    seen = []
    for field, value in plan:
        setattr(source, field, value)
        if field == "c2":
            source.rdi = 0
        monitor.vc3(source.next())
        seen.append((monitor.rdi, monitor.uneq, monitor.plm))
    assert not any(flags[0] for flags in seen[:9])
    assert seen[9] == (True, False, False)
    assert seen[13] == (True, False, False)
    assert seen[14] == (False, True, False)
    assert seen[19] == (False, False, True)
    assert not seen[18][2]


def test_tu3_interpreter_range():
    interp = Tu3Interpreter()
    for _ in range(3):
        interp.frame(*pointer_word(764))
    assert interp.state == "NORM" and interp.offset == 764
    assert interp.frame(*pointer_word(764, invert=0b1010101010)) == "inc" and interp.offset == 0
    assert interp.frame(*pointer_word(0, invert=0b0101010101)) == "dec" and interp.offset == 764
    assert interp.frame(*pointer_word(765, ndf=0b1001)) is None and interp.offset == 764
    assert interp.frame(*pointer_word(10, ndf=0b1001)) == "ndf" and interp.offset == 10


class CountingVc3:
    def next(self):
        return (np.arange(765) % 251).astype(np.uint8)


@pytest.mark.parametrize("pointer, row, col", [(0, 2, 1), (85, 3, 1), (594, 8, 85), (595, 0, 1), (764, 1, 85)])
def test_tu3_byte_positions(pointer, row, col):
    placer = Tu3Placer(CountingVc3(), pointer)
    for _ in range(3):
        tug3 = placer.frame().reshape(9, 86)
        h1, h2 = pointer_word(pointer)
        assert tug3[0, 0] == h1 and tug3[1, 0] == h2 and not tug3[2:, 0].any()
        assert tug3[row, col] == 0
        assert tug3[2, 1] == (-pointer) % 765 % 251


@pytest.mark.parametrize("event, h3, after, j1", [("inc", 0, 163, (3, 17)), ("dec", 163, 164, (3, 15))])
def test_tu3_justification_bytes(event, h3, after, j1):
    placer = Tu3Placer(CountingVc3(), 100)
    placer.frame()
    placer.script(event)
    tug3 = placer.frame().reshape(9, 86)
    assert tug3[2, 0] == h3
    if event == "inc":
        assert tug3[2, 1] == 0 and tug3[2, 2] == after
    else:
        assert tug3[2, 1] == after
    assert tug3[j1] == 0


def _tu3_run(mapping, pointer, frames, script, ppm=20):
    source = E1Source(9, ppm)
    placer = Tu3Placer(Vc3Source(C3Builder(mapping, source)), pointer)
    receiver = Tu3Receiver(mapping)
    for number in range(frames):
        action = script.get(number)
        placer.ais = action == "ais"
        if action in ("inc", "dec"):
            placer.script(action)
        elif isinstance(action, tuple):
            placer.script(*action)
        elif action == "quiet":
            placer.script("ndf", 652)
        tug3 = placer.frame()
        if action == "bad":
            tug3[TU3_H1] &= 0x0F
        if action == "quiet":
            tug3[TU3_H1] = (tug3[TU3_H1] & 0x0F) | 0x60
        receiver.frame(tug3)
    return source, placer, receiver


def _clean_from(receiver, source, frame, search):
    result = match_stream(receiver.bits_since(frame), source, search)
    assert result is not None and result[1] >= 0
    return result


@pytest.mark.parametrize("name, pointer", [("E3", 764), ("DS3", 0), ("E3", 300)])
def test_tu3_adjustments_keep_every_bit(name, pointer):
    mapping = MAPPINGS[name]
    script = {8: "inc", 12: "dec", 16: "dec", 20: "inc", 24: "inc", 40: "dec"}
    source, placer, receiver = _tu3_run(mapping, pointer, 60, script)
    assert [(n, e) for n, e in enumerate(receiver.events) if e] == [(2, "new")] + sorted(script.items())
    assert placer.pointer == pointer and receiver.interp.offset == pointer
    assert receiver.monitor.b3_errors[0] is None and not any(receiver.monitor.b3_errors[1:])
    assert set(receiver.monitor.c2) == {0x04}
    result = _clean_from(receiver, source, 0, 8 * 6000)
    assert result[3] is None and result[2] > 50 * mapping.fixed_bits


def test_tu3_ndf_ais_and_lop():
    script = {20: ("ndf", 700)}
    script.update({n: "ais" for n in range(30, 34)})
    script.update({n: "bad" for n in range(44, 52)})

    # a new offset sent with a normal NDF, and not readable as an adjustment, is taken on its third frame
    script[60] = "quiet"
    source, placer, receiver = _tu3_run(DS3, 100, 80, script)
    events = [(n, e) for n, e in enumerate(receiver.events) if e]
    assert events == [(2, "new"), (20, "ndf"), (34, "ndf"), (54, "new"), (62, "new")]
    states = "".join(state[0] for state in receiver.states)
    assert states == "LL" + "N" * 30 + "AA" + "N" * 17 + "LLL" + "N" * 26
    assert receiver.interp.offset == 652

    # B3 restarts at every resync, so it fails only on AIS bytes taken before AIS was declared and on
    # the old offset until the new one is taken
    failed = [receiver.b3_frames[i] for i, e in enumerate(receiver.monitor.b3_errors) if e]
    assert 30 in failed and set(failed) <= {30, 31, 60, 61}

    # bits run in order between the breaks and to the end after the last one
    for start, stop in ((0, 20), (21, 30), (35, 51), (55, 60)):
        result = _clean_from(receiver, source, start, 90 * 6000)
        assert result[3] is not None and result[3] > (stop - start - 4) * DS3.fixed_bits
    result = _clean_from(receiver, source, 63, 90 * 6000)
    assert result[3] is None and result[2] > 14 * DS3.fixed_bits


class _ReiOnce(Vc3Source):
    def __init__(self, c3s, number, rei):
        super().__init__(c3s)
        self.rei_at = (number, rei)

    def next(self):
        self.rei = self.rei_at[1] if self.number == self.rei_at[0] else 0
        return super().next()


def test_tu3_b3_and_g1_of_a_cut_vc3():
    """The NDF in frame 20 cuts VC-3 20, whose B3 and G1 arrived in frame 19, and both are still counted."""
    vc3 = _ReiOnce(C3Builder(DS3, E1Source(9, 20)), 20, 5)
    vc3.errors = {19: [(300, 0x07)]}
    placer = Tu3Placer(vc3, 100)
    receiver = Tu3Receiver(DS3)
    for number in range(30):
        if number == 20:
            placer.script("ndf", 700)
        receiver.frame(placer.frame())
    checked = [(f, e) for f, e in zip(receiver.b3_frames, receiver.monitor.b3_errors) if e != 0]
    assert checked == [(2, None), (19, 3), (21, None)]
    assert [(f, r) for f, r in zip(receiver.g1_frames, receiver.monitor.rei) if r] == [(19, 5)]
    assert 20 not in receiver.arrivals and receiver.monitor.b3_total() == 3 and sum(receiver.monitor.rei) == 5


def test_tug3_columns():
    cover = np.concatenate([TUG3_VC4_INDEX.reshape(-1), np.arange(9) * VC4_COLS,
                            np.arange(9) * VC4_COLS + 1, np.arange(9) * VC4_COLS + 2])
    assert np.array_equal(np.sort(cover), np.arange(VC4_BYTES))
    for local in range(63):
        tug3 = local // 21
        columns = TUG3_VC4_INDEX[tug3].reshape(9, 86)
        assert set(TU12_VC4_INDEX[local]) <= set(columns[:, 2:].reshape(-1))


def _vc12_placers(positions, seed):
    placers = [None] * 63
    for local in positions:
        placers[local] = Tu12Placer(Vc12Source(E1Source(seed + local, 0)), (local * 11) % 140)
    return placers


def test_mixed_vc4_keeps_e1_bytes():
    positions = [local for local in range(63) if local // 21 != 1]
    plain = Vc4Source(_vc12_placers(positions, 100))
    tu3 = Tu3Placer(Vc3Source(C3Builder(E3, E1Source(5))), 200)
    twin = Tu3Placer(Vc3Source(C3Builder(E3, E1Source(5))), 200)
    mixed = MixedVc4Source(_vc12_placers(positions, 100), {1: tu3})
    for _ in range(8):
        a = plain.next()
        b = mixed.next()
        for local in positions:
            assert np.array_equal(a[TU12_VC4_INDEX[local]], b[TU12_VC4_INDEX[local]])
        assert np.array_equal(b[TUG3_VC4_INDEX[1]], twin.frame())
        assert not b[TUG3_VC4_INDEX[1]].reshape(9, 86)[3:, 0].any()


def test_stm1_with_one_tu3_and_two_tug2_groups():
    positions = [tpos(0, k, l, m) for k in (0, 2) for l in range(7) for m in range(3)]
    sources = {p: E1Source(1000 + p, (-50, 0, 50)[p % 3]) for p in positions}
    tributary = E1Source(77, -20)
    placer = Tu3Placer(Vc3Source(C3Builder(DS3, tributary)), 300)
    builder = Vc3StmBuilder(1, sources, {(0, 1): placer})
    receiver = Tu3Receiver(DS3)
    parser = Vc3StmParser(1, {(0, 1): receiver}, positions=positions)
    for number in range(40):
        if number == 12:
            builder.script_au(0, "inc")
        if number == 20:
            placer.script("dec")
        if number == 26:
            placer.script("inc")
            builder.script_au(0, "dec")
        parser.frame(builder.next_frame())
    assert not any(parser.b3_errors[0][1:]) and set(parser.c2[0]) == {0x02}
    assert [e for e in receiver.events if e] == ["new", "dec", "inc"]
    assert not any(receiver.monitor.b3_errors[1:]) and set(receiver.monitor.c2) == {0x04}
    result = match_stream(receiver.bits_since(0), tributary, 12 * 6000)
    assert result[3] is None and result[2] > 30 * DS3.fixed_bits
    for pos in positions:
        result = match_stream(parser.e1_bits(pos), sources[pos], 16384)
        assert result is not None and result[3] is None and result[2] >= 4 * 1024, (pos, result)
        assert not any(parser.tu[pos].bip_errors[1:])

    # no E1 can be placed in the TU-3's TUG-3
    with pytest.raises(AssertionError):
        Vc3StmBuilder(1, {tpos(0, 1, 0, 0): E1Source(1)}, {(0, 1): placer})


def test_tu3_resyncs_after_an_au4_ndf():
    tributary = E1Source(78, 20)
    placer = Tu3Placer(Vc3Source(C3Builder(E3, tributary)), 40)
    builder = Vc3StmBuilder(1, {}, {(0, 2): placer})
    receiver = Tu3Receiver(E3)
    parser = Vc3StmParser(1, {(0, 2): receiver})
    for number in range(30):
        if number == 10:
            builder.script_au(0, "ndf", 100)
        parser.frame(builder.next_frame())
    assert [r["pointers"][0]["event"] for r in parser.records][10] == "ndf"
    resync = receiver.monitor.b3_errors.index(None, 1)
    assert not any(receiver.monitor.b3_errors[1:resync]) and not any(receiver.monitor.b3_errors[resync + 1:])
    assert all(state == "NORM" for state in receiver.states[2:])
    result = match_stream(receiver.bits_since(receiver.arrivals[resync]), tributary, 30 * 6000)
    assert result[1] >= 0 and result[3] is None and result[2] > 12 * E3.fixed_bits


@pytest.mark.parametrize("name, n", [("E3", 1), ("DS3", 16)])
def test_time_base_accumulator(name, n):
    timebase = GroupTimeBase(name, n, origin=40)
    value, accumulator = 0, 0
    cycles = 3 * 2430 if n == 1 else 2430 * n
    for cycle in range(40, 40 + cycles):
        assert (timebase.value(cycle), timebase.accumulator(cycle)) == (value, accumulator)
        accumulator += timebase.step
        value = (value + accumulator // 405) % 65536
        accumulator %= 405
    assert timebase.value(40 + cycles) == cycles // (2430 * n) * TIME_PER_FRAME[name] % 65536

    # the 16-bit value wraps within the first frame at either rate
    wrap = timebase.first_cycle_at(65536)
    assert wrap < 40 + 2430 * n and timebase.value(wrap) < timebase.value(wrap - 1)
    assert timebase.first_cycle_at(timebase.time(1234)) == 1234
    assert timebase.first_cycle_at(timebase.time(1234) + Fraction(1, 405)) == 1235


def _offers(ingress, frames, n):
    cycles, data, stamps = [], [], []
    for number in range(frames):
        valid, bytes_, stamp = ingress.fill(number * 2430 * n, 2430 * n)
        at = np.nonzero(valid)[0]
        cycles.extend(at + number * 2430 * n)
        data.extend(bytes_[at])
        stamps.extend(stamp[at])
    return list(zip(cycles, stamps)), data


@pytest.mark.parametrize("name, ppm, n, group", [("E3", 20, 1, 0), ("DS3", -20, 1, 2), ("DS3", 20, 16, 47)])
def test_ingress_offers_keep_the_rule(name, ppm, n, group):
    timebase = GroupTimeBase(name, n)
    bus = GroupBus(n, slot_origin=7)
    source = E1Source(31, ppm)
    ingress = GroupIngress(source, timebase, bus, group, start_cycle=300, seed=4)
    frames = 6
    records, data = _offers(ingress, frames, n)
    start = ingress.lane.start
    assert ingress_faults(records, data, source, start, timebase, bus, group) == []
    # every byte whose last bit arrived at least a rotation before the end has been offered
    byte_time = 128 / (1 + ppm * 1e-6)
    expected = float(timebase.time(frames * 2430 * n - bus.rotation) - start) / byte_time
    assert expected - 1 <= len(records) <= expected + 22

    # each of these breaks the rule once
    late = [records[0], (records[1][0] + 2 * bus.rotation, records[1][1])] + records[2:40]
    assert [f[0] for f in ingress_faults(late, data, source, start, timebase, bus, group)] == [1, 2]
    early = [(records[0][0] - 2 * bus.rotation, records[0][1])] + records[1:40]
    assert [f[1] for f in ingress_faults(early, data, source, start, timebase, bus, group)] == [
        "offered before its last bit arrived"]
    stamped = records[:10] + [(records[10][0], records[10][1] + 1)] + records[11:40]
    assert [f[0] for f in ingress_faults(stamped, data, source, start, timebase, bus, group)] == [10]
    skipped = data[:5] + data[6:41]
    assert ingress_faults(records[:40], skipped, source, start, timebase, bus, group)[0][0] == 5
    away = [(records[3][0] + 21, records[3][1])]
    assert ingress_faults(records[:3] + away, data, source, start, timebase, bus, group)[0][1] == (
        "not a visit of the group")


def _ideal_egress(sink, egress, bits, rate, first_cycle, length, lead=3000):
    """Bytes of bits leave at the source's own clock, the first one lead sixteenths after first_cycle."""
    data = np.packbits(bits[:bits.size // 8 * 8])
    anchor = float(sink.timebase.time(first_cycle)) + lead
    stamps = np.floor(anchor + 8 * np.arange(data.size) * (16 / rate)).astype(np.int64)
    egress.run(data, stamps, first_cycle, length)
    sink.take(egress.records)
    return stamps


@pytest.mark.parametrize("name", ["E3", "DS3"])
@pytest.mark.parametrize("ppm", [-20, 0, 20])
def test_line_round_trip(name, ppm):
    mapping = MAPPINGS[name]
    frames = 160
    k = {"E3": 0, "DS3": 2}[name]
    timebase = GroupTimeBase(name, 1)
    bus = GroupBus(1)
    source = E1Source(40 + ppm, ppm)
    ingress = GroupIngress(source, timebase, bus, group=k, start_cycle=500, seed=ppm + 50)
    ingress.run(0, (frames + 4) * 2430)
    builder = C3Builder(mapping, source, feed=BusFeed(ingress))
    trace = f"CPD {name} {ppm:+d}"
    vc3 = Vc3Source(builder, j1_text=trace)
    line = Vc3StmBuilder(1, {}, {(0, k): Tu3Placer(vc3, ndf=True)})
    receiver = Tu3Receiver(mapping, expected_j1=trace_frame(trace))
    parser = Vc3StmParser(1, {(0, k): receiver})
    for _ in range(frames):
        parser.frame(line.next_frame())

    # the bus delivered every bit before the C-3 needed it
    assert min(builder.margins) > 0

    # the VC-4 is found a few frames in, and its TU-3 on the third equal pointer after that
    assert [(n, e) for n, e in enumerate(receiver.events) if e] == [(2, "new")]
    assert receiver.interp.offset == 595
    monitor = receiver.monitor
    assert monitor.b3_errors[0] is None and not any(monitor.b3_errors[1:])
    assert not (monitor.uneq or monitor.plm or monitor.rdi or monitor.tim)
    assert monitor.trace.accepted == trace_frame(trace)

    bits = receiver.bits_since(0)
    result = match_stream(bits, source, 4 * 8 * 6000)
    assert result is not None and result[1] >= 0 and result[3] is None
    assert result[2] >= (frames - 8) * mapping.fixed_bits

    # through the egress rule to the sink, every bit once and in order at the source's own clock
    sink = GroupSink(source, timebase, bus, k)
    egress = GroupEgress(timebase, bus, k)
    _ideal_egress(sink, egress, bits[result[0]:], float(source.rate), 3 * 2430, (frames - 3) * 2430)
    assert sink.rule_faults() == []
    delivered = sink.check(4 * 8 * 6000)
    assert delivered[1] == result[1] and delivered[3] is None
    assert delivered[2] >= (frames - 10) * mapping.fixed_bits
    ptp, step = sink.phase(delivered, 0)
    assert ptp <= 1 / 16 and step <= 1 / 16


def _byte_bits(mapping):
    """Mean data bits of each C-3 byte by row and column, a justification bit at its nominal share."""
    share = Fraction(1, 2) if mapping is E3 else Fraction(1, 3)
    kinds = mapping.kinds.reshape(9, 84, 8)
    return (kinds == "I").sum(axis=2) + share * (kinds == "S").sum(axis=2)


def _column_bits(mapping):
    return list(_byte_bits(mapping).sum(axis=0))


@pytest.mark.parametrize("name", ["E3", "DS3"])
def test_group_loop_credits_follow_the_c3_layout(name):
    mapping = MAPPINGS[name]
    rate = GROUP_RATES[name]
    nominal = NOMINAL_BITS[name]
    data = _column_bits(mapping)
    assert {j for j in range(84) if data[j] == 0} == rate.empty
    assert all(data[j] == 72 for j in range(84) if j not in rate.empty and j not in rate.columns)
    crossing = [0, 72] + [data[j] for j in rate.columns]

    # mean delay in VC-4 byte times, three for every byte and the row crossing for the crossing column
    byte_time = Fraction(mapping.kbit, 19440)
    assert byte_time == Fraction(nominal, 2430)
    tu3 = [round(4096 * byte_time * (3 + Fraction(15) * x / nominal)) for x in crossing]
    au4 = [round(4096 * byte_time * (3 + Fraction(9) * x / nominal)) for x in crossing]
    pair = [[round(4096 * byte_time * (3 + (Fraction(6) * a + 9 * b) / nominal)) for b in crossing]
            for a in crossing]
    assert [list(row) for row in rate.credit_pair] == pair
    assert list(rate.credit_tu) == tu3
    assert list(rate.credit_au) == au4
    assert rate.credit_au[0] == rate.credit_tu[0] == rate.box_mean

    # the crossing column under a pointer, and its class
    assert crossing_column(0) == 84 and crossing_column(84) == 0 and crossing_column(85 + 83) == 1
    for j, cls in [(rate.columns[0], 2), (rate.columns[1], 3), (min(rate.empty), 0)]:
        pointer = (84 - (j + 1)) % 85 + 85 * 4
        assert column_class(rate, pointer) == cls
        assert credit_class(rate, pointer, pointer + 1) == cls
        assert credit_class(rate, pointer + 1, pointer) == cls
    assert credit_class(rate, 84, 83) == 0
    assert column_class(rate, 84) == 0


def _script(events):
    """Schedule entry for one frame with the adjustments named (TU-3 "inc", "dec", AU-4 "au_inc", "au_dec")."""
    events = (events,) if isinstance(events, str) else events

    def action(chain):
        for event in events:
            if event.startswith("au_"):
                chain.script_au4(event[3:])
            else:
                chain.script_tu3(event)
    return action


def _line_delay(name, event, pointer, au4_pointer, at=3):
    """Mean delay in VC-4 byte times that the adjustments of one frame give the data bits of a whole VC-3 after
    them, from the model's own placers, signed as an increment moves them, and the set of byte moves."""
    mapping = MAPPINGS[name]

    def beats(schedule):
        chain = C3DropChain(name, E1Source(3, 0), pointer=pointer, au4_pointer=au4_pointer)
        chain.send(9, schedule)
        return chain.beats()

    cycles, index = beats({at: _script(event)})
    reference, reference_index = beats({})
    count = min(cycles.size, reference.size)
    assert np.array_equal(index[:count], reference_index[:count])

    first = np.nonzero((index == 0) & (cycles > (at + 2) * 2430))[0][0]
    window = slice(first, first + 765)
    bits = np.zeros((9, 85), dtype=object)
    bits[:, 1:] = _byte_bits(mapping)
    weight = bits.reshape(-1)[index[window]]
    delay = (cycles[window] - reference[window]).astype(object)
    assert sum(weight) == NOMINAL_BITS[name]
    mean = Fraction(sum(weight * delay)) / sum(weight)
    moves = set(np.unique(np.abs(cycles[window] - reference[window])).tolist())
    if not isinstance(event, str):
        return mean, moves
    assert (mean > 0) == event.endswith("inc")
    return abs(mean), moves


def _credit_units(name, delay):
    return round(4096 * delay * Fraction(NOMINAL_BITS[name], 2430))


def _phi_step(phi, at):
    """Signed change of the phase count at beat index at."""
    change = int(phi[at] - phi[at - 1]) & PHI_MASK
    return change - (1 << 20) if change >> 19 else change


def _loop_credit(name, event, pointer, au4_pointer, at=3, history=()):
    """Credit that the destuffer's phase count takes for one adjustment at frame at, in 1/4096 UI, signed as the
    phase moves. history lists earlier AU-4 adjustments as (frame, "inc" or "dec")."""
    chain = C3DropChain(name, E1Source(3, 0), pointer=pointer, au4_pointer=au4_pointer)
    schedule = {frame: (lambda c, kind=kind: c.script_au4(kind)) for frame, kind in history}
    if event.startswith("au_"):
        schedule[at] = lambda c: c.script_au4(event[3:])
    else:
        schedule[at] = lambda c: c.script_tu3(event)
    chain.send(at + 3, schedule)
    chain._destuff()
    phi = chain.fields[:, 0]
    frames = chain.beat_cycles // 2430
    steps = [_phi_step(phi, i) for i in np.nonzero(np.diff(phi))[0] + 1 if frames[i] >= at]
    assert len(steps) == 1, steps
    assert (steps[0] > 0) == event.endswith("inc")
    return abs(steps[0])


def _low_pointer(event, pointer, offsets):
    """The pointer that an increment leaves or a decrement reaches."""
    return pointer if event.endswith("inc") else (pointer - 1) % offsets


@pytest.mark.parametrize("name, event, pointer", [
    ("E3", "inc", 85 + 1), ("E3", "dec", 85 + 3), ("E3", "inc", 300), ("DS3", "dec", 85 + 27),
    ("DS3", "inc", 85 + 81), ("E3", "au_inc", 85 + 1), ("DS3", "au_inc", 85 + 81), ("E3", "au_dec", 300),
    ("E3", "inc", 763), ("DS3", "dec", 1), ("E3", "inc", 764), ("DS3", "dec", 0), ("E3", "au_dec", 85 + 1),
    ("DS3", "au_dec", 300), ("DS3", "au_inc", 764), ("E3", "au_dec", 0),
])
def test_group_loop_credits_are_the_mean_delay_on_the_line(name, event, pointer):
    """Each credit that the loop applies against the delay that the model's own placers give the VC-3 bytes."""
    delay, moves = _line_delay(name, event, pointer, ADD_AU4_PTR)
    assert moves <= ({3, 12} if event.startswith("au_") else {3, 18})
    assert _loop_credit(name, event, pointer, ADD_AU4_PTR) == _credit_units(name, delay)


def _exact_credit(name, event, pointer, au4_pointer):
    """Mean delay of the general rule, with the section overhead after TUG-3 column 85 - (P mod 87)."""
    data = [0] + _column_bits(MAPPINGS[name])
    nominal = NOMINAL_BITS[name]
    if not event.startswith("au_"):
        pointer = _low_pointer(event, pointer, 765)

    def bits(column):
        return data[(column - 1 - pointer) % 85] if 1 <= column <= 85 else 0

    if event.startswith("au_"):
        phase = _low_pointer(event, au4_pointer, 783) % 87
        return 3 + Fraction(9) * bits(85 - phase) / nominal
    phase = au4_pointer % 87
    crossing = 85 - phase if 1 <= phase <= 84 else 85
    return 3 + (Fraction(6) * bits(85) + Fraction(9) * bits(crossing)) / nominal


_OTHER_AU4 = [("E3", "inc", 85 + 1, 523), ("DS3", "dec", 300, 561), ("E3", "au_inc", 85 + 1, 523),
              ("DS3", "au_dec", 85 + 81, 520), ("DS3", "au_inc", 85 + 81, 782)]


@pytest.mark.parametrize("name, event, pointer, au4_pointer", _OTHER_AU4 + [
    ("E3", "au_dec", 40, 0), ("E3", "inc", 764, ADD_AU4_PTR), ("DS3", "au_dec", 300, ADD_AU4_PTR),
    ("E3", "dec", 0, 521), ("DS3", "inc", 85 + 81, 520),
])
def test_leak_credit_rule_at_any_au4_pointer(name, event, pointer, au4_pointer):
    """The general rule of the credits against the model's placers, with the carrying AU-4 at other pointers."""
    delay, moves = _line_delay(name, event, pointer, au4_pointer)
    assert delay == _exact_credit(name, event, pointer, au4_pointer)
    move = adjustment_move(name, pointer, au4_pointer, [event])
    assert move == (1 if event.endswith("inc") else -1) * delay * NOMINAL_BITS[name] / 2430
    assert moves <= ({3, 12} if event.startswith("au_") else {3, 9, 12, 18})
    if event.startswith("au_"):
        rate = GROUP_RATES[name]
        cls = au4_column_class(rate, pointer, _low_pointer(event, au4_pointer, 783))
        assert _credit_units(name, delay) == rate.credit_au[cls]


@pytest.mark.parametrize("name, event, pointer, au4_pointer", _OTHER_AU4 + [
    ("E3", "au_dec", 40, 0), ("DS3", "au_inc", 300, 696),
])
def test_group_loop_credits_at_other_au4_pointers(name, event, pointer, au4_pointer):
    """The loop's credit against the line delay at other AU-4 pointers, the destuffer starting cold."""
    delay, _ = _line_delay(name, event, pointer, au4_pointer)
    assert _loop_credit(name, event, pointer, au4_pointer) == _credit_units(name, delay)


@pytest.mark.parametrize("name, event, pointer, au4_pointer, history", [
    ("DS3", "au_dec", 85 + 81, 520, [(3, "dec"), (7, "dec")]),
    ("DS3", "au_inc", 85 + 81, 782, [(3, "dec"), (7, "dec"), (11, "dec")]),
    ("E3", "au_inc", 10, 518, [(3, "inc"), (7, "inc"), (11, "inc")]),
    ("E3", "au_dec", 10, 525, [(3, "dec"), (7, "dec"), (11, "dec")]),
    ("DS3", "inc", 85 + 81, 523, [(3, "dec"), (7, "dec"), (11, "dec")]),
])
def test_group_loop_credits_after_adjustments_through_the_row_boundary(name, event, pointer, au4_pointer, history):
    """Credits after AU-4 adjustments that took the phase through 85, 86 and 0, where the section overhead lies in
    the row-boundary gap."""
    step = {"inc": 1, "dec": -1}
    reached = au4_pointer + sum(step[kind] for _, kind in history)
    at = history[-1][0] + 4
    delay, _ = _line_delay(name, event, pointer, reached)
    assert _loop_credit(name, event, pointer, au4_pointer, at, history) == _credit_units(name, delay)


def _delivered(chain, source):
    """Sink of a drop chain's egress: bits once and in order, the egress rule kept, and the output phase."""
    sink = GroupSink(source, chain.timebase, chain.bus, chain.group)
    sink.take(chain.records)
    result = sink.check(1 << 20)
    assert result is not None and result[1] >= 0 and result[3] is None, result
    assert sink.rule_faults() == []
    cycles, residual = sink.residual(result)
    return sink, result, cycles, residual


@pytest.mark.parametrize("name, ppm", [("E3", 20), ("DS3", -20)])
def test_group_loop_holds_jitter_without_pointer_activity(name, ppm):
    source = E1Source(5, ppm)
    chain = C3DropChain(name, source, pointer=300)
    frames = 600
    chain.run(frames)
    assert chain.loop.nco.slips == 0 and chain.store_faults == 0
    sink, result, cycles, residual = _delivered(chain, source)
    assert result[2] >= (frames - 30) * MAPPINGS[name].fixed_bits

    # after settling, against a straight-line fit as the phase figures of the top-level tests take it
    late = cycles > 350 * 2430
    index = np.arange(late.sum())
    slope, offset = np.polyfit(index, residual[late], 1)
    detrended = residual[late] - (offset + slope * index)
    jitter = _window_ptp(cycles[late], detrended, 32 * 2430) / 16
    step = float(np.round(np.abs(np.diff(residual[late]))).max()) / 16
    drift = slope * NOMINAL_BITS[name] / 8 / 16
    print(f"{name} {ppm:+d} ppm: jitter {jitter:.3f} UI p-p over 32 frames, step {step:.4f} UI, "
          f"drift {drift:+.4f} UI per frame")
    assert jitter <= 0.25 and step <= 0.125


PATH_START_FRAMES = 256

# at f ppm an E3 departs from its nominal justification pattern only once in about 233 / f frames (90 frames
# at 2.6 ppm), so the acquisition sees little of its rate
NEAR_NOMINAL = [-3.2, -2.6, 2.6, 3.2]


def _judged_from_path_start(sink, result, cycles):
    start = cycles[0] + PATH_START_FRAMES * 2430
    judged = (cycles[-1] - start) / 2430
    assert judged >= 96, f"only {judged:.1f} frames judged"
    jitter, _ = sink.phase(result, start)
    return jitter, judged


@pytest.mark.parametrize("name", ["E3", "DS3"])
@pytest.mark.parametrize("ppm", [-20, -10, -5, -2, 0, 2, 5, 10, 20] + NEAR_NOMINAL)
@pytest.mark.parametrize("seed, pointer", [(5, 300), (7, 600), (5, 0)])
def test_group_loop_settles_within_256_frames_of_the_path_start(name, ppm, seed, pointer):
    source = E1Source(seed, ppm)
    chain = C3DropChain(name, source, pointer=pointer)
    chain.run(PATH_START_FRAMES + 100)
    assert chain.loop.nco.slips == 0 and chain.store_faults == 0
    sink, result, cycles, _ = _delivered(chain, source)

    # the path starts at reset, and the phase is taken against the source with no fitted line
    jitter, judged = _judged_from_path_start(sink, result, cycles)
    print(f"{name} {ppm:+} ppm: {jitter:.3f} UI p-p over every 32 frames from 256 frames after the data began "
          f"({judged:.1f} frames judged)")
    assert jitter <= 0.25


@pytest.mark.parametrize("name, pointer", [("E3", 300), ("DS3", 10)])
@pytest.mark.parametrize("ppm", [-20, -5, 0, 2, 5, 20] + NEAR_NOMINAL)
def test_group_loop_settles_after_a_path_start_in_traffic(name, pointer, ppm):
    """The path starts 8.71 frames after reset, with the mapper already running, as a drop set up on a live line."""
    source = E1Source(7, ppm)
    chain = C3DropChain(name, source, pointer=pointer)
    chain.run(9 + PATH_START_FRAMES + 100, start=int(8.71 * 2430))
    assert chain.loop.nco.slips == 0 and chain.store_faults == 0
    sink, result, cycles, _ = _delivered(chain, source)
    jitter, judged = _judged_from_path_start(sink, result, cycles)
    print(f"{name} {ppm:+} ppm: {jitter:.3f} UI p-p over every 32 frames from 256 frames after the data began "
          f"({judged:.1f} frames judged)")
    assert jitter <= 0.25


def _stamps_by_bit(chain, source):
    sink, result, cycles, residual = _delivered(chain, source)
    _, _, stamps = sink.arrays()
    first = result[0] // 8
    bits = result[1] + 8 * np.arange(stamps.size - first)
    return cycles, bits, np.unwrap(stamps[first:].astype(float), period=65536)


def _adjustment(name, event, pointer, frames=190, at=110, au4_pointer=ADD_AU4_PTR, group=0, moves=False):
    """Output phase of a drop chain with the adjustments event at frame at, against the same chain without
    them: largest step, frames to absorb, mean move from 70 frames after, and the chain. With moves, the cycles
    and moves of every common bit instead of the mean."""
    def run(schedule):
        source = E1Source(7, 0)
        chain = C3DropChain(name, source, pointer=pointer, cfg=DesyncConfig(leak_rate=0), au4_pointer=au4_pointer,
                            group=group)
        chain.run(frames, schedule)
        assert chain.loop.nco.slips == 0 and chain.store_faults == 0
        return chain, source

    chain, source = run({at: _script(event)})
    reference, _ = run({})
    cycles, bits, stamps = _stamps_by_bit(chain, source)
    _, reference_bits, reference_stamps = _stamps_by_bit(reference, source)
    common = np.intersect1d(bits, reference_bits)
    moved = (stamps[np.searchsorted(bits, common)] - reference_stamps[np.searchsorted(reference_bits, common)]) / 16
    cycles = cycles[np.searchsorted(bits, common)]

    accs = np.array(chain.accs)
    pending = accs[(accs[:, 0] > at * 2430) & (np.abs(accs[:, 1]) >= 256), 0]
    absorbed = pending.max() / 2430 - at if pending.size else 0.0
    after = cycles > at * 2430
    step = float(np.round(16 * np.abs(np.diff(moved[after]))).max()) / 16
    assert not np.any(moved[~after])
    if moves:
        return step, absorbed, (cycles, moved), chain
    return step, absorbed, moved[cycles > (at + 70) * 2430].mean(), chain


@pytest.mark.parametrize("name, event, pointer, cls", [
    ("E3", "inc", 85 + 1, 3), ("E3", "dec", 85 + 3, 2), ("DS3", "inc", 85 + 81, 2), ("DS3", "dec", 85 + 27, 3),
    ("E3", "au_inc", 300, 0), ("DS3", "au_dec", 300, 0), ("E3", "au_inc", 85 + 1, 3),
])
def test_group_loop_absorbs_one_adjustment(name, event, pointer, cls):
    rate = GROUP_RATES[name]
    step, absorbed, shift, chain = _adjustment(name, event, pointer)
    if event.startswith("au_"):
        direction = 1 if event == "au_inc" else -1
        assert au4_column_class(rate, pointer, _low_pointer(event, ADD_AU4_PTR, 783)) == cls
        assert au4_credit(rate, direction, pointer, ADD_AU4_PTR % 87) == rate.credit_au[cls]
        credit = rate.credit_au[cls] / 4096
    else:
        after = pointer + (1 if event == "inc" else -1)
        assert credit_class(rate, pointer, after) == cls
        assert tu3_credit(rate, pointer, after, ADD_AU4_PTR % 87) == rate.credit_tu[cls]
        credit = rate.credit_tu[cls] / 4096
    print(f"{name} {event} at pointer {pointer}: largest step {step:.4f} UI, absorbed in {absorbed:.1f} frames, "
          f"moved {shift:+.2f} UI against a credit of {credit:.2f} UI")
    assert step <= 0.125
    assert 0 < absorbed <= 64

    # an increment delays the data bits, and the leak hands the whole credit to the output
    assert abs(abs(shift) - credit) < 0.5
    assert (shift > 0) == event.endswith("inc")


@pytest.mark.parametrize("name, event, pointer, au4_pointer, group", [
    ("E3", "inc", 85 + 1, 523, 0), ("DS3", "dec", 300, 561, 1), ("DS3", "au_dec", 85 + 81, 519, 2),
    ("DS3", "au_inc", 300, ADD_AU4_PTR, 0), ("DS3", ("dec", "au_inc"), 400, ADD_AU4_PTR, 1),
    ("E3", ("inc", "au_dec"), 85 + 1, 523, 2),
])
def test_group_loop_absorbs_adjustments_at_any_au4_pointer(name, event, pointer, au4_pointer, group):
    """The output ends at the exact mean delay of the data bits, whatever the AU-4 pointer and the phase at which
    the group's passes sample the store, within the part of a leak quantum that the leak leaves behind."""
    at = 110
    step, absorbed, (cycles, moved), _ = _adjustment(name, event, pointer, 260, at, au4_pointer, group, True)
    delay, _ = _line_delay(name, (event,) if isinstance(event, str) else event, pointer, au4_pointer)
    exact = float(delay) * NOMINAL_BITS[name] / 2430
    late = moved[cycles >= (at + 64) * 2430] - exact
    print(f"{name} {event} at pointers {pointer} and {au4_pointer}, group {group}: largest step {step:.4f} UI, "
          f"absorbed in {absorbed:.1f} frames, {late.mean():+.3f} UI from the exact {exact:+.3f} UI on average and "
          f"at most {np.abs(late).max():.3f} UI from 64 frames after")
    assert step <= 0.125 and absorbed <= 64
    assert abs(late.mean()) <= 1 / 16 + 1 / 64 and np.abs(late).max() <= 0.125


def _sampled_offset(name, pointer, au4_pointer, group, boxcar):
    """Mean over the 270 pass phases of 7 frames of the fill term that the loop samples, less the mean over
    every cycle, in UI."""
    chain = C3DropChain(name, E1Source(3, 0), pointer=pointer, au4_pointer=au4_pointer, group=group)
    chain.send(12)
    chain._destuff()
    start = 3 * 2430
    slope = Fraction(16 * NOMINAL_BITS[name], 2430)
    cycles = np.arange(start, start + 7 * 2430)
    last = np.searchsorted(chain.beat_cycles, cycles - 2, side="right") - 1
    every = np.mean(16 * chain.written[last] - float(slope) * cycles)
    first = chain.bus.pass_start(group, start + chain.LATENCY)
    sampled = []
    for presented in range(first - chain.LATENCY, first - chain.LATENCY + 270 * 63, 63):
        pub, _ = chain._published(presented)
        index = np.searchsorted(chain.beat_cycles, presented - 2, side="right") - 1
        value = 16 * chain.written[index] - float(slope) * presented
        if boxcar:
            delay = pub.age - 2
            value -= box(pub.last * ((delay < 3) + (delay < 6)) + pub.prev * (delay < 3)) / 256
        sampled.append(value)
    return (np.mean(sampled) - every) / 16


@pytest.mark.parametrize("name", ["E3", "DS3"])
def test_boxcar_removes_the_sampling_bias(name):
    """A pass samples the store at one phase of the lattice of the TUG-3's bytes. Without the boxcar the mean
    sampled fill depends on the pointers and on the group, with it only a constant remains."""
    configs = [(300, ADD_AU4_PTR, 0), (301, ADD_AU4_PTR, 1), (85 + 1, 523, 0), (400, 600, 1), (10, 10, 2)]
    plain = [_sampled_offset(name, *config, False) for config in configs]
    boxed = [_sampled_offset(name, *config, True) for config in configs]
    print(f"{name}: sampled minus mean fill {min(plain):.4f} to {max(plain):.4f} UI without the boxcar, "
          f"{min(boxed):.4f} to {max(boxed):.4f} UI with it")
    assert max(plain) - min(plain) > 0.1
    assert max(boxed) - min(boxed) < 1 / 256


@pytest.mark.parametrize("start, kind", [(519, "inc"), (524, "dec"), (520, "inc"), (1, "dec"), (782, "inc")])
def test_destuffer_follows_the_au4_phase_of_the_beats(start, kind):
    """The beats carry the AU-4 pointer phase of their bytes. The destuffer credits each step of it between two
    beats as an AU-4 adjustment, through the phases 85, 86 and 0 as anywhere else, and from a cold start."""
    rate = GROUP_RATES["E3"]
    chain = C3DropChain("E3", E1Source(3, 0), pointer=10, au4_pointer=start)
    frames = (3, 7, 11, 15)
    chain.send(22, {frame: (lambda c: c.script_au4(kind)) for frame in frames})
    chain._destuff()
    step = 1 if kind == "inc" else -1
    phases = chain.au_phases
    changes = np.nonzero(np.diff(phases))[0] + 1
    assert phases[0] == start % 87 and len(changes) == len(frames)
    assert all((phases[i] - phases[i - 1]) % 87 == step % 87 for i in changes)

    # every step moves the phase count by the exact credit at the phase before it, and nothing else does
    phi = chain.fields[:, 0]
    moved = np.nonzero(np.diff(phi))[0] + 1
    assert np.array_equal(moved, changes)
    for number, i in enumerate(changes):
        au4_pointer = start + number * step
        delay, _ = _line_delay("E3", "au_" + kind, 10, au4_pointer)
        assert _phi_step(phi, i) == step * au4_credit(rate, step, 10, au4_pointer % 87) == step * _credit_units(
            "E3", delay)
    assert chain.credits.phase == (start + len(frames) * step) % 87


def test_group_loop_keeps_the_lower_bound_of_the_egress_rule():
    source = E1Source(7, 0)
    chain = C3DropChain("E3", source, pointer=300, cfg=DesyncConfig(leak_rate=0))
    chain.run(190, {110: lambda c: c.script_au4("dec")})
    _delivered(chain, source)
    assert chain.loop.nco.deferred >= 1


def test_group_loop_defers_a_leak_step_without_room():
    loop = GroupLoop(DesyncConfig(leak_rate=0))
    s = loop.nco
    s.run, s.mode, s.ais, s.I, s.acc = 1, 1, 0, 100, 600
    t = 1000
    s.T = (t + 4096) << 24

    def rotation(loop, t, leak_bit):
        pub = C3Published(W=8 * (loop.nco.I + 56), since=127)
        return loop.rotation(1, t, (0, 0), 0, 0, (pub, pub), (0, 0), 0, leak_bit, lambda lane, i: i & 0xFF)

    # the next byte exactly 4,096 ahead leaves no room
    assert rotation(loop, t, 0) == [] and s.room == 0

    # the step back is deferred and the leak bit kept, and the first byte sits on the lower bound
    t += 1782
    twin = copy.deepcopy(loop)
    issued = rotation(loop, t, 1)
    assert issued == rotation(twin, t, 0)
    assert s.acc == 600 and s.lbit == 0 and s.deferred == 1
    assert (issued[0][0] - t) % 65536 == 4096 - 1782
    room = s.room

    # with room the next pass takes the step, one sixteenth back on every byte
    twin = copy.deepcopy(loop)
    issued = rotation(loop, t + 1782, 1)
    same = rotation(twin, t + 1782, 0)
    assert room == 1 and (same[0][0] - t) % 65536 > 4096
    assert s.acc == 600 - 256 and s.lbit == 1 and twin.nco.acc == 600
    count = min(len(issued), len(same))
    assert count >= 13 and all((b[0] - a[0]) % 65536 == 1 for a, b in zip(issued[:count], same[:count]))

    # a step forward never waits
    s.acc, s.room = -600, 0
    rotation(loop, t + 2 * 1782, 0)
    assert s.acc == -600 + 256 and s.lbit == 0 and s.deferred == 1


def test_group_loop_takes_a_restarted_store_as_a_defect():
    """A store that the destuffer restarted since the last re-centre, or whose entry is two frames old, sends
    all-ones and counts no slip once its fill is out of range, and until then sends the bytes it holds."""
    for since, entry_frame, avail in ((10, 100, 17), (127, 98, 100), (0, 100, 120)):
        loop = GroupLoop(DesyncConfig(leak_rate=0))
        s = loop.nco
        s.run, s.mode, s.ais, s.I, s.pos, s.T = 1, 1, 0, 100, 0, (1000 + 2378) << 24
        pub = C3Published(W=8 * (100 + avail), since=since, frame=entry_frame, phi=5000)
        issued = loop.rotation(1, 1000, (0, 0), 0, 0, (pub, pub), (0, 0), 0, 0, lambda lane, i: 0, 100)
        assert s.ais == 1 and s.slips == 0 and s.I == 100 + avail and s.acc == 0 and s.seen == 5000
        assert issued and all(byte == 0xFF for _, byte in issued)

    # in range it goes on with data
    for since, entry_frame in ((10, 100), (127, 98)):
        loop = GroupLoop(DesyncConfig(leak_rate=0))
        s = loop.nco
        s.run, s.mode, s.ais, s.I, s.pos, s.T = 1, 1, 0, 100, 0, (1000 + 2378) << 24
        pub = C3Published(W=8 * 156, since=since, frame=entry_frame, phi=0)
        issued = loop.rotation(1, 1000, (0, 0), 0, 0, (pub, pub), (0, 0), 0, 0, lambda lane, i: 0x5A, 100)
        assert s.ais == 0 and s.slips == 0 and s.I == 100 + len(issued)
        assert issued and all(byte == 0x5A for _, byte in issued)

    # a running store out of range still slips
    loop = GroupLoop(DesyncConfig(leak_rate=0))
    s = loop.nco
    s.run, s.mode, s.ais, s.I, s.pos, s.T = 1, 1, 0, 100, 0, (1000 + 2378) << 24
    pub = C3Published(W=8 * 117, since=127, frame=100)
    loop.rotation(1, 1000, (0, 0), 0, 0, (pub, pub), (0, 0), 0, 0, lambda lane, i: 0, 100)
    assert s.slips == 1


def test_group_loop_starts_with_all_ones_at_the_nominal_rate():
    source = E1Source(8, 20)
    chain = C3DropChain("DS3", source)
    chain.run(30)
    cycles, data, stamps = (np.array(column) for column in zip(*chain.records))
    ones = np.nonzero(data != 0xFF)[0][0]
    assert ones >= 8 and np.all(np.diff(stamps[:ones]) % 65536 == 128)

    # the first data byte follows the all-ones, and none is skipped after it
    sink, result, _, _ = _delivered(chain, source)
    assert result[0] == 8 * ones and result[3] is None


def test_sink_finds_every_fault():
    timebase = GroupTimeBase("E3", 1)
    bus = GroupBus(1)
    source = E1Source(12, 0)
    bits = source.bits(0, 8 * 3000)

    def sink_of(records):
        sink = GroupSink(source, timebase, bus, 1)
        sink.take(records)
        return sink

    egress = GroupEgress(timebase, bus, 1)
    clean = sink_of([])
    stamps = _ideal_egress(clean, egress, bits, 1.0, 0, 30 * 2430)
    records = egress.records
    assert len(records) == 3000 and clean.rule_faults() == []
    assert clean.check(1 << 16) == (0, 0, 8 * 3000, None)
    assert clean.phase(clean.check(1 << 16), 0) == (0.0, 0.0)

    # a lost byte, a repeated byte, a byte at another group's visit, and a pass that runs ahead of the lead
    lost = sink_of(records[:100] + records[101:])
    assert 8 * 100 <= lost.check(1 << 16)[3] < 8 * 101
    repeated = sink_of(records[:100] + [(records[100][0] + 1,) + records[99][1:]] + records[101:])
    assert repeated.check(1 << 16)[3] is not None
    assert (100, "stamp not after the previous one") in repeated.rule_faults()
    moved = sink_of(records[:50] + [(records[50][0] + 21,) + records[50][1:]] + records[51:60])
    assert (50, "not a visit of the group") in moved.rule_faults()
    early = sink_of([(records[0][0], records[0][1], (records[0][2] + 1800) % 65536)])
    assert early.rule_faults() == [(0, "stamp not within the lead of the pass's first visit")]
    late = sink_of([(records[0][0], records[0][1], (records[0][2] - 1500) % 65536)])
    assert late.rule_faults() == [(0, "issued a pass late")]

    # the lower bound 4,096 - R is kept exactly
    head = bus.pass_start(1, records[0][0] - 62)
    advance = int(timebase.value(head) - timebase.value(head - 63)) % 65536
    bound = (int(timebase.value(head)) + 4096 - advance) % 65536
    assert sink_of([(records[0][0], records[0][1], bound)]).rule_faults() == []
    below = sink_of([(records[0][0], records[0][1], (bound - 1) % 65536)])
    assert below.rule_faults() == [(0, "issued a pass late")]
    twice = sink_of(records[:10] + [(records[9][0],) + records[10][1:]] + records[11:20])
    assert twice.rule_faults() == [(10, "two bytes at one visit")]

    # a phase step of two sixteenths, and a slow wander of 0.5 UI over about 30 frames
    stepped = sink_of(records[:1000] + [r[:2] + ((r[2] + 2) % 65536,) for r in records[1000:]])
    result = stepped.check(1 << 16)
    assert stepped.phase(result, 0) == (0.125, 0.125)
    wander = [r[:2] + ((r[2] + round(8 * i / 3000)) % 65536,) for i, r in enumerate(records)]
    wandered = sink_of(wander)
    ptp, step = wandered.phase(wandered.check(1 << 16), 0, window_frames=4)
    assert 0.0625 <= ptp < 0.5 and step == 0.0625
    assert wandered.phase(wandered.check(1 << 16), 0, window_frames=64)[0] == 0.5


def test_line_with_an_e3_a_ds3_and_21_e1s():
    positions = [tpos(0, 2, l, m) for l in range(7) for m in range(3)]
    sources = {p: E1Source(2000 + p, (-50, 0, 50)[p % 3]) for p in positions}
    e3 = E1Source(81, 20)
    ds3 = E1Source(82, -20)
    tu3s = {
        (0, 0): Tu3Placer(Vc3Source(C3Builder(E3, e3), j1_text="CPD E3 T0"), 700, ndf=True),
        (0, 1): Tu3Placer(Vc3Source(C3Builder(DS3, ds3), j1_text="CPD DS3 T1", long_trace=True), 10, ndf=True),
    }
    builder = Vc3StmBuilder(1, sources, tu3s, npi=True)
    receivers = {(0, 0): Tu3Receiver(E3, expected_j1=trace_frame("CPD E3 T0")),
                 (0, 1): Tu3Receiver(DS3, expected_j1=trace_frame64("CPD DS3 T1"))}
    parser = Vc3StmParser(1, receivers, positions=positions)
    for _ in range(72):
        parser.frame(builder.next_frame())

    assert set(parser.c2[0]) == {0x02} and not any(parser.b3_errors[0][1:])
    for (_, k), source, mapping in [((0, 0), e3, E3), ((0, 1), ds3, DS3)]:
        receiver = receivers[(0, k)]
        assert receiver.interp.state == "NORM" and not any(receiver.defects().values())
        assert not any(receiver.monitor.b3_errors[1:])
        result = match_stream(receiver.bits_since(0), source, 12 * 6000)
        assert result[1] >= 0 and result[3] is None and result[2] > 50 * mapping.fixed_bits
    assert receivers[(0, 0)].monitor.trace.accepted == trace_frame("CPD E3 T0")
    for pos in positions:
        result = match_stream(parser.e1_bits(pos), sources[pos], 16384)
        assert result is not None and result[3] is None and result[2] >= 12 * 1024, (pos, result)
        assert not any(parser.tu[pos].bip_errors[1:])

    # the null pointer indication of the TUG-2 structured TUG-3, read as a TU-3, is never a pointer
    vc4 = builder.vc4s[0].next()
    tug3 = vc4[TUG3_VC4_INDEX[2]]
    assert (tug3[TU3_H1], tug3[TU3_H2]) == (0x9B, 0xE0)
    stray = Tu3Receiver(E3)
    for _ in range(12):
        stray.frame(builder.vc4s[0].next()[TUG3_VC4_INDEX[2]])
    assert set(stray.states) == {"LOP"} and stray.defects()["lop"]


def test_trace_monitor():
    expected = trace_frame("CPD E3 TRACE")
    other = trace_frame("CPD E3 OTHER")
    monitor = TraceMonitor(expected)

    # bytes before the first marker are not judged, then three good periods are accepted
    for byte in expected[5:]:
        monitor.byte(byte)
    assert monitor.periods == [] and monitor.accepted is None
    for _ in range(3):
        for byte in expected:
            monitor.byte(byte)
    assert monitor.accepted == expected and not monitor.tim

    # TIM after three periods with a mismatch, a period cut short by a marker counts as one
    levels = []
    for period in [other, other, expected[:9]]:
        for byte in period:
            monitor.byte(byte)
        levels.append(monitor.tim)
    monitor.byte(expected[0])
    assert levels == [False, False, False] and monitor.periods[-1] == (expected[:9], True)
    for byte in expected[1:]:
        monitor.byte(byte)
    assert monitor.tim and monitor.accepted == expected
    for byte in expected:
        monitor.byte(byte)
    assert monitor.tim
    for byte in expected:
        monitor.byte(byte)
    assert not monitor.tim

    # a trace with a bad CRC-7 is still accepted, and TIM is shown only while enabled
    spoiled = bytes([expected[0] ^ 1]) + expected[1:]
    for _ in range(3):
        for byte in spoiled:
            monitor.byte(byte)
    assert monitor.accepted == spoiled
    monitor.tim_en = False
    for _ in range(3):
        for byte in other:
            monitor.byte(byte)
    assert monitor.level and not monitor.tim

    # 64-byte traces end at CR LF
    long = trace_frame64("CPD DS3 LONG")
    monitor = TraceMonitor(long)
    for byte in (long[40:] + long * 3):
        monitor.byte(byte)
    assert monitor.accepted == long and [mismatch for _, mismatch in monitor.periods] == [False] * 3
    assert monitor.periods[0][0] == long


def test_unequipped_and_signal_labels():
    source = Vc3Source(C3Builder(E3, E1Source(6)))
    source.equipped = False
    vc3s = [source.next() for _ in range(6)]
    assert all(not vc3.any() for vc3 in vc3s)
    assert source.c3s.number == 0
    source.equipped = True
    first = source.next()
    assert first[85] == 0 and first[2 * 85] == C2_ASYNC_C3

    monitor = Vc3Monitor()
    for vc3 in vc3s[:5]:
        monitor.vc3(vc3)
    assert monitor.uneq and not monitor.plm

    # PLM on a foreign label, but never on the equipped label 0x01 or with 0x01 expected
    for label, expected, plm in [(0x02, C2_ASYNC_C3, True), (0x01, C2_ASYNC_C3, False), (0x02, 0x01, False)]:
        monitor = Vc3Monitor(expected_c2=expected)
        source = Vc3Source(C3Builder(DS3, E1Source(7)), c2=label)
        for _ in range(5):
            monitor.vc3(source.next())
        assert monitor.plm == plm and not monitor.uneq


def test_tu3_defects_and_fast_acquisition():
    source = Vc3Source(C3Builder(E3, E1Source(9)))
    placer = Tu3Placer(source, 200)
    receiver = Tu3Receiver(E3)
    for _ in range(10):
        receiver.frame(placer.frame())
    source.c2 = 0x00
    for _ in range(6):
        receiver.frame(placer.frame())
    assert receiver.defects()["uneq"]

    # AIS hides the path defects but keeps the accepted label
    placer.ais = True
    for _ in range(3):
        receiver.frame(placer.frame())
    assert receiver.defects() == {"ais": True, "lop": False, "uneq": False, "plm": False, "tim": False, "rdi": False}
    assert receiver.monitor.uneq
    placer.ais = False
    receiver.frame(placer.frame())
    assert receiver.interp.state == "NORM" and receiver.events[-1] == "ndf" and receiver.defects()["uneq"]

    # armed, the next valid word is taken at once whatever the state, and shown as AIS until then
    moved = Tu3Placer(Vc3Source(C3Builder(E3, E1Source(10))), 400)
    receiver.interp.arm()
    assert receiver.defects()["ais"]
    receiver.frame(moved.frame())
    assert receiver.interp.offset == 400 and receiver.events[-1] == "acq" and not receiver.interp.armed

    # only a word with an enabled NDF is an NDF event
    receiver.interp.arm()
    again = Tu3Placer(Vc3Source(C3Builder(E3, E1Source(11))), 500, ndf=True)
    receiver.frame(again.frame())
    assert receiver.interp.offset == 500 and receiver.events[-1] == "ndf" and not receiver.interp.armed

    # and a word that is neither disarms, leaving the states as they were
    interp = Tu3Interpreter()
    interp.arm()
    assert interp.frame(*pointer_word(900)) is None and not interp.armed and interp.state == "LOP"


def test_b3_blocks():
    counts = [0] * 384
    counts[10] = 3
    counts[200:210] = [30] * 10
    counts[300] = 1
    assert b3_blocks(counts, exc_thr=200, deg_thr=2) == [(False, True), (True, True), (False, False)]
    assert b3_blocks(counts, exc_thr=0, deg_thr=0) == [(False, False)] * 3
    assert b3_blocks(counts[:200], exc_thr=1, deg_thr=1) == [(True, True)]


def test_add_side_tu3_bytes():
    # the fixed pointer 595 with NDF in the first frame, an unequipped VC-3 zero but for its B3
    source = Vc3Source(C3Builder(DS3, E1Source(13)), j1_text="CPD ADD")
    source.equipped = False
    placer = Tu3Placer(source, ndf=True)
    frames = [placer.frame().reshape(9, 86) for _ in range(4)]
    assert [(int(f[0, 0]), int(f[1, 0]), int(f[2, 0])) for f in frames] == [(0x9A, 0x53, 0)] + [(0x6A, 0x53, 0)] * 3
    assert all(not f[3:, 0].any() and not f[:, 1:].any() for f in frames)

    source.equipped = True
    vc3s = [placer.frame().reshape(9, 86)[:, 1:] for _ in range(18)][2:]
    assert all(v[1, 0] == np.bitwise_xor.reduce(u.reshape(-1)) for u, v in zip(vc3s, vc3s[1:]))
    assert [int(v[2, 0]) for v in vc3s] == [C2_ASYNC_C3] * 16
    j1 = bytes(int(v[0, 0]) for v in vc3s)
    assert j1 in trace_frame("CPD ADD") * 2
