import numpy as np
import pytest

import top_cases_vc3
import top_sim
import vc3_sim
from model import E1Source, TtbModel, match_stream
from model.sdh import trace_frame
from model.vc3 import DS3, E3, C3Builder, Tu3Placer, Vc3Source, Vc3StmBuilder, Vc3StmParser
from model.vc3_bus import GroupBus, GroupEgress, GroupTimeBase, ingress_faults

CASES = [("add_path", 80), ("drop_path", 130), ("loop", 120)]
OFFSETS = {-20: 4, 0: 5, 20: 6}


def test_group_time_bases():
    top_sim.run("group_time_bases", n=1, seed=3, frames=12, module="top_cases_vc3")


# CI runs each path at one offset, and every offset once, and make test-release runs the other six
IN_CI = {("add_path", -20), ("drop_path", 20), ("loop", 0)}


@pytest.mark.parametrize("case, frames, ppm", [
    pytest.param(case, frames, ppm, marks=() if (case, ppm) in IN_CI else pytest.mark.release)
    for case, frames in CASES for ppm in OFFSETS])
def test_small(case, frames, ppm):
    top_sim.run(case, n=1, seed=OFFSETS[ppm], frames=frames, plusargs=[f"+vc3_ppm={ppm}"], module="top_cases_vc3")


@pytest.mark.release
def test_large_loop():
    top_sim.run("loop_large", n=16, seed=9, frames=60, module="top_cases_vc3")


# the driver and sink of top_cases_vc3 against the model alone, without the block

FRAME = 2430


class _Capture:
    """Stands in for the harness: n, e1s and captured egress frames."""

    def __init__(self, records, frames, slot_origin=0):
        self.n = 1
        self.e1s = 63
        self.tx_frames = []
        for number in range(frames):
            base = number * FRAME
            cycles = base + np.arange(FRAME)
            frame = {"base": base, "slot": (cycles - slot_origin) % 63, "valid": np.zeros(FRAME, bool),
                     "data": np.zeros(FRAME, np.uint8), "stamp": np.zeros(FRAME, np.int64)}
            for cycle, data, stamp in records:
                if base <= cycle < base + FRAME:
                    frame["valid"][cycle - base] = True
                    frame["data"][cycle - base] = data
                    frame["stamp"][cycle - base] = stamp
            self.tx_frames.append(frame)


def test_time_base_fit_finds_the_origin():
    for origin in (0, 5, 123457):
        bases = {name: GroupTimeBase(name, 1, origin) for name in ("E3", "DS3")}
        seen = [(c, bases["E3"].value_of(c), bases["DS3"].value_of(c)) for c in range(origin + 300000, origin + 300064)]
        times = vc3_sim.GroupTimes(1)
        times.fit(seen)
        assert times.origin == origin
    seen[10] = (seen[10][0], seen[10][1] + 1, seen[10][2])
    with pytest.raises(AssertionError):
        vc3_sim.GroupTimes(1).fit(seen)


def test_mixed_ingress_keeps_the_group_rule():
    times = vc3_sim.GroupTimes(1)
    times.origin = 40
    times.bases = {name: GroupTimeBase(name, 1, 40) for name in ("E3", "DS3")}
    ttb = TtbModel(1)
    ttb.observe(0, 0)
    e1s = {e: E1Source(e, 0) for e in range(42, 63)}
    sources = {0: E1Source(1, 20), 1: E1Source(2, -20)}
    ingress = vc3_sim.MixedIngress(1, ttb, e1s, {0: ("E3", sources[0]), 1: ("DS3", sources[1])}, times, 1000, seed=3)
    slots, valid, data, stamps = [], [], [], []
    for first in range(1000, 1000 + 8 * FRAME, FRAME):
        s, v, d, t = ingress.fill(first, FRAME)
        slots.append(s.copy())
        valid.append(v.copy())
        data.append(d.copy())
        stamps.append(t.copy())
    slots, valid, data, stamps = (np.concatenate(x) for x in (slots, valid, data, stamps))
    cycles = 1000 + np.arange(slots.size)
    bus = GroupBus(1)
    for g, name in ((0, "E3"), (1, "DS3")):
        hit = np.flatnonzero(valid.astype(bool) & (slots // 21 == g))
        records = [(int(cycles[i]), int(stamps[i])) for i in hit]
        assert len(records) > 8 * (110 if g == 0 else 140)
        lane = ingress.groups[g].lane
        faults = ingress_faults(records, [int(data[i]) for i in hit], sources[g], lane.start, times[name], bus, g)
        assert faults == []
    assert valid[slots // 21 == 2].sum() > 8 * 21 * 30


def test_add_checks_pass_the_model_tu3_and_catch_faults():
    trace = trace_frame("CPD E3 G0")
    source = E1Source(7, 20)

    # the add side as specified, each whole VC-3 in its own frame behind the pointer 595
    def add_side(phase=0):
        vc3 = Vc3Source(C3Builder(E3, source), j1_text="CPD E3 G0")
        vc3.number = phase
        frames = [np.zeros((9, 86), np.uint8) for _ in range(3)]
        for number in range(30):
            tug3 = np.zeros((9, 86), np.uint8)
            tug3[:3, 0] = (0x9A if number == 0 else 0x6A, 0x53, 0x00)
            tug3[:, 1:] = vc3.next().reshape(9, 85)
            frames.append(tug3)
        return [f.reshape(-1) for f in frames]

    def receiver(fault=None, phase=0):
        r = vc3_sim.RecordingReceiver(E3, expected_j1=trace)
        for number, tug3 in enumerate(add_side(phase)):
            tug3 = tug3.copy()
            if fault is not None and number == 12:
                tug3[fault] ^= 0x01
            r.frame(tug3)
        return r

    good = receiver()
    assert vc3_sim.check_add_tu3(good, "model", trace, g1=[0] * 33) == 3
    vc3_sim.check_in_order(good.parser.bits(), source, "model", 25 * E3.fixed_bits, 40 * 4400)

    # the model's first C-3 already carries data
    vc3_sim.check_c3_plan(good, 3, E3, "model", appears=False)
    for row, col, mask in ((0, 2, 0x10), (2, 2 + 80, 0x01), (0, 2 + 38, 0x02)):
        bad = receiver()
        bad.tug3s[9][row, col] ^= mask
        with pytest.raises(AssertionError):
            vc3_sim.check_c3_plan(bad, 3, E3, "model", appears=False)
    for fault in (2 * 86, 5 * 86, 1 * 86 + 1, 3 * 86 + 1, 6 * 86 + 1, 0, 7 * 86 + 40):
        with pytest.raises(AssertionError):
            vc3_sim.check_add_tu3(receiver(fault), "model", trace, g1=[0] * 33)

    # a J1 out of turn, with the next B3 kept right, and a run that starts on a repeated trace byte
    bad = receiver()
    bad.tug3s[9][0, 1] ^= 0x01
    bad.tug3s[10][1, 1] ^= 0x01
    with pytest.raises(AssertionError):
        vc3_sim.check_add_tu3(bad, "model", trace, g1=[0] * 33)
    assert vc3_sim.check_add_tu3(receiver(phase=trace.index(b" G0")), "model", trace) == 3


def test_sink_and_counts_on_a_model_drop():
    source = E1Source(9, 20)
    vc3 = vc3_sim.ScriptedVc3(C3Builder(DS3, source), rei={20: 3, 27: 12, 31: 8}, j1_text="CPD DS3 W")
    vc3.errors = vc3_sim.stuff_errors(DS3, range(15, 40, 4), 5)
    line = Vc3StmBuilder(1, {}, {(0, 1): Tu3Placer(vc3, 10, ndf=True)}, npi=True)
    receiver = vc3_sim.RecordingReceiver(DS3)
    parser = Vc3StmParser(1, {(0, 1): receiver})
    for _ in range(48):
        parser.frame(line.next_frame())

    # stuff errors reach B3 and leave every tributary bit as sent
    errors = [e for e in receiver.monitor.b3_errors if e]
    assert len(errors) == 7 and all(1 <= e <= 8 for e in errors)
    assert [r for r in receiver.monitor.rei if r] == [3, 8]
    bits = vc3_sim.strip_ones(receiver.parser.bits())
    assert match_stream(bits, source, 8 * 6000)[3] is None

    # counts read once a frame, one read on the frame of an update
    model = vc3_sim.cumulative(receiver.monitor.b3_errors)
    reads = [int(model[i + 4]) for i in range(36)]
    reads[17] = int(model[17 + 5])
    assert vc3_sim.check_frame_for_frame(reads, model, "model") == 4
    reads[30] += 1
    with pytest.raises(AssertionError):
        vc3_sim.check_frame_for_frame(reads, model, "model")

    # a counter that lags the model's first VC-3 reads its starting count until then
    late = [int(model[max(i - 3, 0)]) for i in range(36)]
    assert vc3_sim.check_frame_for_frame(late, model, "model") < 0
    late[1] += 1
    with pytest.raises(AssertionError):
        vc3_sim.check_frame_for_frame(late, model, "model")

    # reads that start before the model's first VC-3 see its count before that VC-3
    early = [0, 0, 0] + [int(model[i]) for i in range(model.size)]
    assert vc3_sim.check_frame_for_frame(early, model, "model") in (-4, -3)
    early[1] = 1
    with pytest.raises(AssertionError):
        vc3_sim.check_frame_for_frame(early, model, "model")

    # egress by the rule from ideal stamps, found by the sink in a capture
    timebase = GroupTimeBase("DS3", 1, 11)
    bus = GroupBus(1, slot_origin=5)
    egress = GroupEgress(timebase, bus, 1)
    data = np.packbits(bits[:bits.size // 8 * 8])
    anchor = float(timebase.time(2 * FRAME)) + 3000
    stamps = np.floor(anchor + 8 * np.arange(data.size) * 16 / float(source.rate)).astype(np.int64)
    egress.run(data, stamps, 2 * FRAME, 40 * FRAME)
    capture = _Capture(egress.records, 44, slot_origin=5)
    sink = vc3_sim.group_sink(capture, 1, source, timebase)
    assert vc3_sim.check_sink(sink, "model", 30 * DS3.fixed_bits, 8 * 6000)[3] is None
    late = [(c, d, (s + 2400) % 65536) if i == 300 else (c, d, s) for i, (c, d, s) in enumerate(egress.records)]
    with pytest.raises(AssertionError):
        vc3_sim.check_sink(vc3_sim.group_sink(_Capture(late, 44, slot_origin=5), 1, source, timebase), "model",
                           0, 8 * 6000)


def test_loop_errors_land_in_fixed_stuff():
    sources = {g: E1Source(60 + g, 0) for g in top_cases_vc3.GROUPS}
    mappings = {0: E3, 1: DS3}
    tu3s = {(0, g): Tu3Placer(Vc3Source(C3Builder(mappings[g], sources[g])), 595) for g in sources}
    line = Vc3StmBuilder(1, {}, tu3s, pointers=[522])
    errors, counts = top_cases_vc3.loop_errors(10, 43)
    for (frame, index), (west, _) in errors.items():
        line.error_plan.setdefault(frame, []).append((index, west))
    receivers = {(0, g): vc3_sim.RecordingReceiver(mappings[g]) for g in sources}
    parser = Vc3StmParser(1, receivers)
    for _ in range(max(errors)[0] + 6):
        parser.frame(line.next_frame())
    for g, source in sources.items():
        receiver = receivers[(0, g)]
        assert [e for e in receiver.monitor.b3_errors if e] == [counts[g][f] for f in sorted(counts[g])]
        assert match_stream(vc3_sim.strip_ones(receiver.parser.bits()), source, 8 * 6000)[3] is None
