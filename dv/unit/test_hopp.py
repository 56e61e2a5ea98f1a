import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, Timer, ValueChange

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model.sdh import Au4Interpreter  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
COLS = 270
GROUPS = 9 * COLS
VC4 = 2349
UNITS = 783
I_BITS = 0x2AA
D_BITS = 0x155
TX_PERIOD = 50_000
SLIP_BYTES = 30


def ppm_period(ppm):
    """Receive clock period for a receive line that runs ppm faster than transmit."""
    return 2 * int(round(TX_PERIOD / (2.0 + 2.0 * ppm * 1e-6)))


def byte_of(slot, i):
    x = (i * 2654435761 + (slot + 1) * 0x9E3779B1) & 0xFFFFFFFF
    x ^= x >> 15
    x = (x * 0x2C1B3C6D) & 0xFFFFFFFF
    return (x >> 12) & 0xFF


def pointer_bytes(value, ndf):
    flag = 0b1001 if ndf else 0b0110
    return (flag << 4) | (0b10 << 2) | (value >> 8), value & 0xFF


def window_slots(h3):
    """Positions (row, column) of one pointer window, in transmission order."""
    out = []
    if h3:
        out += [(3, 6), (3, 7), (3, 8)]
    for q in range(VC4):
        out.append((3 + q // 261, 9 + q % 261))
    return out


WINDOW_PLAIN = window_slots(False)


def majority(bits, mask):
    return bin(bits & mask).count("1") >= 3


class Au4Source:
    """One AU-4, or one AU-4-Xc group led by its first slot, built frame by frame as G.707 lays it out."""

    def __init__(self, slots, ptr, members_from=0):
        self.slots = list(slots)
        self.ptr = ptr
        self.members_from = members_from
        self.next_i = 0
        self.fresh = True
        self.carry = {s: {} for s in self.slots}
        self.log_i = {s: [] for s in self.slots}
        self.log_frame = {s: [] for s in self.slots}
        self.index = {s: {} for s in self.slots}

    def _place(self, frame, cells, slot_bytes):
        for s in self.slots:
            if s != self.slots[0] and frame < self.members_from:
                for r, c in cells:
                    if r >= 9:
                        self.carry[s][(r - 9, c)] = 0xFF
                    else:
                        slot_bytes[s][r * COLS + c] = 0xFF
                continue
            d = byte_of(s, self.next_i)
            n = len(self.log_i[s])
            self.log_i[s].append(self.next_i)
            self.log_frame[s].append(frame)
            self.index[s].setdefault((self.next_i % VC4) * 256 + d, []).append(n)
            for cell in cells:
                r, c = cell
                if r >= 9:
                    self.carry[s][(r - 9, c)] = d
                else:
                    slot_bytes[s][r * COLS + c] = d
        self.next_i += 1

    def build(self, frame, action="norm", arg=None):
        """Bytes of every slot of this source for one frame, 2430 per slot in column-group order."""
        out = {}
        for s in self.slots:
            b = [0x00] * GROUPS
            for (r, c), d in self.carry[s].items():
                b[r * COLS + c] = d
            self.carry[s] = {}
            out[s] = b
        lead = self.slots[0]

        if action == "ais":
            for s in self.slots:
                b = out[s]
                for c in range(9):
                    b[3 * COLS + c] = 0xFF
                for r, c in WINDOW_PLAIN:
                    if r >= 9:
                        self.carry[s][(r - 9, c)] = 0xFF
                    else:
                        b[r * COLS + c] = 0xFF
            self.fresh = True
            return out

        realign = self.fresh
        h3_data = False
        stuff = False
        if action == "norm":
            h1, h2 = pointer_bytes(self.ptr, False)
        elif action == "inc":
            h1, h2 = pointer_bytes(self.ptr ^ I_BITS, False)
            self.ptr = (self.ptr + 1) % UNITS
            stuff = True
        elif action == "dec":
            h1, h2 = pointer_bytes(self.ptr ^ D_BITS, False)
            self.ptr = (self.ptr - 1) % UNITS
            h3_data = True
        elif action in ("ndf", "new"):
            h1, h2 = pointer_bytes(arg, action == "ndf")
            realign = realign or arg != self.ptr
            self.ptr = arg
        elif action == "jump":
            # the bytes ahead of the new J1 are the tail of a container whose head is never sent
            h1, h2 = pointer_bytes(arg, True)
            self.ptr = arg
            self.next_i = (self.next_i // VC4 + 2) * VC4 - 3 * arg
            realign = False
        elif action == "inv":
            h1, h2 = arg
        else:
            raise ValueError(action)

        for s in self.slots:
            b = out[s]
            if s == lead:
                b[3 * COLS + 0], b[3 * COLS + 3] = h1, h2
            elif frame < self.members_from:
                for c in range(9):
                    b[3 * COLS + c] = 0xFF
                continue
            else:
                b[3 * COLS + 0], b[3 * COLS + 3] = 0x93, 0xFF
            b[3 * COLS + 1] = b[3 * COLS + 2] = 0x9B
            b[3 * COLS + 4] = b[3 * COLS + 5] = 0xFF

        j1 = 3 * self.ptr
        cells = window_slots(h3_data)
        start = 3 if h3_data else 0
        for k, cell in enumerate(cells):
            q = k - start
            if stuff and 0 <= q < 3:
                continue
            if q == j1:
                if realign:
                    if self.next_i % VC4:
                        self.next_i += VC4 - self.next_i % VC4
                    realign = False
                else:
                    assert self.next_i % VC4 == 0, "builder lost its own J1"
            self._place(frame, [cell], out)
        self.fresh = False
        return out


W_PL = 1 << 21
W_J1 = 1 << 22
W_AIS = 1 << 23
W_HPTR = 1 << 24
W_SOH = 1 << 25


def label_of(w):
    return ((w >> 17) & 0xF) * 261 + ((w >> 8) & 0x1FF)


class SlotReader:
    """Reads one output slot as a downstream G.707 receiver would and checks it against the sources."""

    def __init__(self, slot, source, lead_reader=None):
        self.slot = slot
        self.source = source
        self.lead = lead_reader
        self.prev_ptr = None
        self.ptr = None
        self.frame_event = None
        self.window_ptr = None
        self.events = []
        self.issues = []
        self.expect = None
        self.matched = 0
        self.jumps = []
        self.ais_frames = set()

    def issue(self, frame, kind):
        self.issues.append((frame, kind))

    def read_frame(self, frame, beats):
        """beats: 2430 capture words of this slot for one output frame."""
        payload = []

        # rows 0-2 belong to the previous window
        for r in range(3):
            for c in range(9, COLS):
                w = beats[r * COLS + c]
                self._check_cell(frame, w, (r + 6) * 261 + (c - 9), self.window_ptr, None)
                if w & W_PL:
                    payload.append(w)

        # pointer bytes
        h1 = beats[3 * COLS + 0]
        h2 = beats[3 * COLS + 3]
        kind = None
        if h1 & W_AIS:
            self.ais_frames.add(frame)
            for c in range(9):
                w = beats[3 * COLS + c]
                if w & 0xFF != 0xFF or w & W_PL:
                    self.issue(frame, "ais-pointer")
            self.window_ptr = None
            self.ptr = None
        elif self.lead is not None:
            if (h1 & 0xFF, h2 & 0xFF) != (0x93, 0xFF):
                self.issue(frame, "concat-indication")
            self.window_ptr = self.lead.window_ptr
            kind = self.lead.frame_event
        else:
            flag = (h1 >> 4) & 0xF
            value = ((h1 & 3) << 8) | (h2 & 0xFF)
            if flag == 0b1001 and value < UNITS:
                kind = "ndf"
                self.ptr = value
            elif flag == 0b0110 and self.ptr is not None:
                diff = value ^ self.ptr
                if diff == 0:
                    kind = None
                elif majority(diff, I_BITS) and not majority(diff, D_BITS):
                    kind = "inc"
                    self.ptr = (self.ptr + 1) % UNITS
                elif majority(diff, D_BITS) and not majority(diff, I_BITS):
                    kind = "dec"
                    self.ptr = (self.ptr - 1) % UNITS
                else:
                    kind = "bad"
                    self.issue(frame, "pointer-value")
            else:
                kind = "bad"
                self.issue(frame, "pointer-word")
            self.window_ptr = self.ptr
            if (beats[3 * COLS + 1] & 0xFF, beats[3 * COLS + 2] & 0xFF) != (0x9B, 0x9B):
                self.issue(frame, "y-bytes")
            if kind in ("ndf", "inc", "dec"):
                self.events.append((frame, kind))
        self.frame_event = kind

        # H3 and the window of this frame
        for i in range(3):
            w = beats[3 * COLS + 6 + i]
            if kind == "dec":
                self._check_cell(frame, w, -3 + i, self.window_ptr, kind)
                if w & W_PL:
                    payload.append(w)
            elif w & W_PL and self.window_ptr is not None:
                self.issue(frame, "h3-payload")
        for r in range(3, 9):
            for c in range(9, COLS):
                w = beats[r * COLS + c]
                self._check_cell(frame, w, (r - 3) * 261 + (c - 9), self.window_ptr, kind)
                if w & W_PL:
                    payload.append(w)
        for r in range(9):
            for c in range(9):
                w = beats[r * COLS + c]
                if r != 3 and not w & W_SOH:
                    self.issue(frame, "soh-flag")
                if r == 3 and not w & W_HPTR:
                    self.issue(frame, "hptr-flag")
        self._match(frame, payload)

    def _check_cell(self, frame, w, q, ptr, kind):
        if w & W_AIS:
            if w & 0xFF != 0xFF or w & W_PL:
                self.issue(frame, "ais-payload")
            self.expect = None
            return
        if ptr is None:
            if w & W_PL:
                self.issue(frame, "payload-without-pointer")
            return
        if kind == "inc" and 0 <= q < 3:
            if w & W_PL:
                self.issue(frame, "stuff-as-payload")
            return
        if not w & W_PL:
            self.issue(frame, "gap")
            return
        v = (q - 3 * ptr) % VC4
        if label_of(w) != v:
            self.issue(frame, "label")
        if bool(w & W_J1) != (v == 0):
            self.issue(frame, "j1-flag")

    def _match(self, frame, payload):
        log_i = self.source.log_i[self.slot]
        index = self.source.index[self.slot]
        slot = self.slot
        k = 0
        while k < len(payload):
            w = payload[k]
            v = label_of(w)
            d = w & 0xFF
            n = self.expect
            if n is not None and n < len(log_i) and log_i[n] % VC4 == v and byte_of(slot, log_i[n]) == d:
                self.expect = n + 1
                self.matched += 1
                k += 1
                continue
            best = None
            for cand in index.get(v * 256 + d, []):
                ok = True
                for j in range(1, min(8, len(payload) - k)):
                    m = cand + j
                    wj = payload[k + j]
                    if m >= len(log_i) or log_i[m] % VC4 != label_of(wj) or byte_of(slot, log_i[m]) != wj & 0xFF:
                        ok = False
                        break
                if ok and (best is None or abs(cand - (n or 0)) < abs(best - (n or 0))):
                    best = cand
            if best is None:
                self.issue(frame, "unmatched")
                self.expect = None
                k += 1
                continue
            self.jumps.append((frame, n, best))
            self.expect = best + 1
            self.matched += 1
            k += 1

    def issues_outside(self, allowed):
        return [x for x in self.issues if not allowed(x[0])]

    def jumps_outside(self, allowed):
        return [x for x in self.jumps if x[1] is not None and not allowed(x[0])]

    def spacing_faults(self):
        faults = []
        last = None
        for frame, kind in self.events:
            if kind in ("inc", "dec") and last is not None and frame - last < 4:
                faults.append((frame, kind, last))
            last = frame
        return faults


class Bench:
    def __init__(self, dut, rx_ppm):
        self.dut = dut
        self.rx_ppm = rx_ppm
        self.sources = []
        self.script = {}
        self.line = {}
        self.rx_frame = 0
        self.tx_frame = 0
        self.tx_stamp = {}
        self.readers = {}
        self.rx_mem = [dut.rx_mem[i] for i in range(2 * GROUPS)]
        self.tx_cap = [dut.tx_cap[i] for i in range(2 * GROUPS)]
        self.ok_log = {}
        self.slip_log = {}
        self.running = True

    def add_source(self, slots, ptr, members_from=0):
        src = Au4Source(slots, ptr, members_from)
        self.sources.append(src)
        lead_reader = None
        for s in src.slots:
            r = SlotReader(s, src, lead_reader)
            if lead_reader is None:
                lead_reader = r
            self.readers[s] = r
        return src

    def at(self, frame, src, action, arg=None):
        self.script[(frame, id(src))] = (action, arg)

    def line_state(self, frame, valid=True, fail=False):
        self.line[frame] = (valid, fail)

    def frame_words(self, frame):
        per_slot = {}
        for src in self.sources:
            action, arg = self.script.get((frame, id(src)), ("norm", None))
            per_slot.update(src.build(frame, action, arg))
        words = []
        for g in range(GROUPS):
            w = 0
            for s in range(N):
                w |= per_slot[s][g] << (8 * s)
            words.append(w)
        return words

    def load(self, frame):
        base = (frame & 1) * GROUPS
        for g, w in enumerate(self.frame_words(frame)):
            self.rx_mem[base + g].value = w

    async def start(self):
        dut = self.dut
        dut.hold_off.value = 0
        dut.tb_rst_in_n.value = 0
        dut.rx_rst_in_n.value = 0
        dut.tx_rst_in_n.value = 0
        await Timer(1, unit="ps")
        dut.hold_off.value = 1
        dut.rx_valid_i.value = 1
        dut.rx_fail_i.value = 0
        dut.line_fail_i.value = 0
        Clock(dut.tx_clk, TX_PERIOD, unit="ps").start()
        Clock(dut.rx_clk, ppm_period(self.rx_ppm), unit="ps").start()
        self.load(0)
        self.load(1)
        await ClockCycles(dut.tx_clk, 3)
        dut.tb_rst_in_n.value = 1
        await ClockCycles(dut.tx_clk, 7)
        dut.rx_rst_in_n.value = 1
        await ClockCycles(dut.tx_clk, 5)
        dut.tx_rst_in_n.value = 1
        cocotb.start_soon(self.feed())
        cocotb.start_soon(self.watch())

    async def feed(self):
        dut = self.dut
        while self.running:
            await ValueChange(dut.rx_frames_o)
            self.rx_frame = int(dut.rx_frames_o.value)
            valid, fail = self.line.get(self.rx_frame, (True, False))
            dut.rx_valid_i.value = int(valid)
            dut.rx_fail_i.value = int(fail)
            dut.line_fail_i.value = int(fail or not valid)
            self.ok_log[self.rx_frame] = int(dut.u_hopp.ok_rx.value)
            self.load(self.rx_frame + 1)

    async def watch(self):
        dut = self.dut
        while self.running:
            await ValueChange(dut.tx_frames_o)
            await ReadOnly()
            count = int(dut.tx_frames_o.value)
            slips = int(dut.slip_count_o.value)
            if count < 2:
                continue
            self.tx_frame += 1
            self.tx_stamp[self.tx_frame] = self.rx_frame
            self.slip_log[self.tx_frame] = [(slips >> (16 * s)) & 0xFFFF for s in range(N)]
            base = ((count - 1) & 1) * GROUPS
            words = [int(self.tx_cap[base + g].value) for g in range(GROUPS)]
            order = sorted(self.readers, key=lambda s: self.readers[s].lead is not None)
            for s in order:
                mask = (1 << 32) - 1
                self.readers[s].read_frame(self.tx_frame, [(w >> (32 * s)) & mask for w in words])

    async def run_rx_frames(self, count):
        target = self.rx_frame + count
        while self.rx_frame < target:
            await ValueChange(self.dut.rx_frames_o)
        await ClockCycles(self.dut.tx_clk, 20)

    def counts(self, name):
        v = int(getattr(self.dut, name).value)
        return [(v >> (16 * s)) & 0xFFFF for s in range(N)]

    def window(self, events, before=1, after=5):
        """Allowed output frames near receive-side disturbances, in output frame numbers."""
        def allowed(tx_frame):
            rx = self.tx_stamp.get(tx_frame, 0)
            return any(e - before <= rx <= e + after for e in events)
        return allowed


def expect_clean(bench, slots, allowed, min_bytes):
    for s in slots:
        r = bench.readers[s]
        bad = r.issues_outside(allowed)
        assert not bad, f"slot {s}: output faults {bad[:8]} (total {len(bad)})"
        jumps = r.jumps_outside(allowed)
        assert not jumps, f"slot {s}: bytes lost or repeated {jumps[:8]}"
        assert r.matched >= min_bytes, f"slot {s}: only {r.matched} payload bytes matched"
        assert not r.spacing_faults(), f"slot {s}: adjustments too close {r.spacing_faults()}"


def startup(bench, frames=4):
    return lambda f: f <= 0 or bench.tx_stamp.get(f, 0) <= frames


def either(*tests):
    return lambda f: any(t(f) for t in tests)


@cocotb.test()
async def steady_with_pointer_events(dut):
    """Receive 20 ppm fast, upstream increment, decrement, NDF and an increment in the next frame."""
    bench = Bench(dut, 20)
    slots = list(range(N))
    busy = [0] if N == 1 else [0, 3, 10]
    srcs = {s: bench.add_source([s], (100 + 37 * s) % UNITS) for s in slots}
    script = {6: "inc", 11: "dec", 16: ("ndf", 700), 17: "inc", 22: "dec"}
    if N == 1:
        script.update({28: ("new", 40), 36: "inc"})
    for s in busy:
        for f, a in script.items():
            if isinstance(a, tuple):
                bench.at(f, srcs[s], *a)
            else:
                bench.at(f, srcs[s], a)
    await bench.start()
    await bench.run_rx_frames(40 if N == 1 else 24)

    inc = bench.counts("inc_count_o")
    dec = bench.counts("dec_count_o")
    ndf = bench.counts("ndf_count_o")
    for s in slots:
        want_inc = sum(1 for a in script.values() if a == "inc") if s in busy else 0
        want_dec = sum(1 for a in script.values() if a == "dec") if s in busy else 0
        want_ndf = 1 if s in busy else 0
        assert (inc[s], dec[s], ndf[s]) == (want_inc, want_dec, want_ndf), \
            f"slot {s}: interpreted inc/dec/ndf {inc[s]}/{dec[s]}/{ndf[s]}"
    realigns = [16, 28, 29, 30]
    allowed = either(startup(bench), bench.window(realigns, 1, 4))
    expect_clean(bench, slots, allowed, 10 * VC4)
    assert sum(bench.counts("slip_count_o")) == 0


async def drift_run(dut, ppm, frames):
    bench = Bench(dut, ppm)
    bench.add_source([0], 300)
    for s in range(1, N):
        bench.add_source([s], 50 * s % UNITS)
    await bench.start()
    await bench.run_rx_frames(frames)
    return bench


@cocotb.test(skip=N != 1)
async def adjustments_receive_slow(dut):
    """Receive 150 ppm slow, so the generator must send spaced increments and never slip."""
    bench = await drift_run(dut, -150, 70 if N == 1 else 20)
    expect_clean(bench, list(range(N)), startup(bench), 20 * VC4 if N == 1 else 6 * VC4)
    r = bench.readers[0]
    kinds = [k for f, k in r.events if bench.tx_stamp[f] > 12]
    if N == 1:
        assert kinds.count("inc") >= 3 and kinds.count("dec") == 0, f"events {r.events}"
    assert sum(bench.counts("slip_count_o")) == 0


@cocotb.test(skip=N != 1)
async def adjustments_receive_fast(dut):
    """Receive 150 ppm fast, so the generator must send spaced decrements and never slip."""
    bench = await drift_run(dut, 150, 70 if N == 1 else 20)
    expect_clean(bench, list(range(N)), startup(bench), 20 * VC4 if N == 1 else 6 * VC4)
    r = bench.readers[0]
    kinds = [k for f, k in r.events if bench.tx_stamp[f] > 12]
    if N == 1:
        assert kinds.count("dec") >= 3 and kinds.count("inc") == 0, f"events {r.events}"
    assert sum(bench.counts("slip_count_o")) == 0


async def slip_run(dut, ppm):
    bench = await drift_run(dut, ppm, 45 if N == 1 else 15)
    slips = bench.slip_log[bench.tx_frame]
    settled = bench.slip_log[bench.tx_frame - 1]
    r = bench.readers[0]
    jumps = [j for j in r.jumps if j[1] is not None]
    assert slips[0] >= (2 if N == 1 else 1), f"expected store slips, counted {slips[0]}"
    # a slip counted in the last frame may not have reached the output yet
    assert settled[0] <= len(jumps) <= slips[0], f"{slips[0]} slips counted, {len(jumps)} jumps seen {jumps}"
    step = SLIP_BYTES if ppm > 0 else -SLIP_BYTES
    for frame, before, after in jumps:
        assert after - before == step, f"slip in frame {frame} moved {after - before} bytes"
    bad = [x for x in r.issues if not startup(bench)(x[0])]
    assert not bad, f"output faults around slips {bad[:8]}"
    assert not r.spacing_faults(), f"adjustments too close {r.spacing_faults()}"
    return bench


@cocotb.test()
async def slips_receive_fast(dut):
    """Receive 1000 ppm fast (2000 at STM-16), beyond what one adjustment every four frames absorbs."""
    await slip_run(dut, 1000 if N == 1 else 2000)


@cocotb.test(skip=N != 1)
async def slips_receive_slow(dut):
    """Receive 1000 ppm slow, so the store underflows and repeats a counted block."""
    await slip_run(dut, -1000)


@cocotb.test(skip=N != 1)
async def ais_and_lop(dut):
    """AIS after three AIS frames, LOP after eight invalid pointers or eight NDFs, and their exits."""
    bench = Bench(dut, -20)
    src = bench.add_source([0], 100)
    for f in (10, 11):
        bench.at(f, src, "ais")
    bench.at(12, src, "ndf", 100)
    for f in range(20, 26):
        bench.at(f, src, "ais")
    bench.at(26, src, "ndf", 200)
    for f in range(36, 44):
        bench.at(f, src, "inv", (0x0A, 0x20))
    bench.at(46, src, "ndf", 300)
    for f in range(54, 62):
        bench.at(f, src, "ndf", 300 + (f - 54) * 5)
    for f in range(70, 73):
        bench.line_state(f, valid=False, fail=True)
    await bench.start()
    await bench.run_rx_frames(84)

    ok = bench.ok_log
    # levels sampled at the start of each frame, after the previous frame's pointer
    assert ok[12] == 1 and ok[13] == 1, "two AIS frames must not declare AIS"
    assert ok[22] == 1 and ok[23] == 0, "AIS must be declared by the third AIS frame"
    # a regained pointer is reported from the second frame start after it, so one frame later here
    assert ok[28] == 0 and ok[29] == 1, "an NDF must end AIS"
    assert ok[43] == 1 and ok[44] == 0, "LOP must be declared by the eighth invalid pointer"
    assert all(ok[f] == 0 for f in range(44, 52)), "an NDF must not end LOP"
    assert ok[52] == 1, "three equal new pointers must end LOP"
    assert ok[61] == 1 and ok[62] == 0, "eight NDFs in a row must declare LOP"
    assert ok[66] == 0 and ok[67] == 1, "LOP must end after three equal pointers"
    assert ok[71] == 0, "receive failure must force AIS"
    assert ok[77] == 0 and ok[78] == 1, "pointer must be regained after the receive failure"
    ndf = bench.counts("ndf_count_o")[0]
    assert ndf == 1 + 1 + 7, f"accepted NDFs {ndf}"

    # the transmit side shows AU-AIS while the slot is down and is clean between disturbances
    r = bench.readers[0]
    down = [f for f, rx in bench.tx_stamp.items() if rx in (24, 25, 45, 72)]
    assert down and all(f in r.ais_frames for f in down), "slot down without AU-AIS at the output"
    assert not [f for f, rx in bench.tx_stamp.items() if rx in (17, 34, 53, 83) and f in r.ais_frames]
    allowed = either(startup(bench), bench.window([10, 12, 20, 26, 36, 43, 46, 49, 64, 70, 73] + list(range(54, 63)), 1, 5))
    expect_clean(bench, [0], allowed, 15 * VC4)


def noise_words(seed, count):
    rng = random.Random(seed)
    return [(rng.randrange(256), rng.randrange(256)) for _ in range(count)]


@cocotb.test(skip=N != 1)
async def noise_pointer_lop(dut):
    """Random H1/H2 on a slot in NORM reach LOP within eight frames, and the slot follows the model throughout."""
    bench = Bench(dut, 20)
    src = bench.add_source([0], 100)
    bursts = [(10, 11), (30, 3), (40, 12), (62, 12)]
    words = {}
    for seed, (first, length) in enumerate(bursts):
        for k, word in enumerate(noise_words(seed + 7, length)):
            words[first + k] = word
            bench.at(first + k, src, "inv", word)

    # the last burst starts in AIS, where its first NDF opens the run
    for f in (82, 83, 84):
        words[f] = (0xFF, 0xFF)
        bench.at(f, src, "ais")
    for k, word in enumerate(noise_words(11, 12)):
        words[85 + k] = word
        bench.at(85 + k, src, "inv", word)
    frames = 104
    await bench.start()
    await bench.run_rx_frames(frames)

    model = Au4Interpreter()
    state = {}
    reported = {"inc": 0, "dec": 0, "ndf": 0}
    for f in range(frames):
        event = model.frame(*words.get(f, pointer_bytes(100, False)))
        if event:
            reported[event] += 1
        state[f] = model.state

    # every burst of eight frames or more must leave NORM within eight
    declared = []
    for first, length in bursts:
        lop = next((f for f in range(first, first + length) if state[f] != "NORM"), None)
        if length >= 8:
            assert lop is not None and lop - first < 8, f"model kept NORM through the burst at {first}"
            declared.append(lop - first + 1)

    ok = bench.ok_log
    seen = [f for f in range(4, frames - 1) if f in ok]
    for f in seen:
        if state[f - 1] != "NORM":
            assert ok[f] == 0, f"frame {f}: slot reported up, model state {state[f - 1]}"
        elif all(state[f - k] == "NORM" for k in (1, 2, 3)):
            assert ok[f] == 1, f"frame {f}: slot reported down, model NORM"
    counted = {k: bench.counts(f"{k}_count_o")[0] for k in ("inc", "dec", "ndf")}
    assert counted == reported, f"interpreted {counted}, model {reported}"
    dut._log.info(f"noise bursts: LOP after {declared} frames, events {reported}")

    left = next(f for f in range(85, frames) if state[f - 1] == "AIS" and state[f] == "NORM")
    lop = next(f for f in range(left, frames) if state[f] != "NORM")
    assert lop - left < 8, f"model left AIS by an NDF in frame {left} and kept NORM to frame {lop}"
    allowed = either(startup(bench), *[bench.window([a], 1, n + 6) for a, n in bursts + [(82, 15)]])
    expect_clean(bench, [0], allowed, 10 * VC4)


@cocotb.test()
async def ndf_jump_no_foreign_byte(dut):
    """An upstream NDF whose new J1 follows the tail of an unsent container: no foreign byte leaves."""
    bench = Bench(dut, -20)
    jumped = [0] if N == 1 else [0, 1, 5, 9, 13]
    single = bench.add_source([0], 100)
    group = bench.add_source([1, 5, 9, 13], 300) if N > 1 else None
    for s in range(1, N):
        if s not in jumped:
            bench.add_source([s], (70 + 29 * s) % UNITS)
    script = [(10, 600), (18, 50), (26, 400)] if N == 1 else [(9, 600), (15, 50)]
    for f, value in script:
        bench.at(f, single, "jump", value)
        if group is not None:
            bench.at(f + 1, group, "jump", (value + 111) % UNITS)
    bench.at(script[-1][0] + 1, single, "inc")
    await bench.start()
    await bench.run_rx_frames(36 if N == 1 else 21)

    frames = [f for f, _ in script]
    allowed = either(startup(bench, 6 if N > 1 else 4), bench.window(frames + [f + 1 for f in frames], 1, 4))
    for s in jumped:
        r = bench.readers[s]
        foreign = [x for x in r.issues if x[1] == "unmatched" and not startup(bench, 6)(x[0])]
        assert not foreign, f"slot {s}: {len(foreign)} bytes found nowhere in the source, first {foreign[:4]}"
        back = [j for j in r.jumps if j[1] is not None and j[2] < j[1]]
        assert not back, f"slot {s}: bytes repeated {back[:4]}"
    expect_clean(bench, list(range(N)), allowed, 8 * VC4)
    ndf = bench.counts("ndf_count_o")
    assert ndf[0] == len(script), f"accepted NDFs {ndf[0]}"


@cocotb.test()
async def ndf_jump_then_increment(dut):
    """NDF with a pointer jump, an increment in the next frame and a decrement later, on every slot."""
    bench = Bench(dut, 5)
    sources = [bench.add_source([s], (522 + 53 * s) % UNITS) for s in range(N)]
    for s, src in enumerate(sources):
        bench.at(9, src, "jump", (600 + 97 * s) % UNITS)
        bench.at(10, src, "inc")
        bench.at(18, src, "dec")
    await bench.start()
    await bench.run_rx_frames(24)

    # the new J1 lands at another place of the output frame on every slot
    late = startup(bench, 6)
    for s in range(N):
        r = bench.readers[s]
        foreign = [x for x in r.issues if x[1] == "unmatched" and not late(x[0])]
        assert not foreign, f"slot {s}: {len(foreign)} bytes found nowhere in the source, first {foreign[:4]}"
        jumps = [j for j in r.jumps if j[1] is not None and not late(j[0])]
        assert len(jumps) == 1 and jumps[0][2] > jumps[0][1], f"slot {s}: expected one forward jump, seen {jumps}"
    allowed = either(startup(bench, 6), bench.window([9, 10], 1, 4))
    expect_clean(bench, list(range(N)), allowed, 8 * VC4)


async def pulse(signal, clk, cycles):
    signal.value = 0
    await ClockCycles(clk, cycles)
    signal.value = 1


@cocotb.test()
async def resets_in_traffic(dut):
    """Receive reset alone and transmit reset alone, each in the middle of a frame."""
    bench = Bench(dut, 20)
    for s in range(N):
        bench.add_source([s], (222 + 91 * s) % UNITS)
    await bench.start()
    await bench.run_rx_frames(8 if N == 1 else 6)

    # receive reset, the framer loses the line for two frames after it
    await ClockCycles(dut.rx_clk, 700 * N)
    rx_reset_frame = bench.rx_frame
    for f in (rx_reset_frame, rx_reset_frame + 1, rx_reset_frame + 2):
        bench.line_state(f, valid=False, fail=True)
    dut.rx_valid_i.value = 0
    dut.rx_fail_i.value = 1
    dut.line_fail_i.value = 1
    await pulse(dut.rx_rst_in_n, dut.rx_clk, 300 * N)
    await bench.run_rx_frames(10 if N == 1 else 9)

    # transmit reset
    await ClockCycles(dut.tx_clk, 1100 * N)
    tx_reset_frame = bench.rx_frame
    await pulse(dut.tx_rst_in_n, dut.tx_clk, 200 * N)
    await bench.run_rx_frames(9 if N == 1 else 6)
    windows = [bench.window([rx_reset_frame], 1, 7), bench.window([tx_reset_frame], 1, 4)]

    # a short receive reset with the line still aligned, so a beat arrives in the first cycle after it
    if N == 1:
        await ClockCycles(dut.rx_clk, 1500)
        windows.append(bench.window([bench.rx_frame], 1, 7))
        dut.line_fail_i.value = 1
        await pulse(dut.rx_rst_in_n, dut.rx_clk, 40)
        dut.line_fail_i.value = 0
        await bench.run_rx_frames(9)

    allowed = either(startup(bench), *windows)
    expect_clean(bench, list(range(N)), allowed, 6 * VC4)
    for s in range(N):
        r = bench.readers[s]
        src = r.source
        late = [f for f, rx in bench.tx_stamp.items() if rx >= rx_reset_frame + 8]
        assert late, "no output after the receive reset"
        # no byte placed before the receive reset leaves after recovery
        stale = [j for j in r.jumps if j[0] in late and src.log_frame[s][j[2]] < rx_reset_frame]
        assert not stale, f"slot {s}: stale bytes after reset {stale[:4]}"
        assert bench.readers[s].matched > 0


@cocotb.test(skip=N < 16)
async def concatenated_groups(dut):
    """AU-4-4c on slots 1, 5, 9, 13 formed while slot 1 runs, AU-4-4c on 2, 6, 10, 14, and single AU-4s."""
    bench = Bench(dut, -20)
    group = bench.add_source([1, 5, 9, 13], 400, members_from=8)
    bench.add_source([2, 6, 10, 14], 650)
    grouped = (1, 5, 9, 13, 2, 6, 10, 14)
    singles = {s: bench.add_source([s], (60 + 45 * s) % UNITS) for s in range(N) if s not in grouped}
    bench.at(16, group, "inc")
    bench.at(20, group, "dec")
    bench.at(14, singles[0], "ndf", 10)
    await bench.start()
    await bench.run_rx_frames(23)

    allowed = either(startup(bench, 6), bench.window([8, 14], 1, 6))
    expect_clean(bench, list(range(N)), allowed, 6 * VC4)
    inc = bench.counts("inc_count_o")
    dec = bench.counts("dec_count_o")
    for s in grouped:
        want = (1, 1) if s == 1 else (0, 0)
        assert (inc[s], dec[s]) == want, f"slot {s}: interpreted inc/dec {inc[s]}/{dec[s]}"
    lead = bench.readers[1]
    formed = [f for f, k in lead.events if k == "ndf" and bench.tx_stamp[f] >= 10]
    assert formed, f"the leader must send an NDF when its group forms {lead.events}"
    for s in (5, 9, 13, 6, 10, 14):
        assert bench.readers[s].matched >= 6 * VC4, f"member {s} carried too little"
    for s in (5, 9, 13):
        assert all(f not in bench.readers[s].ais_frames for f in bench.tx_stamp if f > formed[0])


def run_case(n, seed):
    import cpd_sim

    here = Path(__file__).resolve().parent
    cpd_sim.run(
        "cpd_hopp_tb",
        cpd_sim.rtl_files("hopp") + [here / "cpd_hopp_tb.sv"],
        "test_hopp",
        f"hopp_n{n}",
        n=n,
        seed=seed,
        test_dir=here,
        public=["cpd_hopp.ok_rx"],
    )


def test_hopp_small():
    run_case(1, 11)


def test_hopp_large():
    run_case(16, 12)
