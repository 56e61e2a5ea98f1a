"""Transmit timing generator and transmit SOH against an independent frame model."""

import copy
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model.sdh import scrambler_sequence  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
ROWS = 9
COLS = 270 * N
SOH = 9 * N
FRAME = ROWS * COLS
E1S = 63 * N
STEP = 2048 // N
PERIOD_NS = 10
COL_M1 = 5 if N == 1 else 5 * N + 2
M1_MAX = 24 if N == 1 else 255
LATENCY = 3
KEYSTREAM = [int(b) for b in scrambler_sequence(FRAME - SOH)]


def scramble_index(row, col):
    if row == 0:
        return col - SOH
    return (COLS - SOH) + (row - 1) * COLS + col


class TimingModel:
    """Expected stage-0 timing for cycle c after reset."""

    def __init__(self, second_frames):
        self.second_frames = second_frames

    def at(self, c):
        col = c % COLS
        row = (c // COLS) % ROWS
        frame_full = c // FRAME
        fs = row == 0 and col == 0
        ttb = (c * STEP // 1215) % 65536
        tick = c > 0 and (c * STEP // 1215) != ((c - 1) * STEP // 1215)
        sec = fs and frame_full > 0 and frame_full % self.second_frames == 0
        return {
            "fs": int(fs), "row": row, "col": col, "slot": col % N,
            "mf": frame_full % 4, "frame": frame_full % 65536, "sec": int(sec),
            "ttb": ttb, "ttb_tick": int(tick), "trib_slot": c % E1S,
        }


class PortConfig:
    def __init__(self):
        self.force_ms_ais = 0
        self.force_ms_rdi = 0
        self.auto_ms_rdi = 1
        self.b1_inv = 0
        self.b2_inv = 0
        self.k1 = 0
        self.k2 = 0
        self.s1 = 0xF
        self.e1 = 0
        self.e2 = 0
        self.f1 = 0
        self.j0 = [0] * 16
        self.los = 0
        self.lof = 0
        self.ms_ais = 0

    def copy(self):
        other = PortConfig()
        other.__dict__.update({k: (list(v) if isinstance(v, list) else v)
                               for k, v in self.__dict__.items()})
        return other

    def in_frame(self, live):
        """The settings taken at the frame start, with the receiver status of the moment."""
        other = self.copy()
        other.los, other.lof, other.ms_ais = live.los, live.lof, live.ms_ais
        return other


class PortModel:
    """One transmit port: SOH insertion, B1, B2, M1, DCC, MS-AIS and scrambling."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.frame = -1
        self.b1_acc = 0
        self.b1_prev = 0
        self.b2_acc = [0] * (3 * N)
        self.b2_prev = [0] * (3 * N)
        self.m1 = 0
        self.dcc = [[], []]
        self.k2_kinds = getattr(self, "k2_kinds", set())

    def report(self, count):
        self.m1 = min(self.m1 + count, M1_MAX)

    def byte(self, row, col, data, cfg):
        """Expected line byte."""
        if row == 0 and col == 0:
            self.frame += 1
            # parity of the first frame after reset and of the partial frame before it is sent as zero
            self.b1_prev = self.b1_acc if self.frame >= 2 else 0
            self.b2_prev = list(self.b2_acc) if self.frame >= 2 else [0] * (3 * N)
            self.b1_acc = 0
            self.b2_acc = [0] * (3 * N)
        rsoh = row < 3 and col < SOH
        raw = data
        if col < SOH and row != 3:
            raw = 0x00
            third = col in (0, 3 * N, 6 * N)
            if row == 0:
                if col < 3 * N:
                    raw = 0xF6
                elif col < 6 * N:
                    raw = 0x28
                elif col == 6 * N:
                    raw = cfg.j0[self.frame % 16]
                else:
                    raw = 0xCC
            elif row == 1 and col == 0:
                raw = self.b1_prev ^ (0xFF if cfg.b1_inv else 0)
            elif row == 1 and col == 3 * N:
                raw = cfg.e1
            elif row == 1 and col == 6 * N:
                raw = cfg.f1
            elif row in (2, 5, 6, 7) and third:
                queue = self.dcc[0 if row == 2 else 1]
                raw = queue.pop(0) if queue else 0x7E
            elif row == 4 and col < 3 * N:
                raw = self.b2_prev[col] ^ (0xFF if cfg.b2_inv else 0)
            elif row == 4 and col == 3 * N:
                raw = cfg.k1
            elif row == 4 and col == 6 * N:
                rdi = cfg.force_ms_rdi or (cfg.auto_ms_rdi and (cfg.los or cfg.lof or cfg.ms_ais))
                raw = (cfg.k2 & 0xF8) | 0b110 if rdi else cfg.k2
                self.k2_kinds.add("ais" if cfg.force_ms_ais else "rdi" if rdi else "written")
            elif row == 8 and col == 0:
                raw = cfg.s1
            elif row == 8 and col == COL_M1:
                raw = self.m1
                self.m1 = 0
            elif row == 8 and col == 6 * N:
                raw = cfg.e2
        if cfg.force_ms_ais and not rsoh:
            raw = 0xFF
        if row == 0 and col < SOH:
            out = raw
        else:
            out = raw ^ KEYSTREAM[scramble_index(row, col)]
        return out

    def observe(self, row, col, out):
        """Parity runs over the bytes actually sent, so the check of B1 and B2 rests on the line alone."""
        self.b1_acc ^= out
        if not (row < 3 and col < SOH):
            raw = out if row == 0 and col < SOH else out ^ KEYSTREAM[scramble_index(row, col)]
            self.b2_acc[col % (3 * N)] ^= raw


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * i)
    return word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cfg = [PortConfig(), PortConfig()]
        self.ports = [PortModel(), PortModel()]
        self.sched = {}

    def drive_cfg(self):
        d, c = self.dut, self.cfg
        d.force_ms_ais.value = pack([p.force_ms_ais for p in c], 1)
        d.force_ms_rdi.value = pack([p.force_ms_rdi for p in c], 1)
        d.auto_ms_rdi.value = pack([p.auto_ms_rdi for p in c], 1)
        d.b1_inv.value = pack([p.b1_inv for p in c], 1)
        d.b2_inv.value = pack([p.b2_inv for p in c], 1)
        d.k1.value = pack([p.k1 for p in c], 8)
        d.k2.value = pack([p.k2 for p in c], 8)
        d.s1.value = pack([p.s1 for p in c], 4)
        d.e1.value = pack([p.e1 for p in c], 8)
        d.e2.value = pack([p.e2 for p in c], 8)
        d.f1.value = pack([p.f1 for p in c], 8)
        d.j0.value = pack([pack(p.j0, 8) for p in c], 128)
        d.los.value = pack([p.los for p in c], 1)
        d.lof.value = pack([p.lof for p in c], 1)
        d.ms_ais.value = pack([p.ms_ais for p in c], 1)


async def start(dut, bench=None):
    # hold the harness reset from time zero, then give every reset a falling edge before the clock runs
    dut.hold_off.value = 0
    dut.rst_in_n.value = 1
    (bench or Bench(dut)).drive_cfg()
    for name in ("rpt_valid", "rpt_b2_err", "dcc_push", "dcc_data"):
        getattr(dut, name).value = 0
    await Timer(500, unit="ps")
    dut.hold_off.value = 1
    await Timer(100, unit="ps")
    dut.rst_in_n.value = 0
    await Timer(400, unit="ps")
    Clock(dut.clk, PERIOD_NS, unit="ns").start()
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_in_n.value = 1


def read_timing(dut):
    return {
        "fs": int(dut.fs.value), "row": int(dut.row.value), "col": int(dut.col.value),
        "slot": int(dut.slot.value), "mf": int(dut.mf.value), "frame": int(dut.frame.value),
        "sec": int(dut.sec.value), "ttb": int(dut.ttb.value), "ttb_tick": int(dut.ttb_tick.value),
        "trib_slot": int(dut.trib_slot.value),
    }


@cocotb.test()
async def timing_generator(dut):
    """Every stage-0 field per cycle, the TTB across its 16-frame wrap, and the one-second mark."""
    second_frames = int(os.environ.get("TX_SECOND_FRAMES", "8000"))
    model = TimingModel(second_frames)
    await start(dut)
    t0 = get_sim_time("ns")
    checked = 0

    async def check_span(first, count):
        nonlocal checked
        now = (get_sim_time("ns") - t0) // PERIOD_NS
        assert now <= first, "span already passed"
        if first > now:
            await Timer((first - now) * PERIOD_NS, unit="ns")
        for _ in range(count):
            await ReadOnly()
            c = (get_sim_time("ns") - t0) // PERIOD_NS
            got = read_timing(dut)
            exp = model.at(c)
            assert got == exp, f"cycle {c}: got {got}, expected {exp}"
            checked += 1
            await RisingEdge(dut.clk)

    # the first frames cycle by cycle, then the wrap of the ttb after 16 frames
    first_span = 2 * FRAME if N == 1 else FRAME // 4
    await check_span(0, first_span)
    await check_span(16 * FRAME - 300, 600)

    # one-second marks, each checked around the frame start where it falls
    marks = 0
    for m in range(16 // second_frames + 1, 16 // second_frames + 4):
        await check_span(m * second_frames * FRAME - 5, 10)
        marks += 1
    assert marks == 3
    dut._log.info("timing: %d cycles checked, second = %d frames", checked, second_frames)


@cocotb.test()
async def section_overhead(dut):
    """Every output byte of both ports against the frame model, with a reset in mid-traffic."""
    rng = random.Random(7)
    bench = Bench(dut)
    for port in bench.cfg:
        port.k1 = rng.randrange(256)
        port.k2 = rng.randrange(256) | 0x01
        port.s1 = rng.randrange(16)
        port.e1 = rng.randrange(256)
        port.e2 = rng.randrange(256)
        port.f1 = rng.randrange(256)
        port.j0 = [rng.randrange(256) for _ in range(16)]
    await start(dut, bench)

    frames_before_reset = 6 if N == 1 else 2
    frames_after_reset = 18 if N == 1 else 1
    reset_frame, reset_row, reset_col = frames_before_reset, 5, 10
    dcc_plan = {(0, 0): 4, (0, 1): 12, (1, 0): 10, (1, 1): 30}

    def scenario(frame):
        """Changes made while row 1 column 2 is processed, a byte that no setting touches."""
        c0, c1 = bench.cfg
        if frame == 1:
            c0.los = 1
            return [(0, 5), (1, 300 if N > 1 else 30)]
        if frame == 2:
            c0.los = 0
            c1.force_ms_rdi = 1
            c0.b1_inv = 1
            return [(0, 20), (0, 10)]
        if frame == 3:
            c0.b1_inv = 0
            c1.b2_inv = 1
            c1.force_ms_ais = 1
            c0.auto_ms_rdi = 0
            c0.lof = 1
            return [(1, 7)]
        if frame == 4:
            c1.force_ms_ais = 0
            c1.b2_inv = 0
            c1.force_ms_rdi = 0
            c0.auto_ms_rdi = 1
            return []
        if frame == 5:
            c0.lof = 0
            c1.ms_ais = 1
            return [(0, 3), (1, 4)]

        # after the reset every K2 override is set and released once more on each port
        if frame == 101:
            c0.force_ms_ais = 1
            c1.ms_ais = 0
        elif frame == 103:
            c0.force_ms_ais = 0
            c0.force_ms_rdi = 1
            c1.lof = 1
        elif frame == 105:
            c0.force_ms_rdi = 0
            c1.lof = 0
            c1.los = 1
        elif frame == 107:
            c1.los = 0
            c1.force_ms_rdi = 1
            c1.force_ms_ais = 1
        elif frame == 109:
            c1.force_ms_ais = 0
        elif frame == 111:
            c1.force_ms_rdi = 0
            c0.auto_ms_rdi = 0
            c0.ms_ais = 1
        elif frame == 113:
            c0.ms_ais = 0
            c0.auto_ms_rdi = 1
        return []

    def plan_pushes():
        return [(port, kind, rng.randrange(256))
                for (port, kind), count in dcc_plan.items() for _ in range(count)]

    history = []
    pushes = plan_pushes()
    reports = []
    compared = 0
    mismatches = []
    frame = -1
    frame_cfg = None
    reset_done = False
    reset_cycles = 0
    idle_bytes = 0

    while True:
        await ReadOnly()
        if not reset_cycles:
            row, col, data = int(dut.row.value), int(dut.col.value), int(dut.beat_data.value)
            if row == 0 and col == 0:
                frame += 1
                frame_cfg = [c.copy() for c in bench.cfg]
            history.append((row, col, data, [f.in_frame(c) for f, c in zip(frame_cfg, bench.cfg)]))
            if len(history) > LATENCY:
                h_row, h_col, h_data, h_cfg = history[-1 - LATENCY]
                outs = (int(dut.tx_w_data.value), int(dut.tx_e_data.value))
                if h_row in (2, 5, 6, 7) and h_col in (0, 3 * N, 6 * N):
                    idle_bytes += int(not bench.ports[0].dcc[0 if h_row == 2 else 1])
                for p in range(2):
                    exp = bench.ports[p].byte(h_row, h_col, h_data, h_cfg[p])
                    bench.ports[p].observe(h_row, h_col, outs[p])
                    compared += 1
                    if outs[p] != exp and len(mismatches) < 10:
                        mismatches.append((p, frame, h_row, h_col, hex(outs[p]), hex(exp)))
            if reset_done and frame >= frames_after_reset:
                break

        await RisingEdge(dut.clk)
        dut.rpt_valid.value = 0
        dut.dcc_push.value = 0

        # reset in mid-traffic, held for three cycles
        if reset_cycles:
            reset_cycles -= 1
            if reset_cycles == 0:
                dut.rst_in_n.value = 1
                for port in bench.ports:
                    port.reset()
                history = []
                frame = -1
                pushes = plan_pushes()
            continue

        last = history[-1][:2]
        if not reset_done and frame == reset_frame and last == (reset_row, reset_col):
            dut.rst_in_n.value = 0
            reset_done = True
            reset_cycles = 3
            continue
        if last == (1, 1):
            reports = scenario(frame + (100 if reset_done else 0))
            bench.drive_cfg()
        elif reports and last[0] == 1:
            port, count = reports.pop(0)
            bench.ports[port].report(count)
            dut.rpt_valid.value = 1 << port
            dut.rpt_b2_err.value = count << (10 * port)
        if pushes:
            port, kind, value = pushes.pop(0)
            dut.dcc_push.value = 1 << (2 * port + kind)
            dut.dcc_data.value = value
            bench.ports[port].dcc[kind].append(value)

    assert not mismatches, f"port, frame, row, col, seen, expected: {mismatches}"
    dut._log.info("soh: %d bytes compared on both ports, %d idle dcc slots", compared, idle_bytes)
    assert compared > 2 * (frames_before_reset + frames_after_reset - 2) * FRAME
    assert idle_bytes > 0
    for p, port in enumerate(bench.ports):
        if N == 1:
            assert port.k2_kinds == {"ais", "rdi", "written"}, f"port {p} K2 kinds seen {port.k2_kinds}"


@cocotb.test()
async def first_frames_after_reset(dut):
    """B1 and B2 of the first frames after reset, with a payload that leaves reset with its random initial value."""
    rng = random.Random(11)
    bench = Bench(dut)
    for port in bench.cfg:
        port.k1 = rng.randrange(256)
        port.k2 = rng.randrange(256) & 0xF8
        port.j0 = [rng.randrange(256) for _ in range(16)]
    bench.cfg[1].b1_inv = 1
    bench.cfg[1].b2_inv = 1
    await start(dut, bench)

    history = []
    frame = -1
    parity_bytes = 0
    mismatches = []
    first_payload = None
    while frame < 3:
        await ReadOnly()
        row, col, data = int(dut.row.value), int(dut.col.value), int(dut.beat_data.value)
        if row == 0 and col == 0:
            frame += 1
        if first_payload is None and col >= SOH:
            first_payload = data
        history.append((row, col, data))
        if len(history) > LATENCY:
            h_row, h_col, h_data = history[-1 - LATENCY]
            outs = (int(dut.tx_w_data.value), int(dut.tx_e_data.value))
            parity = (h_row == 1 and h_col == 0) or (h_row == 4 and h_col < 3 * N)
            for p in range(2):
                exp = bench.ports[p].byte(h_row, h_col, h_data, bench.cfg[p])
                bench.ports[p].observe(h_row, h_col, outs[p])
                parity_bytes += parity
                if outs[p] != exp and len(mismatches) < 10:
                    mismatches.append((p, frame, h_row, h_col, hex(outs[p]), hex(exp)))
        await RisingEdge(dut.clk)

    assert not mismatches, f"port, frame, row, col, seen, expected: {mismatches}"
    assert parity_bytes == 2 * 3 * (1 + 3 * N), f"{parity_bytes} B1 and B2 bytes compared"
    dut._log.info(f"B1 and B2 of frames 0 to 2 on both ports as the model gives, first payload byte 0x{first_payload:02x}")


@cocotb.test()
async def settings_on_own_frame(dut):
    """Settings changed at the timing generator's frame start take effect at the frame start of the lagging beats."""
    lag = int(os.environ["TX_BEAT_LAG"])
    rng = random.Random(17)
    bench = Bench(dut)
    for port in bench.cfg:
        port.k1 = rng.randrange(256)
        port.k2 = rng.randrange(256) & 0xF8
        port.s1 = rng.randrange(16)
        port.e1 = rng.randrange(256)
        port.e2 = rng.randrange(256)
        port.f1 = rng.randrange(256)
        port.j0 = [rng.randrange(256) for _ in range(16)]
    await start(dut, bench)

    def scenario(frame):
        """Changes made in the cycle in which the host flips the active copy, at the start of timing frame `frame`."""
        c0, c1 = bench.cfg
        if frame == 2:
            c1.force_ms_ais = 1
            c0.force_ms_rdi = 1
            c0.k1 ^= 0x5A
            c0.s1 ^= 0x9
            c0.e2 ^= 0xC3
        elif frame == 3:
            c0.force_ms_ais = 1
            c0.b1_inv = 1
            c1.b2_inv = 1
            c1.e1 ^= 0x3C
            c1.f1 ^= 0x81
            c1.j0 = [b ^ 0xFF for b in c1.j0]
        elif frame == 4:
            c1.force_ms_ais = 0
            c0.force_ms_rdi = 0
            c1.k2 ^= 0x70
        elif frame == 5:
            c0.force_ms_ais = 0
            c0.b1_inv = 0
            c1.b2_inv = 0

    last_frame = 6 if N == 1 else 5
    timing_cfg = {}
    timing_frame = -1
    beat_frame = -1
    history = []
    compared = 0
    mismatches = []
    exposed = {"ais": 0, "soh": 0}
    ais_ends = []

    while beat_frame <= last_frame:
        await ReadOnly()
        if int(dut.fs.value):
            timing_frame += 1
            timing_cfg[timing_frame] = [c.copy() for c in bench.cfg]
        frame_end = (int(dut.row.value), int(dut.col.value)) == (ROWS - 1, COLS - 1)
        # a design reading cfg_i live would apply, one stage on, the settings of this cycle
        if history:
            history[-1][-1] = timing_cfg[timing_frame]
        if int(dut.beat_fs.value):
            beat_frame += 1
        if beat_frame >= 0:
            row, col, data = int(dut.beat_row.value), int(dut.beat_col.value), int(dut.beat_data.value)
            history.append([beat_frame, row, col, data, timing_cfg[beat_frame], None])
        if len(history) > LATENCY:
            h_frame, h_row, h_col, h_data, h_own, h_live = history[-1 - LATENCY]
            outs = (int(dut.tx_w_data.value), int(dut.tx_e_data.value))
            for q in range(2):
                port = bench.ports[q]
                other = copy.deepcopy(port) if h_live[q].__dict__ != h_own[q].__dict__ else None
                exp = port.byte(h_row, h_col, h_data, h_own[q])
                if other is not None and other.byte(h_row, h_col, h_data, h_live[q]) != exp:
                    exposed["soh" if h_col < SOH else "ais"] += 1
                port.observe(h_row, h_col, outs[q])
                compared += 1
                if outs[q] != exp and len(mismatches) < 10:
                    mismatches.append((q, h_frame, h_row, h_col, hex(outs[q]), hex(exp)))
                if (h_row, h_col) == (ROWS - 1, COLS - 1):
                    ais_ends.append((q, h_frame, h_own[q].force_ms_ais))
        await RisingEdge(dut.clk)
        if frame_end:
            scenario(timing_frame + 1)
            bench.drive_cfg()

    assert not mismatches, f"port, frame, row, col, seen, expected: {mismatches}"
    dut._log.info(f"beats {lag} cycles behind the timing: {compared} bytes compared, bytes that a live reading of "
                  f"the settings would change {exposed}")
    assert compared >= 2 * (last_frame - 1) * FRAME
    assert exposed["ais"] > 0, "no byte of the run tells frame settings from live ones"
    if lag > FRAME - SOH:
        assert exposed["soh"] > 0, "no overhead byte of the run tells frame settings from live ones"
    assert (1, 1, 0) in ais_ends and (1, 2, 1) in ais_ends and (1, 3, 1) in ais_ends and (1, 4, 0) in ais_ends


def run(test, n, seed=1, extra=(), env=None):
    import cpd_sim
    sources = cpd_sim.rtl_files("txsoh", "host/cpd_host_dcc_fifo.sv")
    sources.append(Path(__file__).resolve().parent / "cpd_tx_soh_tb.sv")
    cpd_sim.run("cpd_tx_soh_tb", sources, "test_tx_soh", f"txhost_tx_soh_{test}_n{n}", n=n,
                seed=seed, testcase=test, extra_build_args=extra, extra_env=env,
                test_dir=Path(__file__).resolve().parent)


def test_timing_small():
    run("timing_generator", 1, extra=["-GSECOND_FRAMES=5"], env={"TX_SECOND_FRAMES": "5"})


def test_timing_large():
    run("timing_generator", 16, extra=["-GSECOND_FRAMES=3"], env={"TX_SECOND_FRAMES": "3"})


def test_soh_small():
    run("section_overhead", 1, seed=3)


def test_soh_large():
    run("section_overhead", 16, seed=5)


def test_first_frames_small():
    run("first_frames_after_reset", 1, seed=11, extra=["-GPAYLOAD_RESET=0"])


def test_first_frames_large():
    run("first_frames_after_reset", 16, seed=13, extra=["-GPAYLOAD_RESET=0"])


# the beats reach the unit behind the cross-connect, XC_IN_LAT + XC_LAT cycles after the timing generator
LINE_LAG = {1: 20 + 1 + 2, 16: 20 + 16 + 2}


def test_own_frame_small():
    run("settings_on_own_frame", 1, seed=17, extra=[f"-GBEAT_LAG={LINE_LAG[1]}"],
        env={"TX_BEAT_LAG": str(LINE_LAG[1])})


def test_own_frame_small_long_lag():
    lag = 9 * 270 - 3
    run("settings_on_own_frame", 1, seed=19, extra=[f"-GBEAT_LAG={lag}"], env={"TX_BEAT_LAG": str(lag)})


def test_own_frame_large():
    run("settings_on_own_frame", 16, seed=23, extra=[f"-GBEAT_LAG={LINE_LAG[16]}"],
        env={"TX_BEAT_LAG": str(LINE_LAG[16])})
