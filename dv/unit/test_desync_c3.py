"""E3 and DS3 desynchronizer testbench: C-3 sources through a lane, checked against the source bit timelines."""

import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import cpd_sim  # noqa: E402

HERE = Path(__file__).resolve().parent
CYCLE_HZ = 19_440_000
FRAME = 2430
ROT = 63
VISITS = 21
LEAD = 4096
LOOP_CFG = dict(leak_rate=0, acq_frames=64, kp_shift=6, ki_shift=12, acq_kp_shift=0, acq_ki_shift=0)

# C-3 byte layouts written from ITU-T G.707, 10.1.2.1 and 10.1.2.2. In the byte codes, bit 7 comes first,
# I is data, R fixed stuff, O overhead, C a justification control bit and S its opportunity (c and s are C2
# and S2 of an E3 subframe).
BYTES = {"R": "RRRRRRRR", "I": "IIIIIIII", "X": "RRCIIIII", "Y": "CCRRRRRR", "Z": "CCRROORS",
         "K": "RRRRRRCc", "A": "RRRRRRRS", "B": "sIIIIIII"}
DS3_ROW = "RRX" + "I" * 25 + "RY" + "I" * 26 + "RZ" + "I" * 26
E3_ROW = ("RIII" * 4 + "RRIII" + "RIII" * 4 + "RKIII") * 2
E3_LAST = E3_ROW[:-4] + "RABI"
RATES = {"E3": (34_368_000, 11456, 1), "DS3": (44_736_000, 14912, 2)}


def plan(rate):
    """Bit kinds of one C-3 frame and the opportunity each C or S bit belongs to."""
    if rate == "DS3":
        rows, per = [DS3_ROW] * 9, 1
    else:
        rows, per = [E3_ROW, E3_ROW, E3_LAST] * 3, 2
    kinds, opp = [], []
    for r, row in enumerate(rows):
        assert len(row) == 84
        first = (r // (3 if rate == "E3" else 1)) * per
        for code in row:
            for b in BYTES[code]:
                kinds.append(b.upper())
                opp.append(first + (1 if b in "cs" else 0) if b in "CcSs" else -1)
    kinds, opp = np.array(kinds), np.array(opp)
    n_opp = 9 if rate == "DS3" else 6
    for j in range(n_opp):
        assert (opp[kinds == "C"] == j).sum() == 5 and (opp[kinds == "S"] == j).sum() == 1
    info = {"E3": 1431 * 3, "DS3": 621 * 9}[rate]
    assert (kinds == "I").sum() == info
    return kinds, opp, n_opp


class Source:
    """One E3 or DS3 source, its asynchronous C-3 mapper and the TU-3 that carries it in one TUG-3."""

    def __init__(self, rate, ppm, tug3, seed, frames, ptr=200, adjust=()):
        self.rate, self.ppm, self.tug3 = rate, ppm, tug3
        self.f_nom, self.step, self.mode = RATES[rate]
        self.f_src = Fraction(self.f_nom) * (1 + Fraction(ppm, 1_000_000))
        rng = np.random.default_rng(seed)
        self.bits = rng.integers(0, 2, 8000 * frames, dtype=np.uint8)
        self.kinds, self.opp, self.n_opp = plan(rate)
        self.adjust = dict(adjust)
        self.ptr = ptr
        self.rng = rng
        self.slots = self.place(frames)
        self.used = 0
        self.vc3 = []
        self.lost_from = None

    def place(self, frames):
        """Cycle, byte number, adjustment flag and pointer of every VC-3 byte, in order."""
        out = []
        started, n, ptr, flag = False, 0, self.ptr, 0
        for f in range(frames):
            kind = self.adjust.get(f)
            for r in range(9):
                for m in range(86):
                    cycle = f * FRAME + r * 270 + 12 + 3 * m + self.tug3
                    if m == 0:
                        # H3 carries a VC-3 byte in the frame of a decrement
                        if not (r == 2 and kind == "dec" and started):
                            continue
                        ptr, flag = (ptr - 1) % 765, 2
                    elif r == 2 and m == 1 and kind == "inc" and started:
                        ptr, flag = (ptr + 1) % 765, 1
                        continue
                    elif not started:
                        if (f if r >= 2 else f - 1) != 0 or ((r - 2) % 9) * 85 + m - 1 != self.ptr:
                            continue
                        started = True
                    out.append((cycle, n, flag, ptr))
                    flag = 0
                    n += 1
        return out

    def arrived(self, cycle):
        """Source bits that have reached the mapper by CYCLE, the first VC-3 byte finding 64 waiting."""
        return 64 + int(Fraction(cycle - self.slots[0][0], CYCLE_HZ) * self.f_src)

    def frame_bits(self, cycle):
        """One C-3 frame whose first byte leaves at CYCLE; justification from the fill of the source buffer."""
        kinds, opp = self.kinds, self.opp
        bits = self.rng.integers(0, 2, kinds.size, dtype=np.uint8)
        bits[kinds == "O"] = 0
        data = kinds == "I"
        for j in range(self.n_opp):
            s_at = np.flatnonzero((kinds == "S") & (opp == j))[0]
            before = int(data[:s_at].sum())
            when = cycle + int(s_at // 8) * 3
            stuff = self.arrived(when) - (self.used + before) < 64
            cbits = np.flatnonzero((kinds == "C") & (opp == j))
            bits[cbits] = 1 if stuff else 0
            # one C bit in three opportunities is wrong, which the majority vote must outvote
            if self.rng.random() < 0.33:
                bits[cbits[self.rng.integers(0, 5)]] ^= 1
            data[s_at] = not stuff
        count = int(data.sum())
        bits[data] = self.bits[self.used:self.used + count]
        self.used += count
        return np.packbits(bits)

    def beats(self):
        """(cycle, packed beat) for every VC-3 byte."""
        out = []
        frame_bytes = None
        for cycle, n, flag, ptr in self.slots:
            row, col = divmod(n % 765, 85)
            if n % 765 == 0 or frame_bytes is None:
                frame_bytes = self.frame_bits(cycle)
            data = (n & 0xFF) if col == 0 else int(frame_bytes[row * 84 + col - 1])
            out.append((cycle, beat_word(self.tug3, row, col, data, flag, ptr)))
        return out


def beat_word(tug3, row, col, data, flag, ptr):
    """cpd_vc3_beat_t at N = 1: valid, tug3[1:0], row[3:0], col[6:0], data, inc, dec, ndf, ptr[9:0]."""
    w = 1
    for value, width in ((tug3, 2), (row, 4), (col, 7), (data, 8), (flag == 1, 1), (flag == 2, 1), (0, 1),
                         (ptr, 10)):
        w = (w << width) | int(value)
    return w


@cocotb.test()
async def stream(dut):
    """Clock the harness until its stimulus file is used up."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.done)


def run_case(name, sources, frames, defects=(), squelch=()):
    """Write the stimulus, run the harness, return the egress bytes and slips per group.

    defects lists (tug3, first frame, end frame) with no beats; squelch lists (group, first cycle, end cycle).
    """
    cycles = frames * FRAME
    beat_a = np.zeros(cycles, dtype=np.uint64)
    for src in sources:
        for cycle, word in src.beats():
            if cycle >= cycles:
                break
            if any(t == src.tug3 and f0 * FRAME <= cycle < f1 * FRAME for t, f0, f1 in defects):
                continue
            beat_a[cycle] = word
    ctl = np.zeros(cycles, dtype=np.uint64)
    for g, c0, c1 in squelch:
        ctl[c0:c1] |= 1 << g
    rst = np.ones(cycles, dtype=np.uint8)
    rst[:20] = 0
    build = cpd_sim.BUILD / name
    build.mkdir(parents=True, exist_ok=True)
    stim, out = build / "stim.txt", build / "egress.txt"
    with open(stim, "w") as fh:
        fh.writelines(f"{r:x} {a:x} 0 {c:x}\n" for r, a, c in zip(rst.tolist(), beat_a.tolist(), ctl.tolist()))
    plus = [f"+stim={stim}", f"+out={out}"] + [f"+{k}={v}" for k, v in LOOP_CFG.items()]
    for g, src in enumerate(sources):
        plus += [f"+mode{g}={src.mode}", f"+ta{g}={src.tug3}", f"+ma{src.tug3}={src.mode}"]
    files = [cpd_sim.RTL / "cpd_pkg.sv"] + sorted((cpd_sim.RTL / "common").glob("*.sv"))
    files += [cpd_sim.RTL / "desync" / f for f in ("cpd_desync_c3_pkg.sv", "cpd_desync_c3.sv",
                                                   "cpd_desync_gloop.sv", "cpd_desync_group.sv")]
    cpd_sim.run("cpd_desync_c3_tb", files + [HERE / "cpd_desync_c3_tb.sv"], "test_desync_c3", name,
                n=1, plusargs=plus, test_dir=build, public=[])
    per = {g: [] for g in range(len(sources))}
    slips = {g: [] for g in range(len(sources))}
    for line in out.read_text().splitlines():
        f = line.split()
        assert f[0] != "X", f"byte issued outside an E3 or DS3 group: {line}"
        if f[0] == "B":
            cycle, slot, data, stamp = (int(x) for x in f[1:5])
            per[slot // VISITS].append((cycle, slot, data, stamp))
        elif f[0] == "S":
            slips[int(f[2]) // VISITS].append(int(f[1]))
    return per, slips


def gtb(src, cycle):
    return cycle * src.step // 405


def analyse(src, rows):
    """Per byte: visit cycle, first visit cycle, unwrapped stamp, data, source bit index of its first bit or -1."""
    visit = np.array([c - 13 for c, _, _, _ in rows])
    first = visit - (visit % ROT - (visit % ROT) // VISITS * VISITS)
    out_cycle = np.array([c for c, _, _, _ in rows])
    now = out_cycle * src.step // 405
    stamp = now + ((np.array([s for _, _, _, s in rows]) - now) & 0xFFFF)
    data = np.array([d for _, _, d, _ in rows], dtype=np.uint8)
    return visit, first, stamp, data


def align(src, data, start):
    """Source bit index of every byte from the first data byte on, which must carry every bit once and in order."""
    sbits = bytes(src.bits.tolist())
    k = sbits.find(bytes(np.unpackbits(data[start:start + 8]).tolist()))
    assert k >= 0, f"{src.rate} {src.ppm} ppm: egress bytes not found in the source"
    first = start
    while first > 0 and k - 8 * (start - first + 1) >= 0:
        j = k - 8 * (start - first + 1)
        if np.packbits(src.bits[j:j + 8])[0] != data[first - 1]:
            break
        first -= 1
    k0 = k - 8 * (start - first)
    got = data[first:]
    want = np.packbits(src.bits[k0:k0 + 8 * got.size])
    bad = np.flatnonzero(want != got)
    assert bad.size == 0, f"{src.rate} {src.ppm} ppm: byte {first + bad[0]} differs from the source"
    idx = np.full(data.size, -1)
    idx[first:] = k0 + 8 * np.arange(got.size)
    return idx, first


def phase(src, stamp, idx):
    """Egress phase in UI against the ideal source bit times."""
    ratio = Fraction(src.f_nom) / src.f_src
    return np.array([float(Fraction(int(s), 16) - int(k) * ratio) for s, k in zip(stamp, idx)])


def check_lead(src, visit, first, stamp):
    t_first = first * src.step // 405
    ahead = stamp - t_first
    assert ahead.min() > 0 and ahead.max() < LEAD, f"{src.rate}: a stamp outside the lead window"
    # one byte per visit, issued from the first visit of the rotation on without a gap
    assert np.all(np.diff(visit) > 0), f"{src.rate}: two bytes in one visit"
    rot = first // ROT
    for r in np.unique(rot)[1:-1]:
        sel = np.flatnonzero(rot == r)
        assert np.array_equal(visit[sel] - first[sel], np.arange(sel.size)), f"{src.rate}: gap in rotation {r}"
        nxt = sel[-1] + 1
        if nxt < stamp.size:
            assert stamp[nxt] - t_first[sel[-1]] >= LEAD - 1, f"{src.rate}: a due byte was held back"
    # at the port every stamp is still in the future
    assert np.all(stamp - (visit + 13) * src.step // 405 > 0)


def peak_to_peak(ph, frame_of, f0, f1, window=32):
    worst = 0.0
    for f in range(f0, f1 - window + 1, 4):
        sel = (frame_of >= f) & (frame_of < f + window)
        if sel.any():
            worst = max(worst, float(ph[sel].max() - ph[sel].min()))
    return worst


def test_desync_c3_jitter_leak_e3():
    frames = 168
    sources = [Source("E3", -20, 0, 1, frames), Source("E3", 0, 1, 2, frames, ptr=600),
               Source("E3", 20, 2, 3, frames, ptr=30, adjust={100: "dec"})]
    # group 1 loses its TU-3 for four frames, and its selected copy is in defect for five
    per, slips = run_case("desync_c3_e3", sources, frames, defects=[(1, 110, 114)],
                          squelch=[(1, 110 * FRAME, 115 * FRAME)])
    report = check_group(sources[0], per[0], slips[0], frames, jitter=(68, frames))
    report += check_defect(sources[1], per[1], slips[1])
    report += check_group(sources[2], per[2], slips[2], frames, jitter=(68, 100), adjust=100)
    print("\n".join(report))


def test_desync_c3_jitter_leak_ds3():
    frames = 168
    sources = [Source("DS3", 20, 0, 4, frames, ptr=400, adjust={100: "inc"}), Source("DS3", 0, 1, 5, frames),
               Source("DS3", -20, 2, 6, frames, ptr=764)]
    per, slips = run_case("desync_c3_ds3", sources, frames)
    report = check_group(sources[0], per[0], slips[0], frames, jitter=(68, 100), adjust=100)
    report += check_group(sources[1], per[1], slips[1], frames, jitter=(68, frames))
    report += check_group(sources[2], per[2], slips[2], frames, jitter=(68, frames))
    print("\n".join(report))


def check_group(src, rows, slips, frames, jitter, adjust=None):
    assert not slips, f"{src.rate} {src.ppm} ppm: slips at {slips}"
    visit, first, stamp, data = analyse(src, rows)
    check_lead(src, visit, first, stamp)
    idx, start = align(src, data, data.size // 2)
    assert start > 0 and np.all(data[:start] == 0xFF), "bytes ahead of the data are not all-ones"
    assert start < np.searchsorted(visit, 3 * FRAME), f"{src.rate}: data later than 3 frames"
    sel = idx >= 0
    ph, frame_of = phase(src, stamp[sel], idx[sel]), visit[sel] // FRAME
    pp = peak_to_peak(ph, frame_of, *jitter)
    report = [f"{src.rate} {src.ppm:+d} ppm: jitter {pp:.3f} UI p-p over 32 frames, frames {jitter[0]} to {jitter[1]}"]
    assert pp <= 0.25, report[-1]
    if adjust is not None:
        at = adjust * FRAME + 2 * 270
        after = frame_of >= adjust
        steps = np.abs(np.diff(ph[after]) )
        before = ph[(frame_of >= adjust - 8) & (frame_of < adjust)].mean()
        x_bits = crossing_bits(src)
        d = {"E3": 4296, "DS3": 5592}[src.rate]
        sign = 1 if src.adjust[adjust] == "inc" else -1
        final = before + sign * (d + x_bits) / 774
        late = ph[(frame_of >= adjust + 64) & (frame_of < adjust + 66)].mean()
        report.append(f"{src.rate} {src.adjust[adjust]} at frame {adjust}: largest step {steps.max():.3f} UI, "
                      f"phase 64 frames later {late - final:+.3f} UI from the predicted final phase "
                      f"(step {sign * (d + x_bits) / 774:+.3f} UI)")
        assert steps.max() <= 0.125 + 0.01, report[-1]
        assert abs(late - final) <= 0.25, report[-1]
        assert at > 0
    return report


def crossing_bits(src):
    """Mean data bits per frame in the VC-3 column that crosses TUG-3 column 1, from the bit plan."""
    adj = next(iter(src.adjust.items()))
    p = src.ptr if adj[1] == "dec" else src.ptr
    p = (p - 1) % 765 if adj[1] == "dec" else p
    col = (84 - p % 85) % 85
    if col == 0:
        return 0.0
    k = src.kinds.reshape(9, 84 * 8)[:, (col - 1) * 8:col * 8]
    s_mean = 0.5 if src.rate == "E3" else 1 / 3
    return float((k == "I").sum() + s_mean * (k == "S").sum())


def check_defect(src, rows, slips):
    visit, first, stamp, data = analyse(src, rows)
    check_lead(src, visit, first, stamp)
    d0, d1 = 110 * FRAME, 115 * FRAME
    during = (first >= d0) & (first < d1)
    assert during.any() and np.all(data[during] == 0xFF), "data during the defect"
    assert np.all(np.diff(stamp[during]) == 128), "all-ones not at the nominal rate"
    # data resumes from bits mapped after the defect only, and nothing before the defect is replayed
    after = np.flatnonzero(first >= d1)
    resume = after[np.argmax(data[after] != 0xFF)]
    idx, start = align(src, data[resume:], (data.size - resume) // 2)
    first_bit = idx[idx >= 0][0]
    lost = src.arrived(114 * FRAME)
    assert first_bit >= lost - 8 * 200, "a byte written before the defect left after it"
    pre_idx, _ = align(src, data[:np.argmax(during)], 3000)
    assert first_bit > pre_idx.max(), "a bit left twice across the defect"
    return [f"E3 defect: all-ones from frame 110, data again {(visit[resume] - d1) / FRAME:.2f} frames "
            f"after the defect, slips {len(slips)}"]
