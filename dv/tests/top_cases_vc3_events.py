import copy
import os
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import cocotb

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import regs  # noqa: E402
from model import BitShifter, E1Source  # noqa: E402
from model.desync import DesyncConfig  # noqa: E402
from model.e1 import UI  # noqa: E402
from model.protection import timer_span  # noqa: E402
from model.sdh import NDF_NORMAL, SS_AU4, pointer_word  # noqa: E402
from model.vc3 import MAPPINGS, TU3_OFFSETS, C3Builder, Tu3Interpreter, Tu3Placer, Tu3Receiver  # noqa: E402
from model.vc3 import Vc3Source, Vc3StmBuilder, Vc3StmParser  # noqa: E402
from model.vc3_bus import GROUP_SLOTS, GroupSink  # noqa: E402
from model.vc3_loop import (  # noqa: E402
    AVAIL_MAX, AVAIL_MIN, CENTRE_BYTES, GROUP_RATES, C3DropChain, column_class, credit_class,
)
from top_cases import bring_up, settled_residual  # noqa: E402
from top_cases_protection import data_segments, msp_on_copy_a, switch_instant  # noqa: E402
from top_cases_vc3 import (  # noqa: E402
    GROUPS, LINE_POINTERS, configure, e1_group_sources, expect_trace_lanes, group_sources, group_times,
)
from vc3_sim import LANE_BIT, TBL_VC3_STS, check_sink, group_sink, write_table  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
FC = 2430 * N
ROTATION = 63 * N

STATES = {"NORM": 0, "AIS": 1, "LOP": 2}
STS_AIS = 1 << 0
STS_LOP = 1 << 1
STS_HIT = 1 << 16
SNCP_CLEAR = 0
SNCP_LOCKOUT = 1
SNCP_FORCE_B = 2
SNCP_FORCE_A = 3
SNCP_ON_B = 1 << 8
SNCP_WTR_RUN = 1 << 9
SNCP_REVERTIVE = 1 << 8
SNCP_SWITCH_EVENT = 1 << 9
GLOBAL_MSP_EAST = 1 << 0
MSP_FORCE_PROTECTION = 2
GLOBAL_DESYNC_SLIP = 1 << 13
CNT_DESYNC_SLIP = 2 * (3 + 5 * N) + 2 * N + 3
EAST_SHIFT = 17
POLL_STEP = FC // 8

# the copies' TU-3 pointers differ by 17, about 90 E3 or 117 DS3 UI, and their lines' own delays add little
HANDOVER_BITS = 1024
HIT_CYCLES = 3 * 63 * N

# leak_rate 0 (fastest) and the reset shifts, with the longer acquisition of the desynchronizer testbench,
# because at the reset acquisition the group loop takes more than 200 frames to settle within 0.25 UI
LOOP_SETTINGS = 120 << 8 | 6 << 16 | 12 << 20 | 2 << 24 | 3 << 28
LOOP_MODEL = DesyncConfig(acq_frames=120, kp_shift=6, ki_shift=12, acq_kp_shift=2, acq_ki_shift=3)
SETTLED_FRAMES = 130


def sncp_entry(group):
    return 21 * group


# model lines

class EventPlacer(Tu3Placer):
    """TU-3 placer with two more events: "new" moves the VC-3 to a new pointer under a normal NDF, and "bad"
    sends the pointer in force with the NDF field 0000, which no interpreter reads as an adjustment."""

    def place(self, frame, positions, h1, h2, h3, followers=()):
        kind = self.pending[0][0] if self.pending and not self.ais else None
        if kind == "new":
            self.pending[0] = ("ndf", self.pending[0][1])
            super().place(frame, positions, h1, h2, h3, followers)
            frame[h1] = (frame[h1] & 0x0F) | (NDF_NORMAL << 4)
        elif kind == "bad":
            later = self.pending[1:]
            self.pending = []
            super().place(frame, positions, h1, h2, h3, followers)
            self.pending = later
            frame[h1] &= 0x0F
        else:
            super().place(frame, positions, h1, h2, h3, followers)


def new_pointer(active, near):
    """First value from near on that the interpreter in NORM at active reads as a new pointer."""
    interp = Tu3Interpreter()
    interp.state = "NORM"
    interp.offset = active
    for step in range(TU3_OFFSETS):
        value = (near + step) % TU3_OFFSETS
        if value != active and interp.classify(*pointer_word(value, NDF_NORMAL, SS_AU4))[0] == "new":
            return value
    raise AssertionError(f"no new pointer value near {near} for active pointer {active}")


class Line:
    def __init__(self, builder, placers, sources):
        self.builder = builder
        self.placers = placers
        self.sources = sources


def event_line(port, seed, ppm, pointer_shift=0):
    sources = group_sources(seed, ppm)
    placers = {}
    for g, name in GROUPS.items():
        vc3 = Vc3Source(C3Builder(MAPPINGS[name], sources[g]), j1_text=f"CPD {name} {port.upper()}")
        placers[g] = EventPlacer(vc3, LINE_POINTERS[g] + pointer_shift, ndf=True)
    builder = Vc3StmBuilder(N, e1_group_sources(seed, ppm), {(0, g): p for g, p in placers.items()}, npi=True,
                            j0_text=f"CPD {port.upper()}")
    return Line(builder, placers, sources)


async def drop_bring_up(dut, seed, ppm=0.0, rx_w_ppm=0.0, rx_e_ppm=0.0, east_seed=None, loop=False):
    """Both groups dropped from copy A (west) and copy B (east); both lines carry the same tributaries
    unless east_seed is given."""
    h, apb, host = await bring_up(dut, rx_w_ppm=rx_w_ppm, rx_e_ppm=rx_e_ppm)
    if loop:
        await apb.write(regs.DESYNC, LOOP_SETTINGS)
    times = await group_times(h)
    lines = {"w": event_line("w", seed, ppm),
             "e": event_line("e", seed if east_seed is None else east_seed, ppm, EAST_SHIFT)}
    h.play_line("w", lines["w"].builder, BitShifter(3))
    h.play_line("e", lines["e"].builder, BitShifter(5))
    for g, name in GROUPS.items():
        await expect_trace_lanes(host, g, name)
    h.start_capture(keep_lines=False)
    start = await configure(h, host, add=False, drop=True)
    return h, apb, host, times, lines, start


async def sncp_command(host, group, command):
    await write_table(host, regs.TBL_SNCP_CMD, sncp_entry(group), command, f"SNCP command of group {group}")


async def status_word(host, lane, t):
    return await host.table_read(TBL_VC3_STS, lane * LANE_BIT + 2 * t)


# interpreter status against the model

class TrailReceiver(Tu3Receiver):
    """TU-3 receiver that keeps, per TUG-3 frame, what word 0 of TBL_VC3_STS shows of the interpreter."""

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.trail = []

    def frame(self, tug3):
        super().frame(tug3)
        defects = self.defects()
        state = STATES[self.interp.state]
        self.trail.append((state, int(defects["ais"]), int(defects["lop"]),
                           self.interp.offset if state == 0 else None))


def model_trails(h, port):
    receivers = {(0, g): TrailReceiver(MAPPINGS[name]) for g, name in GROUPS.items()}
    parser = Vc3StmParser(N, receivers)
    for frame in h.sent[port]:
        parser.frame(frame)
    return {g: receivers[(0, g)] for g in GROUPS}


def shown(word):
    state = word >> 18 & 3
    return (state, word & STS_AIS, word >> 1 & 1, word >> 20 & 0x3FF if state == 0 else None)


def check_trail(reads, model, name):
    """Each read equals the model's view of one TUG-3 frame, one frame further per read, give or take one.

    Returns the model frame of the first read. A read that falls on the update may see either neighbour.
    """
    assert reads, f"{name}: no reads"
    for offset in range(len(model) - len(reads) + 1):
        if all(read in model[offset + j:offset + j + 2] for j, read in enumerate(reads)):
            return offset
    distinct = []
    for value in model:
        if not distinct or distinct[-1] != value:
            distinct.append(value)
    seen = []
    for value in reads:
        if not seen or seen[-1] != value:
            seen.append(value)
    raise AssertionError(f"{name}: status reads (state, AIS, LOP, pointer) {seen} do not follow the model's "
                         f"{distinct} frame by frame")


def defect_spans(reads, mask):
    """(first read with a bit of mask set, last such read, next read or None) of each span of such reads."""
    spans = []
    begin = last = None
    for cycle, word in reads:
        if word & mask:
            begin = cycle if begin is None else begin
            last = cycle
        elif begin is not None:
            spans.append((begin, last, cycle))
            begin = None
    if begin is not None:
        spans.append((begin, last, None))
    return spans


# egress analysis

def egress_of(h, g, lines, times, start, port="w"):
    name = GROUPS[g]
    sink = group_sink(h, g, lines[port].sources[g], times[name], from_cycle=start + 2 * ROTATION)
    faults = sink.rule_faults()
    assert not faults, (f"{name} group {g}: {len(faults)} of {len(sink.records)} egress bytes break the egress "
                        f"rule, first {faults[0]} at {sink.records[faults[0][0]]}")
    return sink


def segments(sink, source, frames):
    cycles, data, _ = sink.arrays()
    mapping = MAPPINGS[GROUPS[sink.group]]
    runs, stray = data_segments(data, source, limit=(frames + 60) * mapping.capacity[1])
    return cycles, data, [(int(cycles[a]), int(cycles[b - 1]), at, bits, a, b) for a, b, at, bits in runs], \
        [int(cycles[i]) for i in stray]


def discontinuity(before, after):
    """Source bits skipped (or repeated, if negative) from one run to the next, beyond the bytes between them."""
    return after[2] - (before[2] + before[3]) - 8 * (after[4] - before[5])


def inside(cycle, windows):
    return any(lo <= cycle <= hi for lo, hi in windows)


# frames from the scripted step to the tributary's return: the new pointer is taken at its third word, the AIS
# lasts 8 frames and ends at an NDF, and the LOP takes 12 bad words and 3 new ones
BREAK_FRAMES = {"ndf": 6, "new": 8, "ais": 14, "lop": 22}


def check_event_egress(sink, source, frames, marks, spans, name):
    """Runs in source order, breaks only at NDF, new pointer, AIS and LOP, all-ones through AIS and LOP."""
    cycles, data, runs, stray = segments(sink, source, frames)
    assert runs, f"{name}: no data at the egress"
    breaks = [(marks[k], marks[k] + frames_to_end * FC) for k, frames_to_end in BREAK_FRAMES.items()]
    garbled = [(marks["new"], marks["new"] + 6 * FC)]
    bad = [c for c in stray if not inside(c, garbled)]

    # a byte where a run meets the all-ones can hold bits of both
    junction = [c for c in bad if inside(c, breaks)]
    assert len(junction) <= 6 and len(bad) == len(junction), (
        f"{name}: {len(bad)} egress bytes neither all-ones nor in order, first at cycle {bad[0]}")
    for before, after in zip(runs, runs[1:]):
        assert inside(after[0], breaks), (f"{name}: tributary broken at cycle {after[0]}, outside the NDF, new "
                                          f"pointer, AIS and LOP events {marks}")
        assert after[2] >= before[2] + before[3], (f"{name}: run at cycle {after[0]} restarts at source bit "
                                                   f"{after[2]}, before {before[2] + before[3]}")
    for kind in ("inc", "dec", "same_frame"):
        span = (marks[kind] - FC, marks[kind] + 10 * FC)
        assert any(r[0] <= span[0] and r[1] >= span[1] for r in runs), (
            f"{name}: bits not in order through the {kind} at cycle {marks[kind]}, runs {runs}")

    # all-ones while the host shows TU-3 AIS or LOP, and data again within 8 frames of it ending
    for begin, last, end in spans:
        assert end is not None, f"{name}: defect from cycle {begin} still shown at the end"
        quiet = (begin + 2 * ROTATION, last)
        late = [r for r in runs if r[0] <= quiet[1] and r[1] >= quiet[0]]
        assert not late, f"{name}: data issued while the TU-3 showed AIS or LOP ({quiet}): {late}"
        resumed = [r for r in runs if r[0] >= begin]
        assert resumed and resumed[0][0] <= end + 8 * FC, (
            f"{name}: no data within 8 frames of the defect ending at cycle {end}")
    return runs


# pointer events

def event_script(line):
    """Frame of the run, kind and action of each pointer event, on both TU-3s of the line at once."""
    e3, ds3 = line.placers[0], line.placers[1]

    def each(action):
        def run():
            for placer in line.placers.values():
                action(placer)
        return run

    def ndf():
        for placer in line.placers.values():
            placer.script("ndf", (placer.pointer + 100) % TU3_OFFSETS)

    def fresh():
        for placer in line.placers.values():
            placer.script("new", new_pointer(placer.pointer, placer.pointer + 250))

    def lop():
        for placer in line.placers.values():
            placer.pending += [("bad", None)] * 12

    def same_frame():
        line.builder.script_au(0, "inc")
        e3.script("dec")
        ds3.script("inc")

    return {30: ("inc", each(lambda p: p.script("inc"))), 40: ("dec", each(lambda p: p.script("dec"))),
            50: ("ndf", ndf), 62: ("new", fresh), 76: ("ais", each(lambda p: setattr(p, "ais", True))),
            84: ("ais_end", each(lambda p: setattr(p, "ais", False))), 100: ("lop", lop),
            130: ("same_frame", same_frame)}


async def scripted_run(h, host, frames, script, pairs):
    """Runs frames, calling script[frame] at the start of that frame and reading word 0 of each pair once a
    frame; returns the cycle of each scripted step and the reads."""
    reads = {pair: [] for pair in pairs}
    marks = {}
    target = h.cycle()
    for frame in range(frames):
        if frame in script:
            kind, action = script[frame]
            action()
            marks[kind] = h.cycle()
        for lane, t in pairs:
            reads[(lane, t)].append((h.cycle(), await status_word(host, lane, t)))
        target += FC
        await h.cycles(max(target - h.cycle(), 1))
    return marks, reads


@cocotb.test()
async def tu3_pointer_events(dut):
    """TU-3 increment, decrement, NDF, new pointer, AIS, LOP, and TU-3 with AU-4 adjustments in one frame."""
    h, apb, host, times, lines, start = await drop_bring_up(dut, 23)
    west = lines["w"]
    for g in GROUPS:
        await sncp_command(host, g, SNCP_LOCKOUT)
    script = event_script(west)
    frames = 150
    counted = await host.counter(CNT_DESYNC_SLIP)
    marks, reads = await scripted_run(h, host, frames, script, [(0, g) for g in GROUPS])
    slipped = await host.counter(CNT_DESYNC_SLIP) - counted
    h.stop()

    models = model_trails(h, "w")
    for g, name in GROUPS.items():
        where = f"{name} group {g} lane A"
        trail = [shown(word) for _, word in reads[(0, g)][12:]]
        receiver = models[g]
        at = check_trail(trail, receiver.trail, where)
        kinds = [e for e in receiver.events[at:] if e]
        dut._log.info(f"{where}: status follows the model from TUG-3 frame {at}, model events {kinds}")
        for state in (1, 2):
            assert any(s[0] == state for s in trail), f"{where}: state {state} never read"

        # the TU-3 shows AIS from the structure change until its first pointer, ahead of the script
        spans = [s for s in defect_spans(reads[(0, g)], STS_AIS | STS_LOP) if s[0] >= marks["inc"]]
        assert len(spans) == 2, f"{where}: AIS or LOP spans {spans}, expected the AIS and the LOP"
        sink = egress_of(h, g, lines, times, start)
        runs = check_event_egress(sink, west.sources[g], frames, marks, spans, f"{name} group {g}")
        mapping = MAPPINGS[name]
        assert runs[-1][3] >= 10 * mapping.fixed_bits, f"{name} group {g}: last run only {runs[-1][3]} bits"
        dut._log.info(f"{name} group {g}: {len(runs)} runs in order, last {runs[-1][3]} bits")

    # the adjustments are absorbed, and the other events restart or squelch the store, which is no slip
    assert slipped == 0, f"{slipped} desynchronizer slips counted during the pointer events"


# slip at the group egress

# A TU-3 adjustment in every other frame moves the fill by one credit per two frames against a leak of 1/4 UI.
# Once acc saturates the loop sees the rest, too late, and the store leaves its range. The increments empty the
# E3's store and the decrements overfill the DS3's. The normal pointer between two adjustments keeps the
# interpreter from counting them towards LOP, which eight frames in a row without one would declare.
BURST_KINDS = {0: "inc", 1: "dec"}
BURST_ADJUSTMENTS = 64
BURST_FRAMES = 2 * BURST_ADJUSTMENTS
# the burst starts after the group loop's 180-frame acquisition at the reset settings, so the slip falls in
# tracking on the block and on the model alike
BURST_SETTLE = 188
BURST_TAIL = 8
# frame of the model's first adjustment and slot of its first pass, so that the passes sample the beats at
# several phases
BURST_PHASES = ((188, 0), (191, 17), (194, 33), (197, 50))
RESET_LOOP = DesyncConfig()


def slip_breaks(cycles, data, source, name, frames, where):
    """In-order runs of one group's egress, and for each junction between two runs the cycle of the first byte
    after the earlier run, the all-ones bytes between them and the source bits skipped."""
    runs, stray = data_segments(data, source, limit=(frames + 60) * MAPPINGS[name].capacity[1])
    assert not stray, f"{where}: {len(stray)} egress bytes neither all-ones nor in order, first at cycle " \
        f"{int(cycles[stray[0]])}"
    breaks = [(int(cycles[a[1]]), b[0] - a[1], b[2] - (a[2] + a[3])) for a, b in zip(runs, runs[1:])]
    return runs, breaks


def check_slip_break(found, name, kind):
    """The junction of a slip as the restart and slip step gives it.

    An empty store (avail below 21) cannot be re-centred, so the group sends all-ones and re-centres at the
    first pass that finds 56 bytes, skipping less than one pass of them. A full one (avail above 96, growing
    by far less than a byte a pass) is re-centred at once to 56 bytes, skipping avail - 56 of 97 to 99.
    """
    _, ones, skipped = found
    if kind == "inc":
        assert ones > 0 and 0 <= skipped < 8 * GROUP_SLOTS, (
            f"{name}: {ones} all-ones bytes and {skipped} bits skipped at the underflow slip")
    else:
        assert ones == 0 and 8 * 41 - 8 <= skipped <= 8 * 43 + 8, (
            f"{name}: {ones} all-ones bytes and {skipped} bits skipped at the overflow slip")


def model_burst(g, kind, first, origin):
    """Slips of the model chain under the burst from frame first, and its one junction as slip_breaks gives it,
    the cycle counted from the frame of the first adjustment."""
    name = GROUPS[g]
    source = E1Source(5 + origin, 0.0)
    chain = C3DropChain(name, source, pointer=LINE_POINTERS[g], k=g, group=g, cfg=RESET_LOOP, slot_origin=origin)
    frames = first + BURST_FRAMES + BURST_TAIL
    chain.run(frames, {first + 2 * i: (lambda c: c.script_tu3(kind)) for i in range(BURST_ADJUSTMENTS)})
    sink = GroupSink(source, chain.timebase, chain.bus, g)
    sink.take(chain.records)
    assert not sink.rule_faults(), f"model {name}: egress rule broken"
    cycles, data, _ = sink.arrays()
    _, breaks = slip_breaks(cycles, data, source, name, frames, f"model {name}")
    assert len(breaks) == 1, f"model {name} {kind} burst from frame {first}: junctions {breaks}"
    at, ones, skipped = breaks[0]
    return chain.loop.nco.slips, (at - first * C3DropChain.FRAME, ones, skipped)


@cocotb.test()
async def tu3_burst_slip(dut):
    """A TU-3 adjustment in every other frame for 128 frames, increments on the E3 and decrements on the DS3:
    one counted slip per group, at the model's time, then the tributary in order again."""
    h, apb, host, times, lines, start = await drop_bring_up(dut, 67)
    west = lines["w"]
    for g in GROUPS:
        await sncp_command(host, g, SNCP_LOCKOUT)
    await h.cycles(start + BURST_SETTLE * FC - h.cycle())
    before = {g: west.placers[g].pointer for g in GROUPS}
    await apb.write(regs.GLOBAL_EVT, GLOBAL_DESYNC_SLIP)
    counted = await host.counter(CNT_DESYNC_SLIP)

    # the host's view of each pointer and group loop, and the slip count, read once a frame
    pointers = {g: [] for g in GROUPS}
    loops = {g: [] for g in GROUPS}
    counts = []
    target = h.cycle()
    for frame in range(BURST_FRAMES + BURST_TAIL):
        if frame < BURST_FRAMES and frame % 2 == 0:
            for g, kind in BURST_KINDS.items():
                west.placers[g].script(kind)
        for g in GROUPS:
            word = await status_word(host, 0, g)
            pointers[g].append((h.cycle(), word >> 20 & 0x3FF if word >> 18 & 3 == 0 else None))
            loops[g].append((h.cycle(), await host.table_read(regs.TBL_DESYNC, GROUP_SLOTS * g)))
        counts.append((h.cycle(), await host.counter(CNT_DESYNC_SLIP) - counted))
        target += FC
        await h.cycles(max(target - h.cycle(), 1))
    events = await apb.read(regs.GLOBAL_EVT)
    h.stop()

    slips = []
    predicted = 0
    faults = []
    for g, name in GROUPS.items():
        kind = BURST_KINDS[g]
        where = f"{name} group {g}, TU-3 {kind} in every other frame from pointer {before[g]}"
        step = 1 if kind == "inc" else -1
        shown = [p for _, p in pointers[g]]
        assert None not in shown, f"{where}: TU-3 left NORM during the burst: {shown}"
        assert shown[-1] == (before[g] + step * BURST_ADJUSTMENTS) % TU3_OFFSETS, (
            f"{where}: pointer {shown[-1]} at the end, {BURST_ADJUSTMENTS} adjustments from {before[g]} expected")
        seen = next(c for c, p in pointers[g] if p != before[g])

        expected = [model_burst(g, kind, first, origin) for first, origin in BURST_PHASES]
        assert len({count for count, _ in expected}) == 1, f"{where}: model slips {expected}"
        predicted += expected[0][0]
        model = [found for _, found in expected]
        for found in model:
            check_slip_break(found, f"model {where}", kind)

        # the host sees the first adjustment up to two frames after the lane, and the slip can come a frame
        # either side of the model's phases
        early = min(at for at, _, _ in model) - 3 * FC
        late = max(at for at, _, _ in model) + FC

        sink = egress_of(h, g, lines, times, start)
        cycles, data, _ = sink.arrays()
        frames = BURST_SETTLE + BURST_FRAMES + BURST_TAIL
        runs, breaks = slip_breaks(cycles, data, west.sources[g], name, frames, where)
        dut._log.info(f"{where}: pointer moved at cycle {seen}, junctions (frames from it, all-ones bytes, bits "
                      f"skipped) {[((b[0] - seen) / FC, b[1], b[2]) for b in breaks]}, model "
                      f"{[(at / FC, ones, bits) for at, ones, bits in model]}")
        dut._log.info(f"{where}: TBL_DESYNC entry {GROUP_SLOTS * g} (frames from the pointer move, word) read "
                      f"once a frame {[((c - seen) / FC, hex(w)) for c, w in loops[g]]}")
        assert len(breaks) == 1, f"{where}: {len(breaks)} junctions in the egress, one slip expected: {breaks}"
        found = breaks[0]
        check_slip_break(found, where, kind)
        if not seen + early <= found[0] <= seen + late:
            faults.append(f"{where}: slip {(found[0] - seen) / FC:.2f} frames after the host saw the pointer move, "
                          f"model {early / FC:.2f} to {late / FC:.2f}")

        ones = [n for _, n, _ in model]
        if not min(ones) - GROUP_SLOTS <= found[1] <= max(ones) + GROUP_SLOTS:
            faults.append(f"{where}: {found[1]} all-ones bytes at the slip, model {ones}")

        # avail within its range up to the slip and at its bound in the last frame before it, the loop out of
        # acquisition, and back in it after the re-centre
        avail = [(c, w >> 8 & 0xFF, w & 1, w >> 1 & 1) for c, w in loops[g]]
        held = [a for c, a, x, _ in avail if c < found[0] - ROTATION and not x]
        assert held and all(AVAIL_MIN <= a <= AVAIL_MAX for a in held), f"{where}: avail {held} before the slip"
        # read once a frame, avail swings by two bytes between frames with and without an adjustment, and by
        # up to two more with the pass's place in the row pattern, so the last read can lie six bytes short
        edge = held[-1] - AVAIL_MIN if kind == "inc" else AVAIL_MAX - held[-1]
        if edge > 6:
            faults.append(f"{where}: avail {held[-1]} in the last read before the slip, not at its bound")
        last = [w for c, *w in avail if c < found[0] - ROTATION][-1]
        after = [w for c, *w in avail if c > found[0] + FC // 4][0]
        if last[1:] != [0, 0] or after[1:] != [0, 1] or abs(after[0] - CENTRE_BYTES) > GROUP_SLOTS:
            faults.append(f"{where}: (avail, ais, acq) {last} before the slip and {after} after it")
        assert runs[-1][1] == len(cycles) and cycles[-1] - found[0] >= (BURST_TAIL - 2) * FC, (
            f"{name} group {g}: in-order bits after the slip end at cycle {int(cycles[runs[-1][1] - 1])}")
        slips.append(found[0])

    # every slip counted in the frame after it
    dut._log.info(f"slip count read once a frame (cycle, count since the burst): {counts}")
    for cycle, count in counts:
        done = sum(at < cycle - FC - ROTATION for at in slips)
        begun = sum(at <= cycle for at in slips)
        assert done <= count <= begun, f"cycle {cycle}: {count} desynchronizer slips counted, slips at {slips}"
    assert counts[-1][1] == predicted, f"{counts[-1][1]} desynchronizer slips counted, model {predicted}"
    assert events & GLOBAL_DESYNC_SLIP, f"GLOBAL_EVT 0x{events:08x} without the desynchronizer slip event"
    assert not faults, "; ".join(faults)


# leak and jitter

def leak_figures(cycles, stamps, begin, event, frames_after=64):
    """Largest step, final move and spread after frames_after frames, in UI, against the phase before event."""
    cycles, residual = settled_residual(cycles, stamps, begin, event - 36 * FC, event)
    after = cycles >= event
    step = float(np.round(np.abs(np.diff(residual[after]))).max()) / UI
    final = float(residual[cycles >= event + (frames_after + 8) * FC].mean())
    late = residual[cycles >= event + frames_after * FC]
    settle = float(np.abs(late - final).max()) / UI
    return step, final / UI, settle


def expected_tu3_move(name, before, kind):
    after = (before + (1 if kind == "inc" else -1)) % TU3_OFFSETS
    rate = GROUP_RATES[name]
    credit = rate.credit_tu[credit_class(rate, before, after)] / 4096
    return credit if kind == "inc" else -credit


def expected_au4_move(name, pointer, kind):
    rate = GROUP_RATES[name]
    credit = rate.credit_au[column_class(rate, pointer)] / 4096
    return credit if kind == "inc" else -credit


def check_leak(figures, expected, name):
    step, final, settle = figures
    assert step <= 0.125, f"{name}: phase step {step:.4f} UI"
    assert abs(final - expected) <= 1.0, f"{name}: moved {final:+.2f} UI, model {expected:+.2f} UI"
    assert settle <= 0.25, f"{name}: still {settle:.3f} UI from its final phase 64 frames after the adjustment"


@cocotb.test()
async def tu3_leak(dut):
    """One TU-3 adjustment per group, leak at its fastest setting (desync.leak_rate 0, the reset value)."""
    h, apb, host, times, lines, start = await drop_bring_up(dut, 29, loop=True)
    west = lines["w"]
    for g in GROUPS:
        await sncp_command(host, g, SNCP_LOCKOUT)
    await h.cycles(start + 160 * FC - h.cycle())
    kinds = {0: "inc", 1: "dec"}
    before = {g: west.placers[g].pointer for g in GROUPS}
    for g, kind in kinds.items():
        west.placers[g].script(kind)
    event = h.cycle()
    await h.run_frames(92)
    h.stop()

    for g, name in GROUPS.items():
        where = f"{name} group {g} TU-3 {kinds[g]} at pointer {before[g]}"
        sink = egress_of(h, g, lines, times, start)
        mapping = MAPPINGS[name]
        result = check_sink(sink, where, 150 * mapping.fixed_bits, search=250 * mapping.capacity[1])
        cycles, _, stamps = sink.arrays()
        figures = leak_figures(cycles, stamps, result[0] // 8, event)
        expected = expected_tu3_move(name, before[g], kinds[g])
        dut._log.info(f"{where}: largest step {figures[0]:.4f} UI, moved {figures[1]:+.2f} UI (model "
                      f"{expected:+.2f} UI), within {figures[2]:.3f} UI of it after 64 frames")
        check_leak(figures, expected, where)


def carried(source, line_ppm):
    """The tributary as the model line carries it.

    The line builder maps each C-3 for a nominal frame whatever the line clock, so behind a line that runs
    line_ppm off the tributary reaches the block line_ppm off as well, and its ideal phase runs at that rate.
    """
    moved = copy.copy(source)
    moved.rate = source.rate * (1 + Fraction(line_ppm).limit_denominator(10 ** 6) / 10 ** 6)
    return moved


async def quiet_phase(dut, seed, rx_ppm, frames, settle_frames=SETTLED_FRAMES):
    ppm = float(cocotb.plusargs.get("vc3_ppm", 0))
    h, apb, host, times, lines, start = await drop_bring_up(dut, seed, ppm=ppm, rx_w_ppm=rx_ppm,
                                                            rx_e_ppm=-rx_ppm, loop=True)
    for g in GROUPS:
        await sncp_command(host, g, SNCP_LOCKOUT)
    await h.run_frames(frames)
    h.stop()
    figures = {}
    for g, name in GROUPS.items():
        where = f"{name} group {g} at {ppm:+.0f} ppm, line {rx_ppm:+.0f} ppm"
        sink = egress_of(h, g, lines, times, start)
        sink.source = carried(sink.source, rx_ppm)
        mapping = MAPPINGS[name]
        result = check_sink(sink, where, (frames - 30) * mapping.fixed_bits, search=(frames + 40) * mapping.capacity[1])
        ptp, step = sink.phase(result, start + settle_frames * FC)
        cycles, residual = sink.residual(result)
        marks = np.arange(start + settle_frames * FC, cycles[-1], 8 * FC)
        trace = residual[np.minimum(np.searchsorted(cycles, marks), residual.size - 1)] / UI
        dut._log.info(f"{where}: phase every 8 frames from frame {settle_frames}, UI: "
                      f"{' '.join(f'{v:+.2f}' for v in trace)}")
        dut._log.info(f"{where}: {ptp:.3f} UI p-p over any 32 frames from frame {settle_frames}, largest step "
                      f"{step:.3f} UI, {result[2]} bits in order")
        figures[g] = (where, ptp, step)
    return figures


@cocotb.test()
async def tu3_jitter(dut):
    """No pointer activity, line on tx_clk: output phase within 0.25 UI p-p over any 32 frames."""
    for where, ptp, _ in (await quiet_phase(dut, 31, 0.0, 200)).values():
        assert ptp <= 0.25, f"{where}: {ptp:.3f} UI p-p over 32 frames"


def model_line_offset(name, pointer, line_ppm, frames, ppm=0.0):
    """Largest p-p over 32 frames and largest step, in UI, of the model loop behind a line at line_ppm.

    The model line runs on the transmit grid, so the offset is made by mapping each C-3 for a frame that is
    line_ppm shorter and adding the AU-4 adjustments that the pointer generator makes for it, one TUG-3 byte
    every 1 / (765 x line_ppm) frames.
    """
    source = E1Source(7, ppm)
    chain = C3DropChain(name, source, pointer=pointer, cfg=LOOP_MODEL)
    builder = chain.data_tu3.vc3.c3s
    mapping = copy.copy(builder.mapping)
    mapping.frame_time = Fraction(mapping.frame_time) * Fraction(10 ** 6, int(10 ** 6 + line_ppm))
    builder.mapping = mapping
    period = 1e6 / (765 * abs(line_ppm))
    kind = "dec" if line_ppm > 0 else "inc"
    schedule = {int(round(20 + k * period)): (lambda c: c.script_au4(kind)) for k in range(int(frames / period) + 1)}
    sink = GroupSink(source, chain.timebase, chain.bus, 0)
    sink.take(chain.run(frames, schedule))
    result = sink.check((frames + 40) * MAPPINGS[name].capacity[1])
    assert result is not None and result[3] is None and not sink.rule_faults(), f"model {name}: {result}"
    return sink.phase(result, SETTLED_FRAMES * 2430)


@cocotb.test()
async def tu3_jitter_line_offset(dut):
    """Line off tx_clk, so the block's AU-4 pointer generator adjusts about every 64 frames."""
    line_ppm = float(cocotb.plusargs.get("vc3_line_ppm", 20))
    frames = 330
    figures = await quiet_phase(dut, 37, line_ppm, frames)
    for g, (where, ptp, step) in figures.items():
        expected, _ = model_line_offset(GROUPS[g], LINE_POINTERS[g], line_ppm, frames)
        dut._log.info(f"{where}: model loop {expected:.3f} UI p-p over 32 frames")
        assert step <= 0.125, f"{where}: phase step {step:.3f} UI"
        assert ptp <= expected + 0.5, f"{where}: {ptp:.3f} UI p-p over 32 frames, model {expected:.3f} UI"


# group SNCP

async def poll(h, read, limit, until=None, step=POLL_STEP):
    """(cycle, value) at every change of read() until limit cycles pass or until(value) holds."""
    trail = []
    begin = h.cycle()
    while h.cycle() - begin < limit:
        value = await read()
        if not trail or trail[-1][1] != value:
            trail.append((h.cycle(), value))
        if until is not None and until(value):
            break
        await h.cycles(step)
    return trail


def first(trail, test, after=0):
    return next((c for c, v in trail if c >= after and test(v)), None)


def check_handover(sink, source, frames, declared, name, slack_bits):
    """One discontinuity no larger than the copies' differential delay, data again within 8 frames."""
    _, _, runs, stray = segments(sink, source, frames)
    assert not stray, f"{name}: {len(stray)} egress bytes neither all-ones nor in order, first at cycle {stray[0]}"
    assert 1 <= len(runs) <= 2, f"{name}: {len(runs)} runs, at most one discontinuity expected: {runs}"
    resumed = runs[-1]
    if len(runs) == 2:
        gap = discontinuity(runs[0], resumed)
        assert abs(gap) <= slack_bits, f"{name}: {gap:+d} bits at the hand-over, copies differ by less"
        assert resumed[0] <= declared + 8 * FC, (
            f"{name}: resumed {(resumed[0] - declared) / FC:.2f} frames after the defect was declared")
    return runs


async def sncp_defect_case(dut, defect):
    h, apb, host, times, lines, start = await drop_bring_up(dut, 43, rx_w_ppm=9.0, rx_e_ppm=-9.0)
    west = lines["w"]
    await h.run_frames(50)
    await apb.write(regs.GLOBAL_EVT, 0xFFFFFFFF)
    if defect == "los":
        west.builder.los = True
    else:
        west.placers[0].ais = True
        west.placers[1].pending += [("bad", None)] * 60
    queued = h.cycle()

    async def watch():
        words = [await status_word(host, 0, g) for g in GROUPS]
        selectors = [await host.table_read(regs.TBL_SNCP_CMD, sncp_entry(g)) for g in GROUPS]
        return tuple(words) + tuple(selectors)

    trail = await poll(h, watch, 20 * FC, until=lambda v: all(s & SNCP_ON_B for s in v[2:]))
    events = await apb.read(regs.GLOBAL_EVT)
    await h.run_frames(20)
    h.stop()

    mask = {0: STS_AIS, 1: STS_AIS if defect == "los" else STS_LOP}
    for g, name in GROUPS.items():
        where = f"{name} group {g}, {defect} on copy A"
        declared = first(trail, lambda v: v[g] & mask[g])
        moved = first(trail, lambda v: v[2 + g] & SNCP_ON_B)
        assert declared is not None, f"{where}: defect not shown in TBL_VC3_STS within 20 frames"
        assert moved is not None, f"{where}: selector not on copy B within 20 frames"
        dut._log.info(f"{where}: declared {(declared - queued) / FC:.2f} frames after it was queued, copy B "
                      f"selected {(moved - declared) / FC:.2f} frames later")
        assert moved - declared <= FC + POLL_STEP, f"{where}: selector moved {(moved - declared) / FC:.2f} frames late"
        sink = egress_of(h, g, lines, times, start)
        runs = check_handover(sink, west.sources[g], 70, declared, where, HANDOVER_BITS)
        gaps = [discontinuity(a, b) for a, b in zip(runs, runs[1:])]
        dut._log.info(f"{where}: egress runs {runs}, discontinuity {gaps} bits")
    assert events & SNCP_SWITCH_EVENT, f"no SNCP switch event, GLOBAL_EVT 0x{events:08x}"


@cocotb.test()
async def sncp_tu3_defects(dut):
    """TU-3 AIS on the E3's copy A and TU-3 LOP on the DS3's; both groups move to copy B."""
    await sncp_defect_case(dut, "tu3")


@cocotb.test()
async def sncp_line_los(dut):
    """LOS of the line that carries copy A; both groups move to copy B."""
    await sncp_defect_case(dut, "los")


@cocotb.test()
async def sncp_timers(dut):
    """Hold-off that a short TU-3 AIS does not outlast and a long one does, then revertive wait-to-restore."""
    holdoff, wtr = 16, 24
    h, apb, host, times, lines, start = await drop_bring_up(dut, 47, rx_w_ppm=5.0, rx_e_ppm=-5.0)
    west = lines["w"]
    await apb.write(regs.SNCP, SNCP_REVERTIVE)
    await apb.write(regs.SNCP_HOLDOFF, holdoff)
    await apb.write(regs.SNCP_WTR, wtr)
    await host.commit()
    await h.run_frames(40)

    async def watch():
        words = [await status_word(host, 0, g) & STS_AIS for g in GROUPS]
        selectors = [await host.table_read(regs.TBL_SNCP_CMD, sncp_entry(g)) & (SNCP_ON_B | SNCP_WTR_RUN)
                     for g in GROUPS]
        return tuple(words) + tuple(selectors)

    for placer in west.placers.values():
        placer.ais = True
    begin = h.cycle()
    task = cocotb.start_soon(poll(h, watch, 84 * FC))
    await h.run_frames(8)
    west.placers[0].ais = False
    await h.run_frames(24)
    west.placers[1].ais = False
    trail = await task
    h.stop()

    e3_on = first(trail, lambda v: v[0])
    e3_off = first(trail, lambda v: not v[0], e3_on or 0)
    ds3_on = first(trail, lambda v: v[1])
    ds3_off = first(trail, lambda v: not v[1], ds3_on or 0)
    dut._log.info(f"status (frames from the AIS, (AIS E3, AIS DS3, selector E3, selector DS3)): "
                  f"{[((c - begin) / FC, v) for c, v in trail]}")
    assert None not in (e3_on, e3_off, ds3_on, ds3_off), "TU-3 AIS spans not seen"
    assert e3_off - e3_on <= (holdoff - 2) * FC, "the short AIS lasted too long for the case"
    assert first(trail, lambda v: v[2] & SNCP_ON_B) is None, "a TU-3 AIS shorter than the hold-off moved the E3"

    moved = first(trail, lambda v: v[3] & SNCP_ON_B)
    lo, hi = timer_span(ds3_on, holdoff, FC, 2 * ROTATION)
    assert moved is not None and lo - POLL_STEP <= moved <= hi + POLL_STEP, (
        f"DS3 on copy B {(moved - ds3_on) / FC if moved else None} frames after TU-3 AIS, hold-off rule "
        f"{(lo - ds3_on) / FC:.2f} to {(hi - ds3_on) / FC:.2f}")
    waiting = first(trail, lambda v: v[3] & SNCP_WTR_RUN, ds3_off)
    back = first(trail, lambda v: not v[3] & SNCP_ON_B, moved)
    lo, hi = timer_span(ds3_off, wtr, FC, 2 * ROTATION)
    assert waiting is not None, "wait-to-restore not shown after the DS3's copy A cleared"
    assert back is not None and lo - POLL_STEP <= back <= hi + POLL_STEP, (
        f"DS3 back on copy A {(back - ds3_off) / FC if back else None} frames after the AIS cleared, "
        f"wait-to-restore rule {(lo - ds3_off) / FC:.2f} to {(hi - ds3_off) / FC:.2f}")


@cocotb.test()
async def sncp_group_command(dut):
    """Forced switch written to TBL_SNCP_CMD entry 21g, the group selector's view read back from it."""
    h, apb, host, times, lines, start = await drop_bring_up(dut, 53, rx_w_ppm=6.0, rx_e_ppm=-6.0)
    west = lines["w"]
    await h.run_frames(50)
    views = []
    for command, on_b in ((SNCP_FORCE_B, True), (SNCP_CLEAR, True), (SNCP_FORCE_A, False)):
        await sncp_command(host, 0, command)
        written = h.cycle()

        async def view():
            return await host.table_read(regs.TBL_SNCP_CMD, sncp_entry(0))

        trail = await poll(h, view, 2 * FC, until=lambda v: v & 7 == command and bool(v & SNCP_ON_B) == on_b,
                           step=ROTATION)
        cycle, value = trail[-1]
        views.append((command, value, (cycle - written) / FC))
        assert value & 7 == command and bool(value & SNCP_ON_B) == on_b, (
            f"command {command}: entry 21g reads 0x{value:08x} two frames after the write")
        assert cycle - written <= FC // 4, f"command {command} seen {(cycle - written) / FC:.2f} frames after the write"
        other = await host.table_read(regs.TBL_SNCP_CMD, sncp_entry(1))
        assert not other & SNCP_ON_B, f"DS3 group selector moved with the E3's command: 0x{other:08x}"
        await h.run_frames(20)
    h.stop()
    dut._log.info(f"(command, entry 21g, frames to seen): {views}")
    for g, name in GROUPS.items():
        sink = egress_of(h, g, lines, times, start)
        _, _, runs, stray = segments(sink, west.sources[g], 120)
        assert not stray, f"{name} group {g}: {len(stray)} egress bytes neither all-ones nor in order"
        assert len(runs) <= (3 if g == 0 else 1), f"{name} group {g}: runs {runs}"
        gaps = [discontinuity(a, b) for a, b in zip(runs, runs[1:])]
        dut._log.info(f"{name} group {g}: hand-over discontinuities {gaps} bits")
        assert all(abs(gap) <= HANDOVER_BITS for gap in gaps), f"{name} group {g}: {gaps} bits at the hand-overs"


# MSP with VC-3s in the moved VC-4

def msp_hit_faults(cycles, data, west, east, switch, frames, name, declared=None):
    """Faults of the hit rule for one group: old line's bytes only up to 3 x 63 x N cycles after the switch,
    all-ones until the new line's bytes, in order, within 8 frames; nothing of the old line after that."""
    limit = (frames + 60) * MAPPINGS[name].capacity[1]
    runs_w, stray_w = data_segments(data, west, limit=limit)
    runs_e, _ = data_segments(data, east, limit=limit)
    old = [(int(cycles[a]), int(cycles[b - 1]), at, bits) for a, b, at, bits in runs_w]
    new = [(int(cycles[a]), int(cycles[b - 1]), at, bits) for a, b, at, bits in runs_e]
    in_east = set()
    for a, b, _, _ in runs_e:
        in_east.update(range(a, b))
    faults = []
    for run in old:
        if run[1] > switch + HIT_CYCLES:
            faults.append(f"old line's bytes up to cycle {run[1]}, {run[1] - switch} cycles after the switch")
    strays = [int(cycles[i]) for i in stray_w if i not in in_east]
    if strays:
        faults.append(f"{len(strays)} bytes of neither line, first at cycle {strays[0]}")
    after = [r for r in new if r[0] > switch]
    if not after:
        faults.append("no byte of the new line after the switch")
        return faults, old, new
    origin = switch if declared is None else declared
    if after[0][0] > origin + 8 * FC:
        faults.append(f"new line's bytes from {(after[0][0] - origin) / FC:.2f} frames after the "
                      f"{'switch' if declared is None else 'LOS was declared'}")
    if len(after) > 1:
        faults.append(f"new line's bytes not in order after the switch: {after}")
    for run in new:
        if run[0] <= switch + HIT_CYCLES:
            faults.append(f"new line's bytes at cycle {run[0]}, within the hit")
    if not any(r[0] < switch for r in old):
        faults.append("no byte of the old line before the switch")
    return faults, old, new


async def msp_case(dut, defect):
    h, apb, host, times, lines, start = await drop_bring_up(dut, 59, rx_w_ppm=7.0, rx_e_ppm=-7.0, east_seed=61)
    for g in GROUPS:
        await sncp_command(host, g, SNCP_LOCKOUT)
    await msp_on_copy_a(apb, host)
    await h.run_frames(50)
    assert not (await apb.read(regs.GLOBAL_STS)) & GLOBAL_MSP_EAST, "MSP already on east"
    if defect == "forced":
        await apb.write(regs.MSP, 1 | MSP_FORCE_PROTECTION << 4)
        await host.commit(wait=False)
    else:
        lines["w"].builder.los = True
    queued = h.cycle()

    async def watch():
        words = [await status_word(host, 0, g) & (STS_AIS | STS_HIT) for g in GROUPS]
        los = await apb.read(regs.line_sts(0)) & regs.LINE_LOS
        return (await apb.read(regs.GLOBAL_STS) & GLOBAL_MSP_EAST,) + tuple(words) + (los,)

    trail = await poll(h, watch, 12 * FC, step=FC // 16)
    seen = first(trail, lambda v: v[0])
    assert seen is not None, "MSP did not move to east"
    switch = switch_instant(dut, seen)
    declared = None
    if defect == "los":
        declared = first(trail, lambda v: v[3])
        assert declared is not None and declared <= seen, "MSP moved before LOS was seen on the west line"
        assert switch - declared <= FC + FC // 16, f"MSP moved {(switch - declared) / FC:.2f} frames after LOS"
    await h.run_frames(10)
    h.stop()
    dut._log.info(f"{defect}: MSP moved {(switch - queued) / FC:.2f} frames after the request, status (frames "
                  f"from the switch, (east, E3 word 0, DS3 word 0, LOS)): {[((c - switch) / FC, v) for c, v in trail]}")

    faults = []
    for g, name in GROUPS.items():
        hit = first(trail, lambda v: v[1 + g] & STS_HIT)
        ais = first(trail, lambda v: v[1 + g] & STS_AIS, switch)
        if hit is None:
            faults.append(f"{name} group {g}: MSP hit bit never read")
        if ais is not None and defect == "forced":
            faults.append(f"{name} group {g}: TU-3 AIS shown to the host at cycle {ais}")
        sink = egress_of(h, g, lines, times, start)
        cycles, data, _ = sink.arrays()
        found, old, new = msp_hit_faults(cycles, data, lines["w"].sources[g], lines["e"].sources[g], switch, 80,
                                         name, declared)
        dut._log.info(f"{name} group {g}: old line runs {old}, new line runs {new}")
        faults += [f"{name} group {g}: {f}" for f in found]
    for fault in faults:
        dut._log.info(fault)
    assert not faults, f"{len(faults)} faults, first {faults[0]}"


@cocotb.test()
async def msp_forced_switch(dut):
    """Forced MSP switch with the E3 and DS3 in the moved VC-4; the hit rule on both groups."""
    await msp_case(dut, "forced")


@cocotb.test()
async def msp_line_los(dut):
    """MSP switch on LOS of the working line, with the E3 and DS3 in the moved VC-4."""
    await msp_case(dut, "los")
