import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import E1Source, c12_map, match_stream  # noqa: E402
from model.desync import (  # noqa: E402
    DesyncConfig, Destuffer, DropChain, EgressLoop, Published, gap_correction, signed,
)

FRAME = 2430


def unwrap16(values):
    values = np.asarray(values, np.int64)
    steps = (np.diff(values) + 32768) % 65536 - 32768
    return np.concatenate([[values[0]], values[0] + np.cumsum(steps)])


def ptp_over(cycles, values, window):
    worst = 0.0
    start = 0
    for end in range(len(values)):
        while cycles[end] - cycles[start] > window:
            start += 1
        worst = max(worst, float(values[start:end + 1].max() - values[start:end + 1].min()))
    return worst


def quantized_step(residual):
    """Largest phase step in UI, on the 1/16 UI grid of the stamps."""
    return float(np.round(np.abs(np.diff(residual))).max()) / 16


def run_chain(ppm, frames, pointer=70, event_frame=None, event=None, cfg=None):
    source = E1Source(5, ppm)
    chain = DropChain(source, pointer=pointer, cfg=cfg)
    if event_frame is None:
        out = chain.run(frames)
    else:
        out = chain.run(event_frame)
        chain.script(event)
        out = chain.run(frames - event_frame)
    cycles = np.array([o[0] for o in out])
    stamps = np.array([o[1] for o in out])
    data = np.array([o[2] for o in out], np.uint8)
    acc = np.array([o[3] for o in out])
    result = match_stream(np.unpackbits(data), source, 20000)
    assert result is not None and result[3] is None, result
    first = result[0] // 8
    index = result[1] + 8 * np.arange(len(out) - first)
    residual = unwrap16(stamps[first:]) - index * 16 / (1 + ppm * 1e-6)
    return chain, cycles[first:], residual, acc[first:], result


def test_gap_correction_table():
    assert gap_correction(0, 0) == -113 - 6
    assert gap_correction(34, 0) == 4096 - 3981 - 6
    assert gap_correction(35, 34) == 4096 - 4208 + 108
    values = [gap_correction(j, p) for j in range(140) for p in range(140)]
    assert -2048 <= min(values) and max(values) < 2048


@pytest.mark.parametrize("count", [1023, 1024, 1025])
def test_destuffer_bits(count):
    rng = np.random.default_rng(count)
    stuffer = Destuffer()
    sent = []
    for frame in range(3):
        bits = rng.integers(0, 2, count).astype(np.uint8)
        sent.append(bits)
        vc12 = c12_map(bits, count)
        for mfi in range(140):
            stuffer.beat(mfi, int(vc12[mfi]), frame, 70)
    assert stuffer.pub.W == 3 * count
    written = (3 * count) // 8
    expected = np.packbits(np.concatenate(sent)[:8 * written])
    store = [stuffer.store[i % 32] for i in range(written - 16, written)]
    assert list(store) == list(expected[written - 16:written])
    assert stuffer.pub.since == min(63, written)


def test_destuffer_restart_on_index_jump():
    stuffer = Destuffer()
    for mfi in range(50):
        stuffer.beat(mfi, 0xAA, 0, 70)
    assert stuffer.pub.since > 0
    stuffer.beat(60, 0xAA, 0, 70)
    assert stuffer.pub.since == 0 and stuffer.restarts == 2
    stuffer.beat(61, 0xAA, 3, 70)
    assert stuffer.restarts == 3


def test_path_start_waits_for_centre_fill():
    loop = EgressLoop(DesyncConfig())
    store = np.arange(32, dtype=np.uint8)
    young = Published(W=8 * 20, since=12)
    assert loop.visit(1000, 0, 0, 5, 5, 0, 0, young, Published(), [store, store]) == (1511, 0xFF)
    assert loop.nco.ais == 1 and loop.nco.run == 1
    # with the beat 99 TTB units old the entry finds the fill 10 sixteenths above the centre, keeps that in
    # acc and leaks one of them, while the filter sees the fill without the age, 22 sixteenths below acc
    ready = Published(W=8 * 21, since=13, ttb=1139 - 99)
    stamp, byte = loop.visit(1139, 0, 0, 5, 5, 0, 0, ready, Published(), [store, store])
    assert loop.nco.ais == 0 and loop.nco.acq == 16
    assert byte == 21 - 13 and stamp == 1639 - 1
    assert loop.nco.acc == 9 * 256 and loop.nco.P == (128 << 24) + ((22 * 256 << 16) >> 23)


@pytest.mark.parametrize("ppm", [0, 50, -50])
def test_loop_delivers_every_bit_and_holds_jitter(ppm):
    chain, cycles, residual, acc, result = run_chain(ppm, 520)
    assert chain.loop.nco.slips == 0
    late = cycles > 300 * FRAME
    index = np.arange(late.sum())
    slope, offset = np.polyfit(index, residual[late], 1)
    detrended = residual[late] - (offset + slope * index)
    jitter = ptp_over(cycles[late], detrended, 32 * FRAME) / 16
    step = quantized_step(residual[late])
    print(f"{ppm:+d} ppm: {result[2]} bits in order, jitter {jitter:.3f} UI p-p over 32 frames, step {step:.4f} UI")
    assert jitter <= 0.25
    assert step <= 0.125


PATH_START_FRAMES = 256


@pytest.mark.parametrize("ppm", range(-50, 55, 5))
def test_phase_settled_256_frames_after_path_start(ppm):
    chain, cycles, residual, acc, result = run_chain(ppm, PATH_START_FRAMES + 104, cfg=DesyncConfig())
    assert chain.loop.nco.slips == 0
    start = cycles[0] + PATH_START_FRAMES * FRAME
    judged = (cycles[-1] - start) / FRAME
    assert judged >= 96, f"only {judged:.1f} frames judged"
    settled = cycles >= start
    jitter = ptp_over(cycles[settled], residual[settled], 32 * FRAME) / 16
    print(f"{ppm:+d} ppm: {jitter:.3f} UI p-p over any 32 frames from 256 frames after the first data byte "
          f"({judged:.1f} frames judged)")
    assert jitter <= 0.25


@pytest.mark.parametrize("pointer, event", [(70, "inc"), (50, "inc"), (50, "dec"), (20, "dec")])
def test_leak_absorbs_one_adjustment(pointer, event):
    chain, cycles, residual, acc, result = run_chain(20, 330, pointer, 200, event)
    after = cycles > 200 * FRAME
    step = quantized_step(residual[after])
    pending = cycles[after & (np.abs(acc) >= 256)]
    absorbed = pending.max() / FRAME - 200 if pending.size else 0.0
    shift = residual[cycles > 280 * FRAME].mean() - residual[(cycles > 150 * FRAME) & ~after].mean()
    print(f"pointer {pointer} {event}: largest step {step:.4f} UI, absorbed in {absorbed:.1f} frames, "
          f"moved {shift / 16:+.2f} UI")
    assert step <= 0.125
    assert absorbed <= 64
    assert 6.0 <= abs(shift) / 16 <= 9.0


def test_dry_store_sends_all_ones_and_never_replays():
    loop = EgressLoop(DesyncConfig())
    store = np.arange(32, dtype=np.uint8)
    sent = []
    all_ones = 0
    written_bits = 8 * 21
    t = 1000
    for visit in range(600):
        # the copy stops writing for 100 visits without a defect
        if not 200 <= visit < 300:
            written_bits += 106 * 8 // 128
        pub = Published(W=written_bits, since=63)
        issued = loop.visit(t & 0xFFFF, 0, 0, 5, 5, 0, 0, pub, Published(), [store, store])
        if issued is not None and loop.nco.ais:
            all_ones += 1
        elif issued is not None:
            sent.append(loop.nco.I - 1)
        t += 106
    assert loop.nco.slips >= 1 and all_ones > 13
    assert all(later > earlier for earlier, later in zip(sent, sent[1:]))
