"""High-order POH generator feeding two monitors, checked against an independent path model."""

import os
import random
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

N = int(os.environ.get("CPD_N", "1"))
SLOT_W = 1 if N == 1 else (N - 1).bit_length()
SOH_COLS = 9 * N
TBL_J1_TX = 6
TBL_J1_EXP = 7
TBL_HO_STS = 13
XC_UNEQ, XC_WEST, XC_EAST, XC_ADD, XC_MSP = range(5)
C2_TUG = 0x02
H1_CONCAT = 0x93
STS_BITS = ("ais", "lop", "tim", "uneq", "plm", "rdi", "lom", "concat")
FRAME = 2430 * N
# the received line reaches the HO monitors about this many cycles after the timing generator
MON_LAG = 16


def group_head(concat, s):
    """AUG-4 a interleaves slots a, a+4, a+8 and a+12 (G.707 byte interleaving of an AUG-16)."""
    if not concat[s]:
        return s
    if s >= 4 and not concat[s % 4]:
        return s % 4
    return 0



def popcount(v):
    return bin(v & 0xFF).count("1")


def payload_bip(frame):
    """BIP-8 of the payload columns 1..260 of every add VC-4, as the testbench source builds them."""
    rows = np.arange(9).reshape(9, 1, 1)
    cols = (SOH_COLS + np.arange(1, 261).reshape(1, 260, 1) * N + np.arange(N).reshape(1, 1, N))
    vals = ((cols * 7) ^ (rows * 29) ^ (frame * 53) ^ (cols >> 4)) & 0xFF
    return [int(v) for v in np.bitwise_xor.reduce(vals.reshape(-1, N), axis=0)]


def resolve(entry, east):
    src, slot = entry
    if slot >= N:
        return None
    if src == XC_WEST:
        return (0, slot)
    if src == XC_EAST:
        return (1, slot)
    if src == XC_MSP:
        return (1 if east else 0, slot)
    return None


class H4Watch:
    """TU multiframe tracking of one slot: in-sequence H4 values are trusted, others fly on."""

    def __init__(self):
        self.prev = None
        self.cur = (0, False)
        self.nxt = (0, False)
        self.bad = 0
        self.good = 0
        self.lom = False
        self.errors = 0

    def j1(self):
        self.cur = self.nxt
        self.nxt = ((self.nxt[0] + 1) % 4, self.nxt[1])

    def h4(self, r):
        in_seq = self.prev is not None and r == (self.prev + 1) % 4
        err = self.prev is not None and not in_seq
        lom = self.lom
        if err and self.bad + 1 >= 4:
            lom = True
        if in_seq and self.good + 1 >= 2:
            lom = False
        if in_seq:
            self.nxt = (r, not lom)
            self.bad = 0
            self.good = min(self.good + 1, 2)
        else:
            self.nxt = ((self.cur[0] + 1) % 4, self.cur[1] and not lom)
        if err:
            self.errors += 1
            self.good = 0
            self.bad = min(self.bad + 1, 4)
        self.lom = lom
        self.prev = r


class PathModel:
    """Transmit POH of the add VC-4s and the B3, G1 and H4 results of both receivers."""

    def __init__(self):
        self.trace = [[0] * 64 for _ in range(N)]
        self.pending_trace = None
        self.trace_pos = 63
        self.len64_at_start = False
        self.bip_prev = [0] * N
        self.rei_last = [None] * N
        self.rei_pending = [0] * N
        self.rx_bip_prev = [[None] * N for _ in range(2)]
        self.counts = {}
        self.h4 = [[H4Watch() for _ in range(N)] for _ in range(2)]
        self.inj = {}
        self.inj_always = {}
        self.inj_done = []
        self.concat = [[False] * N for _ in range(2)]

    def inject(self, frame, row, col, mask, lines):
        self.inj.setdefault(frame, []).append((row, col, mask, lines))

    def injections(self, f):
        spans = list(self.inj_always.values()) + self.inj_done
        return self.inj.get(f, []) + [v for (start, end, v) in spans if start <= f < end]

    def frame(self, f, ctl):
        """Step one frame with the controls in force during it; returns POH, H1/H2 and receiver results."""
        if self.pending_trace is not None and f >= self.pending_trace[0]:
            self.trace = self.pending_trace[1]
            self.pending_trace = None
        # the trace position steps at the frame start, with the length set before it
        mask = 63 if self.len64_at_start else 15
        self.len64_at_start = ctl["len64"]
        self.trace_pos = (self.trace_pos + 1) & mask
        pbip = payload_bip(f)
        poh = []
        for s in range(N):
            b3 = self.bip_prev[s] ^ (0xFF if (ctl["b3_inv"] >> s) & 1 else 0)
            src = resolve(ctl["xc_a"][s], ctl["msp_east"])
            if src == self.rei_last[s] and src is not None:
                total = self.rei_pending[s] + self.counts.get((src[0], f - 1), [0] * N)[src[1]]
            else:
                total = 0
            rei = min(total, 8)
            self.rei_pending[s] = total - rei
            self.rei_last[s] = src
            rdi = 1 if (src is not None and ctl["rdi"](src)) else 0
            h4 = 0xFC | ((f % 4 + 1) % 4)
            col = [self.trace[s][self.trace_pos], b3, ctl["c2_tx"], (rei << 4) | (rdi << 3), 0, h4, 0, 0, 0]
            poh.append(col)
            bip = pbip[s]
            for v in col:
                bip ^= v
            self.bip_prev[s] = bip
        ptr = (0x9A if f == 0 else 0x6A, 0x0A)

        rx = []
        for line in range(2):
            rx_poh = [list(c) for c in poh]
            rx_bip = list(pbip)
            rx_ptr = [list(ptr) for _ in range(N)]
            for (row, col, m, lines) in self.injections(f):
                if not (lines >> line) & 1:
                    continue
                if col < SOH_COLS:
                    if row == 3 and col < N:
                        rx_ptr[col][0] ^= m
                    elif row == 3 and 3 * N <= col < 4 * N:
                        rx_ptr[col - 3 * N][1] ^= m
                    continue
                s = (col - SOH_COLS) % N
                c = (col - SOH_COLS) // N
                if c == 0:
                    rx_poh[s][row] ^= m
                else:
                    rx_bip[s] ^= m
            # J1, B3 and C2 come before the row 3 pointer bytes, G1 and H4 after them
            old = self.concat[line]
            new = [s != 0 and rx_ptr[s][0] >> 4 == 9 and rx_ptr[s][0] & 3 == 3 and rx_ptr[s][1] == 0xFF
                   for s in range(N)]
            b3_err = [0] * N
            rei_rx = [0] * N
            ann = []
            prev = self.rx_bip_prev[line]
            for s in range(N):
                if prev[s] is not None and not old[s]:
                    parity = prev[s]
                    for m in range(N):
                        if m != s and group_head(old, m) == s:
                            parity ^= prev[m] if prev[m] is not None else 0
                    b3_err[s] = popcount(rx_poh[s][1] ^ parity)
            for s in range(N):
                for v in rx_poh[s]:
                    rx_bip[s] ^= v
                prev[s] = rx_bip[s]
                g1 = rx_poh[s][3] >> 4
                if not new[s]:
                    rei_rx[s] = g1 if g1 <= 8 else 0
                watch = self.h4[line][s]
                watch.j1()
                start = (watch.cur[0], watch.cur[1] and not old[s]), watch.lom
                if not new[s]:
                    watch.h4(rx_poh[s][5] & 3)
                end = (watch.cur[0], watch.cur[1] and not new[s]), watch.lom
                ann.append((start, end))
            self.concat[line] = new
            self.counts[(line, f)] = b3_err
            rx.append(dict(b3=b3_err, rei=rei_rx, ann=ann))
        return poh, ptr, rx


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = PathModel()
        self.ctl = dict(c2_tx=C2_TUG, b3_inv=0, xc_a=[(XC_WEST, s) for s in range(N)], msp_east=0,
                        len64=False, rdi=lambda src: False)
        self.rdi_dont_care = False
        self.squelch_dont_care = False
        self.checked = 0
        self.inj_next = 0
        self.next_frame = 0
        self.last_poh = {}

    def drive_ctl(self):
        d = self.dut
        d.c2_tx.value = self.ctl["c2_tx"]
        d.b3_inv.value = self.ctl["b3_inv"]
        d.msp_east.value = self.ctl["msp_east"]
        d.j1_len64.value = int(self.ctl["len64"])
        word = 0
        for s, (src, slot) in enumerate(self.ctl["xc_a"]):
            word |= ((src << SLOT_W) | (slot & ((1 << SLOT_W) - 1))) << (s * (3 + SLOT_W))
        d.xc_a.value = word

    async def reset(self, cycles=5):
        d = self.dut
        d.rst_n.value = 0
        await ClockCycles(d.clk, cycles)
        d.rst_n.value = 1
        self.model = PathModel()
        self.next_frame = 0

    async def access(self, tbl, index, write=False, wdata=0):
        d = self.dut
        d.req_valid.value = 1
        d.req_write.value = int(write)
        d.req_tbl.value = tbl
        d.req_index.value = index
        d.req_wdata.value = wdata
        for _ in range(20 * 2430 * N):
            await RisingEdge(d.clk)
            await ReadOnly()
            if d.rsp_ready.value == 1:
                err = int(d.rsp_err.value)
                data = d.rsp_rdata.value.to_unsigned()
                await RisingEdge(d.clk)
                d.req_valid.value = 0
                return err, data
        raise AssertionError(f"table {tbl} index {index:#x} never answered")

    async def wait_idle(self):
        d = self.dut
        for _ in range(10 * 2430 * N):
            await RisingEdge(d.clk)
            if d.commit_busy.value == 0:
                return
        raise AssertionError("commit_busy stuck")

    async def commit(self):
        d = self.dut
        await RisingEdge(d.clk)
        d.commit.value = 1
        await RisingEdge(d.clk)
        d.commit.value = 0
        await ReadOnly()
        frame = d.cur_frame.value.to_unsigned()
        await RisingEdge(d.clk)
        return frame

    async def write_trace(self, tbl, line, traces):
        for s in range(N):
            for i, v in enumerate(traces[s]):
                err, _ = await self.access(tbl, i | (s << 6) | (line << 10), True, v)
                assert err == 0

    async def add_injection(self, frame, row, col, mask, lines, valid=True, index=None):
        """Schedule a bit flip; frame None flips every frame from now until the entry is replaced."""
        d = self.dut
        if index is not None:
            self.inj_next = index
        used = self.inj_next
        always = self.model.inj_always
        if self.inj_next in always:
            start, _, v = always.pop(self.inj_next)
            self.model.inj_done.append((start, self.next_frame, v))
        if frame is None:
            always[self.inj_next] = (self.next_frame, 1 << 30, (row, col, mask, lines))
            frame = 0xFFFF
        elif valid:
            self.model.inject(frame, row, col, mask, lines)
        word = (int(valid) << 46) | (lines << 44) | (frame << 28) | (row << 24) | (col << 8) | mask
        d.inj_idx.value = self.inj_next
        d.inj_word.value = word
        d.inj_we.value = 1
        await RisingEdge(d.clk)
        d.inj_we.value = 0
        self.inj_next = (self.inj_next + 1) % 8
        return used

    async def frame(self):
        """Wait for the next frame boundary and check the frame that just ended against the model."""
        d = self.dut
        while True:
            await RisingEdge(d.out_fs)
            await ClockCycles(d.clk, 8)
            await ReadOnly()
            f = d.snap_frame.value.to_unsigned()
            if f != 0xFFFF:
                break
        assert f == self.next_frame, f"frame {self.next_frame} was not seen, got {f}"
        self.next_frame = f + 1
        poh_snap = d.poh_snap.value.to_unsigned()
        ptr_snap = d.ptr_snap.value.to_unsigned()
        ann_snap = d.ann_snap.value.to_unsigned()
        end_snap = d.ann_end_snap.value.to_unsigned()
        cnt = [d.cnt0_snap.value.to_unsigned(), d.cnt1_snap.value.to_unsigned()]
        poh, ptr, rx = self.model.frame(f, self.ctl)
        for s in range(N):
            got = [(poh_snap >> ((s * 9 + r) * 8)) & 0xFF for r in range(9)]
            want = list(poh[s])
            if self.rdi_dont_care:
                # RDI follows the monitors' own timing here, so the parity model takes the bit as sent
                flip = (got[3] ^ want[3]) & 0x08
                self.model.bip_prev[s] ^= flip
                for line in range(2):
                    self.model.rx_bip_prev[line][s] ^= flip
                got[3] &= 0xF7
                want[3] &= 0xF7
            assert got == want, f"frame {f} slot {s} POH {got} expected {want}, before {self.last_poh.get(s)}"
            self.last_poh[s] = got
            h1 = (ptr_snap >> (s * 16)) & 0xFF
            h2 = (ptr_snap >> (s * 16 + 8)) & 0xFF
            assert (h1, h2) == ptr, f"frame {f} slot {s} H1/H2 {h1:#x}/{h2:#x}"
            for line in range(2):
                c = (cnt[line] >> (s * 8)) & 0xFF
                assert c >> 4 == rx[line]["b3"][s], f"frame {f} line {line} slot {s} B3 count {c >> 4}"
                assert c & 0xF == rx[line]["rei"][s], f"frame {f} line {line} slot {s} REI {c & 0xF}"
            for snap, (cur, lom) in zip((ann_snap, end_snap), rx[0]["ann"][s]):
                a = (snap >> (s * 4)) & 0xF
                assert (a >> 2) & 1 == int(cur[1]), f"frame {f} slot {s} mf_valid {a}"
                if cur[1]:
                    assert a & 3 == cur[0], f"frame {f} slot {s} mf {a & 3} expected {cur[0]}"
                if not self.squelch_dont_care:
                    assert (a >> 3) & 1 == int(lom), f"frame {f} slot {s} squelch {a >> 3}"
        self.checked += 1
        await RisingEdge(d.clk)
        return f

    def sts(self, line):
        v = (self.dut.sts0 if line == 0 else self.dut.sts1).value.to_unsigned()
        out = []
        for s in range(N):
            b = (v >> (s * 8)) & 0xFF
            out.append({name: (b >> (7 - i)) & 1 for i, name in enumerate(STS_BITS)})
        return out

    async def frames(self, count):
        for _ in range(count):
            await self.frame()


def trace_bytes(rng):
    t = [0x80 | rng.randrange(128)] + [rng.randrange(0x20, 0x7F) for _ in range(15)]
    return t + [0] * 48


@cocotb.test()
async def poh_main(dut):
    rng = random.Random(int(os.environ.get("POH_SEED", "3")))
    bench = Bench(dut)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("commit", "req_valid", "req_write", "req_tbl", "req_index", "req_wdata", "inj_we",
                 "inj_idx", "inj_word", "tim_en", "ais_on_tim", "ais_on_uneq"):
        getattr(dut, name).value = 0
    dut.c2_exp.value = C2_TUG
    bench.drive_ctl()
    await bench.reset()

    # first access after reset waits for the table clear and reads zero
    err, data = await bench.access(TBL_J1_TX, 0)
    assert (err, data) == (0, 0)
    err, _ = await bench.access(8, 0)
    assert err == 1, "unserved table number not refused"
    err, _ = await bench.access(TBL_J1_TX, N << 6, True, 1)
    assert err == 1, "slot beyond N not refused"
    err, _ = await bench.access(TBL_J1_EXP, 2048, True, 1)
    assert err == 1, "write to the received trace not refused"
    await bench.frames(4)

    # transmit trace and matching expected traces
    dut.tim_en.value = 1
    traces = [trace_bytes(rng) for _ in range(N)]
    await bench.wait_idle()
    await bench.write_trace(TBL_J1_TX, 0, traces)
    await bench.write_trace(TBL_J1_EXP, 0, traces)
    await bench.write_trace(TBL_J1_EXP, 1, traces)
    err, data = await bench.access(TBL_J1_TX, 3 | ((N - 1) << 6))
    assert (err, data) == (0, traces[N - 1][3]), "shadow bank read back"
    f = await bench.commit()
    bench.model.pending_trace = (f + 1, [list(t) for t in traces])
    await bench.frames(20)
    for line in range(2):
        assert not any(x["tim"] for x in bench.sts(line)), "TIM with matching traces"
    for i in range(16):
        err, data = await bench.access(TBL_J1_EXP, i | ((N - 1) << 6) | (1 << 10) | (1 << 11))
        assert (err, data) == (0, traces[N - 1][i]), f"captured trace byte {i}"

    # B3 errors, REI and its reload on a change of source
    k = N - 1
    f0 = (await bench.frame()) + 2
    for i in range(4):
        await bench.add_injection(f0 + i, 4, SOH_COLS + (10 + i) * N + k, 0x0F, 1)
        await bench.add_injection(f0 + i, 6, SOH_COLS + 40 * N + k, 0x03, 2)
    await bench.frames(3)
    bench.ctl["xc_a"][k] = (XC_EAST, k)
    bench.drive_ctl()
    await bench.frames(2)
    bench.ctl["xc_a"][k] = (XC_MSP, k)
    bench.ctl["msp_east"] = 1
    bench.drive_ctl()
    await bench.frames(1)
    bench.ctl["msp_east"] = 0
    bench.ctl["b3_inv"] = 1
    bench.drive_ctl()
    await bench.frames(1)
    bench.ctl["b3_inv"] = 0
    bench.drive_ctl()
    await bench.frames(4)
    bench.ctl["xc_a"][k] = (XC_WEST, k)
    bench.drive_ctl()
    await bench.frames(3)

    # H4: one bad value, a two-frame phase shift, then a stuck value into LOM and out again
    f0 = (await bench.frame()) + 2
    h4_col = SOH_COLS
    await bench.add_injection(f0, 5, h4_col, 0x01, 1)
    for i in range(3):
        await bench.add_injection(f0 + 3 + i, 5, h4_col, 0x02, 1)
    await bench.frames(6)
    f0 = (await bench.frame()) + 2
    for i in range(6):
        r = ((f0 + i) % 4 + 1) % 4
        await bench.add_injection(f0 + i, 5, h4_col, r ^ 0x1, 1)
    await bench.frames(12)
    assert bench.model.h4[0][0].errors > 4
    err, data = await bench.access(TBL_HO_STS, 0)
    assert err == 0 and data >> 16 == bench.model.h4[0][0].errors, f"H4 error count {data >> 16}"
    err, data = await bench.access(TBL_HO_STS, 1 << 10)
    assert err == 0 and data >> 16 == 0, "H4 errors counted on the clean line"
    assert not bench.sts(0)[0]["lom"]

    # payload label mismatch and unequipped
    bench.squelch_dont_care = True
    bench.ctl["c2_tx"] = 0x13
    bench.drive_ctl()
    await bench.frames(7)
    assert all(x["plm"] for x in bench.sts(0)), "PLM not raised"
    err, data = await bench.access(TBL_HO_STS, 0)
    assert (data >> 8) & 0xFF == 0x13, "accepted C2"
    dut.c2_exp.value = 0x13
    await bench.frames(1)
    assert not any(x["plm"] for x in bench.sts(0))
    bench.rdi_dont_care = True
    dut.ais_on_uneq.value = 1
    bench.ctl["c2_tx"] = 0
    bench.ctl["rdi"] = lambda src: True
    bench.drive_ctl()
    await bench.frames(14)
    for line in range(2):
        assert all(x["uneq"] and x["rdi"] for x in bench.sts(line)), "UNEQ and RDI not raised"
    bench.ctl["c2_tx"] = C2_TUG
    dut.c2_exp.value = C2_TUG
    bench.drive_ctl()
    await bench.frames(7)
    bench.ctl["rdi"] = lambda src: False
    await bench.frames(8)
    for line in range(2):
        assert not any(x["uneq"] or x["rdi"] for x in bench.sts(line)), "UNEQ or RDI stuck"
    bench.rdi_dont_care = False
    bench.squelch_dont_care = False

    # trace mismatch on line west slot 0, cleared again
    bad = [list(t) for t in traces]
    bad[0][5] ^= 0x01
    await bench.wait_idle()
    await bench.write_trace(TBL_J1_EXP, 0, bad)
    await bench.commit()
    dut.ais_on_tim.value = 1
    bench.squelch_dont_care = True
    bench.rdi_dont_care = True
    bench.ctl["rdi"] = lambda src: src == (0, 0)
    await bench.frames(16 * 4 + 8)
    assert bench.sts(0)[0]["tim"] and bench.sts(0)[0]["rdi"], "TIM and RDI on west slot 0"
    assert not any(x["tim"] for x in bench.sts(0)[1:] + bench.sts(1))
    if N == 1:
        await bench.wait_idle()
        await bench.write_trace(TBL_J1_EXP, 0, traces)
        await bench.commit()
        await bench.frames(16 * 4 + 8)
        assert not bench.sts(0)[0]["tim"] and not bench.sts(0)[0]["rdi"], "TIM or RDI stuck"
    dut.ais_on_tim.value = 0
    dut.tim_en.value = 0

    if N == 1:
        # 64-byte trace, placed by its CR LF ending
        long_trace = [rng.randrange(0x20, 0x7F) for _ in range(62)] + [0x0D, 0x0A]
        await bench.wait_idle()
        await bench.write_trace(TBL_J1_TX, 0, [long_trace])
        await bench.write_trace(TBL_J1_EXP, 0, [long_trace])
        f = await bench.commit()
        bench.model.pending_trace = (f + 1, [long_trace])
        bench.ctl["len64"] = True
        bench.drive_ctl()
        await bench.frames(2 * 64 + 4)
        for i in range(64):
            err, data = await bench.access(TBL_J1_EXP, i | (1 << 11))
            assert (err, data) == (0, long_trace[i]), f"captured 64-byte trace byte {i}"
        bench.ctl["len64"] = False
        bench.drive_ctl()
        await bench.frames(2)
    else:
        # west slot 1 shows the concatenation indication, so slots 0 and 1 are checked as one group
        h1_entry = await bench.add_injection(None, 3, 1, 0x6A ^ H1_CONCAT, 1)
        h2_entry = await bench.add_injection(None, 3, 3 * N + 1, 0x0A ^ 0xFF, 1)
        await bench.frames(6)
        assert bench.sts(0)[1]["concat"] and not bench.sts(0)[0]["concat"], "concatenation on west"
        assert not bench.sts(1)[1]["concat"], "concatenation on east"
        assert any(bench.model.counts[(0, bench.next_frame - 2)]), "group parity made no B3 errors"
        await bench.add_injection(0, 0, 0, 0, 0, valid=False, index=h1_entry)
        await bench.add_injection(0, 0, 0, 0, 0, valid=False, index=h2_entry)
        await bench.frames(4)
        assert not bench.sts(0)[1]["concat"], "concatenation stuck"

    # reset in mid-frame, with a table write in the first cycle after it
    await ClockCycles(dut.clk, rng.randrange(100, 2000 * N))
    bench.rdi_dont_care = False
    bench.squelch_dont_care = False
    bench.ctl["rdi"] = lambda src: False
    await bench.reset(3)
    err, _ = await bench.access(TBL_J1_TX, 1, True, 0x41)
    assert err == 0
    err, data = await bench.access(TBL_J1_TX, 1)
    assert (err, data) == (0, 0x41)
    await bench.frames(6)
    dut._log.info("%d frames checked", bench.checked)


@cocotb.test()
async def settings_on_own_frame(dut):
    """Settings flipped ahead of the monitor's frame start by the line lag change the squelch at that start."""
    rng = random.Random(int(os.environ.get("POH_SEED", "3")))
    bench = Bench(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("commit", "req_valid", "req_write", "req_tbl", "req_index", "req_wdata", "inj_we",
                 "inj_idx", "inj_word", "ais_on_tim", "ais_on_uneq"):
        getattr(dut, name).value = 0
    dut.tim_en.value = 1
    dut.c2_exp.value = C2_TUG
    bench.drive_ctl()
    await bench.reset()
    await bench.access(TBL_J1_TX, 0)

    # a foreign trace on west slot 0 only
    traces = [trace_bytes(rng) for _ in range(N)]
    bad = [list(t) for t in traces]
    bad[0][5] ^= 0x01
    await bench.write_trace(TBL_J1_TX, 0, traces)
    await bench.write_trace(TBL_J1_EXP, 0, bad)
    await bench.write_trace(TBL_J1_EXP, 1, traces)
    await bench.commit()
    for _ in range(16 * 5):
        await RisingEdge(dut.out_fs)
        if bench.sts(0)[0]["tim"]:
            break
    assert bench.sts(0)[0]["tim"] and not bench.sts(0)[0]["plm"], "no TIM on west slot 0 to squelch"

    # settings of each monitor frame, flipped MON_LAG cycles ahead of its start
    plan = {2: {"ais_on_tim": 1}, 4: {"ais_on_tim": 0}, 5: {"c2_exp": 0x13}, 7: {"c2_exp": C2_TUG}}
    last = 8
    settings = [{"ais_on_tim": 0, "c2_exp": C2_TUG}]
    for f in range(1, last + 1):
        settings.append({**settings[-1], **plan.get(f, {})})

    def squelch(f, slot):
        tim = slot == 0 and settings[f]["ais_on_tim"]
        plm = settings[f]["c2_exp"] not in (C2_TUG, 0x01)
        return int(tim or plm)

    seen = []

    async def watch():
        frame, cycle = -1, 0
        while frame <= last:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.mon_fs.value == 1:
                frame, cycle = frame + 1, 0
            if frame >= 0 and dut.mon_pl.value == 1:
                seen.append((frame, cycle, dut.mon_slot.value.to_unsigned(), int(dut.mon_squelch.value)))
            cycle += 1

    await RisingEdge(dut.out_fs)
    watcher = cocotb.start_soon(watch())
    for f in range(1, last + 1):
        await ClockCycles(dut.clk, FRAME - MON_LAG)
        for name, value in plan.get(f, {}).items():
            getattr(dut, name).value = value
        await RisingEdge(dut.out_fs)
    await watcher

    wrong = [(f, c, s, q) for f, c, s, q in seen if f >= 1 and q != squelch(f, s)]
    assert not wrong, f"frame, cycle, slot, squelch seen: {wrong[:10]} of {len(wrong)}"
    # beats that entered the monitor after a flip but belong to the frame before it
    exposed = [(f, c, s) for f, c, s, _ in seen
               if f + 1 in plan and c >= FRAME - MON_LAG and squelch(f, s) != squelch(f + 1, s)]
    assert {f + 1 for f, _, _ in exposed} == set(plan), f"flips with no byte to tell them apart: {exposed}"
    dut._log.info(f"{len(seen)} payload beats checked, {len(exposed)} of them behind a flip in the old frame")


def run_poh(n, seed, testcase="poh_main", name=None):
    import cpd_sim
    sources = cpd_sim.rtl_files("hopath", "txsoh/cpd_tx_timing.sv") + [HERE / "cpd_ho_poh_tb.sv"]
    cpd_sim.run("cpd_ho_poh_tb", sources, "test_ho_poh", name or f"ho_poh_n{n}", n=n, seed=seed, test_dir=HERE,
                testcase=testcase, extra_env={"POH_SEED": str(seed)}, public=[])


def test_ho_poh_n1():
    run_poh(1, 3)


def test_ho_poh_n16():
    run_poh(16, 7)


def test_ho_poh_own_frame():
    run_poh(1, 3, "settings_on_own_frame", "ho_poh_own_frame")
