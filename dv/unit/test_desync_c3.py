"""E3 and DS3 desynchronizer testbench: C-3 sources through a lane, checked against the source bit timelines."""

import fcntl
import hashlib
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import cpd_sim  # noqa: E402
from model import E1Source  # noqa: E402
from model.desync import DesyncConfig  # noqa: E402
from model.vc3_loop import C3DropChain  # noqa: E402

HERE = Path(__file__).resolve().parent
CYCLE_HZ = 19_440_000
FRAME = 2430
ROT = 63
VISITS = 21
LATENCY = 13
LEAD = 4096
# the settings of the E1 testbench, because the E1s and the groups share one loop configuration
LOOP_CFG = dict(leak_rate=0, acq_frames=120, kp_shift=6, ki_shift=12, acq_kp_shift=2, acq_ki_shift=3)
RESET_CFG = dict(leak_rate=0, acq_frames=16, kp_shift=6, ki_shift=12, acq_kp_shift=3, acq_ki_shift=8)
# Every path starts at reset. The reset-settings cases judge the jitter from 256 frames after the first data
# byte, as the target gives, so their adjustments wait until RESET_EVENT. The cases at the bench settings are
# held to it from frame SETTLED, or 124 for the E3.
SETTLED = 64
PATH_START_FRAMES = 256
EVENT = 160
FRAMES = EVENT + 68
RESET_EVENT = 360

# C-3 byte layouts written from ITU-T G.707, 10.1.2.1 and 10.1.2.2. In the byte codes, bit 7 comes first,
# I is data, R fixed stuff, O overhead, C a justification control bit and S its opportunity (c and s are C2
# and S2 of an E3 subframe).
BYTES = {"R": "RRRRRRRR", "I": "IIIIIIII", "X": "RRCIIIII", "Y": "CCRRRRRR", "Z": "CCRROORS",
         "K": "RRRRRRCc", "A": "RRRRRRRS", "B": "sIIIIIII"}
DS3_ROW = "RRX" + "I" * 25 + "RY" + "I" * 26 + "RZ" + "I" * 26
E3_ROW = ("RIII" * 4 + "RRIII" + "RIII" * 4 + "RKIII") * 2
E3_LAST = E3_ROW[:-4] + "RABI"
# nominal rate, time base step per cycle (over 405) and mode code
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
    """One E3 or DS3 source, its asynchronous C-3 mapper and the TU-3 that carries it in one TUG-3.

    adjust maps a frame to a TU-3 "inc" or "dec", and au maps a frame to an AU-4 "inc" or "dec" of the VC-4.
    """

    def __init__(self, rate, ppm, tug3, seed, frames, ptr=200, adjust=(), au=()):
        self.rate, self.ppm, self.tug3 = rate, ppm, tug3
        self.f_nom, self.step, self.mode = RATES[rate]
        self.f_src = Fraction(self.f_nom) * (1 + Fraction(ppm, 1_000_000))
        rng = np.random.default_rng(seed)
        self.bits = rng.integers(0, 2, 8000 * frames, dtype=np.uint8)
        self.kinds, self.opp, self.n_opp = plan(rate)
        self.ptr = ptr
        self.rng = rng
        self.adjust, self.au = dict(adjust), dict(au)
        self.slots = self.place(frames, self.adjust, self.au)
        self.au_phases = self.placed_phases
        # the mapper keeps its own VC-3 frame timing, so adjustments made after it do not reach its decisions
        self.map_slots = self.place(frames, {}, {}) if self.adjust or self.au else self.slots
        self.s_at = [int(np.flatnonzero((self.kinds == "S") & (self.opp == j))[0]) for j in range(self.n_opp)]
        self.c_at = [np.flatnonzero((self.kinds == "C") & (self.opp == j)) for j in range(self.n_opp)]
        self.used = 0
        self.first_bit = {}

    def place(self, frames, adjust, au):
        """Cycle, byte number, adjustment flag and pointer of every VC-3 byte, in order. The AU-4 pointer phase
        of every byte, which the VC-4's place in column 9 makes 0 until an AU-4 adjustment, is left in
        placed_phases."""
        out, phases = [], []
        started, n, ptr, flag, shift = False, 0, self.ptr, 0, 0
        for f in range(frames):
            kind = adjust.get(f)
            for r in range(9):
                if r == 3 and f in au:
                    # the AU-4 pointer moves the VC-4 by three bytes from row 3, one slot of every TUG-3
                    shift += 1 if au[f] == "inc" else -1
                for m in range(86):
                    cycle = self.slot_cycle(f * 9 + r, m, shift)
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
                    phases.append(shift % 87)
                    flag = 0
                    n += 1
        self.placed_phases = phases
        return out

    def slot_cycle(self, row, m, shift):
        """Cycle of TUG-3 column M in VC-4 row ROW, with the VC-4 moved by SHIFT slots of three bytes.

        The VC-4 starts in column 9 of the frame. A decrement puts VC-4 columns 0 to 2 of one row in H3, so no
        TUG-3 byte ever lands there.
        """
        pos = row * 261 + 3 + 3 * m + self.tug3 + 3 * shift
        r, c = divmod(pos, 261)
        return r * 270 + 9 + c

    def arrived(self, cycle):
        """Source bits that have reached the mapper by CYCLE, the first VC-3 byte finding 64 waiting."""
        return 64 + int(Fraction(cycle - self.map_slots[0][0], CYCLE_HZ) * self.f_src)

    def frame_bits(self, first):
        """C-3 of the VC-3 whose J1 is byte FIRST, each opportunity decided from the source buffer at the
        cycle in which the mapper sends its byte."""
        kinds = self.kinds
        bits = self.rng.integers(0, 2, kinds.size, dtype=np.uint8)
        bits[kinds == "O"] = 0
        data = kinds == "I"
        for j in range(self.n_opp):
            s_at = self.s_at[j]
            before = int(data[:s_at].sum())
            row, col = divmod(int(s_at // 8), 84)
            when = self.map_slots[min(first + 85 * row + col + 1, len(self.map_slots) - 1)][0]
            stuff = self.arrived(when) - (self.used + before) < 64
            cbits = self.c_at[j]
            bits[cbits] = 1 if stuff else 0
            # one C bit in three opportunities is wrong, which the majority vote must outvote
            if self.rng.random() < 0.33:
                bits[cbits[self.rng.integers(0, 5)]] ^= 1
            data[s_at] = not stuff
        count = int(data.sum())
        self.first_bit[first] = self.used
        bits[data] = self.bits[self.used:self.used + count]
        self.used += count
        return np.packbits(bits)

    def beats(self):
        """Cycle and packed beat of every VC-3 byte."""
        slots = np.array(self.slots, dtype=np.int64)
        cycle, n, flag, ptr = slots.T
        row, col = divmod(n % 765, 85)
        data = n & 0xFF
        for first in range(0, n.size, 765):
            frame = self.frame_bits(first)
            sel = slice(first, min(first + 765, n.size))
            keep = col[sel] > 0
            data[sel][keep] = frame[row[sel][keep] * 84 + col[sel][keep] - 1]
        return cycle, beat_word(self.tug3, row, col, data, flag, ptr, np.array(self.au_phases, dtype=np.int64))

    def first_bit_after(self, cycle):
        """Index of the first source bit in the first VC-3 whose J1 arrives at or after CYCLE."""
        n = next(n for c, n, _, _ in self.slots if c >= cycle and n % 765 == 0)
        return self.first_bit[n]


def beat_word(tug3, row, col, data, flag, ptr, au_phase=0):
    """cpd_vc3_beat_t at N = 1: valid, tug3[1:0], row[3:0], col[6:0], data, inc, dec, ndf, ptr[9:0], au_phase[6:0]."""
    w = np.ones(np.shape(row), dtype=np.int64)
    for value, width in ((tug3, 2), (row, 4), (col, 7), (data, 8), (flag == 1, 1), (flag == 2, 1), (0, 1),
                         (ptr, 10), (au_phase, 7)):
        w = (w << width) | np.asarray(value, dtype=np.int64)
    return w


@cocotb.test()
async def stream(dut):
    """Clock the harness until its stimulus file is used up."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.done)


def run_case(name, sources, groups, frames, defects=(), squelch=(), au=(), au_steps=(), cfg=None):
    """Write the stimulus, run the harness, return the egress bytes and slips per group.

    groups gives the source that each group drops. defects lists (tug3, first frame, end frame) without beats,
    squelch lists (group, first cycle, end cycle), and au lists the frames of AU-4 adjustments ("inc" or "dec").
    au_steps lists the adjustments instead as (cycle from which the count has moved, +1 or -1). cfg replaces
    LOOP_CFG.
    """
    cycles = frames * FRAME
    beat_a = np.zeros(cycles, dtype=np.int64)
    for src in sources:
        cycle, word = src.beats()
        keep = cycle < cycles
        for t, f0, f1 in defects:
            if t == src.tug3:
                keep &= (cycle < f0 * FRAME) | (cycle >= f1 * FRAME)
        beat_a[cycle[keep]] = word[keep]
    ctl = np.zeros(cycles, dtype=np.int64)
    for g, c0, c1 in squelch:
        ctl[c0:c1] |= 1 << g
    # the generator's adjustment count of the slot, stepped where the VC-4 moves
    steps = [((f * 9 + 3) * 270, 1 if kind == "inc" else -1) for f, kind in dict(au).items()] + list(au_steps)
    count = 0
    for at, step in sorted(steps):
        count += step
        ctl[at:] = (ctl[at:] & ~(0xFF << 6)) | ((count & 0xFF) << 6)
    rst = np.ones(cycles, dtype=np.uint8)
    rst[:20] = 0
    plus = [f"+{k}={v}" for k, v in (cfg or LOOP_CFG).items()]
    for src in sources:
        plus += [f"+ma{src.tug3}={src.mode}"]
    for g, src in enumerate(groups):
        plus += [f"+mode{g}={src.mode}", f"+ta{g}={src.tug3}"]
    files = [cpd_sim.RTL / "cpd_pkg.sv"] + sorted((cpd_sim.RTL / "common").glob("*.sv"))
    files += [cpd_sim.RTL / "desync" / f for f in ("cpd_desync_c3.sv", "cpd_desync_c3_credit.sv",
                                                   "cpd_desync_gissue.sv", "cpd_desync_gloop.sv",
                                                   "cpd_desync_group.sv")]
    files += [HERE / "cpd_desync_c3_tb.sv"]
    key = hashlib.sha1()
    for part in (beat_a, ctl, rst):
        key.update(part.tobytes())
    key.update(repr((plus, [(f.name, f.stat().st_mtime_ns) for f in files])).encode())
    build = cpd_sim.BUILD / name
    build.mkdir(parents=True, exist_ok=True)
    stim, out, done = build / "stim.txt", build / "egress.txt", build / "egress.key"
    # two tests that check one run share it, whichever worker gets there first
    with open(build.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not done.exists() or done.read_text() != key.hexdigest():
            done.unlink(missing_ok=True)
            with open(stim, "w") as fh:
                fh.writelines(f"{r:x} {a:x} 0 {c:x}\n"
                              for r, a, c in zip(rst.tolist(), beat_a.tolist(), ctl.tolist()))
            cpd_sim.run("cpd_desync_c3_tb", files, "test_desync_c3", name, n=1,
                        plusargs=[f"+stim={stim}", f"+out={out}"] + plus, test_dir=build, public=[])
            done.write_text(key.hexdigest())
    per = {g: [] for g in range(len(groups))}
    slips = {g: [] for g in range(len(groups))}
    for line in out.read_text().splitlines():
        f = line.split()
        assert f[0] != "X", f"byte issued outside an E3 or DS3 group: {line}"
        if f[0] == "B":
            cycle, slot, data, stamp = (int(x) for x in f[1:5])
            per[slot // VISITS].append((cycle, slot, data, stamp))
        elif f[0] == "S":
            slips[int(f[2]) // VISITS].append(int(f[1]))
    return per, slips


def time_base(src, cycle):
    return cycle * src.step // 405


class Egress:
    """Bytes of one group: port cycle, first port cycle of their pass, unwrapped stamp and data."""

    def __init__(self, src, rows):
        self.src = src
        self.cycle = np.array([c for c, _, _, _ in rows])
        slot = np.array([s for _, s, _, _ in rows])
        self.first = self.cycle - slot % VISITS
        now = time_base(src, self.cycle)
        self.stamp = now + ((np.array([s for _, _, _, s in rows]) - now + 0x8000) & 0xFFFF) - 0x8000
        self.data = np.array([d for _, _, d, _ in rows], dtype=np.uint8)
        self.frame = (self.cycle - LATENCY) // FRAME

    def check_issue(self):
        """The issue rule of a group: within every pass, every byte due and no other, one per visit from the
        first visit, with 4,096 - R <= stamp - t0 < 4,096."""
        src, rate = self.src, self.src.rate
        t0 = time_base(src, self.first)
        ahead = self.stamp - t0
        assert np.all(ahead < LEAD), f"{rate}: a stamp {ahead.max()} ahead of the pass"
        assert np.all(np.diff(self.stamp) > 0), f"{rate}: stamps out of order"
        head = np.flatnonzero(np.diff(self.first, prepend=-1) != 0)
        assert np.all(np.diff(self.first[head]) == ROT), f"{rate}: a pass without a byte"
        count = np.diff(np.append(head, self.first.size))
        rank = np.arange(self.first.size) - np.repeat(head, count)
        assert np.array_equal(self.cycle - self.first, rank), f"{rate}: a byte off its place in the pass"
        r = t0[head[1:]] - time_base(src, self.first[head[1:]] - ROT)
        low = np.flatnonzero(ahead[head[1:]] < LEAD - r)
        assert low.size == 0, f"{rate}: stamp below 4,096 - R in the pass at {self.first[head[1 + low[0]]]}"
        short = head[:-1][count[:-1] < VISITS]
        nxt = short + count[:-1][count[:-1] < VISITS]
        held = np.flatnonzero(self.stamp[nxt] - t0[short] < LEAD)
        assert held.size == 0, f"{rate}: a due byte held back in the pass at {self.first[short[held[0]]]}"

    def align(self, start):
        """Source bit index of every byte from the first data byte of the run that holds byte START on, which
        must carry every bit once and in order."""
        src, data = self.src, self.data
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
        return k0, first

    def phase(self, k0, first, last):
        """Egress phase in UI of bytes FIRST to LAST - 1 against the ideal times of their first source bits.

        Bit k leaves the source k x 10^6 / (10^6 + ppm) nominal UI after bit 0, which is kept exact in integers.
        """
        scale = 1_000_000 + self.src.ppm
        stamp = self.stamp[first:last].astype(np.int64)
        idx = k0 + 8 * np.arange(last - first, dtype=np.int64)
        exact = (stamp - stamp[0]) * scale - 16_000_000 * (idx - idx[0])
        return (stamp[0] * scale - 16_000_000 * idx[0] + exact) / (16 * scale)


def check_data(eg, end=None):
    """All-ones ahead of the first data byte, then every bit once and in order up to byte END."""
    end = eg.data.size if end is None else end
    k0, first = eg.align(end // 2)
    assert first > 0 and np.all(eg.data[:first] == 0xFF), "bytes ahead of the data are not all-ones"
    assert eg.frame[first] < 3, f"{eg.src.rate}: data only from frame {eg.frame[first]}"
    want = np.packbits(eg.src.bits[k0:k0 + 8 * (end - first)])
    bad = np.flatnonzero(want != eg.data[first:end])
    assert bad.size == 0, f"{eg.src.rate}: byte {first + bad[0]} differs from the source"
    return k0, first


def peak_to_peak(ph, frame, f0, f1, window=32):
    """Largest peak-to-peak phase over any WINDOW consecutive frames from F0 to F1."""
    lo = np.full(f1 - f0, np.inf)
    hi = np.full(f1 - f0, -np.inf)
    sel = (frame >= f0) & (frame < f1)
    np.minimum.at(lo, frame[sel] - f0, ph[sel])
    np.maximum.at(hi, frame[sel] - f0, ph[sel])
    assert np.all(np.isfinite(lo)), "a frame without bytes in the jitter span"
    return max(float(hi[f:f + window].max() - lo[f:f + window].min()) for f in range(f1 - f0 - window + 1))


def expected_step(src, frame):
    """Mean delay in UI that the adjustments in FRAME give the tributary's bits, from the byte cycles with and
    without them over one VC-3 well after, each byte weighted by its mean data bits (a justification bit at
    one half for an E3 and one third for a DS3)."""
    s_mean = 0.5 if src.rate == "E3" else 1 / 3
    per_byte = ((src.kinds == "I") + s_mean * (src.kinds == "S")).reshape(-1, 8).sum(axis=1)
    first = next(n for c, n, _, _ in src.slots if c >= (frame + 2) * FRAME and n % 765 == 0)
    moved, bits = 0.0, 0.0
    for n in range(first + 1, first + 765):
        row, col = divmod(n % 765, 85)
        if col:
            b = per_byte[row * 84 + col - 1]
            moved += b * (src.slots[n][0] - src.map_slots[n][0])
            bits += b
    return moved / bits * src.f_nom / CYCLE_HZ


def check_group(eg, jitter_end, event=None, absorbed=True, reference=None, settled=SETTLED):
    """Data, jitter from frame SETTLED to JITTER_END, and the leak of the adjustments at EVENT: its steps, and
    unless ABSORBED is false the phase from 64 frames after against the predicted one. With SETTLED None the
    jitter is judged from 256 frames after the frame of the first data byte, over at least 96 frames.

    With REFERENCE, the egress of the same source without the adjustments, the phase of each bit is held to the
    reference's phase of that bit moved by the predicted step, and the offset from the phase before the
    adjustments is only reported. That offset also counts whatever the loop would have moved without them.
    """
    src = eg.src
    name = f"{src.rate} {src.ppm:+d} ppm"
    k0, first = check_data(eg)
    ph = eg.phase(k0, first, eg.data.size)
    frame = eg.frame[first:]
    if settled is None:
        settled = int(frame[0]) + PATH_START_FRAMES
        assert jitter_end - settled >= 96, f"{name}: only {jitter_end - settled} frames judged"
    pp = peak_to_peak(ph, frame, settled, jitter_end)
    report = [f"{name}: jitter {pp:.3f} UI p-p over 32 frames, frames {settled} to {jitter_end}"]
    assert pp <= 0.25, report[-1]
    if event is not None:
        step = expected_step(src, event)
        before = ph[(frame >= event - 24) & (frame < event)].mean()
        steps = np.abs(np.diff(ph[frame >= event - 8])).max()
        after = ph[frame >= event + 64]
        assert after.size, f"{name}: the run ends before 64 frames after the adjustment"
        late = np.abs(after - (before + step)).max()
        report.append(f"{name}: adjustments in frame {event}, largest step {steps:.3f} UI, worst offset "
                      f"{late:.3f} UI from the predicted phase 64 frames later (step {step:+.3f} UI)")
        assert steps <= 0.125 + 0.002, report[-1]
        if absorbed and reference is not None:
            k1, first1 = check_data(reference)
            still = reference.phase(k1, first1, reference.data.size)
            bits = k0 + 8 * np.arange(ph.size)
            _, here, there = np.intersect1d(bits, k1 + 8 * np.arange(still.size), return_indices=True)
            span = frame[here] >= event + 64
            assert span.any(), f"{name}: no bit of the reference run 64 frames after the adjustment"
            moved = np.abs(ph[here][span] - still[there][span] - step).max()
            quiet = (frame[here] >= event - 24) & (frame[here] < event)
            drift = still[there][span].mean() - still[there][quiet].mean()
            report.append(f"{name}: from 64 frames after, at most {moved:.3f} UI from the run without the "
                          f"adjustments moved by the step, which itself moved {drift:+.3f} UI over that time")
            assert moved <= 0.25, report[-1]
        elif absorbed:
            assert late <= 0.25, report[-1]
    return report


def check_defect(eg, d0, clear, d1):
    """All-ones at the nominal rate from the defect at frame D0 until the store refills after the squelch ends at
    frame D1, and data again only from bits of VC-3s that arrived after the beats resumed at frame CLEAR."""
    src = eg.src
    during = (eg.first >= d0 * FRAME + LATENCY) & (eg.first < d1 * FRAME + LATENCY)
    assert during.any() and np.all(eg.data[during] == 0xFF), "data during the defect"
    assert np.all(np.diff(eg.stamp[during]) == 128), "all-ones not at the nominal rate"
    k0, first = check_data(eg, np.argmax(during))
    stop = np.argmax(during)
    after = np.flatnonzero(eg.first >= d1 * FRAME + LATENCY)
    resume = after[np.argmax(eg.data[after] != 0xFF)]
    assert np.all(eg.data[stop:resume] == 0xFF), "data between the defect and the refill"
    k1, start = eg.align(resume + (eg.data.size - resume) // 2)
    assert start == resume, f"{src.rate}: resumed data not contiguous from byte {resume}"
    want = np.packbits(src.bits[k1:k1 + 8 * (eg.data.size - resume)])
    assert np.array_equal(want, eg.data[resume:]), f"{src.rate}: data after the defect differs from the source"
    assert k1 >= src.first_bit_after(clear * FRAME), "a bit written before the restart left after the defect"
    assert k1 > k0 + 8 * (stop - first), "a bit left twice across the defect"
    return [f"{src.rate} {src.ppm:+d} ppm: all-ones from frame {d0}, data again "
            f"{(eg.cycle[resume] - d1 * FRAME) / FRAME:.2f} frames after the defect"]


def e3_case(name, cfg, settled, event=EVENT):
    frames = event + 68
    sources = [Source("E3", -20, 0, 1, frames), Source("E3", 0, 1, 2, frames, ptr=600),
               Source("E3", 20, 2, 3, frames, ptr=30, adjust={event: "dec"})]
    per, slips = run_case(name, sources, sources, frames, defects=[(1, event, event + 4)],
                          squelch=[(1, event * FRAME, (event + 5) * FRAME)], cfg=cfg)
    report, misses = [], []
    for g, src in enumerate(sources):
        assert not slips[g], f"E3 group {g}: slips at {slips[g]}"
        eg = Egress(src, per[g])
        eg.check_issue()

        # every group is checked before a miss fails the test, so that the figures of all three are reported
        try:
            if g == 1:
                end = np.flatnonzero(eg.frame < event)[-1] + 1
                report += check_group(Egress(src, per[g][:end]), event, settled=settled)
                report += check_defect(eg, event, event + 4, event + 5)
            else:
                report += check_group(eg, frames if g == 0 else event, event if g == 2 else None, settled=settled)
        except AssertionError as miss:
            misses.append(str(miss).splitlines()[0])
    print("\n".join(report + misses))
    assert not misses, "; ".join(misses)


def test_desync_c3_e3():
    """E3 at -20, 0 and +20 ppm, a TU-3 decrement, and a TU-3 lost for four frames, with a 120-frame
    acquisition and jitter from frame 124."""
    e3_case("desync_c3_e3", LOOP_CFG, 124)


def test_desync_c3_e3_reset_settings():
    """The same E3 case at the reset loop settings, with the adjustment and the loss at frame 360 and jitter
    from 256 frames after the path start."""
    e3_case("desync_c3_e3_reset", RESET_CFG, None, RESET_EVENT)


def ds3_case(name="desync_c3_ds3", cfg=None, event=EVENT):
    frames = event + 68
    au = {event: "inc"}
    sources = [Source("DS3", 20, 0, 4, frames, ptr=400, adjust={event: "dec"}, au=au),
               Source("DS3", 0, 1, 5, frames, au=au), Source("DS3", -20, 2, 6, frames, ptr=764, au=au)]
    per, slips = run_case(name, sources, sources, frames, au=au, cfg=cfg)
    egress = []
    for g, src in enumerate(sources):
        assert not slips[g], f"DS3 group {g}: slips at {slips[g]}"
        egress.append(Egress(src, per[g]))
        egress[-1].check_issue()
    return egress


def ds3_reference():
    """The sources of ds3_case without any adjustment."""
    reference = [Source("DS3", 20, 0, 4, FRAMES, ptr=400), Source("DS3", 0, 1, 5, FRAMES),
                 Source("DS3", -20, 2, 6, FRAMES, ptr=764)]
    per, slips = run_case("desync_c3_ds3_reference", reference, reference, FRAMES)
    for g in range(len(reference)):
        assert not slips[g], f"DS3 reference group {g}: slips at {slips[g]}"
    return [Egress(src, per[g]) for g, src in enumerate(reference)]


def test_desync_c3_ds3():
    """DS3 at +20, 0 and -20 ppm and an AU-4 increment, with a TU-3 decrement in the same frame on one of them.

    The group with both adjustments is held here to its steps and jitter only.

    The absorbed check compares each bit with the same bit of a run without the adjustment, and the offset from
    the mean phase of the 24 frames before the adjustment is only reported. A loop that meets the jitter target
    can still drift by more than 0.25 UI over the 88 frames between them, and the target is on the adjustment
    alone.
    """
    egress = ds3_case()
    reference = ds3_reference()
    report = check_group(egress[0], EVENT, EVENT, absorbed=False)
    for eg, ref in zip(egress[1:], reference[1:]):
        report += check_group(eg, EVENT, EVENT, reference=ref)
    print("\n".join(report))


def test_desync_c3_ds3_reset_settings():
    """The DS3 case at the reset loop settings with the adjustments at frame 360, held to its jitter from 256
    frames after the path start and its steps."""
    report = []
    for eg in ds3_case("desync_c3_ds3_reset", RESET_CFG, RESET_EVENT):
        report += check_group(eg, RESET_EVENT, RESET_EVENT, absorbed=False, settled=None)
    print("\n".join(report))


def test_desync_c3_ds3_same_frame_absorbed():
    """A TU-3 decrement and an AU-4 increment in one frame are absorbed within 64 frames."""
    egress = ds3_case()
    print("\n".join(check_group(egress[0], EVENT, EVENT)))


def frame_phase(eg):
    """Mean egress phase in UI of every frame, against the source bits."""
    k0, first = check_data(eg)
    ph = eg.phase(k0, first, eg.data.size)
    frame = eg.frame[first:]
    frames = np.unique(frame)
    return {int(f): float(ph[frame == f].mean()) for f in frames}


def test_desync_c3_ds3_against_reference():
    """The adjustments of test_desync_c3_ds3 against a run of the same sources without them: from 64 frames
    after the adjustments the phase differs from the reference by the predicted step within 0.25 UI, and before
    them the two runs agree. The reference takes out the loop's own slow settling after acquisition, which the
    checks against the phase before the adjustments include."""
    egress = ds3_case()
    reference = ds3_reference()
    report = []
    for eg, ref in zip(egress, reference):
        src = ref.src
        moved = frame_phase(eg)
        still = frame_phase(ref)
        step = expected_step(eg.src, EVENT)
        early = [abs(moved[f] - still[f]) for f in range(SETTLED, EVENT) if f in moved and f in still]
        late = [abs(moved[f] - still[f] - step) for f in range(EVENT + 64, FRAMES) if f in moved and f in still]
        name = f"{src.rate} {src.ppm:+d} ppm"
        report.append(f"{name}: before the adjustments at most {max(early):.3f} UI from the reference, from 64 "
                      f"frames after at most {max(late):.3f} UI from the reference moved by {step:+.3f} UI")
        assert early and late, f"{name}: no frames to compare"
        assert max(early) <= 0.01, report[-1]
        assert max(late) <= 0.25, report[-1]
    print("\n".join(report))


def test_desync_c3_shared_store():
    """Two groups drop one TUG-3 and read its store, both bit-exact."""
    frames = 6
    sources = [Source("DS3", 20, 0, 7, frames), Source("E3", -20, 2, 8, frames, ptr=764)]
    per, slips = run_case("desync_c3_shared", sources, [sources[0], sources[0], sources[1]], frames)
    for g, src in enumerate([sources[0], sources[0], sources[1]]):
        assert not slips[g], f"group {g}: slips"
        eg = Egress(src, per[g])
        eg.check_issue()
        k0, first = check_data(eg)
        assert eg.data.size - first > 1000, f"group {g}: only {eg.data.size - first} data bytes"


class ModelLine:
    """Beats of one drop chain of the model, as a lane would present them, for the harness."""

    def __init__(self, chain):
        self.chain, self.tug3, self.mode = chain, chain.k, chain.mode

    def beats(self):
        chain = self.chain
        tags = np.concatenate(chain.tags)
        index = tags % 10000 - 1000
        row = tags // 10000 % 10
        number = tags // 100000
        step = np.diff(chain.adjust, prepend=0)
        flag = np.where(step > 0, 1, np.where(step < 0, 2, 0))
        pointers = np.array(chain.index_tu3.pointers, dtype=np.int64)
        ptr = np.where(row >= 2, pointers[number, 1], pointers[number, 0])
        row, col = divmod(index, 85)
        data = np.concatenate(chain.data).astype(np.int64)
        return chain.beat_cycles, beat_word(self.tug3, row, col, data, flag, ptr, chain.au_phases)


def test_desync_c3_credits_against_the_model():
    """A TU-3 increment from 764 to 0, a decrement from 0 to 764 and an AU-4 decrement, stamp for stamp and byte
    for byte against the model's drop chains, which see the same beats."""
    # an acquisition a little longer than the group's own, so that every gear and tracking run before the end
    frames, tu_at, au_at, start = 192, 14, 24, 30
    settings = dict(LOOP_CFG, acq_frames=184)
    cfg = DesyncConfig(**settings)
    cases = [("E3", 764, "inc"), ("DS3", 0, "dec"), ("DS3", 300, None)]
    chains = []
    for k, (rate, pointer, event) in enumerate(cases):
        chain = C3DropChain(rate, E1Source(11 + k, (-20, 20, 0)[k]), pointer=pointer, k=k, group=k, cfg=cfg, slot_origin=LATENCY)
        schedule = {au_at: lambda c: c.script_au4("dec")}
        if event:
            schedule[tu_at] = lambda c, event=event: c.script_tu3(event)
        chain.run(frames, schedule, start=start)
        chains.append(chain)
    lines = [ModelLine(chain) for chain in chains]
    # the model counts an AU-4 adjustment for the passes presented after the last H3 byte
    au_steps = [(int(c) + 1, int(s)) for c, s in zip(chains[0].au_cycles, chains[0].au_steps)]
    per, slips = run_case("desync_c3_model", lines, lines, frames, au_steps=au_steps, cfg=settings)

    for g, chain in enumerate(chains):
        rate = cases[g][0]
        assert not slips[g], f"{rate} group {g}: slips at {slips[g]}"
        assert chain.loop.nco.slips == 0 and chain.store_faults == 0
        want = np.array(chain.records, dtype=np.int64)
        got = np.array([(c, d, s) for c, _, d, s in per[g]], dtype=np.int64)
        assert want.shape[0] > 16 * frames and got.shape[0] >= want.shape[0]
        got = got[:want.shape[0]]
        bad = np.flatnonzero(np.any(got != want, axis=1))
        assert bad.size == 0, (f"{rate} group {g}: byte {bad[0]} of {want.shape[0]} is (cycle, data, stamp) "
                               f"{tuple(got[bad[0]])} against the model's {tuple(want[bad[0]])}")
        data = want[:, 1] != 0xFF
        assert data.sum() > 8 * frames, f"{rate} group {g}: only {data.sum()} data bytes"
