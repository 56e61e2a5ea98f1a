import os
import sys
from pathlib import Path

import numpy as np
import cocotb

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import regs  # noqa: E402
from harness import unwrap16  # noqa: E402
from model import BitShifter, StmBuilder, match_stream  # noqa: E402
from model.e1 import UI  # noqa: E402
from model.sdh import Geometry  # noqa: E402
from model.vc3 import MAPPINGS, C3Builder, Tu3Placer, Vc3Source, Vc3StmBuilder  # noqa: E402
from top_cases import active_e1s, bring_up, e1_sources  # noqa: E402
from top_cases_vc3 import (  # noqa: E402
    GROUPS, LINE_POINTERS, configure, e1_group_sources, expect_trace_lanes, group_sources, group_times,
)
from vc3_sim import check_sink, group_sink  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
FC = Geometry(N).frame_bytes
SETTLE_FRAMES = 256
WINDOW_FRAMES = 32
JUDGED_FRAMES = 96
LIMIT_UI = 0.25


def window_spreads(times, values, window):
    """Peak-to-peak of values over the span of the given length that ends at each sample."""
    last = np.arange(values.size)
    first = np.searchsorted(times, times - window, side="left")
    level = np.frexp(last - first + 1)[1] - 1
    spreads = np.zeros(values.size)
    highs = values
    lows = values
    for k in range(int(level.max()) + 1):
        if k:
            half = 1 << (k - 1)
            highs = np.maximum(highs[:-half], highs[half:])
            lows = np.minimum(lows[:-half], lows[half:])
        hit = level == k
        begin = first[hit]
        end = last[hit] - (1 << k) + 1
        spreads[hit] = np.maximum(highs[begin], highs[end]) - np.minimum(lows[begin], lows[end])
    return spreads


def source_phase(cycles, data, stamps, source, name, search):
    """Cycle of a path's first data byte, and the cycle and phase in UI of every byte after it.

    The phase of a byte is its egress stamp less the source instant of its first bit. Leading ones of the
    first data byte may still be AIS, so the bits are matched from its first zero and the phase starts at the
    next byte.
    """
    data = np.asarray(data, np.uint8)
    found = np.flatnonzero(data != 0xFF)
    assert found.size, f"{name}: no data beyond all-ones in {data.size} bytes"
    first = int(found[0])
    bits = np.unpackbits(data[first:])
    lead = int(np.flatnonzero(bits == 0)[0])
    result = match_stream(bits[lead:], source, search)
    assert result is not None and result[1] >= 0, f"{name}: data from byte {first} not found in the source"
    _, at, matched, error = result
    assert error is None, f"{name}: sequence broken after {matched} bits in order"

    index = np.arange(first + 1, data.size)
    source_bits = at + 8 - lead + 8 * (index - first - 1)
    instants = source_bits * (UI / float(source.rate))
    phase = (unwrap16(np.asarray(stamps)[index]).astype(float) - instants) / UI
    return int(cycles[first]), np.asarray(cycles)[index], phase


def judge(cycles, phase, start):
    """Worst peak-to-peak over every 32-frame window from 256 frames after the start, and that window's start.

    The window start is given in frames after the path start.
    """
    begin = start + SETTLE_FRAMES * FC
    keep = cycles >= begin
    judged = (int(cycles[keep][-1]) - begin) / FC if keep.any() else 0.0
    assert judged >= JUDGED_FRAMES, f"only {judged:.1f} frames judged from {SETTLE_FRAMES} frames after the start"
    spreads = window_spreads(cycles[keep], phase[keep], WINDOW_FRAMES * FC)
    worst = int(np.argmax(spreads))
    at = max((int(cycles[keep][worst]) - start) / FC - WINDOW_FRAMES, SETTLE_FRAMES)
    return float(spreads[worst]), at, judged


async def loop_settings(dut, apb):
    value = await apb.read(regs.DESYNC)
    dut._log.info(f"DESYNC 0x{value:08x}")
    return value


@cocotb.test()
async def jitter_e1(dut):
    """63 E1s at -50 to +50 ppm dropped from a clean west line on tx_clk, phase against each E1's own clock."""
    h, apb, host = await bring_up(dut)
    await loop_settings(dut, apb)
    active = active_e1s()
    sources = e1_sources(61, active)
    pointers = {e: (13 * e) % 140 for e in active}
    h.play_line("w", StmBuilder(N, sources, tu_pointers=pointers, j0_text="CPD WEST"), BitShifter(3))
    h.start_capture(keep_lines=False)
    frames = int(cocotb.plusargs.get("jitter_frames", 400))
    await h.run_frames(frames)
    h.stop()

    rows = []
    for e in active:
        name = f"E1 {e} at {float(sources[e].ppm):+.1f} ppm"
        cycles, data, stamps = h.egress_bytes(e)
        start, cycles, phase = source_phase(cycles, data, stamps, sources[e], name, (frames + 8) * 256)
        worst, at, judged = judge(cycles, phase, start)
        rows.append((name, worst, at, (start - h.tx_frames[0]["base"]) / FC, judged))
    for name, worst, at, began, judged in rows:
        dut._log.info(f"{name}: data from frame {began:.1f}, worst {worst:.3f} UI p-p in the window from "
                      f"{at:.1f} frames after it, {judged:.0f} frames judged")
    missed = [r for r in rows if r[1] > LIMIT_UI]
    worst = max(rows, key=lambda r: r[1])
    dut._log.info(f"E1 jitter: worst {worst[1]:.3f} UI p-p ({worst[0]}), {len(missed)} of {len(rows)} E1s over "
                  f"{LIMIT_UI} UI")
    assert not missed, f"{len(missed)} E1s over {LIMIT_UI} UI p-p, worst {worst[1]:.3f} UI ({worst[0]})"


@cocotb.test()
async def jitter_groups(dut):
    """An E3 and a DS3 group dropped from clean TU-3s on a west line on tx_clk, phase against their own clocks."""
    ppm = float(cocotb.plusargs.get("vc3_ppm", 0))
    h, apb, host = await bring_up(dut)
    await loop_settings(dut, apb)
    times = await group_times(h)
    sources = group_sources(71, ppm)
    tu3s = {}
    for g, name in GROUPS.items():
        vc3 = Vc3Source(C3Builder(MAPPINGS[name], sources[g]), j1_text=f"CPD {name} W")
        tu3s[(0, g)] = Tu3Placer(vc3, LINE_POINTERS[g], ndf=True)
    builder = Vc3StmBuilder(N, e1_group_sources(71, ppm), tu3s, npi=True, j0_text="CPD W")
    h.play_line("w", builder, BitShifter(3))
    for g, name in GROUPS.items():
        await expect_trace_lanes(host, g, name)
    h.start_capture(keep_lines=False)
    commit = await configure(h, host, add=False, drop=True)
    frames = int(cocotb.plusargs.get("jitter_frames", 380))
    await h.run_frames(frames)
    h.stop()

    rows = []
    for g, name in GROUPS.items():
        where = f"{name} group {g} at {ppm:+.1f} ppm"
        mapping = MAPPINGS[name]
        sink = group_sink(h, g, sources[g], times[name], from_cycle=commit + 2 * 63 * N)
        check_sink(sink, where, (frames - 80) * mapping.fixed_bits, search=(frames + 40) * mapping.capacity[1])
        cycles, data, stamps = sink.arrays()
        start, cycles, phase = source_phase(cycles, data, stamps, sources[g], where,
                                            (frames + 40) * mapping.capacity[1])
        worst, at, judged = judge(cycles, phase, start)
        rows.append((where, worst, at, (start - commit) / FC, judged))
    for where, worst, at, began, judged in rows:
        dut._log.info(f"{where}: data from {began:.1f} frames after the commit, worst {worst:.3f} UI p-p in the "
                      f"window from {at:.1f} frames after it, {judged:.0f} frames judged")
    missed = [r for r in rows if r[1] > LIMIT_UI]
    assert not missed, "; ".join(f"{r[0]}: {r[1]:.3f} UI p-p" for r in missed)
