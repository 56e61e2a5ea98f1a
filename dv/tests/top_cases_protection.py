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
from model import BitShifter, E1Source, StmBuilder, StmParser, match_stream, tpos_triple  # noqa: E402
from model.protection import (B2Monitor, b2_error_masks, b2_excessive_declared, lof_declared_span,  # noqa: E402
                              handover_figures, los_declared, ms_ais_declared, msp_hit_faults, ripple_instant,
                              timer_span)
from model.sdh import SS_TU12, Geometry, pointer_word  # noqa: E402
from top_cases import active_e1s, add_address, bring_up, e1_sources, tx_frame_start  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes
UI = 16
SNCP_FORCE_B = 2
SNCP_FORCE_A = 3
MSP_FORCE_PROTECTION = 2
MSP_FORCE_WORKING = 3
GLOBAL_MSP_EAST = 1 << 0
LO_TU_LOP = 1 << 6
SNCP_ON_B = 1 << 8
DATA_FRAME_BITS = (0, 256, 512, 768)
B2_EXC_THRESHOLD = 16
AIS_FRAMES = 16
HANDOVER_SETTLE = 200
HANDOVER_SETTLE_AFTER = 64
LOS_FRAMES = 2
POLL_SLACK = 400
LO_TU_AIS = 1 << 7
SNCP_WTR_RUN = 1 << 9
SNCP_SF_A = 1 << 12
SNCP_REVERTIVE = 1 << 8
SNCP_CMD_FIELDS = 0xF387


# line setup

async def two_lines(dut, seed, rx_w_ppm=7.0, rx_e_ppm=-7.0, east_au4=519, tu_west=None, tu_east=None,
                    east_phase=0, rx_e_phase_fs=0, **clocks):
    """Both lines carry the same E1s, with their own AU-4 and TU-12 pointers."""
    h, apb, host = await bring_up(dut, rx_w_ppm=rx_w_ppm, rx_e_ppm=rx_e_ppm, rx_e_phase_fs=rx_e_phase_fs, **clocks)
    active = active_e1s()
    west = e1_sources(seed, active)
    east = e1_sources(seed, active)
    tu_west = tu_west or {e: (13 * e) % 140 for e in active}
    tu_east = tu_east or tu_west
    builder_w = StmBuilder(N, west, tu_pointers=tu_west, j0_text="CPD WEST")
    builder_e = StmBuilder(N, east, pointers=[east_au4] * N, tu_pointers=tu_east, j0_text="CPD EAST",
                           phase=east_phase)
    h.play_line("w", builder_w, BitShifter(3))
    h.play_line("e", builder_e, BitShifter(6))
    return h, apb, host, active, west, builder_w, builder_e


async def msp_on_copy_a(apb, host, revertive=False, through=False, copy_b=regs.XC_UNEQ):
    """Copy A follows the MSP selector; copy B is taken away so that SNCP cannot hide an MSP fault."""
    await apb.write(regs.MSP, 1 | (int(revertive) << 2))
    for slot in range(N):
        await host.set_xc("a", slot, regs.XC_MSP, slot)
        await host.set_xc("b", slot, copy_b, slot)
        if through:
            await host.set_xc("tx", slot, regs.XC_MSP, slot)
    await host.commit()


def switch_instant(dut, seen):
    """Cycle at which the MSP selector moved, as the harness recorded it, no later than the host saw it."""
    at = int(dut.msp_switch_cycle.value)
    assert 0 <= seen - at <= FC, f"MSP switch recorded at cycle {at}, seen by the host at {seen}"
    return at


async def wait_until(h, condition, limit, what):
    start = h.cycle()
    while not await condition():
        assert h.cycle() - start < limit, f"{what} not seen within {limit / FC:.1f} frames"
    return h.cycle()


async def frame_phase(h, origin, phase):
    """Wait for the given fraction of the next transmit frame."""
    target = origin + ((h.cycle() - origin) // FC + 1) * FC + int(phase * FC)
    await h.cycles(target - h.cycle())


# model-side disturbances

class NoisyLine:
    """A line builder that turns into random bytes from a chosen frame on."""

    def __init__(self, builder, seed):
        self.builder = builder
        self.rng = np.random.default_rng(seed)
        self.noise = False

    def __getattr__(self, name):
        return getattr(self.builder, name)

    def next_frame(self):
        if not self.noise:
            return self.builder.next_frame()
        self.builder.number += 1
        return self.rng.integers(0, 256, FC, dtype=np.uint8)


def lose_pointer(placer):
    """Replace V1/V2 of a TU-12 by an invalid pointer until restored, counting the bad words sent.

    Every pointer bit is inverted, so neither the I nor the D majority reads as a lone adjustment and the
    value is out of range.
    """
    original = placer.frame
    placer.bad_words = 0
    placer.stop_bit = None
    placer.broken = True

    def frame(phase):
        out = original(phase)
        if placer.broken and not placer.ais:
            if phase in (0, 1):
                out[0] = pointer_word(placer.pointer, ss=SS_TU12, invert=0x3FF)[phase]
            if phase == 1:
                placer.bad_words += 1
                if placer.bad_words == 8:
                    placer.stop_bit = placer.vc12.e1.cursor
        return out

    placer.frame = frame


def restore_pointer(placer):
    """Valid pointers again, starting with NDF; returns the first source bit mapped after it."""
    placer.broken = False
    placer.script("ndf", placer.pointer)
    return placer.vc12.e1.cursor


def flip_after_bip(source, plan, index):
    """Flip bits of a fixed stuff byte after the parity of the container was taken, once per planned number."""
    original = source.next

    def make():
        number = source.number
        out = original()
        if number in plan:
            out = out.copy()
            out[index] ^= plan.pop(number)
        return out

    source.next = make


# egress and line analysis

def data_segments(data, source, limit=1 << 20):
    """Cut egress bytes into runs found in order in the source.

    Returns the runs as (first byte, end byte, source bit, bits) and the indexes of bytes that are neither
    all-ones nor part of a run. A run is found from an 8-byte probe at any bit offset of the source and ends at
    the first differing bit. The source is packed once at all 8 bit offsets to keep garbage bytes cheap.
    """
    data = np.asarray(data, np.uint8)
    reference = source.bits(0, limit + 8 * data.size + 64)
    packed = [np.packbits(reference[shift:shift + (reference.size - shift) // 8 * 8]) for shift in range(8)]
    blobs = [p.tobytes() for p in packed]
    runs = []
    stray = []
    pos = 0
    while pos < data.size:
        if data[pos] == 0xFF:
            pos += 1
            continue
        if data.size - pos < 8:
            stray += [i for i in range(pos, data.size) if data[i] != 0xFF]
            break
        probe = data[pos:pos + 8].tobytes()
        hit = None
        for shift, blob in enumerate(blobs):
            index = blob.find(probe)
            if index >= 0 and (hit is None or 8 * index + shift < hit[0]):
                hit = (8 * index + shift, shift, index)
        if hit is None:
            stray.append(pos)
            pos += 1
            continue
        at, shift, index = hit
        expected = packed[shift][index:index + data.size - pos]
        got = data[pos:pos + expected.size]
        diff = np.nonzero(got != expected)[0]
        if diff.size == 0:
            runs.append((pos, pos + got.size, at, 8 * got.size))
            pos += max(got.size, 1)
            continue
        k = int(diff[0])
        lead = 8 - (int(got[k]) ^ int(expected[k])).bit_length()
        rest = (1 << (8 - lead)) - 1
        end = pos + k + 1 if lead and int(got[k]) & rest == rest else pos + k
        runs.append((pos, end, at, 8 * k + lead))
        pos = end
    return runs, stray


def resumed_after(cycles, runs, instant):
    """Cycle of the first egress byte of the first run that starts after the instant, or None."""
    later = [r for r in runs if cycles[r[0]] > instant]
    return cycles[later[0][0]] if later else None


def clean_resume(cycles, runs, stray, instant, until):
    """Frames from the instant until the egress is clean for good, and the number of bad points before that.

    Bad points are bytes found nowhere in the source and runs that repeat bits already sent. One backward
    jump alone is the differential delay of the two sources and is allowed. Otherwise the E1 is clean from the
    first run after the last bad point. None when it never is before the end of the window.
    """
    foreign = [cycles[i] for i in stray if instant < cycles[i] < until]
    repeats = [cycles[b[0]] for a, b in zip(runs, runs[1:])
               if instant < cycles[b[0]] < until and b[2] < a[2] + a[3]]
    if not foreign and len(repeats) == 1:
        return (repeats[0] - instant) / FC, 0
    bad = foreign + repeats
    last = max(bad, default=instant)
    later = [r for r in runs if last < cycles[r[0]] < until]
    if later:
        return (cycles[later[0][0]] - instant) / FC, len(bad)
    if not bad and any(cycles[r[0]] <= instant < cycles[r[1] - 1] for r in runs):
        return 0.0, 0
    return None, len(bad)


def frame_starts(h, parser):
    base = h.tx_frames[0]["base"] + parser.alignment
    return base + FC * np.arange(len(parser.records))


def container_frames(h, parser, pos):
    """Start cycle of the transmit frame in which each VC-12 of a position was completed."""
    starts = frame_starts(h, parser)
    return [starts[f] if f < len(starts) else None for f in parser.tu[pos].frames]


def neighbours_of(e, sources):
    return [n for n in sources if n != e and abs(n - e) <= 3]


def stray_owner(data, stray, sources, e):
    """Name a neighbour E1 whose bits show up in 8 or more consecutive stray bytes, if any."""
    groups = []
    for i in stray:
        if groups and i == groups[-1][-1] + 1:
            groups[-1].append(i)
        else:
            groups.append([i])
    for group in (g for g in groups if len(g) >= 8):
        probe = np.unpackbits(np.asarray(data, np.uint8)[group])
        for other in neighbours_of(e, sources):
            result = match_stream(probe, sources[other], 1 << 20)
            if result is not None and result[1] >= 0 and result[2] >= 64:
                return other
    return None


def rei_lag(sent, expected, span=range(0, 8)):
    """Lag (in containers or frames) that lines the expected errors up with the REI sent, fewest mismatches."""
    best = None
    for lag in span:
        misses = sum(1 for i, v in sent.items() if v != (expected.get(i - lag) or 0))
        hits = sum(1 for i, v in sent.items() if v and v == expected.get(i - lag))
        if best is None or (misses, -hits) < best[1]:
            best = (lag, (misses, -hits))
    return best[0]


def v5_rei_check(tu, before, after, cut):
    """V5 REI of one add position against the BIP-2 errors of the copy selected before and after a switch.

    Away from the switch every REI must match the model's errored blocks after one lag per side. In the five
    multiframes around it an REI must still be an errored block of one side, so a false REI shows up.
    Returns the mismatches and the number of REI sent.
    """
    rei = {i: v["rei"] for i, v in enumerate(tu.v5)}
    bad = []
    explain = []
    for model, lo, hi in ((before, 1, cut - 2), (after, cut + 3, len(tu.v5))):
        expected = {i: int(bool(b)) for i, b in enumerate(model.bip_errors) if b is not None}
        window = {i: v for i, v in rei.items() if lo <= i < hi}
        lag = rei_lag(window, expected, range(-40, 40))
        bad += [(i, window[i], expected.get(i - lag, 0)) for i in window if window[i] != expected.get(i - lag, 0)]
        explain.append((expected, lag))
    for i in range(cut - 2, cut + 3):
        if rei.get(i, 0) and not any(expected.get(i - lag) for expected, lag in explain):
            bad.append((i, 1, "neither copy"))
    if bad:
        sent = [i for i, v in rei.items() if v]
        shifted = [sorted(i + lag for i, v in expected.items() if v) for expected, lag in explain]
        bad.append(("switch at", cut, "sent at", sent, "model", shifted, "lags", [lag for _, lag in explain]))
    return bad, sum(rei.values())


# test cases

@cocotb.test()
async def msp_mid_multiframe(dut):
    """Forced MSP switches in the middle of a TU-12 multiframe, lines with other pointers and H4 phases."""
    await msp_mid_multiframe_case(dut, east_phase=2)


@cocotb.test()
async def msp_mid_multiframe_h4_1(dut):
    """The same with the east H4 phase one frame off and another east AU-4 pointer."""
    await msp_mid_multiframe_case(dut, east_phase=1, east_au4=510)


@cocotb.test()
async def msp_mid_multiframe_h4_3(dut):
    """The same with the east H4 phase three frames off and another east AU-4 pointer."""
    await msp_mid_multiframe_case(dut, east_phase=3, east_au4=600)


@cocotb.test()
async def msp_mid_multiframe_in_phase(dut):
    """The same forced MSP switches between lines whose TU multiframes are in phase."""
    await msp_mid_multiframe_case(dut, east_phase=0)


async def msp_mid_multiframe_case(dut, east_phase, east_au4=519):
    active = active_e1s()
    tu_east = {e: (13 * e + 7) % 140 for e in active}
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 201, tu_east=tu_east,
                                                                       east_phase=east_phase, east_au4=east_au4,
                                                                       rx_e_phase_fs=5000000 // N)
    await msp_on_copy_a(apb, host, through=True)
    h.start_capture()
    await h.run_frames(60)
    switches = []
    for command, phase, east in ((MSP_FORCE_PROTECTION, 2, True), (MSP_FORCE_WORKING, 1, False)):
        while builder_w.number % 4 != phase:
            await h.run_frames(1)
        await h.cycles(FC // 3)
        await apb.write(regs.MSP, 1 | (command << 4))
        await host.commit()

        async def moved():
            return bool((await apb.read(regs.GLOBAL_STS)) & GLOBAL_MSP_EAST) == east

        switches.append(switch_instant(dut, await wait_until(h, moved, 3 * FC, "MSP switch")))
        await h.run_frames(36)
    end = h.cycle()
    h.stop()
    dut._log.info(f"MSP switches at cycles {switches}, west multiframe phase 2 and 1, east H4 phase offset "
                  f"{east_phase}")

    tx = h.parse_tx("w", positions=active[:8])
    starts = frame_starts(h, tx)
    values = []
    ndf_frames = []
    trail = [(int(starts[i]), r["pointers"][0]["event"], r["pointers"][0]["value"], r["pointers"][0]["h1"])
             for i, r in enumerate(tx.records)]
    for index, rec in enumerate(tx.records[20:], start=20):
        ptr = rec["pointers"][0]
        assert ptr["state"] == "NORM", f"tx_w frame {index}: slot 0 pointer {ptr}"
        assert ptr["event"] in (None, "ndf", "inc", "dec"), f"tx_w frame {index}: pointer event {ptr['event']}"
        if ptr["event"] == "ndf":
            ndf_frames.append(starts[index])
        values.append(ptr["value"])
    for instant in switches:
        near = [c for c in ndf_frames if -FC < c - instant <= 2 * FC]
        seen = [t for t in trail if -FC < t[0] - instant <= 4 * FC]
        assert near, f"no NDF on tx_w H1/H2 within 2 frames of the switch at cycle {instant}: {seen}"
    assert len(ndf_frames) == len(switches), f"NDF at cycles {ndf_frames}, switches at {switches}"
    dut._log.info(f"tx_w slot 0 through pointer values seen {sorted(set(values))}, NDF at cycles {ndf_frames}")

    resumes = [[] for _ in switches]
    faults = []
    skews = []
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        runs, stray = data_segments(data, west[e])
        shown = [(int(cycles[r[0]]), r[2], r[3]) for r in runs]
        owner = stray_owner(data, stray, west, e)
        jumps = [(int(cycles[second[0]]), second[2] - first[2] - first[3]) for first, second in zip(runs, runs[1:])]
        back = [(at, size) for at, size in jumps if size < 0]
        skews += [size for at, size in jumps if any(0 <= at - s <= 20 * FC for s in switches)]
        hits = [msp_hit_faults(cycles, data, runs, stray, instant, FC, N, until=until)
                for instant, until in zip(switches, switches[1:] + [end])]
        if owner is not None:
            faults.append(f"E1 {e} carries bits of E1 {owner}")
        elif len(stray) > 2 * len(switches):
            faults.append(f"E1 {e}: {len(stray)} bytes found nowhere in its source")
        elif back:
            faults.append(f"E1 {e}: repeats source bits, runs (cycle, source bit, bits) {shown}")
        elif any(hit for _, hit in hits):
            first = next((instant, hit) for instant, (_, hit) in zip(switches, hits) if hit)
            faults.append(f"E1 {e}: against the hit rule of the switch at cycle {first[0]}: {first[1]}, runs "
                          f"(cycle, source bit, bits) {shown}")
        elif len(runs) - 1 > len(switches):
            faults.append(f"E1 {e}: {len(runs)} runs for {len(switches)} switches {shown}")
        elif runs[-1][3] < 30 * 256:
            faults.append(f"E1 {e}: last run holds {runs[-1][3]} bits {shown}")
        else:
            for delays, (delay, _) in zip(resumes, hits):
                delays.append((delay, e))
            dropped = [int(cycles[r[1] - 1]) for r in runs[:-1]
                       if not any(-FC <= cycles[r[1] - 1] - instant <= 8 * FC for instant in switches)]
            if dropped:
                faults.append(f"E1 {e}: data stopped away from a switch at cycles {dropped}, runs {shown}")
    # The through TU-12 pointers change without NDF at a switch, so a downstream interpreter takes three new
    # pointers to follow, or reads the jump as an adjustment. Only bits of another E1 and a broken tail count.
    hit = []
    for e in active[:8]:
        data = np.packbits(tx.e1_bits(e))
        runs, stray = data_segments(data, west[e])
        owner = stray_owner(data, stray, west, e)
        if owner is not None:
            faults.append(f"through E1 {e} on tx_w carries bits of E1 {owner}")
        if runs[-1][3] < 10 * 256:
            faults.append(f"through E1 {e} on tx_w: runs {[(r[0], r[2], r[3]) for r in runs]}")
        hit.append(len(stray))
    dut._log.info(f"through E1s on tx_w: at most {max(hit)} bytes per E1 misplaced while a downstream TU-12 "
                  f"interpreter follows the new pointers")
    for fault in faults[:6] + faults[-2:]:
        dut._log.info(fault)
    worst = [max(delays, default=(None, None)) for delays in resumes]
    for (delay, e), name in zip(worst, ("switch to east", "switch back to west")):
        if delay is not None:
            dut._log.info(f"{name}: every clean E1 resumed within {delay:.2f} frames (slowest E1 {e})")
    if skews:
        dut._log.info(f"source bits skipped (+) or repeated (-) at the switches: {min(skews)} to {max(skews)}")
    dut._log.info(f"egress: {len(active)} E1s and 8 through E1s checked bit-exact, {len(faults)} faults, "
                  f"east H4 phase offset {east_phase}, east AU-4 pointer {east_au4}")
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
    for delay, e in worst:
        assert delay is not None and delay <= 8.0, f"E1 {e} resumed {delay:.2f} frames after a switch"


@cocotb.test()
async def msp_on_lof(dut):
    """West turns to noise: AU-LOP first, LOF after 24 frames of OOF, MSP moves and the E1s resume."""
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 211)
    noisy = NoisyLine(builder_w, 5)
    h.play_line("w", noisy, BitShifter(3))
    await apb.write(regs.RXSOH_B2, 0)
    await msp_on_copy_a(apb, host)
    h.start_capture(keep_lines=False)
    await h.run_frames(60)
    noisy.noise = True
    start = h.cycle()
    lop = lof = moved = None
    while moved is None:
        if lop is None and (await apb.read(regs.ho_sts(0, 0))) & (regs.HO_AU_LOP | regs.HO_AU_AIS):
            lop = h.cycle()
        if lof is None and (await apb.read(regs.line_sts(0))) & regs.LINE_LOF:
            lof = h.cycle()
        if (await apb.read(regs.GLOBAL_STS)) & GLOBAL_MSP_EAST:
            moved = h.cycle()
        assert h.cycle() - start < 40 * FC, "MSP did not move within 40 frames of the noise"
    switched = switch_instant(dut, moved)
    await h.run_frames(24)
    h.stop()
    status = await apb.read(regs.line_sts(0))
    dut._log.info(f"noise from cycle {start}: AU path down after {(lop - start) / FC:.2f} frames, LOF after "
                  f"{(lof - start) / FC:.2f} frames, MSP moved {(moved - lof) / FC:.2f} frames after LOF "
                  f"(west status now 0x{status:x})")
    assert lop is not None and lof is not None, "no AU-LOP or no LOF before the switch"
    assert moved - lof <= FC + 64, f"MSP moved {(moved - lof) / FC:.2f} frames after LOF"
    worst = 0.0
    faults = []
    garbage = []
    garbage_after = []
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        runs, stray = data_segments(data, west[e])
        early = [i for i in stray if cycles[i] <= moved]
        late = [i for i in stray if cycles[i] > moved]
        if early:
            garbage.append((len(early), (cycles[early[-1]] - start) / FC))
        repeats = [cycles[second[0]] for first, second in zip(runs, runs[1:])
                   if cycles[second[0]] > moved and second[2] < first[2] + first[3]]
        last_bad = max([cycles[i] for i in late] + repeats, default=moved)
        back = resumed_after(cycles, runs, last_bad)
        after = [r for r in runs if back is not None and cycles[r[0]] >= back]
        shown = [(int(cycles[r[0]]), r[2], r[3]) for r in after]
        if late or repeats:
            garbage_after.append((len(late), len(repeats), (last_bad - moved) / FC))
        _, hit = msp_hit_faults(cycles, data, runs, stray, switched, FC, N, origin=lof)
        if hit:
            faults.append(f"E1 {e}: against the hit rule of the switch: {hit}")
        elif back is None:
            faults.append(f"E1 {e}: no data after the switch")
        elif len(after) != 1:
            faults.append(f"E1 {e}: runs after the switch (cycle, source bit, bits) {shown}")
        else:
            worst = max(worst, (back - moved) / FC)
    if garbage:
        dut._log.info(f"{len(garbage)} E1s sent bytes found nowhere in their source before the switch, up to "
                      f"{max(g[0] for g in garbage)} bytes each, the last {max(g[1] for g in garbage):.2f} frames "
                      f"after the noise began")
    if garbage_after:
        dut._log.info(f"{len(garbage_after)} E1s sent foreign or repeated bytes after the switch: up to "
                      f"{max(g[0] for g in garbage_after)} foreign bytes and {max(g[1] for g in garbage_after)} "
                      f"repeated runs each, the last {max(g[2] for g in garbage_after):.2f} frames after the switch")
    for fault in faults[:6]:
        dut._log.info(fault)
    dut._log.info(f"{len(active) - len(faults)} E1s resumed, at most {worst:.2f} frames after the switch, error-free "
                  f"from then on")
    assert not faults, f"{len(faults)} E1s faulty, first: {faults[0]}"
    assert worst <= 8.0, f"E1s resumed {worst:.2f} frames after the switch"


async def b3_rei_case(dut, h, apb, host, builder_w, builder_e):
    """Plan B3 errors on both lines around one forced MSP switch; returns the switch cycle and the plans."""
    base_w = builder_w.vc4s[0].number + 1
    base_e = builder_e.vc4s[0].number + 1
    plan_w = {base_w: 0x01, base_w + 3: 0x03, base_w + 6: 0x07}
    plan_e = {base_e + 1: 0x0F, base_e + 4: 0x1F}
    flip_after_bip(builder_w.vc4s[0], plan_w, 1)
    flip_after_bip(builder_e.vc4s[0], plan_e, 1)
    await h.run_frames(14)
    await apb.write(regs.MSP, 1 | (MSP_FORCE_PROTECTION << 4))
    await host.commit()

    async def moved():
        return bool((await apb.read(regs.GLOBAL_STS)) & GLOBAL_MSP_EAST)

    switch = await wait_until(h, moved, 3 * FC, "MSP switch")
    later_w = builder_w.vc4s[0].number + 8
    later_e = builder_e.vc4s[0].number + 8
    plan_w[later_w + 2] = 0x03
    plan_e.update({later_e: 0x3F, later_e + 4: 0x7F})
    await h.run_frames(40)
    return switch


@cocotb.test()
async def rei_across_msp(dut):
    """G1 and V5 REI frame for frame with the model across a forced MSP switch, errors on both lines."""
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 221)
    await msp_on_copy_a(apb, host)
    probes = active[2:8]
    plans = {}
    offsets = {"w": (4, 6, 8, 9, 19, 22), "e": (4, 6, 8, 18, 20, 23)}
    for line, builder in (("w", builder_w), ("e", builder_e)):
        for i, e in enumerate(probes):
            vc12 = builder.vc12s[e]
            plans[line, e] = {vc12.number + k + i % 2: 0x80 for k in offsets[line]}
            flip_after_bip(vc12, plans[line, e], 1)
    h.start_capture(keep_egress=False)
    await h.run_frames(40)
    switch = await b3_rei_case(dut, h, apb, host, builder_w, builder_e)
    h.stop()

    models = {}
    for line in ("w", "e"):
        models[line] = StmParser(N, positions=probes)
        for frame in h.sent[line]:
            models[line].frame(frame)
    tx = h.parse_tx("w", positions=probes)
    starts = frame_starts(h, tx)
    sent = {}
    for g1, frame in zip(tx.g1[0], tx.vc4_frames[0]):
        sent[frame] = g1 >> 4
    switch_frame = int(np.searchsorted(starts, switch))
    report = []
    lags = {}
    models_g1 = {}
    for line, lo, hi in (("w", 0, switch_frame - 2), ("e", switch_frame + 2, len(starts))):
        model = models[line]
        expected = {}
        for count, frame in zip(model.b3_errors[0], model.vc4_frames[0]):
            expected[frame] = count or 0
        lag = rei_lag({f: v for f, v in sent.items() if lo <= f < hi}, expected, range(-40, 40))
        lags[line] = lag
        models_g1[line] = expected
        bad = []
        for frame in range(lo, hi):
            if frame not in sent:
                continue
            want = expected.get(frame - lag, 0)
            if sent[frame] != want:
                bad.append((frame, sent[frame], want))
        errored = [(f + lag, v) for f, v in expected.items() if v and lo <= f + lag < hi]
        report.append(f"{line}: lag {lag}, errored frames {errored}")
        assert not bad, f"G1 REI on tx_w from line {line} (tx frame, sent, model): {bad}"
    around = [(f, sent.get(f, 0)) for f in range(switch_frame - 2, switch_frame + 2)]
    unexplained = [(f, v) for f, v in around
                   if v and v not in (models_g1["w"].get(f - lags["w"]), models_g1["e"].get(f - lags["e"]))]
    assert not unexplained, f"G1 REI around the switch not in either line's errors: {unexplained}"
    dut._log.info(f"G1 REI around the switch (tx frame, REI): {around}")
    dut._log.info("G1 REI frame for frame with the model: " + "; ".join(report))

    total = 0
    for e in probes:
        cut = int(np.searchsorted(tx.tu[e].frames, switch_frame))
        bad, sent_count = v5_rei_check(tx.tu[e], models["w"].tu[e], models["e"].tu[e], cut)
        assert not bad, f"V5 REI of E1 {e} (container, sent, model): {bad}"
        total += sent_count
    dut._log.info(f"V5 REI of {len(probes)} E1s matches the model on both sides of the switch, {total} REI sent")


@cocotb.test()
async def rei_across_sncp(dut):
    """V5 REI frame for frame with the model across forced SNCP switches, errors on both copies."""
    active = active_e1s()
    tu_east = {e: (13 * e + 5) % 140 for e in active}
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 231, tu_east=tu_east)
    probes = active[10:16]
    plans = {}
    offsets = {"w": (4, 6, 9, 11, 20, 24), "e": (5, 7, 10, 19, 21, 25, 27)}
    for line, builder in (("w", builder_w), ("e", builder_e)):
        for i, e in enumerate(probes):
            vc12 = builder.vc12s[e]
            plans[line, e] = {vc12.number + k + i % 2: 0xC0 if k % 2 else 0x80 for k in offsets[line]}
            flip_after_bip(vc12, plans[line, e], 1)
    h.start_capture(keep_egress=False)
    await h.run_frames(60)
    for e in probes:
        assert await host.table_write(regs.TBL_SNCP_CMD, e, SNCP_FORCE_B), f"forced switch of E1 {e} refused"
    switched = {}
    while len(switched) < len(probes):
        for e in probes:
            if e not in switched and (await host.table_read(regs.TBL_SNCP_CMD, e)) & SNCP_ON_B:
                switched[e] = h.cycle()
        assert h.cycle() - min(switched.values(), default=h.cycle()) < 2 * FC
    await h.run_frames(60)
    h.stop()

    models = {}
    for line in ("w", "e"):
        models[line] = StmParser(N, positions=probes)
        for frame in h.sent[line]:
            models[line].frame(frame)
    tx = h.parse_tx("w", positions=probes)
    starts = frame_starts(h, tx)
    total = 0
    for e in probes:
        switch_frame = int(np.searchsorted(starts, switched[e]))
        cut = int(np.searchsorted(tx.tu[e].frames, switch_frame))
        bad, sent_count = v5_rei_check(tx.tu[e], models["w"].tu[e], models["e"].tu[e], cut)
        assert not bad, f"V5 REI of E1 {e} (container, sent, model): {bad}"
        total += sent_count
    dut._log.info(f"V5 REI of {len(probes)} E1s matches the model before and after the SNCP switch, "
                  f"{total} REI sent in all")


@cocotb.test()
async def stale_after_double_lop(dut):
    """Both copies lose their TU-12 pointers, B recovers first: no pre-defect bit leaves afterwards."""
    active = active_e1s()
    tu_east = {e: (13 * e + 9) % 140 for e in active}
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 241, tu_east=tu_east)
    probes = active[20:26]
    h.start_capture(keep_lines=False)
    await h.run_frames(50)
    while builder_w.number % 4:
        await h.run_frames(1)
    for e in probes:
        lose_pointer(builder_w.tu12s[e])
        lose_pointer(builder_e.tu12s[e])

    async def both_lost():
        a = await host.table_read(regs.TBL_LO_STS_A, 2 * probes[0])
        b = await host.table_read(regs.TBL_LO_STS_B, 2 * probes[0])
        return a & LO_TU_LOP and b & LO_TU_LOP

    lost = await wait_until(h, both_lost, 48 * FC, "TU-LOP on both copies")
    await h.run_frames(12)
    fresh = {e: restore_pointer(builder_e.tu12s[e]) for e in probes}
    recovered = h.cycle()
    await h.run_frames(16)
    for e in probes:
        restore_pointer(builder_w.tu12s[e])
    await h.run_frames(24)
    h.stop()
    stop = {e: max(builder_w.tu12s[e].stop_bit, builder_e.tu12s[e].stop_bit) for e in probes}
    dut._log.info(f"TU-LOP on both copies seen at cycle {lost}, copy B valid again at {recovered}")
    for e in probes:
        cycles, data, _ = h.egress_bytes(e)
        runs, stray = data_segments(data, west[e])
        assert not stray, f"egress E1 {e}: bytes {stray[:8]} are neither all-ones nor in order"
        assert len(runs) == 2, f"egress E1 {e}: runs {[(r[0], r[2], r[3]) for r in runs]}"
        before, after = runs
        assert before[2] + before[3] <= stop[e] + 8, f"egress E1 {e}: first run ends at bit {before[2] + before[3]}"
        assert after[2] >= stop[e], (
            f"egress E1 {e}: resumed at source bit {after[2]}, written before the defect (last written {stop[e]})")
        dark = data[before[1]:after[0]]
        assert np.all(dark[1:] == 0xFF), f"egress E1 {e}: gap carries {sorted(set(dark.tolist()))}"
        dut._log.info(f"egress E1 {e}: data up to source bit {before[2] + before[3]}, all-ones, resumed at bit "
                      f"{after[2]} (copy B refilled from bit {fresh[e]}) {(cycles[after[0]] - recovered) / FC:.2f} "
                      f"frames after copy B recovered")


def handover_cases():
    """One E1 per condition: pointer class, E1 offset, direction and which copy is at the peak of its ripple.

    Copy A of E1 i is position i and copy B position 32 + i, both on the west line with the same E1.
    """
    cases = []
    for i in range(24):
        adjacent = i % 2 == 0
        base = 10 + 5 * (i % 4) if adjacent else 33
        pointer_a = base + 35 * (i // 4 % 3)
        pointer_b = pointer_a + (3 if adjacent else 2)
        cases.append({"e": i, "partner": 32 + i, "pointer_a": pointer_a, "pointer_b": pointer_b,
                      "adjacent": adjacent, "ppm": (-50.0, 0.0, 50.0)[i // 2 % 3], "to_b": i // 6 % 2 == 0,
                      "old_peak": i // 12 == 0})
    return cases


@cocotb.test()
async def sncp_handover_phase(dut):
    """SNCP hand-overs timed to the fill ripple of both copies: phase step, total movement and settled jitter."""
    h, apb, host = await bring_up(dut)
    cases = handover_cases()
    sources = {}
    pointers = {}
    for case in cases:
        for position, pointer in ((case["e"], case["pointer_a"]), (case["partner"], case["pointer_b"])):
            sources[position] = E1Source(351 * 10007 + case["e"], case["ppm"])
            pointers[position] = pointer
    builder = StmBuilder(N, sources, tu_pointers=pointers)
    h.play_line("w", builder, BitShifter(3))
    for slot in range(N):
        for kind in ("tx", "a", "b"):
            await host.set_xc(kind, slot, regs.XC_WEST, slot)
    for case in cases:
        assert await host.table_write(regs.TBL_VC12_XC, 4 * case["e"] + 2, add_address(case["partner"]))
    await host.commit()
    for case in cases:
        if not case["to_b"]:
            assert await host.table_write(regs.TBL_SNCP_CMD, case["e"], SNCP_FORCE_B)
    h.start_capture()
    await h.run_frames(HANDOVER_SETTLE)

    tx = h.parse_tx("w", tu12=False)
    recent = {r["pointers"][0]["value"] for r in tx.records[-8:]}
    assert len(recent) == 1 and None not in recent, f"through AU-4 pointer not steady: {recent}"
    au_pointer = recent.pop()
    origin = int(frame_starts(h, tx)[0])
    write_time = 16
    for case in cases:
        copy_a = (case["e"], case["pointer_a"])
        copy_b = (case["partner"], case["pointer_b"])
        old, new = (copy_a, copy_b) if case["to_b"] else (copy_b, copy_a)
        phase, difference, span = ripple_instant(GEO, old, new, au_pointer, peak=case["old_peak"])
        # the command lands at the first evaluation after the write, up to one visit period later, so the
        # write ends half a visit period before the aim
        lead = write_time + 63 * N // 2
        target = origin + phase + ((h.cycle() + 2 * lead - origin - phase) // FC + 1) * FC
        await h.cycles(target - lead - h.cycle())
        issued = h.cycle()
        command = SNCP_FORCE_B if case["to_b"] else SNCP_FORCE_A
        assert await host.table_write(regs.TBL_SNCP_CMD, case["e"], command)
        case["switch"] = h.cycle()
        write_time = max(write_time, case["switch"] - issued)
        case["aim"] = (target, difference, span)
    await h.run_frames((max(c["switch"] for c in cases) - h.cycle()) // FC + HANDOVER_SETTLE_AFTER + 33)
    h.stop()
    dut._log.info(f"through AU-4 pointer {au_pointer}, command writes take up to {write_time} cycles")

    faults = []
    figures = []
    for case in cases:
        e = case["e"]
        cycles, data, stamps = h.egress_bytes(e)
        runs, stray = data_segments(data, sources[e])
        if stray or not runs or len(runs) > 2:
            faults.append(f"E1 {e}: runs {[(int(cycles[r[0]]), r[2], r[3]) for r in runs]}, {len(stray)} stray bytes")
            continue
        begin = runs[0][0]
        cycles = cycles[begin:]
        times = unwrap16(stamps[begin:]).astype(float)
        index = np.arange(times.size)
        slope = 8 * UI / float(sources[e].rate)
        instant = case["switch"]
        quiet = (cycles >= instant - 32 * FC) & (cycles < instant - FC // 2)
        residual = times - slope * index
        residual -= residual[quiet].mean()
        step, move, ptp = handover_figures(cycles, residual, instant, FC, UI, HANDOVER_SETTLE_AFTER)
        baseline = float(np.ptp(residual[quiet])) / UI
        target, difference, span = case["aim"]
        label = (f"E1 {e} {'A to B' if case['to_b'] else 'B to A'}, pointers A {case['pointer_a']} B "
                 f"{case['pointer_b']} ({'data' if case['adjacent'] else 'no data'} next to V), "
                 f"{case['ppm']:+.0f} ppm, old copy at the {'peak' if case['old_peak'] else 'trough'}")
        dut._log.info(f"{label}: write done {case['switch'] - target:+d} cycles from the aim (old minus new "
                      f"{difference} bytes, range {span}), largest step {step:.3f} UI, moved {move:.3f} UI, "
                      f"{ptp:.3f} UI p-p over frames {HANDOVER_SETTLE_AFTER} to {HANDOVER_SETTLE_AFTER + 32} "
                      f"after (before the switch {baseline:.3f} UI over 32 frames)")
        figures.append((step, move, ptp, label))
    for fault in faults:
        dut._log.info(fault)
    if figures:
        dut._log.info(f"hand-over: largest step {max(f[0] for f in figures):.3f} UI, largest movement "
                      f"{max(f[1] for f in figures):.3f} UI, worst settled p-p {max(f[2] for f in figures):.3f} UI")
    assert not faults, f"{len(faults)} E1s broken, first: {faults[0]}"
    bad = [f for f in figures if f[0] > 0.125 or f[1] > 8.0 or f[2] > 0.25]
    assert not bad, f"{len(bad)} of {len(figures)} hand-overs outside the rule, first: {bad[0]}"


def classify_containers(tu, old, new):
    """Label each VC-12 of one position: old or new E1, all-ones, unequipped or mixed.

    A multiframe that the flip cuts is old E1 up to a TU-12 frame boundary and then all-ones (a new E1 waits
    for the next V5) or zeros (unequipped). Its data bits are counted from the V5, so the boundaries are the
    first data bits of TU-12 frames 1 to 3, give or take the S bits that zeroed C bits turn into data.
    """
    labels = []
    for v5, bits in zip(tu.v5, tu.bits):
        if v5["label"] == 0:
            labels.append(("uneq", None))
            continue
        if bits.all():
            labels.append(("ones", None))
            continue
        kind, cut = "mixed", None
        for name, source in (("old", old), ("new", new)):
            if source is None:
                continue
            result = match_stream(bits, source, 1 << 20)
            if result is None or result[1] < 0 or result[0] > 8:
                continue
            error = result[3]
            if error is None:
                kind = name
                break
            ends = [b for b in DATA_FRAME_BITS[1:] if b <= error and bits[b:].all()]
            if ends:
                kind, cut = name + "+ones", ends[0]
                break
            ends = [b for b in DATA_FRAME_BITS[1:] + (769, 770) if b <= error and not bits[b:].any()]
            if ends:
                kind, cut = name + "+zeros", ends[0]
                break
        labels.append((kind, cut))
    return labels


@cocotb.test()
async def table_commit_mapping(dut):
    """VC-12 cross-connect commits in mid-frame: every multiframe from the old or the new mapping only."""
    h, apb, host = await bring_up(dut)
    active = active_e1s()
    sources = e1_sources(261, active)
    h.play_ingress(sources)
    h.start_capture(keep_egress=False)
    await h.run_frames(30)
    a, b, c, d = active[4], active[17], active[40], active[52]
    table = regs.TBL_VC12_XC
    origin = tx_frame_start(h)
    assert await host.table_write(table, 4 * a, add_address(a, False))
    assert await host.table_write(table, 4 * b, add_address(a))
    assert await host.table_write(table, 4 * a, add_address(b))
    assert await host.table_write(table, 4 * d, add_address(d, False))
    await frame_phase(h, origin, (GEO.cols + 3) / FC)
    await apb.write(regs.COMMIT, 1)
    first = h.cycle()
    await h.run_frames(24)
    assert await host.table_write(table, 4 * c, add_address(d))
    await frame_phase(h, origin, 0.61)
    await apb.write(regs.COMMIT, 1)
    second = h.cycle()
    await h.run_frames(24)
    h.stop()
    dut._log.info(f"commits at cycles {first} (transmit row 1) and {second} (0.61 of a frame)")

    tx = h.parse_tx("w", positions=[a, b, c, d])
    expected = {a: (a, b, first, first), b: (b, a, first, first), d: (d, c, first, second),
                c: (c, None, second, None)}
    for pos, (old, new, old_end, new_start) in expected.items():
        tu = tx.tu[pos]
        labels = classify_containers(tu, sources[old], sources[new] if new is not None else None)
        ends = container_frames(h, tx, pos)
        text = " ".join(k for k, _ in labels)
        dut._log.info(f"position {pos} per multiframe: {text}")
        assert "mixed" not in text, f"position {pos}: a multiframe from neither mapping alone: {text}"
        kinds = [k for k, _ in labels]
        last_old = max((i for i, k in enumerate(kinds) if k.startswith("old")), default=-1)
        first_new = min((i for i, k in enumerate(kinds) if k == "new"), default=len(kinds))
        assert last_old < first_new, f"position {pos}: old E1 after the new one ({text})"
        for i, (kind, cut) in enumerate(labels):
            if kind.startswith("old") and ends[i] is not None:
                assert ends[i] - 3 * FC <= old_end + FC, f"position {pos}: old E1 in a multiframe after the flip"
            if kind == "new" and ends[i] is not None:
                assert ends[i] - 3 * FC >= new_start - FC, f"position {pos}: new E1 before its commit"
        if new is not None:
            assert first_new < len(kinds), f"position {pos}: E1 {new} never arrived ({text})"
            assert ends[first_new] - new_start <= 10 * FC, f"position {pos}: E1 {new} arrived late"
            tail = np.concatenate(tu.bits[first_new:])
            result = match_stream(tail, sources[new], 1 << 20)
            assert result is not None and result[1] >= 0 and result[3] is None, f"position {pos}: new E1 not in order"
            assert any(ev[0] == "ndf" for ev in tu.events), f"position {pos}: no NDF in the TU-12 pointer"
        else:
            assert kinds[-1] == "uneq", f"position {pos}: not unequipped after the commit ({text})"
        bips = [x for x in tu.bip_errors[1:] if x]
        assert not bips, f"position {pos}: V5 BIP-2 errors {bips}"


@cocotb.test()
async def writes_during_commit(dut):
    """Writes made between a commit and its bank flip wait for their own commit."""
    h, apb, host = await bring_up(dut)
    active = active_e1s()
    sources = e1_sources(271, active)
    h.play_ingress(sources)
    h.start_capture(keep_egress=False)
    await h.run_frames(30)
    table = regs.TBL_VC12_XC
    early, held = active[5], active[7]
    origin = tx_frame_start(h)
    assert await host.table_write(table, 4 * early, add_address(early, False))
    await frame_phase(h, origin, 0.5)
    await apb.write(regs.COMMIT, 1)
    first = h.cycle()
    accepted = await host.table_write(table, 4 * held, add_address(held, False))
    landed = h.cycle()
    pending = await apb.read(regs.COMMIT)
    assert accepted, f"write to E1 {held} refused"
    owner = await host.table_read(table, 4 * held + 3)
    assert owner == 0, f"shadow inverse entry of position {held} reads 0x{owner:08x} after the held write"
    await h.run_frames(20)
    await frame_phase(h, origin, 0.3)
    await host.commit()
    second = h.cycle()
    await h.run_frames(20)
    h.stop()
    dut._log.info(f"commit at {first}, held write done {landed - first} cycles later (COMMIT 0x{pending:x}), "
                  f"second commit at {second}")

    tx = h.parse_tx("w", positions=[early, held])
    for pos, when in ((early, first), (held, second)):
        tu = tx.tu[pos]
        ends = container_frames(h, tx, pos)
        labels = [v["label"] for v in tu.v5]
        gone = next((i for i, label in enumerate(labels) if label == 0), None)
        assert gone is not None, f"position {pos} never became unequipped ({labels})"
        assert all(label == 0 for label in labels[gone:]), f"position {pos}: labels {labels}"
        assert ends[gone] > when, f"position {pos} unequipped {(when - ends[gone]) / FC:.2f} frames before its commit"
        assert ends[gone] - when <= 10 * FC, f"position {pos} unequipped {(ends[gone] - when) / FC:.2f} frames late"
        kept = [i for i in range(gone) if ends[i] is not None and ends[i] <= when]
        bits = np.concatenate([tu.bits[i] for i in kept])
        result = match_stream(bits, sources[pos], 1 << 20)
        assert result is not None and result[1] >= 0 and result[3] is None, f"E1 {pos} broken before its commit"
        dut._log.info(f"E1 {pos}: {result[2]} bits in order up to its commit, position unequipped in the "
                      f"multiframe completed {(ends[gone] - when) / FC:.2f} frames after the commit")


async def sncp_target(dut, h, apb, host, builder_w, probes):
    for e in probes:
        lose_pointer(builder_w.tu12s[e])

    async def declared():
        return (await host.table_read(regs.TBL_LO_STS_A, 2 * probes[0])) & LO_TU_LOP

    mark = await wait_until(h, declared, 48 * FC, "TU-LOP on copy A")
    start = h.cycle()
    moved = None
    while moved is None:
        if (await host.table_read(regs.TBL_SNCP_CMD, probes[0])) & SNCP_ON_B:
            moved = h.cycle()
        assert h.cycle() - start < 4 * FC, "SNCP selector did not move within 4 frames of TU-LOP"
    return mark, moved


@cocotb.test()
async def protection_targets(dut):
    """SNCP on TU-LOP and MSP on MS-AIS: selector move after the defect is declared, and E1 resume time."""
    active = active_e1s()
    tu_east = {e: (13 * e + 4) % 140 for e in active}
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 281, tu_east=tu_east)
    probes = active[40:46]
    h.start_capture(keep_lines=False)
    await h.run_frames(50)
    lop_seen, sncp_moved = await sncp_target(dut, h, apb, host, builder_w, probes)
    await h.run_frames(12)
    for e in probes:
        restore_pointer(builder_w.tu12s[e])
    restored = h.cycle()
    await h.run_frames(20)
    await msp_on_copy_a(apb, host)
    await h.run_frames(30)
    builder_w.ms_ais = True
    ais_start = h.cycle()

    async def ms_ais():
        return (await apb.read(regs.line_sts(0))) & regs.LINE_MS_AIS

    ais_seen = await wait_until(h, ms_ais, 8 * FC, "MS-AIS on west")

    async def on_east():
        return (await apb.read(regs.GLOBAL_STS)) & GLOBAL_MSP_EAST

    msp_moved = await wait_until(h, on_east, 4 * FC, "MSP switch")
    switched = switch_instant(dut, msp_moved)
    await h.run_frames(24)
    end = h.cycle()
    h.stop()
    resumes = {"sncp": [], "msp": []}
    faults = []
    elsewhere = 0
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        runs, stray = data_segments(data, west[e])
        _, hit = msp_hit_faults(cycles, data, runs, stray, switched, FC, N, origin=ais_seen, until=end)
        if hit:
            faults.append(f"E1 {e}: against the hit rule of the MSP switch: {hit}")
        windows = [("msp", ais_seen, end)]
        if e in probes:
            windows.append(("sncp", lop_seen, restored))
        for name, instant, until in windows:
            delay, bad = clean_resume(cycles, runs, stray, instant, until)
            if delay is None:
                near = [(int(cycles[r[0]] - instant), r[2], r[3]) for r in runs
                        if instant - 4 * FC < cycles[r[0]] < until + 4 * FC]
                odd = [int(cycles[i] - instant) for i in stray if instant < cycles[i] < until]
                faults.append(f"E1 {e}: not clean after the {name} switch, runs (cycles after it, source bit, "
                              f"bits) {near}, stray bytes at {odd}, window ends {until - instant} cycles after it")
            else:
                resumes[name].append((delay, bad, e))
        inside = [i for i in stray if any(instant < cycles[i] < until for _, instant, until in windows)]
        elsewhere += len(stray) - len(inside)
    sncp_resume = max(d for d, _, _ in resumes["sncp"]) if resumes["sncp"] else None
    msp_resume = max(d for d, _, _ in resumes["msp"]) if resumes["msp"] else None
    slowest = sorted(resumes["msp"], reverse=True)[:4]
    dut._log.info(f"slowest E1s after the MSP switch (frames, bad points, E1): {slowest}")
    dut._log.info(f"SNCP: TU-LOP declared, selector moved {(sncp_moved - lop_seen) / FC:.3f} frames later (read "
                  f"through the host), probe E1s clean again at most {sncp_resume} frames after the declaration, "
                  f"{max([b for _, b, _ in resumes['sncp']], default=0)} bad points at most")
    dut._log.info(f"MSP: MS-AIS declared {(ais_seen - ais_start) / FC:.2f} frames after it was queued, selector moved "
                  f"{(msp_moved - ais_seen) / FC:.3f} frames later, E1s clean again at most {msp_resume} frames after "
                  f"the declaration, {max([b for _, b, _ in resumes['msp']], default=0)} bad points at most")
    dut._log.info(f"{elsewhere} stray bytes in all outside the two windows (configuration changes)")
    for fault in faults[:6]:
        dut._log.info(fault)
    assert sncp_moved - lop_seen <= FC + 64, f"SNCP moved {(sncp_moved - lop_seen) / FC:.2f} frames after TU-LOP"
    assert msp_moved - ais_seen <= FC + 64, f"MSP moved {(msp_moved - ais_seen) / FC:.2f} frames after MS-AIS"
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
    assert sncp_resume <= 8.0 and msp_resume <= 8.0, f"resumed after {sncp_resume:.2f} and {msp_resume:.2f} frames"


class TimedLine:
    """A line builder that notes the transmit cycle at which each frame is handed to the harness.

    The harness asks for frame k as frame k - 1 starts to play, so frame k reaches the pins one frame after
    it was asked for.
    """

    def __init__(self, builder, h):
        self.builder = builder
        self.h = h
        self.asked = {}

    def __getattr__(self, name):
        return getattr(self.builder, name)

    def next_frame(self):
        self.asked[self.builder.number] = self.h.cycle()
        return self.builder.next_frame()

    def start(self, frame):
        return self.asked[frame] + FC


async def msp_resume_case(dut, defect):
    """MSP switch on one defect of the working line: selector move and E1 resume from the declaration."""
    active = active_e1s()
    tu_east = {e: (13 * e + 4) % 140 for e in active}
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 301, tu_east=tu_east)
    noisy = NoisyLine(builder_w, 9)
    line = TimedLine(noisy, h)
    h.play_line("w", line, BitShifter(3))
    if defect == "b2_exc":
        await apb.write(regs.RXSOH_B2, B2_EXC_THRESHOLD)
        await apb.write(regs.RXSOH_CTRL, 1)
    elif defect == "lof":
        await apb.write(regs.RXSOH_B2, 0)
    await msp_on_copy_a(apb, host)
    h.start_capture(keep_lines=False)
    await h.run_frames(50)

    first = builder_w.number
    bit = {"los": regs.LINE_LOS, "lof": regs.LINE_LOF, "ms_ais": regs.LINE_MS_AIS, "b2_exc": regs.LINE_B2_EXC}
    if defect == "los":
        builder_w.los = True
        frame, offset = los_declared(GEO, first)
    elif defect == "ms_ais":
        builder_w.ms_ais = True
        frame, offset = ms_ais_declared(GEO, first)
    elif defect == "b2_exc":
        for k in range(first, first + 40):
            builder_w.error_plan[k] = b2_error_masks(GEO)
        frame, offset = b2_excessive_declared(first)
    else:
        noisy.noise = True
        span = lof_declared_span(first)

    async def declared():
        return (await apb.read(regs.line_sts(0))) & bit[defect]

    seen = await wait_until(h, declared, 40 * FC, defect)

    async def on_east():
        return (await apb.read(regs.GLOBAL_STS)) & GLOBAL_MSP_EAST

    moved = await wait_until(h, on_east, 4 * FC, "MSP switch")
    switched = switch_instant(dut, moved)
    await h.run_frames(24)
    end = h.cycle()
    h.stop()

    if defect == "lof":
        lo, hi = line.start(span[0]), line.start(span[1])
        assert lo <= seen <= hi + 64, (f"LOF seen {(seen - line.start(first)) / FC:.2f} frames after the noise, "
                                       f"rule {span[0] - first} to {span[1] - first}")
        # the host poll lags the declaration, so timing starts at the earliest frame the rule allows
        instant = lo
    else:
        instant = line.start(frame) + offset
        assert -64 <= seen - instant <= FC, f"{defect} seen {(seen - instant) / FC:+.2f} frames from its rule"
    dut._log.info(f"{defect}: declared {(instant - line.start(first)) / FC:.2f} frames after the line changed, "
                  f"host saw it {(seen - instant) / FC:+.3f} frames from the rule, MSP moved "
                  f"{(moved - instant) / FC:.3f} frames after the declaration")

    resumes = []
    faults = []
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        runs, stray = data_segments(data, west[e])
        delay, bad = clean_resume(cycles, runs, stray, instant, end)
        _, hit = msp_hit_faults(cycles, data, runs, stray, switched, FC, N, origin=instant, until=end)
        if delay is None or hit:
            near = [(int(cycles[r[0]] - instant), r[2], r[3]) for r in runs if cycles[r[0]] > instant - 4 * FC]
            faults.append(f"E1 {e}: not clean after the switch {hit}, runs (cycles after the declaration, source "
                          f"bit, bits) {near}")
        else:
            resumes.append((delay, bad, e))
    worst = max(resumes, default=(None, 0, None))
    for fault in faults[:6]:
        dut._log.info(fault)
    dut._log.info(f"{defect}: {len(resumes)} E1s clean again, the last {worst[0]:.2f} frames after the declaration "
                  f"(E1 {worst[2]}), {max((b for _, b, _ in resumes), default=0)} bad points at most before that")
    assert moved - instant <= FC + 64, f"MSP moved {(moved - instant) / FC:.2f} frames after {defect}"
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
    assert worst[0] <= 8.0, f"E1 {worst[2]} resumed {worst[0]:.2f} frames after {defect} was declared"


@cocotb.test()
async def msp_resume_los(dut):
    """E1 resume after an MSP switch on LOS, from the declaration."""
    await msp_resume_case(dut, "los")


@cocotb.test()
async def msp_resume_lof(dut):
    """E1 resume after an MSP switch on LOF, from the declaration."""
    await msp_resume_case(dut, "lof")


@cocotb.test()
async def msp_resume_ms_ais(dut):
    """E1 resume after an MSP switch on MS-AIS, from the declaration."""
    await msp_resume_case(dut, "ms_ais")


@cocotb.test()
async def msp_resume_b2_exc(dut):
    """E1 resume after an MSP switch on B2 excessive, from the declaration."""
    await msp_resume_case(dut, "b2_exc")


@cocotb.test()
async def b2_during_ms_ais(dut):
    """An MS-AIS episode with low B2 thresholds: B2 counts, levels and transmit M1 against the model."""
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 311)
    line = TimedLine(builder_w, h)
    h.play_line("w", line, BitShifter(3))
    monitor = B2Monitor(window=1, exc_thr=12, deg_thr=3)
    await apb.write(regs.RXSOH_B2, monitor.exc_thr | (monitor.deg_thr << 16))
    await apb.write(regs.RXSOH_CTRL, monitor.window)
    await host.commit()
    h.start_capture(keep_egress=False)
    await h.run_frames(30)
    counters = host.counters
    before = {name: await host.counter(number) for name, number in (("b1", counters.b1(0)), ("b2", counters.b2(0)))}

    first = builder_w.number
    builder_w.ms_ais = True
    for k in range(first + 5, first + 10):
        builder_w.error_plan[k] = [(GEO.at(2, 1), 0x07)] + b2_error_masks(GEO, 12)
    declared, _ = ms_ais_declared(GEO, first)
    while builder_w.number < first + AIS_FRAMES:
        await h.run_frames(1)
    builder_w.ms_ais = False
    last = builder_w.number
    cleared, _ = ms_ais_declared(GEO, last)
    levels = []
    while builder_w.number < last + 8:
        levels.append((h.cycle(), await apb.read(regs.line_sts(0))))
        await h.cycles(FC // 3)
    await h.run_frames(4)
    after = {name: await host.counter(number) for name, number in (("b1", counters.b1(0)), ("b2", counters.b2(0)))}
    h.stop()

    model = StmParser(N, tu12=False)
    for frame in h.sent["w"]:
        model.frame(frame)
    frames = range(first - 4, last + 8)
    raw = [model.records[f]["b2_errors"] for f in frames]
    touched = [declared <= f <= cleared for f in frames]
    counted = [c for c, _, _, _ in monitor.run(raw, touched)]
    gated = [c for c, f in zip(raw, touched) if f]
    b1 = sum(model.records[f]["b1_errors"] for f in frames)
    dut._log.info(f"B2 per frame from {first - 4} (MS-AIS sent in {first} to {last - 1}, declared in {declared}, "
                  f"cleared in {cleared}): line {raw}, counted by the rule {counted}")
    assert sum(gated) >= monitor.deg_thr * len(gated) // 2, f"the MS-AIS frames carry too few B2 errors {gated}"

    counted_b2 = after["b2"] - before["b2"]
    counted_b1 = after["b1"] - before["b1"]
    dut._log.info(f"counters over the episode: B2 {counted_b2} (model {sum(counted)}, {sum(gated)} taken out), "
                  f"B1 {counted_b1} (model {b1})")
    faults = []
    if counted_b2 != sum(counted):
        faults.append(f"B2 counter moved by {counted_b2}, model {sum(counted)}")
    if counted_b1 != b1:
        faults.append(f"B1 counter moved by {counted_b1}, model {b1}")

    present = [(c, v) for c, v in levels if line.start(declared) + FC <= c < line.start(cleared)]
    b2_levels = regs.LINE_B2_EXC | regs.LINE_B2_DEG
    raised = [(c, hex(v)) for c, v in present if v & b2_levels]
    missing = [(c, hex(v)) for c, v in present if not v & regs.LINE_MS_AIS]
    later = [(c, hex(v)) for c, v in levels if c >= line.start(cleared) + FC and v & b2_levels]
    dut._log.info(f"west status polled {len(present)} times while MS-AIS was present, B2 level raised in "
                  f"{len(raised)} of them {raised[:3]}, and in {len(later)} polls after it")
    if not present or missing:
        faults.append(f"MS-AIS not seen while present: {missing[:4]}")
    if raised:
        faults.append(f"B2 excessive or degraded in {len(raised)} polls while MS-AIS is present")
    if later:
        faults.append(f"B2 excessive or degraded in {len(later)} polls after the MS-AIS episode")

    tx = h.parse_tx("w", tu12=False)
    sent = [r["m1"] for r in tx.records if r["m1"]]
    expected = [c for c in counted if c]
    dut._log.info(f"M1 on tx_w {sent}, model {expected}")
    if sent != expected:
        faults.append(f"M1 on tx_w {sent}, model {expected}")
    assert not faults, "; ".join(faults)


async def poll_bits(h, read, mask, limit, step=FC // 8):
    """Poll a register until a bit of mask changes or the limit passes; returns the trail of changes."""
    trail = []
    last = None
    start = h.cycle()
    while h.cycle() - start < limit:
        value = (await read()) & mask
        if value != last:
            trail.append((h.cycle(), value))
            last = value
        await h.cycles(step)
    return trail


def first_set(trail, bit, after=0):
    return next((c for c, v in trail if c >= after and v & bit), None)


def first_clear(trail, bit, after=0):
    return next((c for c, v in trail if c >= after and not v & bit), None)


async def sncp_timer_setup(dut, seed, holdoff, wtr, revertive):
    active = active_e1s()
    tu_east = {e: (13 * e + 6) % 140 for e in active}
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, seed, tu_east=tu_east)
    await apb.write(regs.SNCP, SNCP_REVERTIVE if revertive else 0)
    await apb.write(regs.SNCP_HOLDOFF, holdoff)
    await apb.write(regs.SNCP_WTR, wtr)
    await host.commit()
    h.start_capture(keep_lines=False, keep_egress=False)
    await h.run_frames(40)
    return h, apb, host, active, builder_w


async def read_selector(host, e, odd):
    """TBL_SNCP_CMD of one E1, read again when reserved bits come back set; such reads are kept in odd."""
    for _ in range(4):
        value = await host.table_read(regs.TBL_SNCP_CMD, e)
        if not value & ~SNCP_CMD_FIELDS:
            return value
        odd.append(value)
    raise AssertionError(f"TBL_SNCP_CMD of E1 {e} keeps reading reserved bits: {[hex(v) for v in odd[-4:]]}")


def set_tu_ais(builder, positions, on):
    for e in positions:
        builder.tu12s[e].ais = on


@cocotb.test()
async def sncp_holdoff(dut):
    """SNCP hold-off that expires on a long TU-AIS of copy A and is cancelled by a short one."""
    holdoff = 16
    h, apb, host, active, builder_w = await sncp_timer_setup(dut, 321, holdoff, 0, revertive=False)
    long_group, short_group = active[10:14], active[40:44]
    odd = []
    set_tu_ais(builder_w, long_group + short_group, True)
    start = h.cycle()

    async def watch():
        a_long = await host.table_read(regs.TBL_LO_STS_A, 2 * long_group[0])
        a_short = await host.table_read(regs.TBL_LO_STS_A, 2 * short_group[0])
        sel_long = await read_selector(host, long_group[0], odd)
        sel_short = await read_selector(host, short_group[0], odd)
        flags = (a_long & LO_TU_AIS, a_short & LO_TU_AIS, sel_long & SNCP_ON_B, sel_short & SNCP_ON_B,
                 sel_short & SNCP_SF_A)
        return sum(1 << i for i, flag in enumerate(flags) if flag)

    task = cocotb.start_soon(poll_bits(h, watch, 0xFFFFFFFF, 46 * FC))
    await h.run_frames(16)
    set_tu_ais(builder_w, short_group, False)
    await h.run_frames(20)
    set_tu_ais(builder_w, long_group, False)
    trail = await task
    h.stop()

    long_on = first_set(trail, 1)
    short_on = first_set(trail, 2)
    short_off = first_clear(trail, 2, short_on or 0)
    moved = first_set(trail, 4)
    short_moved = first_set(trail, 8)
    short_sf = first_set(trail, 16)
    shown = [((c - start) / FC, hex(v)) for c, v in trail]
    dut._log.info(f"hold-off {holdoff} frames, (frames from the first AIS pointer, status): {shown}")
    assert long_on is not None and short_on is not None and short_off is not None, f"TU-AIS not seen: {shown}"
    lo, hi = timer_span(long_on, holdoff, FC, 2 * 63 * N)
    dut._log.info(f"long TU-AIS: seen {(long_on - start) / FC:.2f} frames after it was sent, copy B selected "
                  f"{(moved - long_on) / FC if moved else None} frames after that, rule {(lo - long_on) / FC:.2f} "
                  f"to {(hi - long_on) / FC:.2f}")
    dut._log.info(f"short TU-AIS: present {(short_off - short_on) / FC:.2f} frames, selector moved at "
                  f"{short_moved}, SF after hold-off at {short_sf}")
    assert short_off - short_on <= (holdoff - 2) * FC, "the short TU-AIS lasted too long for the case"
    assert moved is not None and lo - POLL_SLACK <= moved <= hi + POLL_SLACK, (
        f"copy B selected {(moved - long_on) / FC if moved else None} frames after TU-AIS, rule "
        f"{(lo - long_on) / FC:.2f} to {(hi - long_on) / FC:.2f}")
    assert short_moved is None and short_sf is None, "a TU-AIS shorter than the hold-off moved the selector"
    assert not odd, f"TBL_SNCP_CMD reads with reserved bits set: {[hex(v) for v in odd]}"


@cocotb.test()
async def sncp_wtr_interrupted(dut):
    """Revertive SNCP: a new TU-AIS of copy A during wait-to-restore stops it, and it restarts afterwards."""
    wtr = 24
    h, apb, host, active, builder_w = await sncp_timer_setup(dut, 331, 0, wtr, revertive=True)
    group = active[20:24]
    odd = []

    async def watch():
        a = await host.table_read(regs.TBL_LO_STS_A, 2 * group[0])
        sel = await read_selector(host, group[0], odd)
        return (a & LO_TU_AIS) | (sel & (SNCP_ON_B | SNCP_WTR_RUN))

    task = cocotb.start_soon(poll_bits(h, watch, 0xFFFFFFFF, 100 * FC))
    set_tu_ais(builder_w, group, True)
    start = h.cycle()
    await h.run_frames(16)
    set_tu_ais(builder_w, group, False)
    await h.run_frames(6)
    set_tu_ais(builder_w, group, True)
    await h.run_frames(16)
    set_tu_ais(builder_w, group, False)
    trail = await task
    h.stop()

    shown = [((c - start) / FC, hex(v)) for c, v in trail]
    dut._log.info(f"wait-to-restore {wtr} frames, (frames from the first AIS pointer, status): {shown}")
    first_on = first_set(trail, LO_TU_AIS)
    first_off = first_clear(trail, LO_TU_AIS, first_on or 0)
    second_on = first_set(trail, LO_TU_AIS, first_off or 0)
    second_off = first_clear(trail, LO_TU_AIS, second_on or 0)
    assert None not in (first_on, first_off, second_on, second_off), f"TU-AIS episodes not seen: {shown}"
    assert second_on - first_off < (wtr - 2) * FC, "the second TU-AIS came too late to interrupt the wait"
    on_b = first_set(trail, SNCP_ON_B)
    back = first_clear(trail, SNCP_ON_B, on_b or 0)
    lo, hi = timer_span(second_off, wtr, FC, 2 * 63 * N)
    dut._log.info(f"copy B selected {(on_b - first_on) / FC if on_b else None} frames after the first TU-AIS, "
                  f"copy A again {(back - second_off) / FC if back else None} frames after the second cleared, "
                  f"rule {(lo - second_off) / FC:.2f} to {(hi - second_off) / FC:.2f}")
    assert on_b is not None and on_b - first_on <= FC, "copy B not selected within a frame of TU-AIS"
    assert back is not None and lo - POLL_SLACK <= back <= hi + POLL_SLACK, "revert outside the wait-to-restore rule"
    assert not odd, f"TBL_SNCP_CMD reads with reserved bits set: {[hex(v) for v in odd]}"


@cocotb.test()
async def msp_wtr_interrupted(dut):
    """Revertive MSP: a second LOS during wait-to-restore stops it, and it restarts when that LOS clears."""
    wtr = 10
    h, apb, host, active, west, builder_w, builder_e = await two_lines(dut, 341)
    line = TimedLine(builder_w, h)
    h.play_line("w", line, BitShifter(3))
    await apb.write(regs.RXSOH_B2, 0)
    await apb.write(regs.MSP_WTR, wtr)
    await msp_on_copy_a(apb, host, revertive=True)
    h.start_capture(keep_lines=False, keep_egress=False)
    await h.run_frames(30)

    async def watch():
        status = await apb.read(regs.line_sts(0))
        selection = await apb.read(regs.GLOBAL_STS)
        return (status & regs.LINE_LOS) | ((selection & GLOBAL_MSP_EAST) << 8)

    task = cocotb.start_soon(poll_bits(h, watch, 0xFFFFFFFF, 40 * FC, step=64))
    episodes = []
    for pause in (4, 0):
        first = builder_w.number
        builder_w.los = True
        while builder_w.number < first + LOS_FRAMES:
            await h.run_frames(1)
        builder_w.los = False
        episodes.append((first, builder_w.number))
        await h.run_frames(2 + pause)
    trail = await task
    h.stop()

    start = line.start(episodes[0][0])
    shown = [((c - start) / FC, hex(v)) for c, v in trail]
    dut._log.info(f"wait-to-restore {wtr} frames, (frames from the first LOS, status): {shown}")
    rule = []
    for first, end in episodes:
        frame, offset = los_declared(GEO, first)
        rule.append((line.start(frame) + offset, line.start(end) + 2 * FC))
    seen_on = [first_set(trail, regs.LINE_LOS, on - FC) for on, _ in rule]
    seen_off = [first_clear(trail, regs.LINE_LOS, on) for on, _ in zip(seen_on, rule)]
    dut._log.info("LOS (rule, seen) in frames from the first LOS: " + ", ".join(
        f"on {(r[0] - start) / FC:.2f} {(s - start) / FC if s else None}, off {(r[1] - start) / FC:.2f} "
        f"{(o - start) / FC if o else None}" for r, s, o in zip(rule, seen_on, seen_off)))
    east = GLOBAL_MSP_EAST << 8
    moved = first_set(trail, east)
    back = first_clear(trail, east, moved or 0)
    uninterrupted = rule[0][1] + (wtr + 1) * FC
    lo, hi = rule[1][1] + wtr * FC, rule[1][1] + (wtr + 1) * FC
    dut._log.info(f"protection selected {(moved - rule[0][0]) / FC if moved else None} frames after the first LOS, "
                  f"working again {(back - rule[1][1]) / FC if back else None} frames after the second cleared, "
                  f"rule {wtr} to {wtr + 1}")
    assert moved is not None and moved - rule[0][0] <= FC + POLL_SLACK, "MSP did not move within a frame of LOS"
    assert back is None or back > uninterrupted, "reverted on the wait-to-restore that the second LOS stopped"
    assert back is not None and lo - POLL_SLACK <= back <= hi + POLL_SLACK, "revert outside the wait-to-restore rule"


@cocotb.test()
async def reversed_through(dut):
    """Reversed slot map in the through direction (transmit from west) and on both drop copies."""
    h, apb, host = await bring_up(dut, rx_w_ppm=6.0, rx_e_ppm=-6.0, rx_e_phase_fs=4000000 // N)
    active = active_e1s()
    west = e1_sources(291, active)
    east = e1_sources(291, active)
    builder_w = StmBuilder(N, west, tu_pointers={e: (29 * e) % 140 for e in active})
    builder_e = StmBuilder(N, east, pointers=[520] * N, tu_pointers={e: (29 * e) % 140 for e in active},
                           j0_text="CPD EAST")
    h.play_line("w", builder_w, BitShifter(2))
    h.play_line("e", builder_e, BitShifter(5))
    for slot in range(N):
        await host.set_xc("tx", slot, regs.XC_WEST, N - 1 - slot)
        await host.set_xc("a", slot, regs.XC_WEST, N - 1 - slot)
        await host.set_xc("b", slot, regs.XC_EAST, N - 1 - slot)
    await host.commit()
    h.start_capture()
    frames = 40 if N > 1 else 60
    await h.run_frames(frames)
    h.stop()

    def mirrored(pos):
        slot, k, l, m = tpos_triple(pos)
        return pos + (N - 1 - 2 * slot) * 63

    present = [e for e in active if mirrored(e) in west]
    tx = h.parse_tx("w", positions=[mirrored(e) for e in present])
    for index, rec in enumerate(tx.records[6:], start=6):
        for slot, ptr in enumerate(rec["pointers"]):
            assert ptr["state"] == "NORM", f"tx_w frame {index} slot {slot}: pointer {ptr}"
    delivered = []
    for e in present:
        bits = tx.e1_bits(mirrored(e))
        result = match_stream(bits, west[e], 1 << 20)
        assert result is not None and result[1] >= 0 and result[3] is None, f"through E1 {e} broken on tx_w"
        assert result[2] >= (frames - 30) * 256, f"through E1 {e}: only {result[2]} bits on tx_w"
        delivered.append(result[2])
    egress = []
    for e in present:
        _, data, _ = h.egress_bytes(mirrored(e))
        runs, stray = data_segments(data, west[e])
        assert len(runs) == 1 and not stray, f"egress E1 {mirrored(e)} (west E1 {e}): runs {runs}, stray {stray[:4]}"
        egress.append(runs[0][3])
    dut._log.info(f"reversed map: {len(present)} E1s through tx_w with {min(delivered)} to {max(delivered)} bits "
                  f"in order, dropped with {min(egress)} to {max(egress)} bits in order")
