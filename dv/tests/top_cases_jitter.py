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
from model import BitShifter, E1Source, StmBuilder, match_stream  # noqa: E402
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


def source_bits(data, source, name, search):
    """Index of a path's first data byte, and the source bit number of the first bit of every byte after it.

    Leading ones of the first data byte may still be AIS, so the bits are matched from its first zero.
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
    return first, at + 8 - lead + 8 * np.arange(data.size - first - 1)


def source_phase(cycles, data, stamps, source, name, search):
    """Cycle of a path's first data byte, and the cycle and phase in UI of every byte after it.

    The phase of a byte is its egress stamp less the source instant of its first bit, from the byte after the
    first data byte.
    """
    first, bits = source_bits(data, source, name, search)
    index = np.arange(first + 1, len(data))
    instants = bits * (UI / float(source.rate))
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


async def e1_paths(dut, sources, frames, mapper_starts=None):
    """Run 63 x N E1s from a clean west line on tx_clk, and each E1's measured phase and source bit numbers."""
    h, apb, host = await bring_up(dut)
    await loop_settings(dut, apb)
    pointers = {e: (13 * e) % 140 for e in sources}
    builder = StmBuilder(N, sources, tu_pointers=pointers, j0_text="CPD WEST")
    for e, number in (mapper_starts or {}).items():
        builder.vc12s[e].number = number
    h.play_line("w", builder, BitShifter(3))
    h.start_capture(keep_lines=False)
    await h.run_frames(frames)
    h.stop()

    paths = {}
    for e, source in sources.items():
        name = f"E1 {e} at {float(source.ppm):+.1f} ppm"
        cycles, data, stamps = h.egress_bytes(e)
        search = (frames + 8) * 256
        start, at, phase = source_phase(cycles, data, stamps, source, name, search)
        _, bits = source_bits(data, source, name, search)
        paths[e] = (name, start, at, phase, bits)
    return h, builder, paths


def judge_paths(dut, h, paths):
    rows = []
    for name, start, cycles, phase, _ in paths.values():
        worst, at, judged = judge(cycles, phase, start)
        rows.append((name, worst, at, (start - h.tx_frames[0]["base"]) / FC, judged))
    for name, worst, at, began, judged in rows:
        dut._log.info(f"{name}: data from frame {began:.1f}, worst {worst:.3f} UI p-p in the window from "
                      f"{at:.1f} frames after it, {judged:.0f} frames judged")
    missed = [r for r in rows if r[1] > LIMIT_UI]
    worst = max(rows, key=lambda r: r[1])
    dut._log.info(f"E1 jitter: worst {worst[1]:.3f} UI p-p ({worst[0]}), {len(missed)} of {len(rows)} E1s over "
                  f"{LIMIT_UI} UI")
    return missed, worst


@cocotb.test()
async def jitter_e1(dut):
    """63 E1s at -50 to +50 ppm dropped from a clean west line on tx_clk, phase against each E1's own clock."""
    sources = e1_sources(61, active_e1s())
    frames = int(cocotb.plusargs.get("jitter_frames", 400))
    h, _, paths = await e1_paths(dut, sources, frames)
    missed, worst = judge_paths(dut, h, paths)
    assert not missed, f"{len(missed)} E1s over {LIMIT_UI} UI p-p, worst {worst[1]:.3f} UI ({worst[0]})"


# E1s within a few ppm of nominal see no justification for hundreds of frames, and before the first one the
# C-12 runs at exactly the nominal rate whatever the offset. Each upstream mapper starts far enough into its
# justification pattern that its first justification falls in a line frame from first to first + 38.
NEAR_SPREAD = 38


def near_nominal(index, seed, first):
    """E1 source at 1.5 to 6 ppm, alternately slow and fast, and the multiframe its upstream mapper starts at."""
    source = E1Source(seed, (-1) ** index * (1.5 + 4.5 * (index // 2) / 31))
    number = 0
    while source.bits_for_multiframe(number) == 1024:
        number += 1
    frame = first + NEAR_SPREAD * (index % 16) / 15
    start = number - int(frame / 4)
    assert start >= 0, f"E1 at {float(source.ppm):+.2f} ppm justifies before frame {frame:.0f}"
    return source, start


def first_justification(counts, bits, cycles, start):
    """Frames after the path start at which the first justified bit leaves, and the frames judged after it.

    counts are the bits of each multiframe the mapper sent, and bits the source bit number of each egress byte.
    """
    counts = np.asarray(counts)
    found = np.flatnonzero(counts != 1024)
    if not found.size:
        return None
    byte = np.searchsorted(bits, int(counts[:found[0]].sum()) + 768, side="right") - 1
    if byte < 0 or byte >= len(cycles):
        return None
    at = (int(cycles[byte]) - start) / FC
    return at, (int(cycles[-1]) - start) / FC - at


@cocotb.test()
async def jitter_e1_near_nominal(dut):
    """63 E1s at 1.5 to 6 ppm either side of nominal, each justifying first in the judged frames."""
    active = active_e1s()
    first = int(cocotb.plusargs.get("near_first", 276))
    sources, starts = {}, {}
    for i, e in enumerate(active):
        sources[e], starts[e] = near_nominal(i, 67 * 10007 + e, first)
    frames = int(cocotb.plusargs.get("jitter_frames", 430))
    h, builder, paths = await e1_paths(dut, sources, frames, starts)

    justified = 0
    for e, (name, start, cycles, _, bits) in paths.items():
        found = first_justification(builder.vc12s[e].counts, bits, cycles, start)
        if found is None:
            dut._log.info(f"{name}: no justification left the block")
            continue
        at, after = found
        dut._log.info(f"{name}: first justification leaves {at:.1f} frames after the path start, {after:.0f} "
                      "frames judged after it")
        justified += at >= SETTLE_FRAMES and after >= JUDGED_FRAMES

    missed, worst = judge_paths(dut, h, paths)
    assert justified >= 48, (f"only {justified} E1s justified from {SETTLE_FRAMES} frames after the path start "
                             f"with {JUDGED_FRAMES} frames judged after it")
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
