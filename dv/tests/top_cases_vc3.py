import os
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))

import regs  # noqa: E402
from harness import Harness  # noqa: E402
from model import BitShifter, E1Source  # noqa: E402
from model.sdh import Geometry, trace_frame  # noqa: E402
from model.vc3 import MAPPINGS, C3Builder, Tu3Placer, Tu3Receiver, Vc3StmBuilder, Vc3StmParser  # noqa: E402
from model.vc3_bus import GTB_MOD, GTB_STEP  # noqa: E402
from top_cases import bring_up, check_bits, check_tu12, check_tx_line  # noqa: E402
import vc3_sim  # noqa: E402
from vc3_sim import (  # noqa: E402
    GroupTimes, RecordingReceiver, ScriptedVc3, Vc3Counters, check_add_tu3, check_c3_plan, check_frame_for_frame,
    check_in_order, check_sink, check_vc3_status, cumulative, expect_trace, g1_rei, group_sink, mask_groups,
    parse_tx_vc3, play_mixed_ingress, set_up_group, stuff_errors, vc3_status,
)

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes

# group 0 carries an E3 in TUG-3 0, group 1 a DS3 in TUG-3 1, and group 2 keeps its 21 E1s in TUG-3 2
GROUPS = {0: "E3", 1: "DS3"}
E1_GROUP = 2
E1S = list(range(21 * E1_GROUP, 21 * E1_GROUP + 21))
TRACES = {0: trace_frame("CPD E3 G0"), 1: trace_frame("CPD DS3 G1")}
LINE_POINTERS = {0: 300, 1: 10}
PARSED_FROM = 6


def tributary_ppm():
    return float(cocotb.plusargs.get("vc3_ppm", 0))


def group_sources(seed, ppm):
    return {g: E1Source(seed * 101 + g, ppm) for g in GROUPS}


def e1_group_sources(seed, ppm):
    return {e: E1Source(seed * 10007 + e, ppm) for e in E1S}


async def configure(h, host, add=True, drop=True, traces=True):
    # The model parser takes the AU-4 pointer at its third frame and may drop a partial first record, so the
    # commit waits for six captured frames to keep the frame in which a TU-3 appears among the parsed ones.
    await h.run_frames(max(PARSED_FROM - len(h.tx_frames), 0))
    mask_groups(h.dut, GROUPS)
    for g, mode in GROUPS.items():
        await set_up_group(host, g, mode, add=add, drop=drop, trace=TRACES[g] if traces and add else None)
    await host.commit()
    return h.cycle()


async def group_times(h):
    times = GroupTimes(N)
    await times.learn(h.dut)
    return times


# time bases

async def sample_bases(dut, cycles, release_at=None):
    """trib_time_e3 and trib_time_ds3 after each of cycles edges, tx_rst_n released after edge release_at."""
    seen = []
    for edge in range(cycles):
        await RisingEdge(dut.tx_clk)
        if edge == release_at:
            dut.tx_rst_n.value = 1
        await ReadOnly()
        seen.append((int(dut.tx_rst_n.value), int(dut.trib_time_e3.value), int(dut.trib_time_ds3.value)))
    return seen


def check_bases(seen, release_at, name):
    """Zero up to cycle 0, the second edge after the release, then the exact expressions of the spec."""
    zero = release_at + 2
    for edge, (_, e3, ds3) in enumerate(seen):
        n = max(edge - zero, 0)
        expected = (GTB_STEP["E3"] * n // (GTB_MOD * N) % 65536, GTB_STEP["DS3"] * n // (GTB_MOD * N) % 65536)
        assert (e3, ds3) == expected, (f"{name}: cycle {edge - zero} after the release, e3 {e3} ds3 {ds3}, "
                                       f"expected {expected}")


@cocotb.test()
async def group_time_bases(dut):
    """Both group time bases from the transmit reset over several wraps, and again after a reset mid-run."""
    h = Harness(dut, N)
    await h.start_clocks()
    dut.rx_w_rst_n.value = 1
    dut.rx_e_rst_n.value = 1
    cycles = 3 * FC + 500
    seen = await sample_bases(dut, cycles, release_at=5)
    assert all(e3 == 0 and ds3 == 0 for rst, e3, ds3 in seen[:6]), "time bases not zero during the reset"
    check_bases(seen, 5, "after power-up reset")
    wraps = [GTB_STEP[name] * (cycles - 7) // (GTB_MOD * N) // 65536 for name in ("E3", "DS3")]
    assert min(wraps) >= 2, f"only {wraps} wraps seen"

    # a reset in mid-run, with a time base far from zero
    await h.cycles(1234)
    await RisingEdge(dut.tx_clk)
    dut.tx_rst_n.value = 0
    held = await sample_bases(dut, 40)
    assert all(e3 == 0 and ds3 == 0 for _, e3, ds3 in held), "time bases not held at zero in the reset"
    seen = await sample_bases(dut, 2 * FC, release_at=3)
    check_bases(seen, 3, "after a reset in mid-run")

    # the origin fit used by the other cases agrees
    times = await group_times(h)
    assert times.origin is not None
    dut._log.info(f"group time bases exact over {wraps[0]} E3 and {wraps[1]} DS3 wraps and through a reset")


# add path

@cocotb.test()
async def add_path(dut):
    """An E3 and a DS3 group mapped into TU-3s of the transmit VC-4, beside 21 E1s, all bit-exact."""
    ppm = tributary_ppm()
    h, apb, host = await bring_up(dut)
    times = await group_times(h)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    await configure(h, host, add=True, drop=False)
    sources = group_sources(3, ppm)
    e1s = e1_group_sources(3, ppm)
    play_mixed_ingress(h, e1s, {g: (GROUPS[g], sources[g]) for g in GROUPS}, times, seed=5)
    frames = 60
    await h.run_frames(frames)
    h.stop()

    for port in ("w", "e"):
        receivers = {(0, g): RecordingReceiver(MAPPINGS[GROUPS[g]], expected_j1=TRACES[g]) for g in GROUPS}
        parser = parse_tx_vc3(h, port, receivers, positions=E1S)
        check_tx_line(parser, port, j0=0)
        check_tu12(parser, port, E1S)
        for e in E1S:
            check_bits(parser.e1_bits(e), e1s[e], f"E1 {e} on tx_{port}", (frames - 24) * 256)
        for (_, g), receiver in parser.tu3.items():
            name = f"{GROUPS[g]} group {g} on tx_{port}"
            first = check_add_tu3(receiver, name, TRACES[g], g1=[0] * len(receiver.tug3s))
            mapping = MAPPINGS[GROUPS[g]]
            check_c3_plan(receiver, first, mapping, name)
            result = check_in_order(receiver.parser.bits(), sources[g], name, (frames - 12) * mapping.fixed_bits,
                                    search=(frames + 8) * mapping.capacity[1])
            dut._log.info(f"{name}: TU-3 from frame {first}, {result[2]} bits in order from source bit {result[1]}")


# drop path

def drop_lines(seed, ppm):
    """West and east lines, each with the E3 and DS3 TU-3s and the E1s, B3 errors and far-end REI scripted."""
    lines = {}
    for port, offset in (("w", 0), ("e", 1)):
        sources = group_sources(seed, ppm)
        e1s = e1_group_sources(seed, ppm)
        tu3s = {}
        for g, name in GROUPS.items():
            rng = np.random.default_rng(seed + 10 * g + offset)
            numbers = list(range(30 + 2 * g + offset, 96, 5))
            rei = {int(n): int(rng.integers(1, 16)) for n in range(33 + g + offset, 96, 7)}
            vc3 = ScriptedVc3(C3Builder(MAPPINGS[name], sources[g]), rei=rei,
                              j1_text=f"CPD {name} {port.upper()}")
            vc3.errors = stuff_errors(MAPPINGS[name], numbers, seed + 3 * g + offset)
            tu3s[(0, g)] = Tu3Placer(vc3, LINE_POINTERS[g] + 17 * offset, ndf=True)
        builder = Vc3StmBuilder(N, e1s, tu3s, npi=True, j0_text=f"CPD {port.upper()}")
        lines[port] = (builder, sources, e1s)
    return lines


def model_counts(h, port):
    receivers = {(0, g): Tu3Receiver(MAPPINGS[GROUPS[g]]) for g in GROUPS}
    parser = Vc3StmParser(N, receivers)
    for frame in h.sent[port]:
        parser.frame(frame)
    return receivers


def check_counts(counters, models, name):
    for (lane, t), reads in counters.reads.items():
        receiver = models["we"[lane]][(0, t)]
        where = f"{name} lane {'AB'[lane]} TUG-3 {t}"
        b3 = check_frame_for_frame([r[1] for r in reads], cumulative(receiver.monitor.b3_errors), f"{where} B3")
        rei = check_frame_for_frame([r[2] for r in reads], cumulative(receiver.monitor.rei), f"{where} REI")
        yield where, b3, rei, reads[-1][1:]


@cocotb.test()
async def drop_path(dut):
    """E3 and DS3 TU-3s on both lines at line clock offsets, the group egress bit-exact, B3 and REI counted."""
    ppm = tributary_ppm()
    h, apb, host = await bring_up(dut, rx_w_ppm=20.0, rx_e_ppm=-20.0)
    times = await group_times(h)
    lines = drop_lines(17, ppm)
    h.play_line("w", lines["w"][0], BitShifter(3))
    h.play_line("e", lines["e"][0], BitShifter(5))
    for g, name in GROUPS.items():
        await expect_trace_lanes(host, g, name)
    h.start_capture()
    await configure(h, host, add=True, drop=True)
    start = h.cycle()
    counters = Vc3Counters(host, [(lane, t) for lane in (0, 1) for t in GROUPS])
    frames = 110
    await counters.poll(h, frames)

    # interpreter and path monitor of both lanes, while the lines still play
    status = []
    for g, name in GROUPS.items():
        for lane in (0, 1):
            status.append(await vc3_status(host, lane, g, LINE_POINTERS[g] + 17 * lane, f"{name} lane {'AB'[lane]}"))
    h.stop()

    # egress of the E1s and of both groups, against copy A (west)
    _, sources, e1s = lines["w"]
    for e in E1S:
        _, data, _ = h.egress_bytes(e)
        check_bits(np.unpackbits(data.astype(np.uint8)), e1s[e], f"egress E1 {e}", (frames - 50) * 256)
    for g, name in GROUPS.items():
        sink = group_sink(h, g, sources[g], times[name], from_cycle=start + 2 * 63 * N)
        mapping = MAPPINGS[name]
        result = check_sink(sink, f"{name} group {g} egress", (frames - 50) * mapping.fixed_bits,
                            search=(frames + 40) * mapping.capacity[1])
        ptp, step = sink.phase(result, start + (frames - 40) * FC)
        dut._log.info(f"{name} group {g}: {result[2]} bits in order, {len(sink.records)} bytes, phase {ptp:.3f} UI "
                      f"p-p over 32 frames with the line's AU-4 adjustments, largest step {step:.3f} UI")

    for word, expected, name in status:
        check_vc3_status(word, expected, name)

    # B3 and received REI counts of both lanes, frame for frame
    models = {port: model_counts(h, port) for port in "we"}
    for where, b3, rei, last in check_counts(counters, models, "drop"):
        dut._log.info(f"{where}: B3 and REI counts follow the model at offsets {b3} and {rei}, last {last}")

    # G1 of the add VC-3s reports copy A's B3 errors and no RDI
    tx = {(0, g): RecordingReceiver(MAPPINGS[GROUPS[g]], expected_j1=TRACES[g]) for g in GROUPS}
    parse_tx_vc3(h, "w", tx)
    for g, name in GROUPS.items():
        receiver = tx[(0, g)]
        first = check_add_tu3(receiver, f"{name} group {g} on tx_w", TRACES[g])
        sent = [r for r in g1_rei(receiver, first + 1) if r]
        errors = [e for e in models["w"][(0, g)].monitor.b3_errors if e]
        assert sent == errors, f"{name} group {g}: G1 REI sent {sent}, copy A B3 errors {errors}"
        rdi = [int(f[3, 1]) >> 3 & 1 for f in receiver.tug3s[-30:]]
        assert not any(rdi), f"{name} group {g}: G1 RDI in the last frames {rdi}"


async def expect_trace_lanes(host, t, name):
    for lane, port in enumerate("we"):
        trace = trace_frame(f"CPD {name} {port.upper()}")
        for index, byte in enumerate(trace):
            await vc3_sim.write_table(host, vc3_sim.TBL_VC3_J1_EXP, lane * vc3_sim.LANE_BIT + 64 * t + index, byte,
                                      f"lane {lane} TUG-3 {t} J1")


# loop

def loop_errors(first_frame, seed):
    """West-only bit errors in C-3 fixed stuff bytes of both add TU-3s, for the harness's line error inserter.

    The add VC-4 sits at the AU-4 pointer 522 and each TU-3 at 595, so C-3 row r, column c of TUG-3 k is frame
    row r, column 18 + 3c + k. Returns the inserter table and the flipped bits per group and frame.
    """
    rng = np.random.default_rng(seed)
    errors = {}
    counts = {g: {} for g in GROUPS}
    for g, name in GROUPS.items():
        kinds = MAPPINGS[name].kinds.reshape(9, 84, 8)
        stuff = [(row, col) for row in range(9) for col in range(84) if np.all(kinds[row, col] == "R")]
        for number in range(12):
            frame = first_frame + 6 * number + 3 * g
            row, col = stuff[int(rng.integers(len(stuff)))]
            mask = int(rng.integers(1, 256))
            errors[(frame, GEO.at(row, GEO.soh_cols + 9 + 3 * col + g))] = (mask, 0)
            counts[g][frame] = bin(mask).count("1")
    return errors, counts


@cocotb.test()
async def loop(dut):
    """Add looped to drop through the block: E3, DS3 and E1s bit-exact, B3 errors on one copy and their REI."""
    ppm = tributary_ppm()
    h, apb, host = await bring_up(dut, loop=True, loop_delay=301, loop_shift=3,
                                  rx_w_phase_fs=7777000 // N, rx_e_phase_fs=20000000 // N)
    times = await group_times(h)
    for g in GROUPS:
        await expect_trace(host, g, TRACES[g])
    h.start_capture()
    start = await configure(h, host, add=True, drop=True)
    sources = group_sources(41, ppm)
    e1s = e1_group_sources(41, ppm)
    play_mixed_ingress(h, e1s, {g: (GROUPS[g], sources[g]) for g in GROUPS}, times, seed=9)
    state = h.line_error_counts()
    assert state["locked"], f"line error inserter not locked to tx_w: {state}"
    errors, injected = loop_errors(state["frame"] + 20, 43)
    h.load_line_errors(errors)
    counters = Vc3Counters(host, [(lane, t) for lane in (0, 1) for t in GROUPS])
    frames = 100
    await counters.poll(h, frames)
    status = []
    for g, name in GROUPS.items():
        for lane in (0, 1):
            status.append(await vc3_status(host, lane, g, 595, f"looped {name} lane {'AB'[lane]}"))
    state = h.line_error_counts()
    h.stop()
    assert state["applied"] == len(errors) and not state["missed"], f"inserter {state}, {len(errors)} entries"
    assert not state["stray"] and not state["missing"], f"framing word out of place on tx_w: {state}"
    assert max(max(c) for c in injected.values()) + 8 < state["frame"], f"run ended at tx_w frame {state['frame']}"

    for e in E1S:
        _, data, _ = h.egress_bytes(e)
        check_bits(np.unpackbits(data.astype(np.uint8)), e1s[e], f"looped E1 {e}", (frames - 60) * 256)

    for g, name in GROUPS.items():
        sink = group_sink(h, g, sources[g], times[name], from_cycle=start + 2 * 63 * N)
        mapping = MAPPINGS[name]
        result = check_sink(sink, f"looped {name} group {g}", (frames - 50) * mapping.fixed_bits,
                            search=(frames + 40) * mapping.capacity[1])
        ptp, step = sink.phase(result, start + (frames - 40) * FC)
        dut._log.info(f"looped {name} group {g}: {result[2]} bits in order, phase {ptp:.3f} UI p-p over 32 frames, "
                      f"largest step {step:.3f} UI")

    # copy A counts the flipped bits, the add G1 carries them as REI, and both copies receive that REI
    tx = {(0, g): RecordingReceiver(MAPPINGS[GROUPS[g]], expected_j1=TRACES[g]) for g in GROUPS}
    parser = parse_tx_vc3(h, "w", tx, positions=E1S)
    check_tu12(parser, "w", E1S)
    for g, name in GROUPS.items():
        receiver = tx[(0, g)]
        first = check_add_tu3(receiver, f"looped {name} group {g} on tx_w", TRACES[g])
        sent = [r for r in g1_rei(receiver, first + 1) if r]
        flipped = [injected[g][f] for f in sorted(injected[g])]
        assert sent == flipped, f"looped {name} group {g}: G1 REI sent {sent}, bits flipped on copy A {flipped}"
        late = [int(f[3, 1]) >> 3 & 1 for f in receiver.tug3s[-30:]]
        assert not any(late), f"looped {name} group {g}: G1 RDI in the last frames {late}"
    for word, expected, name in status:
        check_vc3_status(word, expected, name)
    last = state["frame"] + 4
    for (lane, t), reads in counters.reads.items():
        where = f"looped lane {'AB'[lane]} TUG-3 {t}"
        per_frame = [injected[t].get(f, 0) if lane == 0 else 0 for f in range(last)]
        b3 = check_frame_for_frame([r[1] for r in reads], cumulative(per_frame), f"{where} B3")
        rei = check_frame_for_frame([r[2] for r in reads], cumulative(tx[(0, t)].monitor.rei), f"{where} REI")
        dut._log.info(f"{where}: B3 and REI counts follow the model at offsets {b3} and {rei}, last {reads[-1][1:]}")


# large build mixed map

LARGE_GROUPS = {0: "E3", 2: "DS3", 22: "DS3", 47: "E3"}
LARGE_PPM = {0: 20.0, 2: -20.0, 22: 20.0, 47: -20.0}


def large_e1s():
    """Three E1s in each VC-4 slot, first, middle and last of the slot's E1s outside the E3 and DS3 groups."""
    chosen = []
    for slot in range(N):
        free = [e for e in range(63 * slot, 63 * slot + 63) if e // 21 not in LARGE_GROUPS]
        chosen += [free[0], free[len(free) // 2], free[-1]]
    return chosen


async def vc3_counts(host, tug3s):
    return {(lane, t): await host.table_read(vc3_sim.TBL_VC3_STS, lane * vc3_sim.LANE_BIT + 2 * t + 1)
            for lane in (0, 1) for t in tug3s}


@cocotb.test()
async def loop_large(dut):
    """E3s and DS3s in several VC-4 slots beside E1 groups, reversed slot maps, looped through both lines."""
    assert N > 1, "loop_large needs the large build"
    h, apb, host = await bring_up(dut, loop=True, loop_delay=301, loop_shift=3,
                                  rx_w_phase_fs=7777000 // N, rx_e_phase_fs=20000000 // N)
    times = await group_times(h)
    for slot in range(N):
        await host.set_xc("tx", slot, regs.XC_ADD, N - 1 - slot)
        await host.set_xc("a", slot, regs.XC_WEST, N - 1 - slot)
        await host.set_xc("b", slot, regs.XC_EAST, N - 1 - slot)
    await host.commit()

    # groups in their TUG-3s t = g on all three sides
    traces = {g: trace_frame(f"CPD {name} {g}") for g, name in LARGE_GROUPS.items()}
    for g in LARGE_GROUPS:
        await expect_trace(host, g, traces[g])
    mask_groups(dut, LARGE_GROUPS)
    for g, name in LARGE_GROUPS.items():
        await set_up_group(host, g, name, trace=traces[g])
    await host.commit()
    start = h.cycle()
    before = await vc3_counts(host, LARGE_GROUPS)

    sources = {g: E1Source(59 * 101 + g, LARGE_PPM[g]) for g in LARGE_GROUPS}
    active = large_e1s()
    e1s = {e: E1Source(59 * 10007 + e, -50.0 + 100.0 * i / (len(active) - 1)) for i, e in enumerate(active)}
    play_mixed_ingress(h, e1s, {g: (LARGE_GROUPS[g], sources[g]) for g in LARGE_GROUPS}, times, seed=13)
    h.start_capture(keep_lines=False)
    frames = 40
    await h.run_frames(frames)
    status = []
    for g, name in LARGE_GROUPS.items():
        for lane in (0, 1):
            status.append(await vc3_status(host, lane, g, 595, f"looped {name} TUG-3 {g} lane {'AB'[lane]}"))
    after = await vc3_counts(host, LARGE_GROUPS)
    h.stop()

    for e in active:
        _, data, _ = h.egress_bytes(e)
        check_bits(np.unpackbits(data.astype(np.uint8)), e1s[e], f"looped E1 {e}", 4 * 1024)

    for g, name in LARGE_GROUPS.items():
        sink = group_sink(h, g, sources[g], times[name], from_cycle=start + 2 * 63 * N)
        mapping = MAPPINGS[name]
        result = check_sink(sink, f"looped {name} group {g}", (frames - 20) * mapping.fixed_bits,
                            search=(frames + 40) * mapping.capacity[1])
        dut._log.info(f"looped {name} group {g} in slot {g // 3}: {result[2]} bits in order, "
                      f"{len(sink.records)} bytes")

    for word, expected, name in status:
        check_vc3_status(word, expected, name)

    # a clean loop counts no B3 error and receives no REI on either lane
    for (lane, t), value in after.items():
        assert value == before[(lane, t)], (f"lane {'AB'[lane]} TUG-3 {t}: B3 and REI counts 0x{before[(lane, t)]:08x} "
                                            f"after the commit, 0x{value:08x} at the end")
