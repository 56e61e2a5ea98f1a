import numpy as np
import pytest

import top_cases_vc3_events as events
import top_sim
from model import E1Source
from model.sdh import pointer_word
from model.vc3 import MAPPINGS, Tu3Interpreter
from model.vc3_bus import GroupSink
from model.vc3_loop import C3DropChain
from top_cases_protection import data_segments
from vc3_sim import check_in_order

CASES = [
    ("tu3_pointer_events", 200),
    ("tu3_burst_slip", 358),
    ("tu3_leak", 300),
    ("tu3_jitter", 260),
    ("sncp_tu3_defects", 130),
    ("sncp_line_los", 130),
    ("sncp_timers", 180),
    ("sncp_group_command", 170),
    ("msp_forced_switch", 120),
    ("msp_line_los", 120),
]


@pytest.mark.parametrize("case, frames", CASES)
def test_small(case, frames):
    top_sim.run(case, n=1, seed=7, frames=frames, module="top_cases_vc3_events")


@pytest.mark.release
@pytest.mark.parametrize("ppm", [-20, 20])
def test_jitter_tributary_offset(ppm):
    top_sim.run("tu3_jitter", n=1, seed=8, frames=260, plusargs=[f"+vc3_ppm={ppm}"],
                module="top_cases_vc3_events")


@pytest.mark.release
@pytest.mark.parametrize("line_ppm", [-20, 20])
def test_jitter_line_offset(line_ppm):
    top_sim.run("tu3_jitter_line_offset", n=1, seed=9, frames=400, plusargs=[f"+vc3_line_ppm={line_ppm}"],
                module="top_cases_vc3_events")


# the stimulus, expected values and checks of top_cases_vc3_events against the model alone

class _Sent:
    def __init__(self):
        self.sent = {"w": []}


def _scripted_line(frames, lead=5):
    line = events.event_line("w", 23, 0.0)
    script = events.event_script(line)
    h = _Sent()
    for frame in range(frames):
        if frame - lead in script:
            script[frame - lead][1]()
        h.sent["w"].append(line.builder.next_frame())
    return line, script, h


def test_new_and_bad_pointer_words():
    interp = Tu3Interpreter()
    interp.state = "NORM"
    for active in (0, 10, 300, 651, 764):
        interp.offset = active
        value = events.new_pointer(active, active + 250)
        assert interp.classify(*pointer_word(value))[0] == "new"
    line = events.event_line("w", 3, 0.0)
    placer = line.placers[1]
    placer.script("bad")
    placer.script("new", 200)
    bad, new = placer.frame(), placer.frame()
    assert bad[0] >> 4 == 0 and new[0] >> 4 == 0b0110
    assert (int(new[0]) & 3) << 8 | int(new[86]) == 200 and placer.pointer == 200


def test_event_script_on_the_model():
    line, script, h = _scripted_line(160)
    models = events.model_trails(h, "w")
    for g, receiver in models.items():
        kinds = [e for e in receiver.events[10:] if e]
        assert kinds[:4] == ["inc", "dec", "ndf", "new"], kinds
        assert kinds[-1] == ("dec" if g == 0 else "inc"), kinds
        states = [t[0] for t in receiver.trail]
        assert 1 in states and 2 in states
        lop = states.index(2, 90)
        assert all(t[0] == 0 for t in receiver.trail[lop - 8:lop]), "LOP entered through another state"

        # the model's own bits: in order across inc, dec and the same-frame case, skips only at NDF, new
        # pointer, AIS and LOP, garbled bytes only around the new pointer
        ends = np.cumsum([p.size for p in receiver.parser.parts]) // 8
        bits = receiver.parser.bits()
        data = np.packbits(bits[:bits.size // 8 * 8])
        runs, stray = data_segments(data, line.sources[g], limit=200 * MAPPINGS[events.GROUPS[g]].capacity[1])
        frame_of = np.array(receiver.arrivals)
        starts = [int(frame_of[np.searchsorted(ends, a, side="right")]) for a, _, _, _ in runs[1:]]
        # the parser's TUG-3 frames run a few behind the line frames
        allowed = {f + 5 + d for f in (50, 62, 76, 100) for d in range(-3, 20)}
        assert all(f in allowed for f in starts), (starts, runs)
        assert all(b[2] >= a[2] + a[3] for a, b in zip(runs, runs[1:]))
        garbled = [int(frame_of[np.searchsorted(ends, i, side="right")]) for i in stray]
        junctions = [f for f in garbled if f not in range(64, 72)]
        assert len(junctions) <= 4 and all(f in allowed for f in junctions), garbled


def test_trail_matcher():
    model = [(0, 0, 0, 5)] * 6 + [(0, 0, 0, 6)] * 4 + [(1, 1, 0, None)] * 5 + [(0, 0, 0, 6)] * 8
    reads = model[3:18]
    assert events.check_trail(reads, model, "model") in (2, 3)
    late = list(reads)
    late[6] = model[3 + 7]
    assert events.check_trail(late, model, "model") == 3
    wrong = list(reads)
    wrong[9] = (2, 0, 1, None)
    with pytest.raises(AssertionError):
        events.check_trail(wrong, model, "model")
    assert events.defect_spans([(0, 0), (10, 1), (20, 3), (30, 0), (40, 2)], 3) == [(10, 20, 30), (40, 40, None)]


def _model_egress(name, pointer, frames, schedule=None, ppm=0.0):
    source = E1Source(5, ppm)
    chain = C3DropChain(name, source, pointer=pointer, cfg=events.LOOP_MODEL)
    records = chain.run(frames, schedule)
    sink = GroupSink(source, chain.timebase, chain.bus, 0)
    sink.take(records)
    cycles, data, stamps = sink.arrays()
    result = check_in_order(np.unpackbits(data), source, name, 100 * MAPPINGS[name].fixed_bits,
                            (frames + 40) * MAPPINGS[name].capacity[1])
    assert not sink.rule_faults()
    return sink, result, cycles, stamps


@pytest.mark.parametrize("name, pointer, kind", [("E3", 300, "inc"), ("DS3", 10, "dec")])
def test_leak_figures_on_the_model(name, pointer, kind):
    event = 160
    _, result, cycles, stamps = _model_egress(name, pointer, event + 92, {event: lambda c: c.script_tu3(kind)})
    figures = events.leak_figures(cycles, stamps, result[0] // 8, event * events.FC)
    events.check_leak(figures, events.expected_tu3_move(name, pointer, kind), name)
    step, final, settle = figures
    with pytest.raises(AssertionError):
        events.check_leak(figures, events.expected_tu3_move(name, pointer, "dec" if kind == "inc" else "inc"), name)
    with pytest.raises(AssertionError):
        events.check_leak((step, final, settle), final + 1.5, name)


def test_au4_credit_on_the_model():
    event = 160
    _, result, cycles, stamps = _model_egress("DS3", 10, event + 92, {event: lambda c: c.script_au4("inc")})
    figures = events.leak_figures(cycles, stamps, result[0] // 8, event * events.FC)
    events.check_leak(figures, events.expected_au4_move("DS3", 10, "inc"), "DS3 AU-4")


@pytest.mark.parametrize("name, pointer, ppm", [("E3", 300, 20.0), ("DS3", 10, -20.0)])
def test_quiet_jitter_on_the_model(name, pointer, ppm):
    sink, result, _, _ = _model_egress(name, pointer, 200, ppm=ppm)
    ptp, step = sink.phase(result, events.SETTLED_FRAMES * events.FC)
    assert ptp <= 0.25 and step <= 0.125, (ptp, step)


def _hit_capture(west, east, switch, old_until, new_from, rotation=63):
    """Egress bytes of one group: west's bytes to old_until, all-ones, east's bytes from new_from."""
    cycles, data = [], []
    west_bits = west.bits(0, 8 * 20000)
    east_bits = east.bits(1000, 8 * 20000)
    w = e = 0
    for cycle in range(1000, switch + 10 * events.FC):
        if cycle % rotation >= 14:
            continue
        if cycle <= old_until:
            byte, w = np.packbits(west_bits[8 * w:8 * w + 8])[0], w + 1
        elif cycle >= new_from:
            byte, e = np.packbits(east_bits[8 * e:8 * e + 8])[0], e + 1
        else:
            byte = 0xFF
        cycles.append(cycle)
        data.append(byte)
    return np.array(cycles), np.array(data, np.uint8)


def test_msp_hit_checker():
    west, east = E1Source(1, 0.0), E1Source(2, 0.0)
    switch = 50000
    cycles, data = _hit_capture(west, east, switch, switch + 150, switch + 5 * events.FC)
    faults, old, new = events.msp_hit_faults(cycles, data, west, east, switch, 30, "E3")
    assert not faults and old and new, faults
    for old_until, new_from in ((switch + 400, switch + 5 * events.FC), (switch + 150, switch + 9 * events.FC),
                                (switch + 50, switch + 120)):
        cycles, data = _hit_capture(west, east, switch, old_until, new_from)
        assert events.msp_hit_faults(cycles, data, west, east, switch, 30, "E3")[0]
    cycles, data = _hit_capture(west, east, switch, switch + 150, switch + 5 * events.FC)
    late = np.flatnonzero(cycles > switch + 7 * events.FC)[0]
    data[late:late + 12] = np.packbits(west.bits(0, 96))
    assert events.msp_hit_faults(cycles, data, west, east, switch, 30, "E3")[0]


def _event_capture(source, pieces, end, rotation=63):
    """Egress bytes of one group from pieces of (first cycle, bits skipped or None for all-ones), up to end."""
    cycles, data = [], []
    bits = source.bits(0, 8 * 80000)
    pieces = sorted(pieces)
    index = 0
    at = None
    for cycle in range(1000, end):
        if cycle % rotation >= 14:
            continue
        while pieces and pieces[0][0] <= cycle:
            at = pieces.pop(0)[1]
            if at is not None:
                index += at
        if at is None:
            byte = 0xFF
        else:
            byte = np.packbits(bits[index:index + 8])[0]
            index += 8
        cycles.append(cycle)
        data.append(byte)
    return np.array(cycles), np.array(data, np.uint8)


class _Records:
    def __init__(self, cycles, data):
        self.group = 0
        self.cycles = cycles
        self.data = data

    def arrays(self):
        return self.cycles, self.data, np.zeros_like(self.cycles)


def test_event_egress_checker():
    fc = events.FC
    source = E1Source(4, 0.0)
    marks = {"inc": 10 * fc, "dec": 20 * fc, "ndf": 30 * fc, "new": 40 * fc, "ais": 50 * fc, "lop": 60 * fc,
             "same_frame": 75 * fc}
    spans = [(50 * fc + 500, 54 * fc + 500, 55 * fc + 500)]
    good = [(1000, 0), (30 * fc + 900, None), (30 * fc + 2000, 5000), (50 * fc + 600, None), (55 * fc + 900, 3000)]
    cycles, data = _event_capture(source, good, 90 * fc)
    runs = events.check_event_egress(_Records(cycles, data), source, 30, marks, spans, "model")
    assert len(runs) == 3
    faults = [
        [(1000, 0), (15 * fc, None), (15 * fc + 900, 100)] + good[1:],
        good[:4] + [(52 * fc, 100), (52 * fc + 300, None), (55 * fc + 900, 6000)],
        good[:4],
        good[:2] + [(30 * fc + 2000, -3000)] + good[3:],
    ]
    reasons = ["outside the NDF", "while the TU-3 showed AIS", "not in order through the same_frame", "restarts"]
    for pieces, reason in zip(faults, reasons):
        cycles, data = _event_capture(source, pieces, 90 * fc)
        with pytest.raises(AssertionError, match=reason):
            events.check_event_egress(_Records(cycles, data), source, 30, marks, spans, "model")


@pytest.mark.parametrize("name, pointer", [("E3", 300), ("DS3", 10)])
def test_line_offset_steps_on_the_model(name, pointer):
    ptp, step = events.model_line_offset(name, pointer, 20.0, 300)
    assert step <= 0.125, step


@pytest.mark.xfail(strict=True, reason="with the AU-4 credit the leak returns each generator adjustment at a fixed "
                   "1/16 UI per half frame against the line's steady drift, which the bit-exact loop shows as 1 to 2 "
                   "UI p-p over 32 frames at a 20 ppm line offset")
@pytest.mark.parametrize("name, pointer, line_ppm", [("E3", 300, 20.0), ("E3", 300, -20.0)])
def test_line_offset_jitter_on_the_model(name, pointer, line_ppm):
    ptp, _ = events.model_line_offset(name, pointer, line_ppm, 300)
    assert ptp <= 0.25, ptp


@pytest.mark.parametrize("g", [0, 1])
def test_burst_slip_on_the_model(g):
    kind = events.BURST_KINDS[g]
    first, origin = events.BURST_PHASES[0]
    slips, found = events.model_burst(g, kind, first, origin)
    assert slips == 1, slips
    events.check_slip_break(found, "model", kind)
    with pytest.raises(AssertionError):
        events.check_slip_break(found, "model", "dec" if kind == "inc" else "inc")
