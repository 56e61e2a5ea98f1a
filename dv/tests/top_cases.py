import os
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))

import regs  # noqa: E402
from apb import Apb  # noqa: E402
from harness import Harness, half_period_fs, unwrap16, window_ptp  # noqa: E402
from model import BitShifter, E1Source, StmBuilder, StmParser, find_bits, match_stream, tpos_triple  # noqa: E402
from model.desync import DropChain  # noqa: E402
from model.sdh import Geometry  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes
UI = 16
SNCP_LOCKOUT = 1
SNCP_ON_B = 1 << 8


def scaled(small, large):
    """Frame count of a step, shorter in the large build where each frame is 16 times the work."""
    return small if N == 1 else large


def spread_ppm(index, count, span=50.0):
    return 0.0 if count < 2 else -span + 2 * span * index / (count - 1)


def active_e1s():
    if N == 1:
        return list(range(63))
    return [slot * 63 + local for slot in range(N) for local in (0, 31, 62)]


def e1_sources(seed, active):
    return {e: E1Source(seed * 10007 + e, spread_ppm(i, len(active))) for i, e in enumerate(active)}


async def bring_up(dut, **clocks):
    h = Harness(dut, N)
    await h.start_clocks(**clocks)
    await h.release_resets()
    apb = Apb(dut)
    host = regs.Host(apb, N)
    ident = await apb.read(regs.ID)
    assert ident == regs.ID_VALUE, f"ID reads 0x{ident:08x}"
    build = await apb.read(regs.BUILD)
    assert build & 0xFF == N and (build >> 16) & 0x3FF == 63 * N, f"BUILD reads 0x{build:08x}"
    await h.learn_ttb()
    return h, apb, host


# checks on parsed transmit lines

def check_tx_line(parser, port, skip=2, rdi=True, j0=None):
    n = N
    records = parser.records[skip:]
    assert len(records) > 4, f"tx_{port}: only {len(records)} frames parsed"
    for index, rec in enumerate(records, start=skip):
        where = f"tx_{port} frame {index}"
        assert rec["a1a2_ok"] and rec["y_ok"], f"{where}: framing or fixed pointer-row bytes wrong"
        assert rec["b1_errors"] == 0, f"{where}: B1 differs from the BIP-8 of the previous frame by {rec['b1_errors']} bits"
        assert rec["b2_errors"] == 0, f"{where}: B2 differs by {rec['b2_errors']} bits"
        assert rec["k1"] == 0, f"{where}: K1 0x{rec['k1']:02x}"
        assert rec["k2"] & 0x07 == (0b110 if rdi else 0), f"{where}: K2 0x{rec['k2']:02x}"
        assert rec["s1"] == 0x0F, f"{where}: S1 0x{rec['s1']:02x}"
        soh = rec["soh"]
        assert soh[1, 3 * n] == 0 and soh[1, 6 * n] == 0 and soh[8, 6 * n] == 0, f"{where}: E1/F1/E2 not zero"
        dcc = [soh[2, c * n] for c in (0, 3, 6)] + [soh[r, c * n] for r in (5, 6, 7) for c in (0, 3, 6)]
        assert all(d == 0x7E for d in dcc), f"{where}: idle DCC bytes {dcc}"
        if j0 is not None:
            assert rec["j0"] == j0, f"{where}: J0 0x{rec['j0']:02x}"
        for slot, ptr in enumerate(rec["pointers"]):
            assert ptr["state"] == "NORM" and ptr["value"] == 522, f"{where} slot {slot}: pointer {ptr}"
            assert ptr["event"] in (None, "ndf") or index < skip + 3, f"{where} slot {slot}: event {ptr['event']}"
    for slot in range(n):
        b3 = [e for e in parser.b3_errors[slot][1:] if e is not None]
        assert b3 and not any(b3), f"tx_{port} slot {slot}: B3 errors {b3}"
        assert set(parser.c2[slot]) == {0x02}, f"tx_{port} slot {slot}: C2 {set(parser.c2[slot])}"
        assert parser.h4_errors[slot] == 0, f"tx_{port} slot {slot}: H4 sequence broken"


def check_tu12(parser, port, positions):
    for pos in positions:
        tu = parser.tu[pos]
        kinds = [e[0] for e in tu.events]
        assert "inc" not in kinds and "dec" not in kinds, f"tx_{port} TU-12 {pos}: events {tu.events}"
        bips = [e for e in tu.bip_errors[1:] if e is not None]
        assert bips and not any(bips), f"tx_{port} TU-12 {pos}: V5 BIP-2 errors {bips}"
        labels = {v["label"] for v in tu.v5[1:]}
        assert labels == {0b010}, f"tx_{port} TU-12 {pos}: V5 labels {labels}"


def check_bits(bits, source, name, min_bits, search=1 << 18):
    result = match_stream(bits, source, search)
    assert result is not None, f"{name}: no data beyond all-ones ({len(bits)} bits)"
    begin, at, matched, error = result
    assert at >= 0, f"{name}: received bits from {begin} are not in the source"
    assert error is None, f"{name}: sequence broken after {matched} bits in order (received bit {error})"
    assert matched >= min_bits, f"{name}: only {matched} bits delivered, {min_bits} expected"
    return result


def split_ais(data, run=8):
    """Split egress bytes at runs of at least run all-ones bytes; returns (first, last) index pairs."""
    ones = np.asarray(data) == 0xFF
    segments = []
    start = None
    count = 0
    for i, one in enumerate(ones):
        count = count + 1 if one else 0
        if not one and start is None:
            start = i
        if count == run and start is not None:
            segments.append((start, i - run + 1))
            start = None
    if start is not None:
        segments.append((start, len(ones)))
    return [s for s in segments if s[1] - s[0] >= 16]


def check_segments(data, source, name, min_last_bits, slack=0, skips=0, hit_bytes=0):
    """Every segment between AIS runs is in order, and no segment restarts before the end of the last one.

    A segment may end in all-ones bits short of a whole AIS byte. slack allows the differential delay of the
    two SNCP copies at a switch. skips allows that many forward
    jumps where the input itself lost bits, each followed by at most hit_bytes bytes found nowhere in the
    source. The bytes passed over that way are counted in check_segments.hit.
    """
    previous_end = -1
    found = []
    check_segments.hit = 0
    pieces = list(split_ais(data))
    while pieces:
        first, last = pieces.pop(0)
        bits = np.unpackbits(np.asarray(data[first:last], np.uint8))
        result = match_stream(bits, source, 1 << 20)
        if (result is None or result[1] < 0) and hit_bytes:
            hit_bytes -= 1
            check_segments.hit += 1
            if last - first > 9:
                pieces.insert(0, (first + 1, last))
            continue
        assert result is not None and result[1] >= 0, f"{name}: segment at byte {first} not found in the source"
        begin, at, matched, error = result
        if error is not None and bits[error:].all():
            error = None
        if error is not None:
            assert slack or skips, f"{name}: segment at byte {first} broken after {matched} bits"
            skips -= 1
            cut = first + error // 8 + 1
            assert last - cut >= 16, f"{name}: segment at byte {first} broken after {matched} bits near its end"
            pieces.insert(0, (cut, last))
        assert at > previous_end - slack, (
            f"{name}: segment at byte {first} restarts at source bit {at}, before {previous_end}")
        previous_end = at + matched
        found.append((first, last, at, matched))
    assert found, f"{name}: no data segment"
    assert found[-1][3] >= min_last_bits, f"{name}: last segment holds only {found[-1][3]} bits"
    return found


def phase_figures(cycles, stamps, from_cycle):
    """Peak-to-peak phase over any 32 frames and largest step, in UI, against a straight-line fit."""
    keep = cycles >= from_cycle
    if keep.sum() < 64:
        return None
    times = unwrap16(stamps[keep]).astype(float)
    index = np.arange(times.size)
    slope, offset = np.polyfit(index, times, 1)
    residual = times - (offset + slope * index)
    ptp = window_ptp(cycles[keep], residual, 32 * FC) / UI
    step = float(np.max(np.abs(np.diff(residual)))) / UI
    return ptp, step, slope


async def idle_cycles(h, count):
    """Let about count transmit cycles pass without waking Python on every edge."""
    await Timer(round(count * 2 * half_period_fs(N, 0.0) / 1000), "ps")
    await RisingEdge(h.dut.tx_clk)


def tx_frame_start(h):
    """Cycle of a transmit frame start, from the A1/A2 position in the first captured buffer."""
    record = h.tx_frames[0]
    at = StmParser.find_alignment(record["w"], GEO)
    assert at >= 0, "no framing word on tx_w"
    return record["base"] + at


# test cases

@cocotb.test()
async def add_path(dut):
    """E1s on the ingress bus come out byte-exact on both transmit lines."""
    h, apb, host = await bring_up(dut)
    active = active_e1s()
    sources = e1_sources(11, active)
    h.play_ingress(sources)
    h.start_capture(keep_egress=False)
    frames = 40 if N == 1 else 32
    await h.run_frames(frames)
    h.stop()
    ttb_end = h.ttb.time(h.cycle())
    dut._log.info(f"TTB wrapped {int(ttb_end) // 65536} times during the run")

    parsers = {port: h.parse_tx(port, positions=active) for port in ("w", "e")}
    for port, parser in parsers.items():
        check_tx_line(parser, port, j0=0)
        check_tu12(parser, port, active)
    stream_w = h.tx_stream("w")
    stream_e = h.tx_stream("e")
    at = parsers["w"].alignment
    count = (stream_w.size - at) // FC
    for index in range(count):
        frame_w = parsers["w"].records[index]["frame"].reshape(9, GEO.cols)
        frame_e = parsers["e"].records[index]["frame"].reshape(9, GEO.cols)
        assert np.array_equal(frame_w[:, GEO.soh_cols:], frame_e[:, GEO.soh_cols:]), f"frame {index}: payloads differ"
        assert np.array_equal(frame_w[3], frame_e[3]), f"frame {index}: pointer rows differ"
    assert stream_e.size == stream_w.size

    delivered = []
    for e in active:
        for port, parser in parsers.items():
            result = check_bits(parser.e1_bits(e), sources[e], f"E1 {e} on tx_{port}",
                                (frames - 24) * 256)
            delivered.append(result[2])
    dut._log.info(f"add path: {len(active)} E1s, {min(delivered)} to {max(delivered)} bits each in order, "
                  f"offsets {spread_ppm(0, len(active)):+.0f} to {spread_ppm(len(active) - 1, len(active)):+.0f} ppm")


async def drop_setup(dut, seed, rx_w_ppm=20.0, rx_e_ppm=-20.0, shift_w=3, shift_e=5, tu_pointers=True):
    h, apb, host = await bring_up(dut, rx_w_ppm=rx_w_ppm, rx_e_ppm=rx_e_ppm)
    active = active_e1s()
    west = e1_sources(seed, active)
    east = e1_sources(seed, active)
    pointers = {e: (13 * e) % 140 for e in active} if tu_pointers else None
    builder_w = StmBuilder(N, west, tu_pointers=pointers, j0_text="CPD WEST")
    builder_e = StmBuilder(N, east, pointers=[520] * N, tu_pointers=pointers, j0_text="CPD EAST")
    h.play_line("w", builder_w, BitShifter(shift_w))
    h.play_line("e", builder_e, BitShifter(shift_e))
    return h, apb, host, active, west, builder_w, builder_e


@cocotb.test()
async def drop_path(dut):
    """Model STM-N on both lines at clock offsets, every E1 bit once and in order at the egress."""
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, 21)
    h.start_capture(keep_lines=False)
    frames = 110 if N == 1 else 36
    await h.run_frames(frames)
    h.stop()
    delivered = []
    for e in active:
        _, data, _ = h.egress_bytes(e)
        bits = np.unpackbits(data.astype(np.uint8))
        delivered.append(check_bits(bits, west[e], f"egress E1 {e}", (frames - 50) * 256)[2])
    dut._log.info(f"drop path: {len(active)} E1s, {min(delivered)} to {max(delivered)} bits in order")


@cocotb.test()
async def framing(dut):
    """Frame found within 4 frames at all 8 bit offsets, past a false word at the adjacent offset."""
    h, apb, host = await bring_up(dut, rx_w_ppm=10.0, rx_e_ppm=-10.0)
    builder = StmBuilder(N, {e: E1Source(500 + e) for e in active_e1s()})
    builder.place_false_word(5, 1)
    h.keep_sent = False
    h.play_line("w", builder, BitShifter(0))
    h.play_line("e", StmBuilder(N, {}))
    times = []
    for offset in range(8):
        dut.rx_w_rst_n.value = 0
        await h.cycles(64)
        h.shifters["w"] = BitShifter(offset)
        await idle_cycles(h, 2 * FC)
        await RisingEdge(dut.rx_w_clk)
        dut.rx_w_rst_n.value = 1
        await RisingEdge(dut.tx_clk)
        start = h.cycle()
        status = await apb.read(regs.line_sts(0))
        assert status & regs.LINE_OOF, f"offset {offset}: OOF not set after the receive reset (0x{status:x})"
        while status & regs.LINE_OOF:
            assert h.cycle() - start < 12 * FC, f"offset {offset}: still OOF after 12 frames"
            status = await apb.read(regs.line_sts(0))
        elapsed = (h.cycle() - start) / FC
        times.append(elapsed)

        # the large build checks the path only after the last offset, to keep the run short
        if N == 1 or offset == 7:
            await idle_cycles(h, (10 if N == 1 else 6) * FC)
            ho = await apb.read(regs.ho_sts(0, 0))
            assert not ho & (regs.HO_AU_AIS | regs.HO_AU_LOP), f"offset {offset}: HO status 0x{ho:x} after framing"
        before = await host.counter(host.counters.b1(0))
        await idle_cycles(h, (4 if N == 1 else 2) * FC)
        after = await host.counter(host.counters.b1(0))
        status = await apb.read(regs.line_sts(0))
        assert after == before, f"offset {offset}: B1 errors counted after framing ({after - before})"
        assert not status & (regs.LINE_OOF | regs.LINE_LOF | regs.LINE_LOS), f"offset {offset}: status 0x{status:x}"
    h.stop()
    dut._log.info("framing time in frames per bit offset: " + ", ".join(f"{t:.2f}" for t in times))
    assert max(times) <= 4.0 + 64 / FC, f"framing took {max(times):.2f} frames"


def burst(k):
    """k + 1 single-bit errors in VC-4 slot 0 payload, each in its own column and bit."""
    errors = []
    for j in range(k + 1):
        col = GEO.soh_cols + (20 + 7 * j + 3 * k) * N
        errors.append((GEO.at(5 + (j % 3), col), 1 << (j % 8)))
    return errors


@cocotb.test()
async def error_counts(dut):
    """B1, B2, B3 counts frame for frame through the counters, and M1, G1 and V5 REI on the transmit side."""
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, 31, rx_w_ppm=-15.0, rx_e_ppm=15.0)
    h.start_capture(keep_egress=False)
    await h.run_frames(24)
    counters = host.counters
    names = {"B1": counters.b1(0), "B2": counters.b2(0), "B3": counters.b3(0, 0)}
    totals = {name: await host.counter(number) for name, number in names.items()}
    lo_before = {pos: await host.table_read(regs.TBL_LO_STS_A, 2 * pos + 1) for pos in active}
    first = builder_w.number + 2
    bursts = [first + 6 * k for k in range(6)]
    for k, frame in enumerate(bursts):
        builder_w.error_plan[frame] = burst(k)
    seen = {name: [] for name in names}
    for frame in bursts:
        while builder_w.number < frame + 5:
            await h.run_frames(1)
        for name, number in names.items():
            value = await host.counter(number)
            seen[name].append(value - totals[name])
            totals[name] = value
    await h.run_frames(16)
    lo_after = {pos: await host.table_read(regs.TBL_LO_STS_A, 2 * pos + 1) for pos in active}
    h.stop()

    model = StmParser(N, positions=active)
    for frame in h.sent["w"]:
        model.frame(frame)
    expected = {
        "B1": [model.records[f + 1]["b1_errors"] for f in bursts],
        "B2": [model.records[f + 1]["b2_errors"] for f in bursts],
        "B3": [e for e in model.b3_errors[0] if e],
    }
    for name in names:
        dut._log.info(f"{name} per errored frame: counted {seen[name]}, model {expected[name]}")
    for name in names:
        assert seen[name] == expected[name], f"{name}: counted {seen[name]}, model {expected[name]}"

    tx = h.parse_tx("w", positions=active)
    m1 = [r["m1"] for r in tx.records[bursts[0] - 4:] if r["m1"]]
    g1 = [g >> 4 for g, f in zip(tx.g1[0], tx.vc4_frames[0]) if f >= bursts[0] - 4 and g >> 4]
    dut._log.info(f"M1 on tx_w {m1}, G1 REI on tx_w slot 0 {g1}")
    assert m1 == expected["B2"], f"M1 carries {m1}, receiver B2 counts {expected['B2']}"
    assert g1 == expected["B3"], f"G1 REI carries {g1}, receiver B3 counts {expected['B3']}"
    bip_bad = []
    for pos in active:
        counted = (lo_after[pos] - lo_before[pos]) & 0xFFFF
        expected_bits = sum(e for e in model.tu[pos].bip_errors if e)
        if counted != expected_bits:
            bip_bad.append((pos, counted, expected_bits))
    hit = sum(1 for pos in active if any(model.tu[pos].bip_errors[1:]))
    dut._log.info(f"V5 BIP-2 counts of copy A match the model at {len(active) - len(bip_bad)} of {len(active)} "
                  f"positions, {hit} of them errored")
    assert not bip_bad, f"V5 BIP-2 (position, counted, model): {bip_bad[:8]}"
    rei_bad = []
    for pos in active:
        errored = sum(1 for e in model.tu[pos].bip_errors if e)
        tu = tx.tu[pos]
        sent = sum(v["rei"] for v, f in zip(tu.v5, tu.frames) if f >= bursts[0] - 4)
        if errored != sent:
            rei_bad.append((pos, errored, sent))
    assert not rei_bad, f"V5 REI (position, errored blocks, REI sent): {rei_bad[:8]}"


@cocotb.test()
async def loop(dut):
    """Transmit line looped to both receive ports with a delay and a bit offset."""
    h, apb, host = await bring_up(dut, loop=True, loop_delay=301, loop_shift=3,
                                  rx_w_phase_fs=7777000 // N, rx_e_phase_fs=20000000 // N)
    active = active_e1s()
    sources = e1_sources(41, active)
    if N > 1:
        for slot in range(N):
            await host.set_xc("tx", slot, regs.XC_ADD, N - 1 - slot)
            await host.set_xc("a", slot, regs.XC_WEST, N - 1 - slot)
            await host.set_xc("b", slot, regs.XC_EAST, N - 1 - slot)
        await host.commit()
    h.play_ingress(sources)
    h.start_capture(keep_lines=False)
    frames = 100 if N == 1 else 48
    await h.run_frames(frames)
    h.stop()
    start = h.tx_frames[0]["base"]
    worst_ptp = 0.0
    worst_source = 0.0
    delivered = []
    for e in active:
        cycles, data, stamps = h.egress_bytes(e)
        bits = np.unpackbits(data.astype(np.uint8))
        begin, at, matched, _ = check_bits(bits, sources[e], f"looped E1 {e}", max(4 * 1024, (frames - 60) * 256))
        delivered.append(matched)
        late = start + (frames - 40) * FC
        figures = phase_figures(cycles[begin // 8:], stamps[begin // 8:], late)
        if figures:
            worst_ptp = max(worst_ptp, figures[0])
        lane = h.ingress.lanes[e]
        first_bits = at + 8 * np.arange(len(stamps) - begin // 8)
        arrival = np.array([float(lane.start + k * lane.byte_time / 8) for k in first_bits])
        delay = (stamps[begin // 8:] - arrival) % 65536
        keep = cycles[begin // 8:] >= late
        if keep.sum() > 64:
            worst_source = max(worst_source, window_ptp(cycles[begin // 8:][keep], delay[keep], 32 * FC) / UI)
    dut._log.info(f"loop: {len(active)} E1s, {min(delivered)} to {max(delivered)} bits in order, "
                  f"phase {worst_ptp:.3f} UI p-p over 32 frames about its own trend, "
                  f"{worst_source:.3f} UI p-p against the ingress arrival times")


@cocotb.test()
async def commit_frame_boundary(dut):
    """Transmit SOH settings change together, at the first frame start after the commit."""
    h, apb, host = await bring_up(dut)
    h.start_capture(keep_egress=False)
    await h.run_frames(3)
    origin = tx_frame_start(h)
    generations = [(0, 0, 0, 0)]
    commit_cycles = []
    for i, phase in enumerate((0.12, 0.47, 0.91)):
        value = 0x21 * (i + 1)
        for port in (0, 1):
            await apb.write(regs.tx_ow(port), value | ((value + 1) << 8) | ((value + 2) << 16))
            await apb.write(regs.tx_k(port), value)
        target = origin + ((h.cycle() - origin) // FC + 1) * FC + int(phase * FC)
        await h.cycles(target - h.cycle())
        await apb.write(regs.COMMIT, 1)
        commit_cycles.append(h.cycle())
        generations.append((value, value, value + 1, value + 2))
        await h.run_frames(3)
        active = await apb.read(regs.CFG_ACTIVE + regs.tx_k(0))
        assert active & 0xFF == value, f"active K1 0x{active:x} after the commit"
    h.stop()
    for port in ("w", "e"):
        parser = h.parse_tx(port, tu12=False)
        seen = []
        for index, rec in enumerate(parser.records):
            soh = rec["soh"]
            fields = (rec["k1"], int(soh[1, 3 * N]), int(soh[1, 6 * N]), int(soh[8, 6 * N]))
            assert fields in generations, f"tx_{port} frame {index}: K1/E1/F1/E2 {fields} mixes two settings"
            seen.append(generations.index(fields))
        assert seen == sorted(seen), f"tx_{port}: settings go back {seen}"
        first_cycle = h.tx_frames[0]["base"] + parser.alignment
        for generation, cycle in enumerate(commit_cycles, start=1):
            change = seen.index(generation)
            frame_start = first_cycle + change * FC
            assert frame_start > cycle, f"tx_{port}: setting {generation} seen before its commit"
            assert frame_start - cycle <= FC + 64, (
                f"tx_{port}: setting {generation} first seen {frame_start - cycle} cycles after the commit")
        dut._log.info(f"tx_{port}: settings per frame {seen}")


async def traffic(dut, seed, ingress=True):
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, seed, rx_w_ppm=12.0, rx_e_ppm=-8.0)
    sources = e1_sources(seed + 1, active)
    if ingress:
        h.play_ingress(sources)
    h.start_capture()
    return h, apb, host, active, west, sources


async def access_after(dut, apb, clock_reset, address):
    """Release one reset and start an APB read in the first transmit cycle after it."""
    await RisingEdge(getattr(dut, clock_reset[0]))
    getattr(dut, clock_reset[1]).value = 1
    await RisingEdge(dut.tx_clk)
    return await apb.access(address)


async def rx_reset(dut, line):
    port = "we"[line]
    h, apb, host, active, west, sources = await traffic(dut, 51 + line)
    await h.run_frames(scaled(40, 16))
    await host.commit()
    await h.run_frames(2)
    # the harness counts every cycle with a DCC byte valid while ready stays high, so the counts show any byte
    assert int(dut.dcc_ready.value) == 0xF, "DCC ready held low"
    reset_frame = len(h.tx_frames)
    getattr(dut, f"rx_{port}_rst_n").value = 0
    await RisingEdge(dut.tx_clk)
    counts_before = [int(dut.dcc_count.value) >> (32 * i) & 0xFFFFFFFF for i in (2 * line, 2 * line + 1)]
    await h.cycles(3 * FC)
    await ReadOnly()
    counts_after = [int(dut.dcc_count.value) >> (32 * i) & 0xFFFFFFFF for i in (2 * line, 2 * line + 1)]
    dcc_seen = counts_after != counts_before
    await RisingEdge(dut.tx_clk)
    status = await apb.read(regs.line_sts(line))
    assert status & regs.LINE_RX_RESET and status & regs.LINE_LOS, f"line {line} status in reset 0x{status:x}"
    rdata, slverr, waited = await access_after(dut, apb, (f"rx_{port}_clk", f"rx_{port}_rst_n"), regs.line_sts(line))
    dut._log.info(f"first access after the {port} receive reset: 0x{rdata:x}, pslverr {slverr}, {waited} wait cycles")
    assert not slverr
    await h.run_frames(scaled(50, 30))
    h.stop()
    assert not dcc_seen, "DCC output of a line in reset showed a valid byte"

    parser = h.parse_tx(port, tu12=False)
    k2 = [r["k2"] & 7 for r in parser.records]
    assert 0b110 in k2[reset_frame:reset_frame + 4], f"tx_{port} K2 shows no MS-RDI during the receive reset"
    assert k2[-1] == 0, f"tx_{port} K2 still 0x{k2[-1]:x} after recovery"
    status = await apb.read(regs.line_sts(line))
    assert not status & (regs.LINE_LOS | regs.LINE_OOF | regs.LINE_LOF | regs.LINE_RX_RESET), f"status 0x{status:x}"
    for port_name in ("w", "e"):
        tx = h.parse_tx(port_name, positions=active[:8])
        assert all(r["b1_errors"] == 0 and r["b2_errors"] == 0 for r in tx.records[2:]), f"tx_{port_name} B1/B2"
        for e in active[:8]:
            check_bits(tx.e1_bits(e), sources[e], f"add E1 {e} on tx_{port_name} across the reset",
                       scaled(60, 24) * 256)
    for e in active:
        _, data, _ = h.egress_bytes(e)
        if line == 0:
            segments = check_segments(data, west[e], f"egress E1 {e}", scaled(20, 12) * 256, slack=64)
            if e == active[0]:
                dut._log.info(f"egress E1 {e} segments (first byte, end, source bit, bits): {segments}")
        else:
            check_bits(np.unpackbits(data.astype(np.uint8)), west[e], f"egress E1 {e} across the east reset",
                       scaled(60, 24) * 256)


@cocotb.test()
async def reset_rx_west(dut):
    """West receive reset alone in mid-traffic, with an access in the first cycle after it."""
    await rx_reset(dut, 0)


@cocotb.test()
async def reset_rx_east(dut):
    """East receive reset alone in mid-traffic, with an access in the first cycle after it."""
    await rx_reset(dut, 1)


@cocotb.test()
async def reset_tx(dut):
    """Transmit reset alone in mid-traffic, with an access in the first cycle after it."""
    h, apb, host, active, west, sources = await traffic(dut, 71)
    await h.run_frames(scaled(30, 16))
    await apb.write(regs.SCRATCH, 0x5A5A)
    await apb.write(regs.tx_k(0), 0x3C)
    await host.commit()
    await host.commit()
    await h.run_frames(scaled(4, 2))
    h.stop("ingress")
    dut.tx_rst_n.value = 0
    await idle_cycles(h, 3 * FC // 2)
    rdata, slverr, waited = await access_after(dut, apb, ("tx_clk", "tx_rst_n"), regs.ID)
    dut._log.info(f"first access after the transmit reset: 0x{rdata:08x}, {waited} wait cycles")
    assert rdata == regs.ID_VALUE and not slverr, f"ID read 0x{rdata:08x} pslverr {slverr}"
    assert await apb.read(regs.SCRATCH) == 0, "SCRATCH kept its value across the transmit reset"
    assert await apb.read(regs.tx_k(0)) == 0, "TX_K kept its value across the transmit reset"

    await h.learn_ttb()
    assert h.ttb.value(h.cycle()) < 2 * 4096, "TTB did not restart from zero"
    fresh = e1_sources(91, active)
    h.play_ingress(fresh)
    after_reset = len(h.tx_frames) + 1
    await h.run_frames(scaled(50, 40))
    h.stop()
    for port in ("w", "e"):
        tx = h.parse_tx(port, positions=active[:8], first=after_reset)
        check_tx_line(tx, port, rdi=False, j0=0)
        for e in active[:8]:
            bits = tx.e1_bits(e)
            found = match_stream(bits, fresh[e], 1 << 18)
            if found is None or found[1] < 0:
                ones = np.flatnonzero(bits == 0)
                first = int(ones[0]) if ones.size else -1
                old = match_stream(bits[max(first - 8, 0):], sources[e], 1 << 20)
                raise AssertionError(
                    f"add E1 {e} on tx_{port} after the reset: bits from {first} of {bits.size} (first zero) are not "
                    f"the fresh source, old source match {old}, {len(tx.tu[e].bits)} multiframes parsed, "
                    f"first bytes {np.packbits(bits[max(first - 8, 0):max(first - 8, 0) + 64]).tolist()}")
            check_bits(bits, fresh[e], f"add E1 {e} on tx_{port} after the reset", scaled(20, 12) * 256)
    for e in active:
        _, data, _ = h.egress_bytes(e)
        check_segments(data, west[e], f"egress E1 {e} after the transmit reset", scaled(15, 10) * 256)


def settled_residual(cycles, stamps, begin, fit_from, fit_to):
    """Egress phase against a straight line fitted over a quiet span, in sixteenths of a UI."""
    cycles = cycles[begin:]
    times = unwrap16(stamps[begin:]).astype(float)
    index = np.arange(times.size)
    span = (cycles >= fit_from) & (cycles < fit_to)
    slope, offset = np.polyfit(index[span], times[span], 1)
    return cycles, times - (offset + slope * index)


def model_shift(pointer, kind, before=120, after=84):
    """Egress phase move of the model loop for one TU-12 adjustment, in sixteenths of a UI."""
    source = E1Source(5, 0.0)
    chain = DropChain(source, pointer=pointer)
    chain.run(before)
    chain.script(kind)
    out = chain.run(after)
    cycles = np.array([o[0] for o in out])
    stamps = np.array([o[1] for o in out])
    data = np.array([o[2] for o in out], np.uint8)
    begin = match_stream(np.unpackbits(data), source, 20000)[0] // 8
    event = before * FC
    cycles, residual = settled_residual(cycles, stamps, begin, event - 36 * FC, event)
    return residual[cycles >= event + 72 * FC].mean()


@cocotb.test()
async def pointer_leak(dut):
    """One TU-12 adjustment reaches the egress in steps of at most 1/8 UI and is absorbed within 64 frames."""
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, 61, rx_w_ppm=0.0, rx_e_ppm=0.0)
    probes = active[:8]
    events = {e: ("inc" if i % 2 else "dec") for i, e in enumerate(probes)}
    h.start_capture(keep_lines=False)
    await h.run_frames(100)
    while builder_w.number % 4:
        await h.run_frames(1)
    for e, kind in events.items():
        builder_w.script_tu(e, kind)
    event_cycle = h.cycle()
    await h.run_frames(84)
    h.stop()
    worst_step = 0.0
    for e, kind in events.items():
        cycles, data, stamps = h.egress_bytes(e)
        bits = np.unpackbits(data.astype(np.uint8))
        begin, at, matched, _ = check_bits(bits, west[e], f"egress E1 {e}", 120 * 256)
        cycles, residual = settled_residual(cycles, stamps, begin // 8, event_cycle - 36 * FC, event_cycle)
        after = cycles >= event_cycle
        step = float(np.round(np.abs(np.diff(residual[after]))).max()) / UI
        final = residual[cycles >= event_cycle + 72 * FC].mean()
        late = residual[(cycles >= event_cycle + 66 * FC)]
        settle = float(np.abs(late - final).max()) / UI
        pointer = (13 * e) % 140
        expected = model_shift(pointer, kind)
        dut._log.info(f"E1 {e} TU-12 {kind} at pointer {pointer}: largest step {step:.4f} UI, moved "
                      f"{final / UI:+.2f} UI (model {expected / UI:+.2f} UI), within {settle:.3f} UI of it "
                      f"after 66 frames")
        assert abs(final - expected) <= UI, f"E1 {e}: moved {final / UI:+.2f} UI, model {expected / UI:+.2f} UI"
        worst_step = max(worst_step, step)
        assert step <= 0.125, f"E1 {e}: phase step {step:.4f} UI"
        assert 5.5 <= abs(final) / UI <= 9.5, f"E1 {e}: output moved {final / UI:+.2f} UI for one adjustment"
        assert (final > 0) == (kind == "inc"), f"E1 {e}: output moved the wrong way for a TU-12 {kind}"
        assert settle <= 0.25, f"E1 {e}: still moving {settle:.3f} UI after 66 frames"
    dut._log.info(f"pointer leak: largest step {worst_step:.4f} UI")


@cocotb.test()
async def pointer_events(dut):
    """AU-4 increment right after an NDF, AU-4 and TU-12 adjustments in one frame, an H4 sequence error."""
    await pointer_event_run(dut, 8)


@cocotb.test()
async def pointer_events_tu_close(dut):
    """As pointer_events, with the TU-12 increments in the first TU multiframe after the AU-4 NDF."""
    await pointer_event_run(dut, 0)


async def pointer_event_run(dut, tu_gap):
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, 81, rx_w_ppm=5.0, rx_e_ppm=-5.0)
    # every E1 stays on copy A, the west line that carries the pointer events, through any TU-AIS they cause
    for e in active:
        assert await host.table_write(regs.TBL_SNCP_CMD, e, SNCP_LOCKOUT), f"lockout of E1 {e} refused"
    counters = host.counters
    h.start_capture(keep_lines=False)
    await h.run_frames(scaled(60, 16))
    names = {"inc": counters.ptr_inc(0, 0), "dec": counters.ptr_dec(0, 0), "ndf": counters.ptr_ndf(0, 0)}
    before = {k: await host.counter(v) for k, v in names.items()}
    frame = builder_w.number + 1
    builder_w.au4s[0].pending += [("ndf", 600), ("inc", None)]
    tu_events = active[::3]
    if tu_gap < 8:
        while builder_w.number < frame + tu_gap:
            await h.run_frames(1)
        for e in tu_events:
            builder_w.script_tu(e, "inc")
    while builder_w.number < frame + 8 or builder_w.number % 4:
        await h.run_frames(1)
    builder_w.script_au(0, "dec")
    if tu_gap >= 8:
        for e in tu_events:
            builder_w.script_tu(e, "inc")
    await h.run_frames(scaled(12, 4))
    builder_w.vc4s[0].h4_error.add(builder_w.vc4s[0].number + 1)
    await h.run_frames(scaled(40, 26))
    after = {k: await host.counter(v) for k, v in names.items()}
    on_b = [e for e in active if (await host.table_read(regs.TBL_SNCP_CMD, e)) & SNCP_ON_B]
    h.stop()
    delta = {k: after[k] - before[k] for k in names}
    dut._log.info(f"AU-4 pointer counters of west slot 0: {delta}")
    assert delta == {"inc": 1, "dec": 1, "ndf": 1}, f"counted {delta}"
    assert not on_b, f"E1s {on_b} left copy A"
    jumps = []
    hits = []
    longest = 0.0
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        found = check_segments(data, west[e], f"egress E1 {e}", 20 * 256, skips=1, hit_bytes=64)
        jumps.append(len(found) - 1)
        hits.append(check_segments.hit)
        pieces = split_ais(data)
        for (_, last), (first, _) in zip(pieces, pieces[1:]):
            longest = max(longest, (cycles[first] - cycles[last]) / FC)
    dut._log.info(f"NDF with a pointer jump: {sum(1 for j in jumps if j)} of {len(active)} E1s jumped forward, "
                  f"at most {max(hits)} errored bytes before the jump, longest all-ones run {longest:.2f} frames")
    assert max(hits) == 0, f"{max(hits)} errored bytes before an NDF jump"


class TuSweep:
    """Upstream AU-4 NDFs, each followed by TU-12 increments and decrements on fresh E1s.

    The gap of an adjustment is the number of frames from the frame that carries the NDF to the frame that
    carries V1 of the adjusted multiframe. A TU-12 pointer word starts in multiframe phase 0, so one NDF reaches
    the gaps of one residue modulo 4 only. Each NDF is therefore placed on a frame whose first new VC-4 starts
    a residue not yet covered, and it takes every gap of that residue up to the last. Every pointer an NDF sets
    is below 435, so the new VC-4 and its first row, which holds the V1 bytes, lie in the frame of the NDF.
    Each E1 takes one adjustment and the NDFs are at least 20 frames apart, so the sender keeps the spacing
    between pointer changes that G.707 asks for at both levels.
    """

    def __init__(self, builder, pairs, pointers, clock, start, last_gap=16, spacing=20):
        self.builder = builder
        self.au4 = builder.au4s[0]
        self.vc4 = builder.vc4s[0]
        self.todo = dict(pairs)
        self.pointers = list(pointers)
        self.clock = clock
        self.start = start
        self.last_gap = last_gap
        self.spacing = spacing
        self.residues = {g % 4 for g, _ in self.todo}
        self.ndfs = []
        self.sent = {}
        self.queued = {}
        self.first_new = None
        build_frame = builder.next_frame
        make_vc4 = self.vc4.next
        restart = self.au4.stream.restart

        def next_frame():
            self._plan_ndf(builder.number)
            self.queued[builder.number] = self.clock()
            return build_frame()

        def vc4_next():
            self._plan_tu(self.vc4.number)
            return make_vc4()

        def stream_restart(offset):
            self.first_new = None
            restart(offset)
            self.first_new = self.vc4.number

        builder.next_frame = next_frame
        self.vc4.next = vc4_next
        self.au4.stream.restart = stream_restart

    def _plan_ndf(self, frame):
        if not self.pointers or frame < self.start:
            return
        if self.ndfs and frame < self.ndfs[-1][0] + self.spacing:
            return
        # the container whose start the NDF skips is the next one made, unless the old pointer puts a VC-4 start
        # in rows 0 to 2, whose container is made while those rows are built
        headless = self.vc4.number + (1 if 3 * self.au4.pointer > 1566 else 0)
        residue = -self.vc4.phase_of(headless + 1) % 4
        if residue not in self.residues:
            return
        pointer = self.pointers.pop(0)
        assert pointer < 435
        self.residues.discard(residue)
        self.au4.script("ndf", pointer)
        self.ndfs.append((frame, pointer, residue))

    def _plan_tu(self, number):
        if self.first_new is None or self.vc4.phase_of(number) != 0:
            return
        gap = number - self.first_new
        frame, _, residue = self.ndfs[-1]
        assert gap < 0 or gap > self.last_gap or gap % 4 == residue, f"NDF at frame {frame} starts the wrong phase"
        for kind in ("inc", "dec"):
            e = self.todo.pop((gap, kind), None)
            if e is not None:
                self.builder.script_tu(e, kind)
                self.sent[e] = (kind, gap, len(self.ndfs) - 1, frame + gap)

    def done(self):
        return not self.todo and self.ndfs and self.builder.number > self.ndfs[-1][0] + self.last_gap + 3


def junction(byte, source, end, resume):
    """A byte whose first bits end one run and whose last bits lead into the next, with nothing between."""
    bits = np.unpackbits(np.array([byte], np.uint8))
    for split in range(9):
        head = source.bits(end, split)
        tail = source.bits(resume - (8 - split), 8 - split) if resume >= 8 - split else None
        if tail is not None and resume - (8 - split) >= end + split and np.array_equal(bits[:split], head) \
                and np.array_equal(bits[split:], tail):
            return True
    return False


def sweep_check(cycles, data, source, ndf_cycles, loss_limit):
    """Cut one E1's egress into runs of source bits and name every fault against the bit integrity rule.

    Runs may be separated by all-ones bytes (a defect) or by one byte that joins two runs. A run that starts
    further on in the source than the last one ended has lost bits, which is allowed across all-ones, and
    without all-ones only as the loss of one upstream NDF, at most once per NDF and at most loss_limit bits.
    Returns the runs, the losses (cycle, bits, with all-ones) and the faults.
    """
    from top_cases_protection import data_segments

    data = np.asarray(data, np.uint8)
    runs, stray = data_segments(data, source)
    tail = data.size - 8
    stray = set(i for i in stray if i < tail)
    faults = []
    losses = []
    used = set()
    if runs:
        early = [i for i in stray if i < runs[0][0]]
        if early:
            faults.append(f"{len(early)} bytes before the first run are neither all-ones nor source bits")
    for a, b in zip(runs, runs[1:]):
        # a run that broke inside a byte counts only its whole bytes, unless all-ones fill the rest of that byte
        end = a[2] + min(a[3], 8 * (a[1] - a[0]))
        between = range(a[1], b[0])
        ones = [i for i in between if data[i] == 0xFF]
        odd = [i for i in between if data[i] != 0xFF]
        when = int(cycles[b[0]])
        if b[2] < end:
            faults.append(f"cycle {when}: repeats {end - b[2]} bits (source bit {b[2]} after {end})")
            continue
        if odd and not (len(odd) == 1 and not ones and junction(data[odd[0]], source, end, b[2])):
            faults.append(f"cycle {int(cycles[odd[0]])}: {len(odd)} bytes are neither all-ones nor source bits")
            continue
        lost = b[2] - end - (8 if odd else 0)
        if lost <= 0 and not ones:
            continue
        losses.append((when, lost, bool(ones)))
        if ones:
            continue
        before = [k for k, c in enumerate(ndf_cycles) if c < when]
        if not before or before[-1] in used:
            faults.append(f"cycle {when}: {lost} bits lost without all-ones and not after a fresh NDF")
        elif lost > loss_limit:
            faults.append(f"cycle {when}: {lost} bits lost at an NDF, more than {loss_limit}")
        else:
            used.add(before[-1])
    after = sorted(i for i in stray if runs and i >= runs[-1][1])
    if after:
        faults.append(f"cycle {int(cycles[after[0]])}: {len(after)} bytes after the last run are neither all-ones "
                      f"nor source bits")
    if not runs:
        faults.append("no source bits at all")
    return runs, losses, faults


def resume_after(cycles, runs, instant, until):
    """Frames from the instant to the first run that starts after it and before until, 0 if none starts."""
    later = [r for r in runs if instant < cycles[r[0]] < until]
    return (cycles[later[0][0]] - instant) / FC if later else 0.0


@cocotb.test()
async def pointer_events_tu_sweep(dut):
    """TU-12 increments and decrements 0 to 16 frames after an AU-4 NDF, every E1 bit-exact or all-ones.

    With no declared defect on its path an E1 carries its bits once and in order, and while its lane cannot
    deliver the TU-12 it carries all-ones. An upstream NDF with a pointer jump loses the rest of the interrupted
    VC-4 and the container whose start was never sent, so an E1 may skip forward once per NDF. The NDF counter
    must count every NDF. Timing is logged and not held to a figure, because the specification gives none.
    """
    await tu_sweep_run(dut, "w")


@cocotb.test()
async def pointer_events_tu_sweep_east(dut):
    """As pointer_events_tu_sweep, with the E1s and the NDFs on the east line, so the E1s follow copy B."""
    await tu_sweep_run(dut, "e")


async def tu_sweep_run(dut, port):
    h, apb, host = await bring_up(dut, rx_w_ppm=5.0, rx_e_ppm=-5.0)
    active = active_e1s()
    west = e1_sources(151, active)
    pointers = {e: (13 * e) % 140 for e in active}
    # the other line carries no TU-12, so its lane stays in TU-LOP and no SNCP switch can skip or repeat the
    # differential delay of two copies
    carried = StmBuilder(N, west, pointers=None if port == "w" else [520] * N, tu_pointers=pointers,
                         j0_text="CPD WEST" if port == "w" else "CPD EAST")
    empty = StmBuilder(N, {}, pointers=[520] * N if port == "w" else None,
                       j0_text="CPD EAST" if port == "w" else "CPD WEST")
    builder_w, builder_e = (carried, empty) if port == "w" else (empty, carried)
    swept = [(5 * i + 1) % 63 for i in range(34)]
    pairs = {(i // 2, "inc" if (i + i // 2) % 2 else "dec"): e for i, e in enumerate(swept)}
    sweep = TuSweep(carried, pairs, (100, 340, 30, 260), h.cycle, start=60)
    h.play_line("w", builder_w, BitShifter(3))
    h.play_line("e", builder_e, BitShifter(5))
    counter = host.counters.ptr_ndf(0 if port == "w" else 1, 0)
    h.start_capture(keep_lines=False)
    await h.run_frames(24)
    before = await host.counter(counter)
    while not sweep.done():
        await h.run_frames(1)
    await h.run_frames(24)
    after = await host.counter(counter)
    h.stop()

    assert not sweep.todo, f"adjustments never sent: {sorted(sweep.todo)}"
    assert after - before == len(sweep.ndfs), f"{after - before} NDFs counted, {len(sweep.ndfs)} sent"
    # a line frame starts one frame after it is queued, behind the one frame the harness buffers
    starts = {frame: cycle + FC for frame, cycle in sweep.queued.items()}
    ndf_cycles = [starts[frame] for frame, _, _ in sweep.ndfs]
    dut._log.info("NDFs (frame, pointer, gap residue): " + ", ".join(f"{f} {p} {r}" for f, p, r in sweep.ndfs))
    # the NDF drops less than two frames of each TU-12 and the E1 restarts at the next V5, so it loses at most
    # the data of two C-12 multiframes, plus one byte where a joining byte ends in ones
    loss_limit = 2 * 1025 + 8
    faults = []
    rows = []
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        runs, losses, found = sweep_check(cycles, data, west[e], ndf_cycles, loss_limit)
        warm = cycles >= ndf_cycles[0] - 4 * FC
        ones = float(np.count_nonzero(data[warm] == 0xFF)) / 32
        line = f"E1 {e:2d}"
        if e in sweep.sent:
            kind, gap, index, frame = sweep.sent[e]
            instant = starts[frame]
            until = ndf_cycles[index + 1] if index + 1 < len(ndf_cycles) else cycles[-1]
            window = (cycles >= ndf_cycles[index]) & (cycles < until)
            span = float(np.count_nonzero(data[window] == 0xFF)) / 32
            rows.append((e, kind, gap, span, resume_after(cycles, runs, ndf_cycles[index], until),
                         resume_after(cycles, runs, instant, until)))
            line += f" TU-12 {kind} gap {gap:2d} (V1 in frame {frame})"
        dut._log.info(f"{line}: {ones:.1f} frames all-ones, losses (cycle, bits, all-ones) {losses}")
        if runs and runs[-1][1] < data.size - 8:
            found.append(f"all-ones at the end of the run, {data.size - runs[-1][1]} bytes")
        faults += [f"{line}: {f}" for f in found]
    for e, kind, gap, ones, after_ndf, after_tu in sorted(rows, key=lambda r: (r[2], r[1])):
        dut._log.info(f"gap {gap:2d} {kind}: E1 {e:2d} all-ones {ones:.1f} frames after its NDF, data resumed "
                      f"{after_ndf:.2f} frames after the NDF and {after_tu:.2f} after the V1 frame")
    worst = max(rows, key=lambda r: r[3])
    dut._log.info(f"TU-12 sweep: longest all-ones after an NDF {worst[3]:.1f} frames (E1 {worst[0]}, {worst[1]} gap "
                  f"{worst[2]}), latest resume {max(r[4] for r in rows):.2f} frames after the NDF, "
                  f"{max(r[5] for r in rows):.2f} after the V1 frame, {len(faults)} faults")
    for fault in faults:
        dut._log.info(fault)
    assert not faults, f"{len(faults)} faults, first {faults[0]}"


@cocotb.test()
async def msp_switch(dut):
    """Working line lost in the middle of a TU-12 multiframe; MSP moves and the E1s resume within 8 frames."""
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, 91, rx_w_ppm=7.0, rx_e_ppm=-7.0)
    await apb.write(regs.MSP, 1)
    for slot in range(N):
        await host.set_xc("a", slot, regs.XC_MSP, slot)
    await host.commit()
    h.start_capture(keep_lines=False)
    await h.run_frames(scaled(60, 20))
    assert not (await apb.read(regs.GLOBAL_STS)) & 1, "MSP already on east"
    while builder_w.number % 4 != 2:
        await h.run_frames(1)
    builder_w.los = True
    lost = h.cycle()
    declared = None
    switched = None
    while switched is None:
        if declared is None and (await apb.read(regs.line_sts(0))) & regs.LINE_LOS:
            declared = h.cycle()
        if (await apb.read(regs.GLOBAL_STS)) & 1:
            switched = h.cycle()
        assert h.cycle() - lost < 10 * FC, "MSP did not move to east within 10 frames of the loss"
    assert declared is not None, "MSP moved before LOS was seen on the west line"
    await h.run_frames(scaled(30, 24))
    h.stop()
    dut._log.info(f"west LOS seen {(declared - lost) / FC:.2f} frames after the dark frames were queued, "
                  f"MSP moved {(switched - declared) / FC:.2f} frames after LOS was seen")
    assert switched - declared <= FC + 32, f"MSP moved {(switched - declared) / FC:.2f} frames after LOS"
    worst = 0.0
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        segments = check_segments(data, west[e], f"egress E1 {e}", 10 * 256, slack=64)
        resumed = [s for s in segments if cycles[s[0]] > lost]
        if resumed:
            worst = max(worst, (cycles[resumed[0][0]] - lost) / FC)
    dut._log.info(f"protected E1s resumed at most {worst:.2f} frames after the loss")
    assert worst <= 8 + (switched - lost) / FC, f"E1s resumed {worst:.2f} frames after the loss"


def add_address(pos, enable=True):
    slot, k, l, m = tpos_triple(pos)
    return (int(enable) << 31) | (slot << 8) | ((k + 1) << 5) | ((l + 1) << 2) | (m + 1)


def classify(containers, first, second):
    """Label each VC-12 payload as from the first or second E1, all-ones, or neither."""
    labels = []
    for bits in containers:
        if bits.all():
            labels.append("ones")
            continue
        probe = bits[8:72]
        if find_bits(first.bits(0, 1 << 19), probe) >= 0:
            labels.append("A")
        elif find_bits(second.bits(0, 1 << 19), probe) >= 0:
            labels.append("B")
        else:
            labels.append("mixed")
    return labels


@cocotb.test()
async def add_table_swap(dut):
    """A duplicate add address is refused, and a three-step swap moves two E1s at one commit."""
    h, apb, host = await bring_up(dut)
    active = active_e1s()
    sources = e1_sources(101, active)
    h.play_ingress(sources)
    h.start_capture(keep_egress=False)
    await h.run_frames(24)
    a, b = active[5], active[10]
    table = regs.TBL_VC12_XC
    assert not await host.table_write(table, 4 * b, add_address(a)), "duplicate add address accepted"
    assert await host.table_write(table, 4 * a, add_address(a, False)), "disable refused"
    assert await host.table_write(table, 4 * b, add_address(a)), "move to a released position refused"
    assert not await host.table_write(table, 4 * active[20], add_address(a)), "second claim in one frame accepted"
    assert await host.table_write(table, 4 * a, add_address(b)), "move to the other released position refused"
    owner = await host.table_read(table, 4 * a + 3)
    assert owner == (1 << 31) | b, f"shadow inverse entry of position {a} reads 0x{owner:08x}"
    await host.commit()
    await h.run_frames(36)
    h.stop()
    tx = h.parse_tx("w", positions=[a, b])
    for pos, before, after in ((a, sources[a], sources[b]), (b, sources[b], sources[a])):
        labels = classify(tx.tu[pos].bits, before, after)
        dut._log.info(f"position {pos} per multiframe: {''.join(l[0] for l in labels)}")
        text = "".join("x" if l == "mixed" else l[0] for l in labels)
        assert "A" in text and "B" in text, f"position {pos}: {text}"
        assert text.rfind("A") < text.find("B"), f"position {pos}: old E1 after the new one ({text})"
        assert text.count("x") <= 1, f"position {pos}: {text.count('x')} multiframes from neither E1"
        tail = np.concatenate(tx.tu[pos].bits[text.find("B"):])
        check_bits(tail, after, f"position {pos} after the swap", 4 * 1024)


@cocotb.test()
async def sncp_switch(dut):
    """TU-AIS on copy A of a few E1s; the selector moves to copy B and the E1s carry on."""
    h, apb, host, active, west, builder_w, builder_e = await drop_setup(dut, 111, rx_w_ppm=9.0, rx_e_ppm=-9.0)
    h.start_capture(keep_lines=False)
    await h.run_frames(scaled(60, 20))
    probes = active[3:9]
    await apb.write(regs.GLOBAL_EVT, 0xFFFFFFFF)
    for e in probes:
        builder_w.tu12s[e].ais = True
    queued = h.cycle()
    declared = None
    switched = None
    while switched is None:
        word = await host.table_read(regs.TBL_LO_STS_A, 2 * probes[0])
        if declared is None and word & (1 << 7):
            declared = h.cycle()
        if (await apb.read(regs.GLOBAL_EVT)) & (1 << 9):
            switched = h.cycle()
        if h.cycle() - queued >= 24 * FC:
            selector = await host.table_read(regs.TBL_SNCP_CMD, probes[0])
            raise AssertionError(f"no SNCP switch event within 24 frames of the TU-AIS: lane A status of "
                                 f"E1 {probes[0]} 0x{word:08x}, selector view 0x{selector:08x}")
    await h.run_frames(scaled(30, 26))
    h.stop()
    assert declared is not None, "SNCP moved before TU-AIS was seen on copy A"
    dut._log.info(f"copy A TU-AIS seen {(declared - queued) / FC:.2f} frames after it was queued, SNCP switch "
                  f"event {(switched - declared) / FC:.2f} frames later")
    assert switched - declared <= FC + 64, f"SNCP moved {(switched - declared) / FC:.2f} frames after TU-AIS"
    gaps = []
    for e in active:
        cycles, data, _ = h.egress_bytes(e)
        segments = check_segments(data, west[e], f"egress E1 {e}", 20 * 256, slack=64)
        if e in probes:
            later = [s for s in segments if cycles[s[0]] > queued]
            if len(segments) > 1 and later:
                gaps.append((cycles[later[0][0]] - queued) / FC)
        else:
            assert len(segments) == 1, f"egress E1 {e} of an unprotected path broke: {segments}"
    dut._log.info(f"switched E1s with an AIS gap: {len(gaps)} of {len(probes)}, resumed at most "
                  f"{max(gaps) if gaps else 0:.2f} frames after the TU-AIS was queued")
    assert all(g <= 8 + (declared - queued) / FC for g in gaps)
