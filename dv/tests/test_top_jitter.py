import numpy as np
import pytest

import top_cases_jitter as jitter
import top_sim
from model import E1Source
from model.desync import DropChain
from model.e1 import UI
from model.vc3 import MAPPINGS
from model.vc3_loop import C3DropChain

# An E3 within a few ppm of nominal justifies about once per 100 frames. At -2.4 and +2.2 ppm its first
# justification falls in the last frames of the fast group acquisition of a path started as here.
NEAR_NOMINAL = (-2.4, 2.2)


def test_jitter_e1():
    top_sim.run("jitter_e1", n=1, seed=7, frames=450, module="top_cases_jitter")


# the paths start some 18 frames into the line, so the first justifications leave from about 255 and 263
# frames after the path start
@pytest.mark.parametrize("first", [268, 276])
def test_jitter_e1_near_nominal(first):
    top_sim.run("jitter_e1_near_nominal", n=1, seed=9, frames=450, plusargs=[f"+near_first={first}"],
                module="top_cases_jitter")


@pytest.mark.parametrize("ppm", [-20, NEAR_NOMINAL[0], 0, NEAR_NOMINAL[1], 20])
def test_jitter_groups(ppm):
    top_sim.run("jitter_groups", n=1, seed=8, frames=440, plusargs=[f"+vc3_ppm={ppm}"], module="top_cases_jitter")


# the same measurement on the model's loops alone, at the reset settings


def test_model_loop_jitter_e1():
    missed = []
    for k in range(21):
        source = E1Source(100 + k, -50 + 5 * k)
        chain = DropChain(source, pointer=(13 * k) % 140, local=k, visit_phase=k)
        cycles, stamps, data, _ = (np.array(column) for column in zip(*chain.run(400)))
        start, at, phase = jitter.source_phase(cycles, data.astype(np.uint8), stamps, source, "model E1", 1 << 17)
        worst, window, _ = jitter.judge(at, phase, start)
        if worst > jitter.LIMIT_UI:
            missed.append(f"{-50 + 5 * k:+d} ppm {worst:.3f} UI from frame {window:.0f}")
    assert not missed, f"{len(missed)} of 21 offsets: " + ", ".join(missed)


def test_model_loop_jitter_e1_near_nominal():
    missed, justified = [], 0
    for k in range(0, 63, 3):
        source, number = jitter.near_nominal(k, 200 + k, 266)
        chain = DropChain(source, pointer=(13 * k) % 140, local=k, visit_phase=k)
        chain.data.vc12.number = number
        cycles, stamps, data, _ = (np.array(column) for column in zip(*chain.run(420)))
        data = data.astype(np.uint8)
        start, at, phase = jitter.source_phase(cycles, data, stamps, source, "model E1", 1 << 17)
        _, bits = jitter.source_bits(data, source, "model E1", 1 << 17)
        found = jitter.first_justification(chain.data.vc12.counts, bits, at, start)
        justified += found is not None and found[0] >= jitter.SETTLE_FRAMES and found[1] >= jitter.JUDGED_FRAMES
        worst, window, _ = jitter.judge(at, phase, start)
        if worst > jitter.LIMIT_UI:
            missed.append(f"{float(source.ppm):+.2f} ppm {worst:.3f} UI from frame {window:.0f}")
    assert justified == 21, f"{justified} of 21 offsets justified in the judged frames"
    assert not missed, f"{len(missed)} of 21 offsets: " + ", ".join(missed)


@pytest.mark.parametrize("name, pointer", [("E3", 300), ("DS3", 10)])
@pytest.mark.parametrize("ppm", [-20, NEAR_NOMINAL[0], 0, NEAR_NOMINAL[1], 20])
def test_model_loop_jitter_groups(name, pointer, ppm):
    source = E1Source(7, ppm)
    chain = C3DropChain(name, source, pointer=pointer)
    cycles, data, stamps = (np.array(column) for column in zip(*chain.run(380, {})))
    start, at, phase = jitter.source_phase(cycles, data.astype(np.uint8), stamps, source, f"model {name}",
                                           380 * MAPPINGS[name].capacity[1])
    worst, window, _ = jitter.judge(at, phase, start)
    assert worst <= jitter.LIMIT_UI, f"model {name} at {ppm:+.1f} ppm: {worst:.3f} UI from frame {window:.0f}"


# the phase measurement of top_cases_jitter on model stamps, without the block

def _egress(source, bytes_out, ais=40, wander=None):
    """Cycles, data and stamps of an ideal egress after all-ones bytes, the first data byte starting with ones."""
    first = 29
    bits = source.bits(first - 5, 8 * bytes_out)
    bits[:5] = 1
    data = np.concatenate([np.full(ais, 0xFF, np.uint8), np.packbits(bits)])
    instants = 5000.0 + (first - 5 + 8 * np.arange(bytes_out)) * UI / float(source.rate)
    if wander is not None:
        instants = instants + wander(np.arange(bytes_out)) * UI
    times = np.concatenate([instants[0] - 128.0 * np.arange(ais, 0, -1), instants])
    stamps = np.floor(times).astype(np.int64) % 65536
    cycles = np.floor((times - 400.0) * 1215 / 2048).astype(np.int64)
    return cycles, data, stamps


def test_phase_measure_on_model_stamps():
    source = E1Source(3, 43.5)
    frame_bytes = 32
    cycles, data, stamps = _egress(source, 400 * frame_bytes)
    start, at, phase = jitter.source_phase(cycles, data, stamps, source, "ideal", 1 << 16)
    assert start == cycles[40]
    worst, _, judged = jitter.judge(at, phase, start)
    assert worst <= 1 / 16 and judged >= jitter.JUDGED_FRAMES

    # a 0.3 UI step at frame 300 is seen in the window that holds it, and a short run cannot be judged
    cycles, data, stamps = _egress(source, 400 * frame_bytes, wander=lambda k: 0.3 * (k >= 300 * frame_bytes))
    start, at, phase = jitter.source_phase(cycles, data, stamps, source, "step", 1 << 16)
    worst, window, _ = jitter.judge(at, phase, start)
    assert 0.29 <= worst <= 0.3 + 1 / 16 and 300 - 32 - 1 <= window <= 300
    with pytest.raises(AssertionError):
        jitter.judge(at[:350 * frame_bytes], phase[:350 * frame_bytes], start)
    assert jitter.judge(at[:356 * frame_bytes], phase[:356 * frame_bytes], start)[2] >= jitter.JUDGED_FRAMES

    # a skipped byte breaks the sequence
    data = np.delete(data, 1000)
    with pytest.raises(AssertionError):
        jitter.source_phase(cycles[:-1], data, stamps[:-1], source, "skip", 1 << 16)
