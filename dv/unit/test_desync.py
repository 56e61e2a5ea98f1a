"""Desynchronizer testbench: C-12 sources through both lanes, checked against the source E1 timelines."""

import fcntl
import hashlib
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import cpd_sim  # noqa: E402
from model.desync import run_unit  # noqa: E402
from desync_stim import Path as TuPath, Stimulus  # noqa: E402

HERE = Path(__file__).resolve().parent
LOOP_CFG = dict(leak_rate=0, acq_frames=120, kp_shift=6, ki_shift=12, acq_kp_shift=2, acq_ki_shift=3)
RESET_CFG = dict(leak_rate=0, acq_frames=16, kp_shift=6, ki_shift=12, acq_kp_shift=3, acq_ki_shift=8)


@cocotb.test()
async def stream(dut):
    """Clock the harness until its stimulus file is used up."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.done)
    assert int(dut.slot_errors.value) == 0, "egress slot did not advance by one every cycle"


def run_rtl(name, stim, sel, rst_n, cfg, seed=1, reg_at=None, leak_schedule=(), vc3=None, extra=(), shared=False):
    """Write the stimulus, run the harness, return (bytes, slips, register responses).

    leak_schedule lists (cycle, leak_rate) pairs, each rate taking effect in its cycle. vc3 holds one lane A
    VC-3 beat word per cycle (0 for none), and extra lists further plusargs. With shared, a run of the same
    stimulus, settings and sources that has already finished in folder NAME is read instead of run again.
    """
    build = cpd_sim.BUILD / name
    build.mkdir(parents=True, exist_ok=True)
    stim_file = build / "stim.txt"
    out_file = build / "egress.txt"
    done = build / "egress.key"
    files = cpd_sim.rtl_files("desync") + [HERE / "tb_desync.sv"]
    with open(build.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stim.write(stim_file, rst_n, sel)
        plus = [f"+stim={stim_file}", f"+out={out_file}"] + [f"+{k}={v}" for k, v in cfg.items()] + list(extra)
        if vc3 is not None:
            vc3_file = build / "vc3.txt"
            np.savetxt(vc3_file, vc3, fmt="%x")
            plus.append(f"+vc3={vc3_file}")
        if reg_at is not None:
            plus.append(f"+reg_at={reg_at}")
        for i, (cycle, rate) in enumerate(leak_schedule):
            plus += [f"+leak_cycle{i}={cycle}", f"+leak_value{i}={rate}"]
        key = hashlib.sha1(stim_file.read_bytes())
        key.update(repr((plus, seed, stim.n, [(f.name, f.stat().st_mtime_ns) for f in files])).encode())
        if not shared or not done.exists() or done.read_text() != key.hexdigest():
            done.unlink(missing_ok=True)
            cpd_sim.run("tb_desync", files, "test_desync", name, n=stim.n, seed=seed, plusargs=plus,
                        test_dir=build, public=[])
            if shared:
                done.write_text(key.hexdigest())
    out, slips, regs = [], [], []
    for line in out_file.read_text().splitlines():
        f = line.split()
        if f[0] == "B":
            out.append(tuple(int(x) for x in f[1:]))
        elif f[0] == "S":
            slips.append(int(f[1]))
        elif f[0] == "R":
            regs.append(tuple(int(x) for x in f[1:]))
    return out, slips, regs


def stamp_abs(n, cycle, stamp, time16):
    """Unwrapped stamp, from the port's trib_time and the TTB definition."""
    ttb = cycle * 2048 // (1215 * n)
    assert ttb & 0xFFFF == time16, "trib_time in the record does not follow the TTB definition"
    return ttb + ((stamp - time16) & 0xFFFF)


def egress_by_e1(out):
    per = {}
    for cycle, e1, data, stamp, time16 in out:
        per.setdefault(e1, []).append((cycle, data, stamp, time16))
    return per


def source_bytes(src):
    """Source bits as a bytes object of 0/1 values, for searching."""
    return bytes(src.bits[:src.sent].tolist())


def align(rows, sbits, run=6):
    """Source bit index of the first bit of every egress byte, or -1.

    A byte is placed when it starts or continues a run of at least RUN bytes that follow the source bit
    stream at a unique offset; bytes outside every run are all-ones or not source data.
    """
    data = np.array([r[1] for r in rows], dtype=np.uint8)
    bits = np.frombuffer(sbits, dtype=np.uint8)
    k = np.full(len(data), -1, dtype=np.int64)
    i = 0
    while i + run <= len(data):
        pattern = np.unpackbits(data[i:i + run]).tobytes()
        at = sbits.find(pattern)
        if at < 0 or sbits.find(pattern, at + 1) >= 0:
            i += 1
            continue
        m = min(len(data) - i, (len(bits) - at) // 8)
        expect = np.packbits(bits[at:at + 8 * m])
        bad = np.nonzero(expect != data[i:i + m])[0]
        end = i + (int(bad[0]) if len(bad) else m)
        k[i:end] = at + 8 * np.arange(end - i)
        i = end
    return k.tolist()


def runs_of(k):
    """Contiguous runs (first index, last index) of aligned bytes."""
    runs = []
    start = None
    for i, v in enumerate(k):
        contiguous = start is not None and v >= 0 and k[i - 1] >= 0 and v == k[i - 1] + 8
        if v >= 0 and not contiguous:
            if start is not None:
                runs.append((start, i - 1))
            start = i
        elif v < 0 and start is not None:
            runs.append((start, i - 1))
            start = None
    if start is not None:
        runs.append((start, len(k) - 1))
    return runs


def phases(n, rows, k, src):
    """(cycle, phase in sixteenths) of every aligned byte: stamp minus the source instant of its first bit."""
    res = []
    for (cycle, _, stamp, time16), kb in zip(rows, k):
        if kb >= 0:
            res.append((cycle, stamp_abs(n, cycle, stamp, time16) - src.bit_time(kb)))
    return np.array(res, dtype=float).reshape(-1, 2)


def peak_to_peak(ph, frame_cycles, first_frame, window=32):
    """Largest peak-to-peak phase over any WINDOW consecutive frames from FIRST_FRAME on, in UI."""
    frames = (ph[:, 0] // frame_cycles).astype(int)
    keep = frames >= first_frame
    frames, values = frames[keep], ph[keep, 1]
    lo = {}
    hi = {}
    for f, v in zip(frames, values):
        lo[f] = min(lo.get(f, v), v)
        hi[f] = max(hi.get(f, v), v)
    worst = 0.0
    keys = sorted(lo)
    for a in keys:
        span = [f for f in keys if a <= f < a + window]
        if span[-1] - a < window - 1:
            break
        worst = max(worst, max(hi[f] for f in span) - min(lo[f] for f in span))
    return worst / 16.0


def check_port_rules(n, per, e1s):
    """Every byte obeys the issue window, and stamps of one E1 advance by a byte period."""
    for e1 in e1s:
        rows = per.get(e1, [])
        for cycle, _, stamp, time16 in rows:
            lead = (stamp - time16) & 0xFFFF
            assert 384 <= lead < 512, f"E1 {e1} cycle {cycle}: stamp {lead} ahead of trib_time"
        abs_stamps = [stamp_abs(n, c, s, t) for c, _, s, t in rows]
        steps = np.diff(abs_stamps)
        if len(steps):
            assert steps.min() >= 118 and steps.max() <= 138, f"E1 {e1}: stamp step {steps.min()}..{steps.max()}"


def expected_shift(kind, ptr_before):
    """Mean E1 phase change of one TU-12 adjustment, in sixteenths of a UI, from the C-12 structure.

    The adjustment moves every VC-12 byte by one TU-12 byte slot, and the four bytes that cross a V byte
    by two, so the mean delay of the data is (1024 + data bits of those four bytes) / 144 bits per slot.
    """
    from desync_stim import c12_data_bits
    ptr_old_frame = ptr_before if kind == "inc" else (ptr_before - 1) % 140
    crossing = [((34 + 35 * b) - ptr_old_frame) % 140 for b in range(4)]
    bits = 1024 + sum(c12_data_bits(j) for j in crossing)
    shift = 16.0 * bits / 144.0
    return shift if kind == "inc" else -shift


OFFSETS = (0, 20, -20, 50, -50, 7, -33)
LEAK_CASES = {
    # E1: (pointer, adjustment) at offsets 0, +20, +50, -50, -20 and +7 ppm; pointers 0, 34, 35 and 105
    # put POH or stuff next to the V bytes, 17 and 90 put data there
    7: (0, "inc"),
    1: (17, "inc"),
    3: (34, "dec"),
    4: (90, "dec"),
    9: (35, "inc"),
    12: (105, "dec"),
}
LEAK_MF = 63


def test_desync_traffic_jitter_leak():
    """63 E1s at offsets up to 50 ppm: bit exactness, issue rule, jitter, and single TU-12 adjustments."""
    frames = 330
    stim = Stimulus(1, frames, seed=11)
    events = {}
    for e1 in range(stim.e1s):
        src = stim.add_source(e1, OFFSETS[e1 % len(OFFSETS)])
        ptr, kind = LEAK_CASES.get(e1, ((e1 * 29) % 140, None))
        path = TuPath(e1=e1, ptr=ptr, events={LEAK_MF: kind} if kind else {})
        stim.place(0, e1, path, src)
        if kind:
            events[e1] = (kind, ptr)
    sel = stim.selection()
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    out, slips, _ = run_rtl("desync_traffic", stim, sel, rst_n, LOOP_CFG, seed=3)
    assert not slips, f"slips at cycles {slips[:8]}"
    per = egress_by_e1(out)
    check_port_rules(1, per, range(stim.e1s))
    fc = stim.frame_cycles
    worst = 0.0
    report = []
    for e1 in range(stim.e1s):
        rows = per[e1]
        src = stim.sources[e1]
        k = align(rows, source_bytes(src))
        runs = runs_of(k)
        assert runs, f"E1 {e1}: no data"
        first, last = runs[0][0], runs[-1][1]
        assert len(runs) == 1 and last >= len(rows) - 2, f"E1 {e1}: data runs {runs[:4]} of {len(rows)} bytes"
        assert rows[first][0] < 8 * fc, f"E1 {e1}: data only from cycle {rows[first][0]}"
        assert all(r[1] == 0xFF for r in rows[:first]), f"E1 {e1}: non-AIS byte before the path started"
        ph = phases(1, rows, k, src)
        if e1 not in events:
            pp = peak_to_peak(ph, fc, 240)
            worst = max(worst, pp)
            report.append((e1, OFFSETS[e1 % len(OFFSETS)], pp))
    print("jitter, UI peak-to-peak over any 32 frames from frame 240:")
    for off in OFFSETS:
        vals = [pp for _, o, pp in report if o == off]
        print(f"  {off:+3d} ppm: worst {max(vals):.3f}, mean {np.mean(vals):.3f} over {len(vals)} E1s")
    assert worst <= 0.25, f"jitter {worst:.3f} UI peak-to-peak"

    print("single TU-12 adjustment, leak_rate 0:")
    for e1, (kind, ptr) in events.items():
        rows = per[e1]
        src = stim.sources[e1]
        k = align(rows, source_bytes(src))
        ph = phases(1, rows, k, src)
        flag = stim.lanes[0].inc if kind == "inc" else stim.lanes[0].dec
        at = int(np.nonzero(flag & (stim.lanes[0].pos == e1))[0][0])
        before = ph[(ph[:, 0] >= at - 24 * fc) & (ph[:, 0] < at), 1]
        window = ph[(ph[:, 0] >= at - 8 * fc), :]
        after = ph[ph[:, 0] >= at + 64 * fc, 1]
        step = np.abs(np.diff(window[:, 1])).max() / 16.0
        target = before.mean() + expected_shift(kind, ptr)
        settled = np.abs(after - target).max() / 16.0
        moved = (after.mean() - before.mean()) / 16.0
        print(f"  E1 {e1} ({OFFSETS[e1 % len(OFFSETS)]:+d} ppm) {kind} at pointer {ptr}: largest step {step:.3f} UI, moved {moved:+.3f} UI "
              f"(expected {expected_shift(kind, ptr) / 16:+.3f}), worst offset after 64 frames {settled:.3f} UI")
        assert step <= 0.125 + 0.002, f"E1 {e1}: phase step {step:.3f} UI"
        assert settled <= 0.25, f"E1 {e1}: not absorbed within 64 frames ({settled:.3f} UI off)"


def frames_to_cycles(stim, a, b):
    return (a * stim.frame_cycles, b * stim.frame_cycles - 1)


def test_desync_protection():
    """Squelch, the R10 rule, SNCP hand-over at equal corrected fill, and the adjustment count reload."""
    frames = 200
    stim = Stimulus(1, frames, seed=23)
    fc = stim.frame_cycles
    f2c = lambda a, b: frames_to_cycles(stim, a, b)  # noqa: E731
    sel_b = {}
    squelch = {}
    for e1 in range(24):
        src = stim.add_source(e1, OFFSETS[e1 % len(OFFSETS)])
        a = TuPath(e1=e1, ptr=(e1 * 13) % 140)
        b = TuPath(e1=e1, ptr=(e1 * 13 + 23 + e1) % 140)
        if e1 == 10:
            # both copies in defect, selected copy squelched
            a.gaps = [f2c(100, 110)]
            b.gaps = [f2c(100, 110)]
            squelch[e1] = [f2c(100, 112)]
        if e1 == 11:
            # both copies in defect, B recovers first and takes over
            a.gaps = [f2c(100, 125)]
            b.gaps = [f2c(100, 106)]
            squelch[e1] = [f2c(100, 106)]
            sel_b[e1] = [f2c(106, frames)]
        if 12 <= e1 <= 15:
            sel_b[e1] = [f2c(150, frames)]
        if e1 == 16:
            # B carried an increment long ago, so its adjustment count differs from A's
            b.events = {15: "inc"}
            sel_b[e1] = [f2c(150, frames)]
        if e1 == 17:
            # B is back from a defect just before the switch and has not refilled
            b.gaps = [f2c(140, 149)]
            sel_b[e1] = [(149 * fc + fc // 2, frames * fc - 1)]
        if e1 == 20:
            # half a frame of A is lost without a defect: destuffing restarts and the store runs dry
            a.gaps = [(100 * fc, 100 * fc + fc // 2)]
        stim.place(0, e1, a, src)
        stim.place(1, e1, b, src)
    sel = stim.selection(sel_b=sel_b, squelch=squelch)
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    out, slips, _ = run_rtl("desync_protection", stim, sel, rst_n, LOOP_CFG, seed=5)
    assert slips and all(100 * fc <= c < 108 * fc for c in slips), f"slips at cycles {slips[:8]}"
    print(f"{len(slips)} slip(s) after the lost half frame of E1 20, at cycles {slips}")
    per = egress_by_e1(out)
    check_port_rules(1, per, range(stim.e1s))
    lat = 13 + 8

    for e1 in range(24):
        rows = per[e1]
        src = stim.sources[e1]
        k = align(rows, source_bytes(src))
        runs = runs_of(k)
        cycles = np.array([r[0] for r in rows])
        if e1 < 10 or (18 <= e1 and e1 != 20):
            assert len(runs) == 1 and runs[0][1] >= len(rows) - 2, f"E1 {e1}: runs {runs[:4]}"
        if e1 == 20:
            # a slip may repeat or skip bytes once; afterwards the stream is contiguous again
            assert 2 <= len(runs) <= 3 and runs[-1][1] >= len(rows) - 2, f"E1 20: runs {runs[:4]}"
            assert k[runs[-1][0]] > k[runs[0][1]], "E1 20: the stream went back after the slips"
        if e1 in (10, 11, 17):
            gap_start = (100 if e1 != 17 else 140) * fc
            clear = {10: 112 * fc, 11: 106 * fc, 17: 149 * fc + fc // 2}[e1]
            stale_limit = stim.ttb(gap_start)
            after = [i for i, c in enumerate(cycles) if c >= clear + lat]
            late = [i for i in after if k[i] >= 0 and src.bit_time(k[i]) < stale_limit]
            assert not late, f"E1 {e1}: {len(late)} bytes written before the defect left after it"
            data_after = [i for i in after if k[i] >= 0]
            assert data_after, f"E1 {e1}: no data after the defect"
            first = data_after[0]
            assert all(rows[i][1] == 0xFF for i in after if i < first), f"E1 {e1}: non-AIS before refill"
            assert all(k[i] >= 0 for i in range(first, len(rows))), f"E1 {e1}: data broken after refill"
            wait_frames = (rows[first][0] - clear) / fc
            print(f"E1 {e1}: all-ones for {wait_frames:.2f} frames after the defect cleared, "
                  f"no pre-defect byte afterwards")
        if e1 == 10:
            spans = [i for i, c in enumerate(cycles) if 100 * fc + lat <= c < 112 * fc]
            assert spans and all(rows[i][1] == 0xFF for i in spans), "E1 10: data while squelched"
            abs_stamps = [stamp_abs(1, rows[i][0], rows[i][2], rows[i][3]) for i in spans]
            assert set(np.diff(abs_stamps).tolist()) <= {128}, "E1 10: AIS not at the nominal rate"
        if 12 <= e1 <= 16:
            switch = 150 * fc + lat
            assert len(runs) == 2 and runs[1][1] >= len(rows) - 2, f"E1 {e1}: runs {runs[:4]}"
            assert rows[runs[1][0]][0] >= switch - 64, f"E1 {e1}: discontinuity before the switch"
            assert runs[1][0] == runs[0][1] + 1, f"E1 {e1}: bytes lost at the hand-over"
            jump = (k[runs[1][0]] - k[runs[0][1]] - 8)
            # the stamps carry on from the old copy's timeline: the largest step seen by the E1 output
            window = [i for i, c in enumerate(cycles) if switch - 8 * fc <= c < switch + 40 * fc]
            ideal = 128.0 / src.ratio
            track = np.array([stamp_abs(1, rows[i][0], rows[i][2], rows[i][3]) - ideal * n
                              for n, i in enumerate(window)])
            step = np.abs(np.diff(track)).max() / 16.0
            drift = (track[-64:].mean() - track[:64].mean()) / 16.0
            print(f"E1 {e1}: hand-over skipped {jump:+d} bits, largest stamp step {step:.3f} UI, "
                  f"phase moved {drift:+.3f} UI in 40 frames")
            assert step <= 0.125 + 0.002, f"E1 {e1}: stamp step {step:.3f} UI at the hand-over"
            assert abs(drift) <= 4.5, f"E1 {e1}: phase moved {drift:.3f} UI after the hand-over"


def compare_with_model(stim, sel, rst_n, out, slips, leak_schedule=(), trace=None, cfg=LOOP_CFG):
    """Every egress byte, stamp and slip against the loop model written from the unit document."""
    model_out, model_slips = run_unit(stim, sel, cfg, rst_n, leak_schedule, trace)
    model = {(c, e): (d, s) for c, e, d, s, _ in model_out if c < stim.cycles - 1}
    rtl = {(c, e): (d, s) for c, e, d, s, _ in out if c < stim.cycles - 1}
    diff = sorted(k for k in set(model) | set(rtl) if model.get(k) != rtl.get(k))
    assert not diff, f"{len(diff)} egress differences, first {[(k, model.get(k), rtl.get(k)) for k in diff[:4]]}"
    assert sorted(c for c, _ in model_slips if c < stim.cycles - 1) == sorted(slips)
    return len(rtl), model_slips


def test_desync_model_reset_and_table():
    """Bit-exact against the model, with a reset in mid-traffic and table reads right after it."""
    frames = 40
    stim = Stimulus(1, frames, seed=31)
    fc = stim.frame_cycles
    for e1 in range(stim.e1s):
        src = stim.add_source(e1, OFFSETS[e1 % len(OFFSETS)])
        a = TuPath(e1=e1, ptr=(e1 * 41) % 140)
        b = TuPath(e1=e1, ptr=(e1 * 41 + 7) % 140)
        if e1 % 9 == 4:
            a.events = {3: "inc", 7: "dec"}
        if e1 % 9 == 5:
            a.gaps = [(9 * fc, 11 * fc)]
        stim.place(0, e1, a, src)
        stim.place(1, e1, b, src)
    sel_b = {e1: [(12 * fc + e1 * 100, frames * fc - 1)] for e1 in range(0, stim.e1s, 3)}
    squelch = {e1: [(9 * fc, 11 * fc + 500)] for e1 in range(5, stim.e1s, 9)}
    sel = stim.selection(sel_b=sel_b, squelch=squelch)
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    reset_at = 25 * fc + 777
    rst_n[reset_at:reset_at + 6] = 0
    # the harness raises the request one cycle after reg_at, which is the first cycle out of reset
    out, slips, regs = run_rtl("desync_model", stim, sel, rst_n, LOOP_CFG, seed=7, reg_at=reset_at + 5)
    count, _ = compare_with_model(stim, sel, rst_n, out, slips)
    print(f"{count} egress bytes equal to the model, reset at cycle {reset_at}")
    after = [r for r in out if r[0] >= reset_at]
    assert after and min(r[0] for r in after) >= reset_at + 6 + stim.e1s, "egress before the RAMs were cleared"
    # table port: read E1 5, a refused write, an index out of range
    assert [(r[1], r[2], r[3]) for r in regs] == [(5, 0, 0), (5, 1, 1), (stim.e1s, 0, 1)], regs
    assert regs[0][0] >= reset_at + 6 + stim.e1s, "table answered while the RAMs were being cleared"
    period = regs[0][4] >> 16
    assert 0x7800 <= period <= 0x8800, f"period word {period:#x}"


def test_desync_large_build():
    """STM-16: a subset of E1s across the slots, bit-exact against the model and checked for order."""
    frames = 10
    stim = Stimulus(16, frames, seed=41)
    active = [0, 1, 62, 63, 200, 517, 777, 1007]
    for e1 in active:
        src = stim.add_source(e1, OFFSETS[e1 % len(OFFSETS)])
        stim.place(0, e1, TuPath(e1=e1, ptr=(e1 * 3) % 140), src)
        stim.place(1, e1, TuPath(e1=e1, ptr=(e1 * 3 + 11) % 140), src)
    sel = stim.selection(sel_b={517: [(6 * stim.frame_cycles, frames * stim.frame_cycles - 1)]})
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    out, slips, _ = run_rtl("desync_large", stim, sel, rst_n, LOOP_CFG, seed=9)
    assert not slips
    per = egress_by_e1(out)
    check_port_rules(16, per, range(stim.e1s))
    for e1 in range(stim.e1s):
        rows = per.get(e1, [])
        assert len(rows) >= 30 * frames, f"E1 {e1}: {len(rows)} bytes"
        if e1 not in active:
            assert all(r[1] == 0xFF for r in rows), f"E1 {e1}: data on an E1 without a path"
            continue
        k = align(rows, source_bytes(stim.sources[e1]))
        runs = runs_of(k)
        assert runs and runs[-1][1] >= len(rows) - 2, f"E1 {e1}: runs {runs[:4]}"
        assert len(runs) == (2 if e1 == 517 else 1), f"E1 {e1}: runs {runs[:4]}"
    count, _ = compare_with_model(stim, sel, rst_n, out, slips)
    print(f"large build: {count} egress bytes equal to the model")


START_PPM = tuple(range(-50, 55, 5))
PATH_START_FRAMES = 256
START_FRAMES = PATH_START_FRAMES + 104


@lru_cache(maxsize=None)
def path_start_run():
    """63 E1s at 21 offsets from -50 to +50 ppm, each path starting after reset, at the reset loop settings.

    Returns the stimulus, the egress records by E1, and the phase of every E1 as (cycle, sixteenths). The two
    tests that check this run share its folder, and whichever worker comes first simulates it.
    """
    stim = Stimulus(1, START_FRAMES, seed=53)
    for e1 in range(stim.e1s):
        src = stim.add_source(e1, START_PPM[e1 % len(START_PPM)])
        stim.place(0, e1, TuPath(e1=e1, ptr=(e1 * 53 + 11) % 140), src)
    sel = stim.selection()
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    out, slips, _ = run_rtl("desync_path_start", stim, sel, rst_n, RESET_CFG, seed=19, shared=True)
    assert not slips, f"slips at cycles {slips[:8]}"
    per = egress_by_e1(out)
    phase = {}
    for e1 in range(stim.e1s):
        rows = per[e1]
        src = stim.sources[e1]
        k = align(rows, source_bytes(src))
        runs = runs_of(k)
        assert len(runs) == 1 and runs[0][1] >= len(rows) - 2, f"E1 {e1}: data runs {runs[:4]}"
        assert all(r[1] == 0xFF for r in rows[:runs[0][0]]), f"E1 {e1}: non-AIS byte before the path started"
        phase[e1] = phases(1, rows, k, src)
    return stim, sel, rst_n, out, slips, per, phase


def settled_jitter(stim, ph):
    """Peak-to-peak over any 32 frames from the frame 256 frames after the one that holds the first data byte,
    in UI, and the number of frames judged."""
    fc = stim.frame_cycles
    first = int(ph[0, 0] // fc) + PATH_START_FRAMES
    judged = stim.cycles // fc - first
    assert judged >= 96, f"only {judged} frames judged"
    return peak_to_peak(ph, fc, first), judged


def test_desync_path_start_reset_settings():
    """Path starts at the reset loop settings: order, issue rule and every byte against the model."""
    stim, sel, rst_n, out, slips, per, phase = path_start_run()
    check_port_rules(1, per, range(stim.e1s))
    count, _ = compare_with_model(stim, sel, rst_n, out, slips, cfg=RESET_CFG)
    print(f"{count} egress bytes equal to the model")
    print("phase against the source, UI peak-to-peak over any 32 frames from 256 frames after the path start, "
          "no fitted line:")
    for ppm in START_PPM:
        values = [settled_jitter(stim, phase[e1])[0] for e1 in range(stim.e1s)
                  if START_PPM[e1 % len(START_PPM)] == ppm]
        print(f"  {ppm:+3d} ppm: worst {max(values):.3f} over {len(values)} E1s")


def test_desync_path_start_settling():
    """Every E1 within 0.25 UI peak-to-peak over any 32 frames from 256 frames after its path start."""
    stim, _, _, _, _, _, phase = path_start_run()
    figures = {e1: settled_jitter(stim, phase[e1]) for e1 in range(stim.e1s)}
    worst = max(figures, key=lambda e1: figures[e1][0])
    pp, judged = figures[worst]
    print(f"worst {pp:.3f} UI, E1 {worst} at {START_PPM[worst % len(START_PPM)]:+d} ppm, {judged} frames judged")
    assert pp <= 0.25, f"{pp:.3f} UI peak-to-peak from 256 frames after the path start (E1 {worst})"


HANDOVER_PAIRS = {
    # (old copy pointer, new copy pointer): half a multiframe apart, so one copy is at the peak of its
    # fill ripple while the other is at its trough; 5 and 75 put data next to the V bytes, 34 and 105 not
    "data": (5, 75),
    "data, swapped": (75, 5),
    "no data": (34, 105),
    "no data, swapped": (105, 34),
}
HANDOVER_PPM = (-50, 0, 50)
HANDOVER_FRAME = 250


def handover_residual(n, rows, fit_from, fit_to):
    """Stamp of every egress byte against a line fitted over a quiet span before the switch, in UI."""
    times = np.array([stamp_abs(n, c, s, t) for c, _, s, t in rows], dtype=float)
    cycles = np.array([r[0] for r in rows])
    index = np.arange(times.size)
    span = (cycles >= fit_from) & (cycles < fit_to)
    slope, offset = np.polyfit(index[span], times[span], 1)
    return cycles, (times - (offset + slope * index)) / 16.0


def window_ptp(cycles, values, first, width):
    """Largest peak-to-peak of values over any span of WIDTH cycles starting at or after FIRST."""
    keep = cycles >= first
    cycles, values = cycles[keep], values[keep]
    worst = 0.0
    for i in range(0, cycles.size, 8):
        end = np.searchsorted(cycles, cycles[i] + width)
        if cycles[-1] < cycles[i] + width - 1:
            break
        worst = max(worst, float(values[i:end].max() - values[i:end].min()))
    return worst


def test_desync_handover_phase():
    """Forced SNCP hand-overs in both directions: egress phase step, total movement and settling."""
    frames = HANDOVER_FRAME + 110
    stim = Stimulus(1, frames, seed=47)
    fc = stim.frame_cycles
    cases = {}
    sel_b = {}
    pos_b = {}
    e1 = 0
    for direction in ("A to B", "B to A"):
        for pair, (old, new) in HANDOVER_PAIRS.items():
            for ppm in HANDOVER_PPM:
                src = stim.add_source(e1, ppm)
                ptr_a, ptr_b = (old, new) if direction == "A to B" else (new, old)
                # copy B sits in other VC-4 columns, so its TU-12 bytes arrive at other instants
                pos_b[e1] = (e1 + 37) % stim.e1s
                stim.place(0, e1, TuPath(e1=e1, ptr=ptr_a), src)
                stim.place(1, pos_b[e1], TuPath(e1=e1, ptr=ptr_b), src)
                switch = HANDOVER_FRAME * fc + e1 * (4 * fc // 24)
                sel_b[e1] = [(switch, stim.cycles - 1)] if direction == "A to B" else [(0, switch - 1)]
                cases[e1] = (direction, pair, ppm, switch)
                e1 += 1
    sel = stim.selection(sel_b=sel_b, pos_b=pos_b)
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    out, slips, _ = run_rtl("desync_handover", stim, sel, rst_n, LOOP_CFG, seed=13)
    assert not slips, f"slips at cycles {slips[:8]}"
    per = egress_by_e1(out)
    check_port_rules(1, per, range(stim.e1s))
    lat = 13 + 8
    worst = [0.0, 0.0, 0.0]
    print("SNCP hand-over, leak_rate 0: largest step, total movement, 32-frame p-p from 64 frames after (UI)")
    for e1, (direction, pair, ppm, switch) in cases.items():
        rows = per[e1]
        src = stim.sources[e1]
        k = align(rows, source_bytes(src))
        runs = runs_of(k)
        assert len(runs) == 2 and runs[1][1] >= len(rows) - 2, f"E1 {e1}: runs {runs[:4]}"
        assert runs[1][0] == runs[0][1] + 1, f"E1 {e1}: bytes lost at the hand-over"
        at = switch + lat
        cut = rows[runs[1][0]][0]
        assert abs(cut - at) <= 4 * stim.e1s, f"E1 {e1}: discontinuity away from the switch"
        jump = k[runs[1][0]] - k[runs[0][1]] - 8

        # step from the stamps alone, which run on across the switch
        cycles, residual = handover_residual(1, rows, at - 32 * fc, at - fc)
        around = (cycles >= at - fc) & (cycles < at + 96 * fc)
        step = float(np.abs(np.diff(residual[around])).max())

        # movement and settling against the source, with the bits skipped at the switch put back
        ph = phases(1, rows, k, src)
        moved_ph = ph[:, 1] + np.where(ph[:, 0] >= cut, 16.0 * jump / src.ratio, 0.0)
        base = moved_ph[(ph[:, 0] >= at - 16 * fc) & (ph[:, 0] < at)].mean()
        moved = float(np.abs(moved_ph[ph[:, 0] >= at] - base).max()) / 16.0
        settled = window_ptp(ph[:, 0], ph[:, 1] / 16.0, at + 64 * fc, 32 * fc)
        worst = [max(worst[0], step), max(worst[1], moved), max(worst[2], settled)]
        print(f"  E1 {e1:2d} {direction}, pointers {pair:16s} {ppm:+3d} ppm: skipped {jump:+4d} bits, step {step:.3f}, "
              f"moved {moved:.3f}, p-p {settled:.3f}")
    print(f"worst: step {worst[0]:.3f} UI, movement {worst[1]:.3f} UI, p-p from 64 frames {worst[2]:.3f} UI")
    assert worst[0] <= 0.125 + 0.002, f"phase step {worst[0]:.3f} UI at a hand-over"
    assert worst[1] <= 8.0, f"phase moved {worst[1]:.3f} UI across a hand-over"
    assert worst[2] <= 0.25, f"{worst[2]:.3f} UI peak-to-peak over 32 frames from 64 frames after a hand-over"


# frames spent at leak_rate 0 to 7 from frame LEAK_FIRST on, each the shortest that holds two turns of its
# leak bit after the first visit
LEAK_WINDOWS = (2, 3, 4, 8, 16, 32, 48, 128)
LEAK_FIRST = 16
# acquisition leaks on every visit, so it must end before the first window
LEAK_CFG = dict(LOOP_CFG, acq_frames=8)
LEAK_ADJUST = {
    # E1: (pointer, adjustment), taken in the frame with V3 just before the window of leak_rate E1;
    # pointers 17, 5, 60 and 90 put data next to the V bytes
    0: (17, "inc"),
    1: (34, "dec"),
    2: (90, "dec"),
    3: (0, "inc"),
    4: (5, "inc"),
    5: (105, "dec"),
    6: (60, "inc"),
    7: (120, "dec"),
}
OVERFLOW_E1 = 8
HALF_FRAME = 1215


def test_desync_leak_rates_and_overflow():
    """Every leak rate once against the model and the half-frame scaling rule, and one counted overflow slip."""
    frames = LEAK_FIRST + sum(LEAK_WINDOWS) + 2
    stim = Stimulus(1, frames, seed=53)
    fc = stim.frame_cycles
    starts = [LEAK_FIRST + sum(LEAK_WINDOWS[:r]) for r in range(len(LEAK_WINDOWS))]
    schedule = [(f * fc, r) for r, f in enumerate(starts)]
    for e1, (ptr, kind) in LEAK_ADJUST.items():
        src = stim.add_source(e1, OFFSETS[e1 % len(OFFSETS)])
        stim.place(0, e1, TuPath(e1=e1, ptr=ptr, events={starts[e1] // 4 - 1: kind}), src)
    # a decrement every fourth multiframe raises the store fill by a byte each time, while the credit keeps
    # the loop from following it, so the store overflows long before the leak can drain it
    src = stim.add_source(OVERFLOW_E1, 20)
    decrements = {m: "dec" for m in range(2, frames // 4, 4)}
    stim.place(0, OVERFLOW_E1, TuPath(e1=OVERFLOW_E1, ptr=50, events=decrements), src)
    sel = stim.selection()
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    out, slips, _ = run_rtl("desync_leak", stim, sel, rst_n, LEAK_CFG, seed=17, leak_schedule=schedule)
    trace = {e1: [] for e1 in LEAK_ADJUST}
    count, model_slips = compare_with_model(stim, sel, rst_n, out, slips, schedule, trace, LEAK_CFG)
    print(f"{count} egress bytes equal to the model across leak rates 0 to 7")
    per = egress_by_e1(out)
    check_port_rules(1, per, range(stim.e1s))

    # leak steps of the model, against one step every 2^leak_rate half frames
    print("leak steps: rate, interval in half frames (spec, measured), steps per adjustment, absorption in frames")
    for rate, first in enumerate(starts):
        begin, end = first * fc, (first + LEAK_WINDOWS[rate]) * fc
        period = HALF_FRAME << rate
        intervals = []
        for e1, visits in trace.items():
            if e1 > rate:
                continue
            acc = dict(visits)
            cycles = [c for c, _ in visits]
            steps = [c for p, c in zip(cycles, cycles[1:])
                     if begin <= c < end and abs(acc[p]) >= 256 and abs(acc[c] - acc[p]) == 256
                     and abs(acc[c]) < abs(acc[p])]
            # a step at the window's first visit compares the leak bit with that of the rate before
            steps = [c for c in steps if c >= begin + 63]
            intervals += [b - a for a, b in zip(steps, steps[1:])]
            # one step for each half-frame count that is a multiple of 2^leak_rate inside the window
            turns = range(2 * first + 1, 2 * (first + LEAK_WINDOWS[rate]))
            expected = sum(1 for h in turns if h % (1 << rate) == 0)
            assert len(steps) == expected, \
                f"leak rate {rate}, E1 {e1}: {len(steps)} steps in {LEAK_WINDOWS[rate]} frames, expected {expected}"
        assert intervals, f"leak rate {rate}: no leak interval seen"
        assert all(abs(i - period) < 63 for i in intervals), f"leak rate {rate}: intervals {sorted(set(intervals))}"
        mean = float(np.mean(intervals))
        # whole sixteenths of a UI that the leak removes after E1 rate's own adjustment
        quanta = int(abs(expected_shift(LEAK_ADJUST[rate][1], LEAK_ADJUST[rate][0])))
        print(f"  {rate}: {period // HALF_FRAME:3d}, {mean / HALF_FRAME:7.3f} over {len(intervals)} intervals, "
              f"{quanta} quanta, {quanta * mean / fc:7.1f} frames")

    # the leak E1s carry every bit once and in order
    for e1 in LEAK_ADJUST:
        rows = per[e1]
        runs = runs_of(align(rows, source_bytes(stim.sources[e1])))
        assert len(runs) == 1 and runs[0][1] >= len(rows) - 2, f"E1 {e1}: runs {runs[:4]}"

    # overflow: one counted slip, a re-centre that skips bytes forward, and contiguous data on either side
    assert len(slips) == 1 and [e for _, e in model_slips] == [OVERFLOW_E1], f"slips {model_slips}"
    rows = per[OVERFLOW_E1]
    k = align(rows, source_bytes(stim.sources[OVERFLOW_E1]))
    runs = runs_of(k)
    assert len(runs) == 2 and runs[1][1] >= len(rows) - 2, f"E1 {OVERFLOW_E1}: runs {runs[:4]}"
    assert runs[1][0] == runs[0][1] + 1, f"E1 {OVERFLOW_E1}: all-ones or lost bytes at the slip"
    skipped = k[runs[1][0]] - k[runs[0][1]] - 8
    cut = rows[runs[1][0]][0]
    assert abs(cut - slips[0]) <= 2 * stim.e1s, f"E1 {OVERFLOW_E1}: discontinuity away from the slip"
    # an overflow finds 25 or 26 bytes waiting, and the re-centre keeps 13 of them
    assert skipped % 8 == 0 and 8 * 12 <= skipped <= 8 * 13, f"E1 {OVERFLOW_E1}: {skipped} bits skipped"
    taken = sum(1 for m in decrements if 4 * m + 2 < slips[0] / fc)
    print(f"overflow: {len(slips)} slip counted at frame {slips[0] / fc:.2f} after {taken} decrements, "
          f"{skipped} bits skipped by the re-centre, data contiguous before and after")


GROUP_VISITS = 21
GROUP_LATENCY = 13
GROUP_LEAD = 4096
# The group table flips at the start of frame 7, in the cycle in which the pass of group 0 is evaluated, so
# that pass still runs in E1 mode. The VC-3s arrive from the same frame on.
GROUP_COMMIT_FRAME = 7
GROUP_DELAY = GROUP_COMMIT_FRAME * 2430
GROUP_E1S = 1
# the DS3 group returns to E1 mode at the start of this frame
GROUP_BACK_FRAME = 13
GROUP_CASES = (
    # group and TUG-3 k, rate, mode code, time base step, source seed and offset, TU-3 pointer
    (0, "E3", 1, 11456, 61, 20, 300),
    (2, "DS3", 2, 14912, 62, -20, 17),
)


def vc3_beat_word(tug3, row, col, data, ptr, au_phase):
    """cpd_vc3_beat_t at N = 1: valid, tug3[1:0], row[3:0], col[6:0], data, inc, dec, ndf, ptr[9:0], au_phase[6:0]."""
    w = np.ones(np.shape(row), dtype=np.int64)
    for value, width in ((tug3, 2), (row, 4), (col, 7), (data, 8), (0, 1), (0, 1), (0, 1), (ptr, 10), (au_phase, 7)):
        w = (w << width) | np.asarray(value, dtype=np.int64)
    return w


def group_drop(name, k, seed, ppm, pointer, frames):
    """Drop chain of the model for one group, and the lane A beats of its TUG-3, GROUP_DELAY cycles late."""
    from model.e1 import E1Source as BitSource
    from model.vc3_loop import C3DropChain
    chain = C3DropChain(name, BitSource(seed, ppm), pointer=pointer, k=k, group=k)
    chain.send(frames - GROUP_COMMIT_FRAME + 2)
    chain._destuff()
    chain.beat_cycles = chain.beat_cycles + GROUP_DELAY
    chain.beat_frames = chain.beat_cycles // 2430
    tags = np.concatenate(chain.tags)
    index = tags % 10000 - 1000
    row = tags // 10000 % 10
    pointers = np.array(chain.index_tu3.pointers, np.int64)
    in_force = np.where(row >= 2, pointers[tags // 100000, 1], pointers[tags // 100000, 0])
    word = vc3_beat_word(k, index // 85, index % 85, np.concatenate(chain.data), in_force, chain.au_phases)
    return chain, chain.beat_cycles, word


def group_model(chain, k, mode, step, first_pass, end):
    """Bytes and status words of the group loop of the model for every pass from FIRST_PASS up to END.

    A pass is presented GROUP_LATENCY cycles ahead of its first visit at the port and takes t at the port.
    The half-frame count of the bench leaves out cycle 0, which falls in the reset.
    """
    from model.desync import DesyncConfig
    from model.vc3_loop import GroupLoop
    cfg = DesyncConfig(**LOOP_CFG)
    loop = GroupLoop(cfg)
    out, status = {}, {}
    for first in range(first_pass, end, 63):
        presented = first - GROUP_LATENCY
        pub, au = chain._published(presented)
        frame = presented // 2430
        leak_bit = ((-(-presented // 1215) - 1) >> cfg.leak_rate) & 1
        t = (first * step // 405) & 0xFFFF
        issued = loop.rotation(mode, t, (k, k), 0, 0, (pub, pub), (au, au), frame & 1, leak_bit,
                               chain._reader(presented), frame & 0xFFFF)
        for visit, (stamp, byte) in enumerate(issued):
            out[(first + visit, GROUP_VISITS * k + visit)] = (byte, stamp)
        s = loop.nco
        read_before = (s.I - (0 if s.ais else len(issued))) & 0x1FFF
        avail = ((pub.W >> 3) - read_before) & 0xFF
        status[first] = ((s.P >> 16) << 16) | (avail << 8) | (s.lane << 2) | (int(s.acq != 0) << 1) | s.ais
    assert chain.store_faults == 0, "the model read a store byte that was not there"
    return out, status


def check_group_egress(rows, step, first_pass):
    """Egress rule of one group on every pass: bytes from the first visit on, one per visit in stamp order,
    4,096 - R <= stamp - t0 < 4,096, and no due byte held back."""
    passes = {}
    for cycle, slot, data, stamp in rows:
        first = cycle - slot % GROUP_VISITS
        passes.setdefault(first, []).append((cycle - first, stamp))
    firsts = sorted(passes)
    assert firsts and firsts[0] == first_pass, f"first pass at {firsts[:1]}, expected {first_pass}"
    assert np.all(np.diff(firsts) == 63), "a pass without a byte"
    count = 0
    for i, first in enumerate(firsts):
        t0 = first * step // 405
        r = t0 - (first - 63) * step // 405
        visits = [v for v, _ in passes[first]]
        assert visits == list(range(len(visits))), f"pass at {first}: bytes at visits {visits}"
        ahead = [(stamp - t0) & 0xFFFF for _, stamp in passes[first]]
        assert all(GROUP_LEAD - r <= a < GROUP_LEAD for a in ahead), f"pass at {first}: stamps {ahead}"
        assert all(b > a for a, b in zip(ahead, ahead[1:])), f"pass at {first}: stamps out of order"
        if len(visits) < GROUP_VISITS and i + 1 < len(firsts):
            nxt = passes[firsts[i + 1]][0][1]
            assert ((nxt - t0 + 0x8000) & 0xFFFF) - 0x8000 >= GROUP_LEAD, f"pass at {first}: a due byte held"
        count += len(visits)
    return count


def check_group_bits(rows, chain):
    """All-ones, then bytes that carry the source bits once and in order to the end."""
    data = np.array([d for _, _, d, _ in rows], dtype=np.uint8)
    start = int(np.argmax(data != 0xFF))
    assert start > 0 and np.all(data[:start] == 0xFF), "no all-ones ahead of the data"
    bits = chain.source.bits(0, 8 * data.size + 200_000)
    sbits = bytes(bits.tolist())
    at = sbits.find(np.unpackbits(data[start:start + 16]).tobytes())
    assert at >= 0, "group data not found in the source"
    want = np.packbits(bits[at:at + 8 * (data.size - start)])
    bad = np.flatnonzero(want != data[start:])
    assert bad.size == 0, f"group byte {start + bad[0]} differs from the source"
    return data.size - start


def test_desync_groups_beside_e1s():
    """An E3 in group 0, 21 E1s in group 1 and a DS3 in group 2, committed at the start of frame 7, and the
    DS3 group back in E1 mode from frame 13.

    Every egress byte, stamp and slip equals the E1 model on the E1 slots and the group loop model on the
    group slots, every group byte keeps the egress rule, and TBL_DESYNC shows the E3's status in entry 0 and
    zero in entry 1. The E1s of the group that returns start new paths.
    """
    frames = GROUP_COMMIT_FRAME + 9
    stim = Stimulus(1, frames, seed=53)
    e1s = range(GROUP_VISITS * GROUP_E1S, GROUP_VISITS * (GROUP_E1S + 1))
    for e1 in e1s:
        src = stim.add_source(e1, OFFSETS[e1 % len(OFFSETS)])
        stim.place(0, e1, TuPath(e1=e1, ptr=(e1 * 37) % 140), src)
        stim.place(1, e1, TuPath(e1=e1, ptr=(e1 * 37 + 9) % 140), src)
    sel = stim.selection()
    rst_n = np.ones(stim.cycles, dtype=np.int64)
    rst_n[:4] = 0
    # the group table flips at the frame start and is seen from the cycle after it
    grp_at = GROUP_COMMIT_FRAME * stim.frame_cycles + 1
    assert (grp_at - 1) % 63 == 0, "the pass of group 0 is not evaluated at the frame start"
    vc3 = np.zeros(stim.cycles, dtype=np.int64)
    back_at = GROUP_BACK_FRAME * stim.frame_cycles + 1
    extra = [f"+grp_at={grp_at}", "+reg_index=0", "+reg_index2=1", f"+back_at={back_at}", "+back_group=2"]
    chains = {}
    for k, name, mode, step, seed, ppm, pointer in GROUP_CASES:
        chain, cycles, word = group_drop(name, k, seed, ppm, pointer, frames)
        keep = cycles < stim.cycles
        vc3[cycles[keep]] = word[keep]
        chains[k] = chain
        address = 0x80 | k
        extra += [f"+mode{k}={mode}", f"+addr_a{k}={address}", f"+addr_b{k}={address}"]
    reg_at = (GROUP_COMMIT_FRAME + 6) * stim.frame_cycles
    out, slips, regs = run_rtl("desync_groups", stim, sel, rst_n, LOOP_CFG, seed=5, reg_at=reg_at, vc3=vc3,
                               extra=extra)

    # a pass evaluated after the flip, 21 cycles ahead of its first visit at the port, is a group pass
    model_out, model_slips = run_unit(stim, sel, LOOP_CFG, rst_n)
    expected = {(c, e): (d, s) for c, e, d, s, _ in model_out}
    group_rows = {}
    statuses = {}
    last = stim.cycles - 2 * GROUP_VISITS
    back = {}
    for k, name, mode, step, seed, ppm, pointer in GROUP_CASES:
        first_pass = grp_at + 21 + (GROUP_VISITS * (k + 1) - grp_at - 21) % 63
        end = last
        if k == 2:
            end = back_at + 21 + (GROUP_VISITS * (k + 1) - back_at - 21) % 63
            back[k] = end
        for first in range(first_pass, stim.cycles + 63 if k != 2 else end, 63):
            for visit in range(GROUP_VISITS):
                expected.pop((first + visit, GROUP_VISITS * k + visit), None)
        model, status = group_model(chains[k], k, mode, step, first_pass, end)
        expected.update(model)
        statuses[k] = status
        group_rows[k] = (first_pass, sorted((c, e, d, s) for c, e, d, s, _ in out
                                            if e // GROUP_VISITS == k and first_pass <= c < end))

    # after the return the E1 model's E1s of that group have run on, while the unit starts them afresh
    restarted = {}
    for k, first in back.items():
        for key in [key for key in expected if key[0] >= first and key[1] // GROUP_VISITS == k]:
            del expected[key]
        for c, e, d, s, t in out:
            if c >= first and e // GROUP_VISITS == k:
                restarted.setdefault(e, []).append((c, d, s, t))
    rtl = {(c, e): (d, s) for c, e, d, s, _ in out
           if c < last and not any(c >= first and e // GROUP_VISITS == k for k, first in back.items())}
    expected = {key: v for key, v in expected.items() if key[0] < last}
    diff = sorted(key for key in set(expected) | set(rtl) if expected.get(key) != rtl.get(key))
    assert not diff, (f"{len(diff)} egress differences, first "
                      f"{[(key, expected.get(key), rtl.get(key)) for key in diff[:4]]}")
    assert not slips and not [c for c, _ in model_slips if c < last], "slips"

    # E1s beside the groups, against their sources
    per = egress_by_e1(out)
    check_port_rules(1, per, e1s)
    for e1 in e1s:
        rows = per[e1]
        runs = runs_of(align(rows, source_bytes(stim.sources[e1])))
        assert len(runs) == 1 and runs[0][1] >= len(rows) - 2, f"E1 {e1}: runs {runs[:4]}"

    # a path start sets T to t + 511 with t the TTB 7 cycles before the port, then all-ones at 128 a byte
    check_port_rules(1, restarted, restarted)
    for k, first in back.items():
        for e in range(GROUP_VISITS * k, GROUP_VISITS * (k + 1)):
            rows = restarted[e]
            c0, _, s0, _ = rows[0]
            assert c0 == first + e % GROUP_VISITS, f"E1 {e}: first byte at {c0} after the return at {first}"
            assert s0 == (stim.ttb_int(c0 - 7) + 511) & 0xFFFF, f"E1 {e}: no path start after the return"
            assert all(d == 0xFF for _, d, _, _ in rows), f"E1 {e}: data after the return"
            steps = np.diff([s for _, _, s, _ in rows]) & 0xFFFF
            assert np.all(steps == 128), f"E1 {e}: all-ones not at 128 a byte"

    report = []
    for k, name, mode, step, seed, ppm, pointer in GROUP_CASES:
        first_pass, rows = group_rows[k]
        count = check_group_egress(rows, step, first_pass)
        data = check_group_bits(rows, chains[k])
        report.append(f"{name}: {count} bytes by the egress rule, {data} data bytes in order")

    # the status of group 0 in entry 0, written back 17 cycles after its pass reaches the port
    assert [(r[1], r[2], r[3]) for r in regs] == [(0, 0, 0), (0, 1, 1), (stim.e1s, 0, 1), (1, 0, 0)], regs
    first = regs[0][0] - 17
    assert first in statuses[0], f"status answered at {regs[0][0]}, not after a pass of group 0"
    assert regs[0][4] == statuses[0][first], f"status {regs[0][4]:#x}, model {statuses[0][first]:#x}"
    assert regs[3][4] == 0, f"entry 1 reads {regs[3][4]:#x}"
    print(f"{len(rtl)} egress bytes equal to the models; " + "; ".join(report))
