"""Receive section overhead: parity counts, K1/K2 and S1 filters, MS-AIS and MS-RDI, J0, DCC and resets."""

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge, Timer  # noqa: E402

from model import section as model  # noqa: E402
from rxline_bench import PUBLIC, TX_PERIOD_PS, Bench, build_n, check_alignment, find_latency  # noqa: E402


class Line:
    """Frames as sent and as received after bit errors, with per-frame overhead settings."""

    def __init__(self, n, frames, seed, start_byte=333, offset_bits=5, settings=None, errors=None,
                 ais_frames=(), zero_runs=None):
        self.n = n
        self.source = model.SectionSource(n, seed=seed)
        self.stream = model.LineStream(n, offset_bits, start_byte, seed=seed)
        self.cols, self.frame_len = model.geometry(n)
        self.k1 = []
        self.k2 = []
        self.s1 = []
        self.m1 = []
        self.j0 = []
        rng = np.random.default_rng(seed + 7)
        mask = self.source.scr
        for c in range(frames):
            if settings:
                settings(self.source, c)
            scrambled, _ = self.source.build()
            if c in ais_frames:
                # MS-AIS: all ones after the regenerator section, B2 bytes and K2 included
                plain = scrambled.copy()
                plain[9 * n:] ^= mask
                rsoh = np.zeros(self.frame_len, dtype=bool)
                for row in range(3):
                    rsoh[row * self.cols:row * self.cols + 9 * n] = True
                plain[~rsoh] = 0xFF
                scrambled = plain.copy()
                scrambled[9 * n:] ^= mask
            received = scrambled.copy()
            for _ in range((errors or {}).get(c, 0)):
                # anywhere except the unscrambled first row, so framing and J0 are untouched
                pos = int(rng.integers(self.cols, self.frame_len))
                received[pos] ^= np.uint8(1 << int(rng.integers(0, 8)))
            if c in (zero_runs or {}):
                begin, length = zero_runs[c]
                received[begin:begin + length] = 0
            plain = received.copy()
            plain[9 * n:] ^= mask
            self.stream.add(received, plain)
            self.k1.append(int(plain[4 * self.cols + 3 * n]))
            self.k2.append(int(plain[4 * self.cols + 6 * n]))
            self.s1.append(int(plain[8 * self.cols]) & 0xF)
            self.m1.append(int(plain[8 * self.cols + model.col_m1(n)]))
            self.j0.append(int(plain[6 * n]))
            self.ow = getattr(self, "ow", [])
            self.ow.append((int(plain[self.cols + 3 * n]), int(plain[self.cols + 6 * n]),
                            int(plain[8 * self.cols + 6 * n])))

    def b1_errors(self, c):
        bip = int(np.bitwise_xor.reduce(self.stream.scrambled[c - 1]))
        return model.popcount(bip ^ int(self.stream.plain[c][self.cols]))

    def b2_errors(self, c):
        n = self.n
        prev = self.stream.plain[c - 1].copy()
        for row in range(3):
            prev[row * self.cols:row * self.cols + 9 * n] = 0
        lanes = np.bitwise_xor.reduce(prev.reshape(-1, 3 * n), axis=0)
        got = self.stream.plain[c][4 * self.cols:4 * self.cols + 3 * n]
        return sum(model.popcount(int(a) ^ int(b)) for a, b in zip(lanes, got))


def filter_run(values, repeats, first):
    """Accepted value and change flag after each frame: a new value is taken after `repeats` equal frames in a row."""
    accepted, last, count = first, None, 0
    out = []
    for v in values:
        changed = False
        if v == last:
            count = min(count + 1, repeats)
        else:
            last, count = v, 1
        if count >= repeats and accepted != last:
            accepted, changed = last, True
        out.append((accepted, changed))
    return out


def trace_run(j0_bytes):
    """Trace frame acceptance: marker and 15 characters, good CRC-7, three identical frames in a row."""
    collecting, frame, last, count, accepted = False, [], None, 0, None
    out = []
    for b in j0_bytes:
        changed = False
        if b & 0x80:
            collecting, frame = True, [b]
        elif collecting:
            frame.append(b)
            if len(frame) == 16:
                collecting = False
                good = model.crc7(frame) == (frame[0] & 0x7F)
                if not good:
                    count = 0
                elif frame == last and count > 0:
                    count = min(count + 1, 3)
                else:
                    last, count = list(frame), 1
                if good and count >= 3 and accepted != last:
                    accepted, changed = list(last), True
        out.append((accepted, changed))
    return out


def frame_starts(cap, line, latency):
    """Capture index and frame number of every frame start the framer passed on."""
    idx = np.nonzero((cap.valid == 1) & (cap.fs == 1))[0]
    frames = (idx - latency + line.stream.start_byte) // line.frame_len
    return list(zip(idx.tolist(), frames.tolist()))


async def play_line(bench, line, **cfg):
    data = line.stream.line_bytes()
    await bench.start(**cfg)
    await bench.load(data)
    await bench.play()
    await bench.rx_cycles(len(data) - line.frame_len // 2)
    return data


def reports(bench, n):
    words = model.read_hex("rpt.hex") if bench.counts()["rpt"] else []
    return [model.report_fields(n, w) for w in words]


def prepare(cap, line):
    first = int(np.nonzero(cap.valid)[0][0])
    latency = find_latency(cap, line.stream, first)
    check_alignment(cap, line.stream, latency)
    starts = frame_starts(cap, line, latency)
    first_frame = (first - latency + line.stream.start_byte) // line.frame_len
    return latency, starts, first_frame


@cocotb.test()
async def parity_counts(dut):
    """B1, B2 and M1 per frame against an independent calculation, and the B2 window defects."""
    n = build_n()
    frames = 30 if n == 1 else 12
    errors = {c: (c * 5) % 7 for c in range(frames)}
    errors.update({12: 0, 13: 0, 14: 90, 15: 90, 16: 90, 17: 0, 18: 0, 19: 0})
    if n > 1:
        errors = {c: 15 + (c * 13) % 40 for c in range(frames)}

    def settings(source, c):
        source.m1 = (c * 37 + 5) & 0xFF

    line = Line(n, frames, seed=5, errors=errors, settings=settings)
    bench = Bench(dut)
    window, exc_thr, deg_thr = 2, 20, 8
    await play_line(bench, line, b2_window=window, b2_exc_thr=exc_thr, b2_deg_thr=deg_thr)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    assert len(rpts) >= len(starts) - 1
    checked_b1 = checked_b2 = 0
    window_sum, window_frames = 0, 0
    exc = deg = False
    for j, (index, frame) in enumerate(starts[:len(rpts)]):
        covered = frame - 1
        r = rpts[j]
        complete = covered - 1 >= first_frame + 1
        exp_b1 = line.b1_errors(covered) if complete else 0
        exp_b2 = line.b2_errors(covered) if complete else 0
        assert r["b1_err"] == exp_b1, f"report {j}: B1 {r['b1_err']} expected {exp_b1}"
        assert r["b2_err"] == exp_b2, f"report {j}: B2 {r['b2_err']} expected {exp_b2}"
        checked_b1 += exp_b1
        checked_b2 += exp_b2
        exp_m1 = model.m1_decode(n, line.m1[covered]) if covered >= first_frame else 0
        assert r["m1_rei"] == exp_m1, f"report {j}: M1 {r['m1_rei']} expected {exp_m1}"
        # window decision at this frame end
        window_sum += exp_b2
        window_frames += 1
        if window_frames >= window:
            exc, deg = window_sum >= exc_thr, window_sum >= deg_thr
            window_sum, window_frames = 0, 0
        probe = index + 20
        if probe < len(cap):
            assert cap.b2_exc[probe] == exc, f"frame {frame}: B2 excessive {cap.b2_exc[probe]}"
            assert cap.b2_deg[probe] == deg, f"frame {frame}: B2 degraded {cap.b2_deg[probe]}"
    assert checked_b1 > 10 and checked_b2 > 20, "too few errors reached the check"
    if n == 1:
        assert cap.b2_exc.any(), "B2 excessive never raised"
        assert cap.b2_deg.any(), "B2 degraded never raised"
        assert not cap.b2_exc[-10:].any(), "B2 excessive still raised at the end"
    dut._log.info(f"{len(rpts)} reports, {checked_b1} B1 and {checked_b2} B2 errors matched")


@cocotb.test()
async def k_and_s_filters(dut):
    """K1/K2 after three equal frames, S1 after eight, MS-AIS and MS-RDI after three."""
    n = build_n()
    rng = np.random.default_rng(3)
    aps = ([0x11] * 6 + [0x22] * 2 + [0x11] * 2 + [0x33] * 3 + [0x44] * 4 + [0x55, 0x44] * 3
           + [0x66] * 10)
    codes = ([0] * 5 + [7] * 2 + [0] + [7] * 4 + [0, 0] + [6] * 3 + [7] * 3 + [6] * 2 + [5] * 4
             + [6] * 5 + [0] * 6)
    frames = max(len(aps), len(codes)) + 20
    s1 = [0xA] * 9 + [0x3] * 7 + [0xA] + [0x3] * 8 + [0x5] * 12
    s1 += [int(x) for x in rng.integers(0, 16, frames)]

    def settings(source, c):
        a = aps[c] if c < len(aps) else aps[-1]
        code = codes[c] if c < len(codes) else 0
        source.k1 = a
        source.k2 = ((a ^ 0x5A) & 0xF8) | code
        source.s1 = 0xF0 | s1[c]
        source.payload_hook = orderwire

    def orderwire(source, f):
        c = source.frame_number
        f[source.index(1, 3 * n)] = (c * 7 + 1) & 0xFF
        f[source.index(1, 6 * n)] = (c * 13 + 2) & 0xFF
        f[source.index(8, 6 * n)] = (c * 29 + 3) & 0xFF

    line = Line(n, frames, seed=9, settings=settings)
    bench = Bench(dut)
    await play_line(bench, line)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)

    seen = list(range(first_frame, frames))
    aps_values = [(line.k1[c] << 5) | (line.k2[c] >> 3) for c in seen]
    aps_model = dict(zip(seen, filter_run(aps_values, 3, 0)))
    code_model = dict(zip(seen, filter_run([line.k2[c] & 7 for c in seen], 3, 0)))
    s1_model = dict(zip(seen, filter_run([line.s1[c] for c in seen], 8, 0)))
    changes = 0
    for j, (index, frame) in enumerate(starts[:len(rpts)]):
        covered = frame - 1
        r = rpts[j]
        acc, aps_changed = aps_model[covered]
        code, code_changed = code_model[covered]
        changed = aps_changed or code_changed
        assert (r["k1"] << 5 | r["k2"] >> 3) == acc, f"report {j}: K1/K2 {r['k1']:02x}{r['k2']:02x}"
        assert r["k_change"] == changed, f"report {j}: k_change {r['k_change']}"
        assert r["k2"] & 7 == code
        s_acc, s_changed = s1_model[covered]
        assert r["s1"] == s_acc and r["s1_change"] == s_changed, f"report {j}: S1 {r['s1']}"
        ow = (r["e1"], r["f1"], r["e2"])
        assert r["ow_valid"] and ow == line.ow[covered], f"report {j}: orderwire {ow}, sent {line.ow[covered]}"
        changes += changed + s_changed
        # defect levels two rows after K2 of the frame that starts here
        probe = index + 6 * line.cols
        if probe < len(cap) and frame in code_model:
            code_now, _ = code_model[frame]
            assert cap.ms_ais[probe] == (code_now == 7), f"frame {frame}: MS-AIS {cap.ms_ais[probe]}"
            assert cap.ms_rdi[probe] == (code_now == 6), f"frame {frame}: MS-RDI {cap.ms_rdi[probe]}"
    assert changes >= 6 and cap.ms_ais.any() and cap.ms_rdi.any()
    dut._log.info(f"{len(rpts)} reports checked, {changes} accepted changes")


@cocotb.test()
async def k2_code_event(dut):
    """A change of the accepted K2 bits 6 to 8 alone raises k_change in the report of its frame."""
    n = build_n()
    codes = [0] * 6 + [5] * 4 + [0] * 4 + [5, 5] + [0] * 3 + [6] * 3 + [0] * 2 + [6] + [0] * 4
    frames = len(codes) + 4

    def settings(source, c):
        source.k1 = 0x3C
        source.k2 = 0xA8 | (codes[c] if c < len(codes) else 0)

    line = Line(n, frames, seed=29, settings=settings)
    bench = Bench(dut)
    await play_line(bench, line)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    seen = list(range(first_frame, frames))
    aps_model = dict(zip(seen, filter_run([(line.k1[c] << 5) | (line.k2[c] >> 3) for c in seen], 3, 0)))
    code_model = dict(zip(seen, filter_run([line.k2[c] & 7 for c in seen], 3, 0)))
    code_only = 0
    for j, (index, frame) in enumerate(starts[:len(rpts)]):
        covered = frame - 1
        acc, aps_changed = aps_model[covered]
        code, code_changed = code_model[covered]
        r = rpts[j]
        assert (r["k1"] << 5 | r["k2"] >> 3) == acc and r["k2"] & 7 == code, \
            f"report {j}: K1/K2 {r['k1']:02x}{r['k2']:02x}"
        assert r["k_change"] == (aps_changed or code_changed), f"report {j} frame {covered}: k_change {r['k_change']}"
        code_only += code_changed and not aps_changed
    assert code_only == 4, f"{code_only} events for a change of the K2 code alone"
    dut._log.info(f"{len(rpts)} reports, {code_only} K2 code changes raised k_change")


@cocotb.test()
async def k_change_across_lof(dut):
    """LOF clears the accepted K2 code, and every report whose K1 or K2 differs from the one before raises k_change."""
    n = build_n()
    frames = 34
    broken = range(12, 20)

    def no_framing(source, f):
        if source.frame_number in broken:
            f[0:6 * n] = 0x00

    def settings(source, c):
        source.k1 = 0x5A
        source.k2 = 0x30 | 0b110
        source.payload_hook = no_framing

    line = Line(n, frames, seed=31, settings=settings)
    bench = Bench(dut)
    await play_line(bench, line, lof_set=2, lof_clr=2)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    assert cap.lof.any() and not cap.lof[-100:].any(), "LOF was not declared and cleared"

    # the rule itself, over the report sequence with the gap of the LOF in it
    values = [(r["k1"], r["k2"]) for r in rpts]
    previous = [(0, 0)] + values[:-1]
    for j, r in enumerate(rpts):
        assert r["k_change"] == (values[j] != previous[j]), f"report {j}: K {values[j]} after {previous[j]}"
        assert r["k1"] in (0, 0x5A) and r["k2"] >> 3 in (0, 0x30 >> 3), f"report {j}: K {values[j]}"

    gap = [j for j in range(1, len(starts[:len(rpts)])) if starts[j][1] - starts[j - 1][1] > 1]
    assert len(gap) == 1, f"reports missing around {gap}"
    after = values[gap[0]:]
    codes = [k2 & 7 for _, k2 in after]
    assert codes[0] == 0 and rpts[gap[0]]["k_change"], "the first report after LOF keeps the old code"
    back = codes.index(6)
    assert rpts[gap[0] + back]["k_change"] and all(c == 6 for c in codes[back:]), f"codes after LOF {codes}"
    assert values[gap[0] - 1] == (0x5A, 0x36), f"accepted before LOF {values[gap[0] - 1]}"
    dut._log.info(f"{len(rpts)} reports, codes after LOF {codes}")


@cocotb.test()
async def j0_trace(dut):
    """J0 frames with CRC-7 are accepted after three repeats, TIM against the expected trace, bad CRC ignored."""
    n = build_n()
    first = model.trace_frame("WEST-ADM-01")
    second = model.trace_frame("EAST-ADM-02")
    corrupt = list(second)
    corrupt[5] ^= 0x01
    third = model.trace_frame("SPARE")
    corrupt_third = list(third)
    corrupt_third[0] ^= 0x01
    plan = [first] * 4 + [second] * 4 + [corrupt_third] * 3 + [third] + [corrupt] + [third] * 3
    frames = 16 * len(plan) + 8

    def settings(source, c):
        source.trace = plan[min(c // 16, len(plan) - 1)]

    line = Line(n, frames, seed=13, settings=settings)
    expected = sum(b << (8 * i) for i, b in enumerate(first))
    bench = Bench(dut)
    await play_line(bench, line, j0_tim_en=1, j0_exp=expected)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    seen = list(range(first_frame + 1, frames))
    model_out = dict(zip(seen, trace_run([line.j0[c] for c in seen])))
    changes = 0
    for j, (index, frame) in enumerate(starts[:len(rpts)]):
        covered = frame - 1
        accepted, changed = model_out.get(covered, (None, False))
        assert rpts[j]["j0_change"] == changed, f"report {j} frame {covered}: j0_change"
        trace = sum(b << (8 * i) for i, b in enumerate(accepted)) if accepted else 0
        assert rpts[j]["j0"] == trace, f"report {j} frame {covered}: accepted J0 0x{rpts[j]['j0']:032x}"
        changes += changed
        probe = index - 10
        if covered in model_out and probe > 0:
            tim = accepted is not None and accepted[1:] != first[1:]
            assert cap.j0_tim[probe] == tim, f"frame {covered}: TIM {cap.j0_tim[probe]}"
    # first, then second, then third; the corrupted frames never count
    assert changes == 3, f"{changes} trace changes"
    assert cap.j0_tim.any()


def check_b2_rule(cap, line, rpts, starts, first_frame, touched, window, exc_thr, deg_thr):
    """Reports and B2 levels against the rule: a frame touched by SSF counts no B2 and restarts the window.

    Returns the number of errored frames whose B2 count was dropped and the B1 errors counted in them.
    """
    window_sum, window_frames = 0, 0
    exc = deg = False
    dropped = b1_in_ssf = 0
    for j, (index, frame) in enumerate(starts[:len(rpts)]):
        covered = frame - 1
        r = rpts[j]
        complete = covered - 1 >= first_frame + 1
        fail = touched(covered)
        exp_b2 = line.b2_errors(covered) if complete and not fail else 0
        exp_b1 = line.b1_errors(covered) if complete else 0
        dropped += fail and complete and line.b2_errors(covered) > 0
        b1_in_ssf += exp_b1 if fail else 0
        assert r["b1_err"] == exp_b1, f"report {j} frame {covered}: B1 {r['b1_err']} expected {exp_b1}"
        assert r["b2_err"] == exp_b2, f"report {j} frame {covered}: B2 {r['b2_err']} expected {exp_b2}"
        if fail:
            window_sum, window_frames = 0, 0
            exc = deg = False
        else:
            window_sum += exp_b2
            window_frames += 1
            if window_frames >= window:
                exc, deg = window_sum >= exc_thr, window_sum >= deg_thr
                window_sum, window_frames = 0, 0
        probe = index + 20
        if probe < len(cap):
            assert cap.b2_exc[probe] == exc, f"frame {frame}: B2 excessive {cap.b2_exc[probe]}"
            assert cap.b2_deg[probe] == deg, f"frame {frame}: B2 degraded {cap.b2_deg[probe]}"
    return dropped, b1_in_ssf


def ais_touched(line, first_frame, frames):
    """Frames in which the accepted K2 code is 111 at any time, from its acceptance after three frames."""
    seen = list(range(first_frame, frames))
    accepted = dict(zip(seen, (a for a, _ in filter_run([line.k2[c] & 7 for c in seen], 3, 0))))
    return lambda c: accepted.get(c - 1, 0) == 7 or accepted.get(c, 0) == 7


@cocotb.test()
async def b2_during_ssf(dut):
    """No B2 count, no B2 defects and a restarted window around an MS-AIS episode; B1 still counted."""
    n = build_n()
    frames = 40
    errors = {c: 2 + (c * 3) % 5 for c in range(frames)}
    line = Line(n, frames, seed=17, errors=errors, ais_frames=set(range(12, 20)))
    bench = Bench(dut)
    window, exc_thr, deg_thr = 3, 40, 8
    await play_line(bench, line, b2_window=window, b2_exc_thr=exc_thr, b2_deg_thr=deg_thr)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    touched = ais_touched(line, first_frame, frames)
    dropped, b1_in_ssf = check_b2_rule(cap, line, rpts, starts, first_frame, touched, window, exc_thr, deg_thr)
    assert dropped >= 8, f"only {dropped} errored frames had their B2 count dropped"
    assert b1_in_ssf > 0, "no B1 errors counted during MS-AIS"
    assert cap.ms_ais.any() and cap.b2_deg.any()
    dut._log.info(f"{len(rpts)} reports, {dropped} errored frames dropped from B2, {b1_in_ssf} B1 errors in SSF")


@cocotb.test()
async def b2_unaccepted_ais_code(dut):
    """K2 code 111 in one and in two frames is never accepted, so those frames keep their B2 counts."""
    n = build_n()
    frames = 36
    short = {10, 15, 16}
    episode = {22, 23, 24}
    errors = {c: 2 + (c * 3) % 5 for c in range(frames)}

    def settings(source, c):
        source.k2 = 0x07 if c in short | episode else 0x00

    line = Line(n, frames, seed=19, errors=errors, settings=settings)
    bench = Bench(dut)
    window, exc_thr, deg_thr = 3, 40, 8
    await play_line(bench, line, b2_window=window, b2_exc_thr=exc_thr, b2_deg_thr=deg_thr)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    touched = ais_touched(line, first_frame, frames)
    assert not any(touched(c) for c in short) and touched(24), "the plan does not give the intended acceptance"
    dropped, _ = check_b2_rule(cap, line, rpts, starts, first_frame, touched, window, exc_thr, deg_thr)
    kept = [j for j, (_, frame) in enumerate(starts[:len(rpts)])
            if frame - 1 in short | {22, 23} and line.b2_errors(frame - 1) > 0]
    assert len(kept) >= 4 and all(rpts[j]["b2_err"] > 0 for j in kept), "unaccepted 111 frames lost their B2"
    assert dropped >= 3 and cap.ms_ais.any()
    dut._log.info(f"{len(rpts)} reports, B2 kept in {len(kept)} frames with an unaccepted 111, {dropped} dropped")


@cocotb.test()
async def b2_during_los(dut):
    """A run of zeros declares LOS, and the frames it touches count no B2 and clear the B2 levels."""
    n = build_n()
    frames = 30
    line_frame = 15
    errors = {c: 2 + (c * 3) % 5 for c in range(frames)}
    cols, _ = model.geometry(n)
    run_start, run_bytes = 5 * cols + 40, 40
    line = Line(n, frames, seed=23, errors=errors, zero_runs={line_frame: (run_start, run_bytes)})
    bench = Bench(dut)
    window, exc_thr, deg_thr = 3, 40, 8
    await play_line(bench, line, b2_window=window, b2_exc_thr=exc_thr, b2_deg_thr=deg_thr)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)

    # LOS from the 255th zero bit, cleared two frame periods after the run, both well inside a frame
    cleared = line_frame + (run_start + run_bytes + 2 * line.frame_len) // line.frame_len
    los_frames = set(range(line_frame, cleared + 1))
    los_at = np.nonzero(cap.los)[0]
    assert los_at.size, "LOS never declared"
    frame_of = (los_at - latency + line.stream.start_byte) // line.frame_len
    assert set(frame_of.tolist()) == los_frames, f"LOS in frames {sorted(set(frame_of.tolist()))}"
    dropped, b1_in_ssf = check_b2_rule(cap, line, rpts, starts, first_frame, lambda c: c in los_frames,
                                       window, exc_thr, deg_thr)
    assert dropped == len(los_frames), f"{dropped} errored frames dropped from B2 during LOS"
    assert b1_in_ssf > 0 and cap.b2_deg.any()
    dut._log.info(f"{len(rpts)} reports, LOS in frames {sorted(los_frames)}, {dropped} B2 counts dropped")


async def pulse(dut, signal):
    getattr(dut, signal).value = 1
    await RisingEdge(dut.rx_clk)
    getattr(dut, signal).value = 0


def dcc_expected(line, first_frame, last_frame):
    cols = [0, 3 * line.n, 6 * line.n]
    dccr, dccm = [], []
    for c in range(first_frame, last_frame + 1):
        p = line.stream.plain[c]
        dccr += [int(p[2 * line.cols + k]) for k in cols]
        dccm += [int(p[r * line.cols + k]) for r in (5, 6, 7) for k in cols]
    return dccr, dccm


def dcc_pushed(cap, line, end):
    """DCC bytes handed to the FIFOs: aligned bytes at the D positions outside LOF, up to capture index end."""
    cols = np.isin(cap.col[:end], [0, 3 * line.n, 6 * line.n])
    live = (cap.valid[:end] == 1) & (cap.lof[:end] == 0) & cols
    rows = cap.row[:end]
    return int(np.sum(live & (rows == 2))), int(np.sum(live & (rows >= 5) & (rows <= 7)))


@cocotb.test()
async def dcc_with_backpressure(dut):
    """DCC bytes arrive in order under random ready, and pointer events land in their frame's report."""
    n = build_n()
    frames = 24
    line = Line(n, frames, seed=17)
    bench = Bench(dut)
    data = line.stream.line_bytes()
    await bench.start(ready_mode=1)
    await bench.load(data)
    await bench.play()
    marks = {"ptr_inc": 5 * line.frame_len + 1000, "ptr_dec": 7 * line.frame_len + 200,
             "ptr_ndf": 7 * line.frame_len + 900}
    now = 0
    for name, at in sorted(marks.items(), key=lambda x: x[1]):
        await bench.rx_cycles(at - now)
        await pulse(dut, name)
        now = at + 1
    await bench.rx_cycles(len(data) - line.frame_len - now)
    bench.stop_rx_clock()
    await bench.tx_cycles(400)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    counts = bench.counts()
    pushed_r, pushed_m = dcc_pushed(cap, line, counts["cap"] - 1)
    exp_r, exp_m = dcc_expected(line, first_frame, frames - 1)
    got_r = model.read_hex("dccr.hex")
    got_m = model.read_hex("dccm.hex")
    assert counts["dccr_ovf"] == 0 and counts["dccm_ovf"] == 0
    assert got_r == exp_r[:pushed_r], "DCCR bytes differ"
    assert got_m == exp_m[:pushed_m], "DCCM bytes differ"
    rpts = reports(bench, n)
    for name, at in marks.items():
        hits = [j for j, r in enumerate(rpts) if r[name]]
        expect = [j for j, (index, _) in enumerate(starts) if index <= at][-1] + 1
        assert hits == [expect], f"{name} in reports {hits}, expected {expect}"
    dut._log.info(f"{len(got_r)} DCCR and {len(got_m)} DCCM bytes in order")


@cocotb.test()
async def dcc_overflow(dut):
    """With ready held low the FIFOs fill, further bytes are dropped and counted, and the kept ones drain in order."""
    n = build_n()
    frames = 26
    line = Line(n, frames, seed=19)
    bench = Bench(dut)
    data = line.stream.line_bytes()
    await bench.start(ready_mode=2)
    await bench.load(data)
    await bench.play()
    await bench.rx_cycles(len(data) - line.frame_len)
    bench.stop_rx_clock()
    await bench.tx_cycles(20)
    dut.ready_mode.value = 0
    await bench.tx_cycles(400)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    counts = bench.counts()
    pushed_r, pushed_m = dcc_pushed(cap, line, counts["cap"] - 1)
    exp_r, exp_m = dcc_expected(line, first_frame, frames - 1)
    assert pushed_r > 32 and pushed_m > 64
    assert counts["dccr"] == 32 and counts["dccm"] == 64
    assert counts["dccr_ovf"] == pushed_r - 32, f"DCCR drops {counts['dccr_ovf']} of {pushed_r - 32}"
    assert counts["dccm_ovf"] == pushed_m - 64, f"DCCM drops {counts['dccm_ovf']} of {pushed_m - 64}"
    assert model.read_hex("dccr.hex") == exp_r[:32]
    assert model.read_hex("dccm.hex") == exp_m[:64]


@cocotb.test()
async def reset_each_domain(dut):
    """A reset on either side empties the DCC and report FIFOs, and later bytes arrive in order."""
    n = build_n()
    frames = 40
    line = Line(n, frames, seed=23)
    bench = Bench(dut)
    data = line.stream.line_bytes()
    soh = dut.u_soh
    await bench.start(ready_mode=2)
    await bench.load(data)
    await bench.play()
    await bench.rx_cycles(6 * line.frame_len)
    assert soh.dccr_valid_o.value == 1, "no DCC byte held before the reset"
    held_before = 3 * 6

    # receive reset alone with bytes waiting
    dut.rx_rst_n.value = 0
    await bench.rx_cycles(4)
    assert soh.dccr_valid_o.value == 0 and soh.dccm_valid_o.value == 0
    await bench.rx_cycles(30)
    dut.rx_rst_n.value = 1
    await RisingEdge(dut.tx_clk)
    await RisingEdge(dut.tx_clk)
    assert soh.dccr_valid_o.value == 0, "byte from before the reset"
    dut.ready_mode.value = 0
    await bench.rx_cycles(8 * line.frame_len)
    after_rx = bench.counts()["dccr"]

    # transmit reset alone
    dut.ready_mode.value = 2
    await bench.rx_cycles(4 * line.frame_len)
    assert soh.dccr_valid_o.value == 1
    dut.tx_rst_n.value = 0
    await bench.tx_cycles(4)
    assert soh.dccr_valid_o.value == 0 and soh.rpt_valid_o.value == 0
    await bench.tx_cycles(30)
    dut.tx_rst_n.value = 1
    await RisingEdge(dut.tx_clk)
    await RisingEdge(dut.tx_clk)
    assert soh.dccr_valid_o.value == 0, "byte from before the reset"
    dut.ready_mode.value = 0
    await bench.rx_cycles(6 * line.frame_len)
    bench.stop_rx_clock()
    await bench.tx_cycles(400)
    await bench.dump()
    assert int(dut.dcc_valid_in_reset.value) == 0, "a byte was offered during a reset"

    # the D1-D3 bytes count up by one per byte, so every gap in the delivered run marks a flush
    got = model.read_hex("dccr.hex")
    assert len(got) > after_rx > 10
    steps = [(b - a) & 0xFF for a, b in zip(got, got[1:])]
    gaps = [i for i, s in enumerate(steps) if s != 1]
    assert len(gaps) == 1 and gaps[0] == after_rx - 1, f"breaks in the DCCR run at {gaps}"
    assert got[0] >= held_before, "a byte held before the receive reset came out after it"


@cocotb.test()
async def receive_reset_inside_tx_period(dut):
    """Receive resets at instants inside a tx_clk period change the transmit-side outputs only on tx_clk edges."""
    n = build_n()
    frames = 36
    line = Line(n, frames, seed=29)
    bench = Bench(dut)
    data = line.stream.line_bytes()
    await bench.start(ready_mode=1)
    await bench.load(data)
    await bench.play()
    await bench.rx_cycles(6 * line.frame_len)

    # mid-frame, so no report is in flight when the reset is seen, and with DCC bytes waiting
    fractions = (0.13, 0.37, 0.5, 0.71, 0.93)
    for fraction in fractions:
        dut.ready_mode.value = 2
        await bench.rx_cycles(line.frame_len // 2)
        assert dut.u_soh.dccr_valid_o.value == 1 and dut.u_soh.dccm_valid_o.value == 1
        await RisingEdge(dut.tx_clk)
        await Timer(int(fraction * TX_PERIOD_PS), unit="ps")
        dut.rx_rst_n.value = 0
        await bench.rx_cycles(40)
        dut.ready_mode.value = 1
        dut.rx_rst_n.value = 1
        await bench.rx_cycles(4 * line.frame_len + line.frame_len // 2)
    await bench.rx_cycles(len(data) - (6 + 5 * len(fractions)) * line.frame_len - line.frame_len // 2)
    bench.stop_rx_clock()
    await bench.tx_cycles(400)
    cap = await bench.dump()
    counts = bench.counts()

    moved = int(dut.off_edge_count.value)
    assert moved == 0, f"{moved} transmit-side output changes away from a tx_clk edge"
    assert int(dut.dcc_valid_in_reset.value) == 0, "a byte or report offered from the fourth tx_clk edge of a reset"
    assert counts["dccr_ovf"] == 0 and counts["dccm_ovf"] == 0, f"overflow counted: {counts}"

    # every frame end the framer passed on gives exactly one report
    ends = int(np.sum((cap.valid == 1) & (cap.fs == 1)))
    assert counts["rpt"] == ends, f"{counts['rpt']} reports for {ends} frame ends"

    # DCC bytes count up by one, so a reset may only skip bytes forward, never repeat or reorder them
    for name in ("dccr", "dccm"):
        got = model.read_hex(f"{name}.hex")
        steps = [(b - a) & 0xFF for a, b in zip(got, got[1:])]
        breaks = [s for s in steps if s != 1]
        assert len(got) > 10 * 3 * (1 if name == "dccr" else 3), f"{len(got)} {name} bytes"
        assert all(1 < s < 0x80 for s in breaks), f"{name} run breaks by {breaks}"
        assert len(breaks) <= len(fractions), f"{name}: {len(breaks)} breaks for {len(fractions)} resets"
    dut._log.info(f"{len(fractions)} receive resets: {counts['rpt']} reports, {counts['dccr']} DCCR and "
                  f"{counts['dccm']} DCCM bytes")


async def watch_dead(dut, cycles, level):
    """Transmit cycles until dead_o reaches level, or None."""
    for i in range(cycles):
        await RisingEdge(dut.tx_clk)
        if int(dut.dead.value) == level:
            return i + 1
    return None


@cocotb.test()
async def clock_activity(dut):
    """A stopped receive clock is seen as dead within 64 transmit cycles and clears when the clock returns."""
    bench = Bench(dut)
    await bench.start()
    await bench.play()
    assert await watch_dead(dut, 3000, 1) is None, "dead with the receive clock running"

    for _ in range(3):
        bench.stop_rx_clock()
        taken = await watch_dead(dut, 200, 1)
        assert taken is not None and 62 <= taken <= 70, f"dead after {taken} cycles"
        await bench.tx_cycles(500)
        assert int(dut.dead.value) == 1
        bench.start_rx_clock()
        back = await watch_dead(dut, 200, 0)
        assert back is not None and back <= 24, f"alive after {back} cycles"
        assert await watch_dead(dut, 1000, 1) is None

    # a receive domain held in reset stops the divider as well
    dut.rx_rst_n.value = 0
    assert await watch_dead(dut, 200, 1) is not None
    dut.rx_rst_n.value = 1
    assert await watch_dead(dut, 200, 0) is not None

    # a transmit reset clears the flag, and it stays clear with the clock running
    bench.stop_rx_clock()
    assert await watch_dead(dut, 200, 1) is not None
    bench.start_rx_clock()
    dut.tx_rst_n.value = 0
    await bench.tx_cycles(3)
    assert int(dut.dead.value) == 0
    dut.tx_rst_n.value = 1
    assert await watch_dead(dut, 1000, 1) is None


def run(n, seed, testcase=None):
    import cpd_sim

    name = f"rxline_soh_n{n}"
    test_dir = cpd_sim.BUILD.parent / "rxline" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    cpd_sim.run("cpd_rxline_tb", cpd_sim.rtl_files("rxline") + [HERE / "cpd_rxline_tb.sv"],
                "test_rx_soh", name, n=n, seed=seed, testcase=testcase, test_dir=test_dir,
                extra_env={"PYTHONPATH": f"{HERE}:{HERE.parent}"}, public=PUBLIC)


def test_rx_soh_stm1():
    run(1, seed=201)


def test_rx_soh_stm16():
    run(16, seed=216, testcase=["parity_counts"])
