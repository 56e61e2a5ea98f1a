import os
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import Event, First, ReadOnly, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import regs  # noqa: E402
from harness import half_period_fs  # noqa: E402
from model import StmParser  # noqa: E402
from model.sdh import ROWS, Geometry, bip8, bip24n  # noqa: E402
from top_cases import access_after, bring_up  # noqa: E402
from top_cases_section import (LINE_DCCM_OVF, LINE_DCCR_OVF, LINE_K_CHANGE, LINE_S1_CHANGE,  # noqa: E402
                               ScriptedLine, accepted_changes, dcc_gap, frame_tick, idle_lines, match_events,
                               playing, until_frame)

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes
PERIOD_PS = 2 * half_period_fs(N, 0.0) / 1000

TX_CTRL_RESET = 0x0F04
FORCE_MS_AIS = 1 << 0
H1_NDF_522 = 0x9A
H1_522 = 0x6A
H2_522 = 0x0A
Y_BYTE = 0x9B

RX_K = 0x0A00
RX_S1 = 0x0A04


def rx_k(line):
    return RX_K + 64 * line


def rx_s1(line):
    return RX_S1 + 64 * line


# transmit frame timing seen at the ports

def tg_frame_start(h, near):
    """First timing-generator frame start at or after cycle near, where the TTB reaches a multiple of 4,096."""
    assert h.ttb.fitted(), "trib_time not fitted"
    cycle = near
    while not (h.ttb.value(cycle) % 4096 == 0 and h.ttb.value(cycle - 1) % 4096 != 0):
        cycle += 1
        assert cycle - near <= FC, "no TTB frame start within a frame"
    return cycle


def tx_alignment(h, port):
    """Cycle of a frame start on tx_<port>, from the first framing word in the capture."""
    stream = h.tx_stream(port)
    at = StmParser.find_alignment(stream, GEO)
    assert at >= 0, f"no framing word on tx_{port}"
    return h.tx_frames[0]["base"] + at


def tx_frames(h, port, origin):
    """Whole captured frames of one port from the frame start at cycle origin: (start cycles, scrambled frames)."""
    stream = h.tx_stream(port)
    first = h.tx_frames[0]["base"]
    at = (origin - first) % FC
    count = (stream.size - at) // FC
    frames = stream[at:at + count * FC].reshape(count, FC)
    starts = first + at + FC * np.arange(count)
    return starts, frames


async def commit_at(h, apb, writes, origin, offset, earliest=0):
    """Write the shadow registers, then complete a COMMIT write at offset cycles into a tx_w frame.

    Returns the cycles before and after the COMMIT access and the timing-generator frame start at which the
    flip must happen.
    """
    for _ in range(4 * FC):
        if not (await apb.read(regs.COMMIT)) & 1:
            break
    else:
        raise AssertionError("commit still pending")
    for address, value in writes:
        await apb.write(address, value)

    # The access completes about two edges after it starts. A target that puts a timing-generator frame
    # start inside that window is moved six cycles away from it, on its own side, so the expected flip frame
    # is never in doubt.
    now = max(h.cycle() + 8, earliest)
    target = origin + -(-(now - offset - origin) // FC) * FC + offset
    while True:
        fs = tg_frame_start(h, target - 8)
        if not target - 6 <= fs <= target + 4:
            break
        target += 6 if fs <= target else -6
    await h.cycles(target - 2 - h.cycle())
    before = h.cycle()
    await apb.write(regs.COMMIT, 1)
    after = h.cycle()
    flip = tg_frame_start(h, before - 2)
    assert flip > after + 2, f"commit window {before}..{after} meets a frame start at {flip}"
    return before, after, flip


def first_start_after(starts, cycle):
    later = np.nonzero(starts > cycle)[0]
    assert later.size, f"no captured frame starts after cycle {cycle}"
    return int(later[0])


def describe(diff):
    places = np.argwhere(diff.reshape(ROWS, GEO.cols))
    if places.size == 0:
        return "none"
    first = tuple(int(v) for v in places[0])
    last = tuple(int(v) for v in places[-1])
    return f"{len(places)} bytes, first at row {first[0]} column {first[1]}, last at row {last[0]} column {last[1]}"


def with_parity(expected, previous_line, previous_frame, ais):
    """B1 over the previous frame as sent, B2 over it before scrambling unless the frame itself is MS-AIS."""
    expected = expected.copy()
    expected[GEO.at(1, 0)] = bip8(previous_line)
    if not ais:
        expected[GEO.b2()] = bip24n(previous_frame, GEO)
    return expected


# forced MS-AIS on one port against the other port

async def ms_ais_episodes(dut, plan):
    h, apb, host = await bring_up(dut)
    h.start_capture(keep_egress=False)
    await h.run_frames(3)
    origin = tx_alignment(h, "w")
    assert tx_alignment(h, "e") % FC == origin % FC, "tx_w and tx_e frames do not start in the same cycle"
    lag = (origin - tg_frame_start(h, origin - FC)) % FC
    dut._log.info(f"tx_w frame start {lag} cycles after the timing generator's")

    episodes = []
    for port, on_offset, off_offset in plan:
        address = regs.tx_ctrl(port)
        on = await commit_at(h, apb, [(address, TX_CTRL_RESET | FORCE_MS_AIS)], origin, on_offset)
        off = await commit_at(h, apb, [(address, TX_CTRL_RESET)], origin, off_offset, earliest=on[2] + 8)
        episodes.append((port, on, off))
        dut._log.info(f"tx port {port}: MS-AIS committed at {on[0] - origin}..{on[1] - origin} "
                      f"and cleared at {off[0] - origin}..{off[1] - origin}, flips at {on[2] - origin} and "
                      f"{off[2] - origin} (cycles from the first tx_w frame start)")
        await h.run_frames(2)
    await h.run_frames(2)
    h.stop()

    starts, lines = {}, {}
    for port in "we":
        starts[port], lines[port] = tx_frames(h, port, origin)
    count = min(len(starts["w"]), len(starts["e"]))
    ais = {port: np.zeros(count, bool) for port in "we"}
    for port, on, off in episodes:
        first = first_start_after(starts["w"], on[2])
        last = first_start_after(starts["w"], off[2])
        ais["we"[port]][first:last] = True
    frames = {port: lines[port][:count] ^ GEO.scramble_mask for port in "we"}

    outside = ~GEO.rsoh_mask
    wrong = []
    for port, other in (("w", "e"), ("e", "w")):
        checked = 0
        for k in range(1, count):
            if ais[other][k]:
                assert not np.all(frames[port][k][outside] == 0xFF), (
                    f"tx_{port} frame {k}: MS-AIS while only tx_{other} is forced")
                continue
            expected = frames[other][k].copy()
            if ais[port][k]:
                expected[outside] = 0xFF
            expected = with_parity(expected, lines[port][k - 1], frames[port][k - 1], ais[port][k])
            diff = frames[port][k] != expected
            if diff.any():
                ones = frames[port][k][diff] == 0xFF
                wrong.append(f"tx_{port} frame {k} (MS-AIS expected {bool(ais[port][k])}, previous "
                             f"{bool(ais[port][k - 1])}): {describe(diff)}, {int(ones.sum())} of them all-ones")
            checked += 1
        dut._log.info(f"tx_{port}: {checked} frames equal byte for byte, MS-AIS in frames "
                      f"{np.nonzero(ais[port])[0].tolist()}")

    for line in wrong:
        dut._log.info(line)
    assert not wrong, f"{len(wrong)} frames differ from the expected ones, first {wrong[0]}"

    # each port, the reference of the other, is also checked on its own by the parser, except for the
    # all-ones B2 of its forced frames
    for port in "we":
        parser = h.parse_tx(port, tu12=False)
        bad = [i for i, r in enumerate(parser.records[2:count], start=2)
               if r["b1_errors"] or (r["b2_errors"] and not ais[port][i])]
        assert not bad, f"tx_{port}: B1 or B2 wrong in parsed frames {bad}"


def late_offsets():
    """Commit instants in the last 40 bytes of a tx_w frame, on both sides of the timing generator's start."""
    return [FC - 38, FC - 22, FC - 10]


@cocotb.test()
async def cfg_ms_ais_phases(dut):
    """Forced MS-AIS starts and ends exactly at tx frame starts, committed early, mid-frame and late."""
    early, middle = FC // 10, FC // 2
    late = late_offsets()
    if N == 1:
        plan = [(0, early, middle), (0, middle, late[0]), (0, late[0], late[1]), (0, late[1], late[2]),
                (0, late[2], early), (1, late[1], late[0]), (1, late[2], middle)]
    else:
        plan = [(0, middle, late[0]), (0, late[1], late[2]), (1, late[2], late[0])]
    await ms_ais_episodes(dut, plan)


# slot map change against a run without it

def reference_path():
    name = cocotb.plusargs.get("cfg_reference")
    assert name, "no +cfg_reference file given"
    return Path(name)


def uneq_frame(reference, renew):
    """Reference frame with slot 0 unequipped: pointer 522, every VC-4 byte 0x00."""
    frame = reference.copy().reshape(ROWS, GEO.cols)
    frame[:, GEO.soh_cols:] = 0
    frame[3, 0] = H1_NDF_522 if renew else H1_522
    frame[3, 1:3] = Y_BYTE
    frame[3, 3] = H2_522
    frame[3, 4:6] = 0xFF
    frame[3, 6:9] = 0x00
    return frame.reshape(-1)


@cocotb.test()
async def cfg_slot_map(dut):
    """Slot 0 of the transmit map to unequipped and back, from row 0 column 0 of a frame, against a run without it."""
    changed = cocotb.plusargs.get("cfg_role", "changed") == "changed"
    h, apb, host = await bring_up(dut)
    h.start_capture(keep_egress=False)
    await h.run_frames(3)
    origin = tx_alignment(h, "w")
    late = late_offsets()
    plan = [(regs.XC_UNEQ, late[1]), (regs.XC_ADD, late[0]), (regs.XC_UNEQ, FC // 2), (regs.XC_ADD, late[2])]
    flips = []
    earliest = 0
    for source, offset in plan:
        value = source if changed else regs.XC_ADD
        commit = await commit_at(h, apb, [(regs.xc_tx(0), value)], origin, offset, earliest)
        flips.append((source, commit))
        earliest = commit[2] + 8
        dut._log.info(f"source {source} committed at {commit[0] - origin}..{commit[1] - origin}, flip at "
                      f"{commit[2] - origin} (cycles from the first tx_w frame start)")
    await h.run_frames(4)
    h.stop()

    starts, lines = tx_frames(h, "w", origin)
    _, lines_e = tx_frames(h, "e", origin)
    path = reference_path()
    if not changed:
        np.savez(path, starts=starts, w=lines, e=lines_e)
        return
    assert path.exists(), f"reference run left no {path}"
    reference = np.load(path)
    count = min(len(starts), len(reference["starts"]))
    assert np.array_equal(starts[:count], reference["starts"][:count]), "frame starts differ from the reference run"

    source = np.full(count, regs.XC_ADD)
    for kind, (_, _, flip) in flips:
        source[first_start_after(starts[:count], flip):] = kind
    frames = lines[:count] ^ GEO.scramble_mask
    reference_frames = reference["w"][:count] ^ GEO.scramble_mask
    assert np.array_equal(lines_e[:count], lines[:count]), "tx_w and tx_e differ with the same settings"

    for k in range(count):
        renew = k > 0 and source[k] != source[k - 1]
        if source[k] == regs.XC_UNEQ:
            expected = uneq_frame(reference_frames[k], renew)
        else:
            expected = reference_frames[k].copy()
            if renew:
                expected[GEO.h1(0)] = H1_NDF_522
        if k > 0:
            expected = with_parity(expected, lines[k - 1], frames[k - 1], False)
        diff = frames[k] != expected
        if diff.any():
            zeros = frames[k][diff] == 0
            raise AssertionError(
                f"tx_w frame {k} (source {int(source[k])}, previous {int(source[k - 1]) if k else None}): differs "
                f"from the expected frame in {describe(diff)}, {int(zeros.sum())} of them 0x00")
    dut._log.info(f"tx_w: {count} frames equal byte for byte, slot 0 sources {source.tolist()}")


# receive reset under traffic

class DccMonitor:
    """Random ready on the four DCC outputs, with the handshake checked in every transmit cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.streams = [[] for _ in range(4)]
        self.broken = []
        self.withdrawn = []
        # per line, the cycle of the reset assertion while it is asserted
        self.reset_from = [None, None]
        self.hold = 0
        self.stop = False
        self.wake = Event()

    def check(self, cycle, valid, data, held):
        # edges are counted from the first tx_clk edge after the reset asserts, and the value seen after
        # edge k is the one sampled at edge k + 1
        for i in range(4):
            since = self.reset_from[i // 2]
            edge = None if since is None else cycle - since
            on = bool(valid >> i & 1)
            byte = (data >> (8 * i)) & 0xFF
            if held[i] is not None and not on and edge in (2, 3):
                self.withdrawn.append((i, edge))
            elif held[i] is not None and (not on or byte != held[i]):
                self.broken.append((i, cycle, edge, held[i], byte if on else None))
            if on and edge is not None and edge >= 3:
                self.broken.append((i, cycle, edge, "valid in reset", byte))

    async def run(self):
        dut = self.dut
        held = [None] * 4
        await RisingEdge(dut.tx_clk)
        while not self.stop:
            # values after the edge hold for the cycle, and the ready driven below is sampled at its end
            await ReadOnly()
            cycle = int(dut.cycle.value)
            valid = int(dut.dcc_valid.value)
            data = int(dut.dcc_data.value)
            self.check(cycle, valid, data, held)
            await Timer(1, "ns")

            # nothing offered, so ready stays low and the monitor sleeps until a valid rises
            if not valid:
                held = [None] * 4
                dut.dcc_ready.value = 0
                await First(dut.dcc_valid.value_change, self.wake.wait())
                self.wake.clear()
                continue

            ready = int(sum(1 << i for i in range(4) if self.rng.random() < 0.55)) & ~self.hold
            dut.dcc_ready.value = ready
            for i in range(4):
                byte = (data >> (8 * i)) & 0xFF
                held[i] = None
                if valid >> i & 1 and ready >> i & 1:
                    self.streams[i].append(byte)
                elif valid >> i & 1:
                    held[i] = byte
            await RisingEdge(dut.tx_clk)
        dut.dcc_ready.value = 0xF


async def poll_both(dut, apb, record, frames):
    """Read and clear the events of both lines once per west frame."""
    for _ in range(frames):
        await frame_tick(dut, "w")
        entry = {"w": playing(dut, "w"), "e": playing(dut, "e")}
        for line in (0, 1):
            events = await apb.read(regs.line_evt(line))
            if events:
                await apb.write(regs.line_evt(line), events)
            entry[line] = events
        record.append(entry)


def error_bits(count, shift):
    """Bit errors in payload rows, each in its own bit position, so that B1 and B2 count every one of them."""
    return [(GEO.at(5 + j % 3, GEO.soh_cols + (7 * j + shift) * N), 1 << j) for j in range(count)]


COUNTERS = ("B1", "B2", "M1")


async def counter_values(host, line):
    counters = host.counters
    numbers = (counters.b1(line), counters.b2(line), counters.m1(line))
    values = {name: await host.counter(number) for name, number in zip(COUNTERS, numbers)}
    overflow = 2 * counters.per_line + 2 * N + 5 + 2 * line
    values["overflow"] = [await host.counter(overflow + k) for k in (0, 1)]
    return values


def model_counts(parser, log, frames):
    """B1 and B2 errors of the reports of the given frames, and the M1 REI they carry."""
    m1 = {entry["number"]: entry["m1"] for entry in log}
    return {
        "B1": sum(parser.records[f]["b1_errors"] for f in frames),
        "B2": sum(parser.records[f]["b2_errors"] for f in frames),
        "M1": sum(m1.get(f, 0) for f in frames),
    }


class CountedLine(ScriptedLine):
    def next_frame(self):
        plan = self.plan.get(self.number, {})
        if "m1" not in plan:
            self.m1 = 0
        frame = super().next_frame()
        self.log[-1]["m1"] = self.m1
        return frame


async def rx_reset_traffic(dut, line):
    port = "we"[line]
    other = 1 - line
    h, apb, host = await bring_up(dut)
    lines = [CountedLine(N, {}, dcc_seed=17, j0_text="CPD WEST"), CountedLine(N, {}, dcc_seed=29, j0_text="CPD EAST")]
    hit, calm = lines[line], lines[other]
    # S1 bits 5 to 8 start at zero, the value the receivers accept after reset
    hit.s1 = calm.s1 = 0x00
    await idle_lines(dut, h, lines[0], lines[1])
    monitor = DccMonitor(dut, 41 + line)
    sink = cocotb.start_soon(monitor.run())
    await until_frame(dut, 8)
    for number in (0, 1):
        await apb.write(regs.line_evt(number), 0xFFFFFFFF)
    before = [await counter_values(host, number) for number in (0, 1)]
    base = lines[0].number + 2
    reset_frame = base + 22

    # the reset line changes K1/K2 and S1 well before its reset, and sends counts up to it
    for offset, fields in ((0, {"k1": 0x21}), (2, {"s1": 0x04}), (6, {"k2": 0x50}), (12, {"s1": 0x00}),
                           (14, {"k1": 0x35})):
        hit.at(base + offset, **fields)
    for k, frame in enumerate(range(reset_frame - 5, reset_frame - 1)):
        hit.error_plan[frame] = error_bits(1 << k, k)
        hit.at(frame + 1, m1=1 << k)
    hit.error_plan[base + 4] = error_bits(3, 5)
    hit.at(base + 5, m1=5)
    after_frame = reset_frame + 16
    for k, frame in enumerate(range(after_frame, after_frame + 3)):
        hit.error_plan[frame] = error_bits(2 + k, k)
        hit.at(frame + 1, m1=3)

    # the other line keeps changing and erring through the reset
    for offset, fields in ((3, {"k1": 0x12}), (9, {"s1": 0x02}), (20, {"k1": 0x44}), (23, {"k2": 0x08}),
                           (27, {"s1": 0x0A}), (33, {"k1": 0x45})):
        calm.at(base + offset, **fields)
    for k, frame in enumerate(range(base + 2, after_frame + 3, 3)):
        calm.error_plan[frame] = error_bits(1 + k % 5, k % 4)
        calm.at(frame + 1, m1=1 + k % 3)

    # the reset line's DCC outputs are held off from two frames before the reset to its release, so bytes
    # wait at the reset
    record = []
    await poll_both(dut, apb, record, reset_frame - 2 - playing(dut, "w"))
    monitor.hold = 0b11 << (2 * line)
    await poll_both(dut, apb, record, reset_frame - playing(dut, "w"))
    while playing(dut, port) < reset_frame:
        await frame_tick(dut, port)

    # assert the reset inside a transmit clock period, mid-frame
    await Timer(round(FC / 2 * PERIOD_PS), "ps")
    await RisingEdge(dut.tx_clk)
    await Timer(round(0.37 * PERIOD_PS), "ps")
    getattr(dut, f"rx_{port}_rst_n").value = 0
    monitor.reset_from[line] = int(dut.cycle.value)
    asserted_frame = playing(dut, port)
    await poll_both(dut, apb, record, 3)
    status = await apb.read(regs.line_sts(line))
    assert status & regs.LINE_RX_RESET, f"line {line} status 0x{status:x} in reset"
    rdata, slverr, waited = await access_after(dut, apb, (f"rx_{port}_clk", f"rx_{port}_rst_n"), regs.line_sts(line))
    released_frame = playing(dut, port)
    monitor.reset_from[line] = None
    monitor.hold = 0
    dut._log.info(f"{port} receive reset from frame {asserted_frame} to {released_frame}, first access after it "
                  f"0x{rdata:x} in {waited} wait cycles")
    assert not slverr, "first access after the receive reset refused"
    await poll_both(dut, apb, record, after_frame + 8 - playing(dut, "w"))
    monitor.stop = True
    monitor.wake.set()
    await sink
    after = [await counter_values(host, number) for number in (0, 1)]
    k_end = [await apb.read(rx_k(number)) for number in (0, 1)]
    s1_end = [await apb.read(rx_s1(number)) for number in (0, 1)]
    h.stop()

    # dcc handshake and content
    assert not monitor.broken, (
        f"DCC handshake broken (output, cycle, edge after the reset, held, seen): {monitor.broken[:6]}")
    names = ["DCCR west", "DCCM west", "DCCR east", "DCCM east"]
    for i, name in enumerate(names):
        key = "dcc_r" if i % 2 == 0 else "dcc_m"
        sent = [b for entry in lines[i // 2].log for b in entry[key]]
        start, gap = dcc_gap(sent, monitor.streams[i], name)
        dut._log.info(f"{name}: {len(monitor.streams[i])} bytes in order from sent byte {start}, gap {gap}")
        if i // 2 == other:
            assert gap is None, f"{name}: bytes lost though its line ran on"
    dut._log.info(f"DCC bytes withdrawn at the reset (output, edge): {monitor.withdrawn}")
    withdrawn = sorted({i for i, _ in monitor.withdrawn})
    assert withdrawn == [2 * line, 2 * line + 1], f"DCC outputs {withdrawn} withdrew a waiting byte at the reset"

    # events against the model
    for number in (0, 1):
        key = "we"[number]
        events = [(r[key], r[number]) for r in record]
        overflow = [f for f, e in events if e & (LINE_DCCR_OVF | LINE_DCCM_OVF)]
        assert not overflow, f"line {number}: DCC overflow events in frames {overflow}"
        log = lines[number].log
        keys = [(e["number"], (e["k1"], e["k2"])) for e in log if e["number"] >= base - 6]
        s1s = [(e["number"], e["s1"]) for e in log if e["number"] >= base - 6]
        k_expected = [f for f, _ in accepted_changes(keys, 3, (0, 0))]
        s1_expected = [f for f, _ in accepted_changes(s1s, 8, 0)]
        k_seen = [f for f, e in events if e & LINE_K_CHANGE]
        s1_seen = [f for f, e in events if e & LINE_S1_CHANGE]
        dut._log.info(f"line {number}: K1/K2 events model {k_expected}, seen {k_seen}; S1 model {s1_expected}, "
                      f"seen {s1_seen}")
        if number == other:
            match_events(k_expected, k_seen, f"line {number} K1/K2 change", late=3)
            match_events(s1_expected, s1_seen, f"line {number} S1 change", late=3)
            continue
        match_events([f for f in k_expected if f < asserted_frame], [f for f in k_seen if f < asserted_frame],
                     f"line {number} K1/K2 change before the reset", late=3)
        in_reset = [f for f in k_seen if asserted_frame <= f < released_frame]
        assert not in_reset, f"line {number}: K1/K2 events in frames {in_reset} while its receiver was in reset"
        # the first report after the reset clears RX_K and the third equal frame sets it again
        later = [f for f in k_seen if f >= released_frame]
        assert len(later) == 2 and later[1] - released_frame <= 10, (
            f"line {number}: K1/K2 events {later} after the reset at frame {released_frame}, two expected")
        match_events([f for f in s1_expected if f < asserted_frame], s1_seen, f"line {number} S1 change", late=3)
    final = {number: accepted_changes([(e["number"], (e["k1"], e["k2"])) for e in lines[number].log], 3, (0, 0))
             for number in (0, 1)}
    for number in (0, 1):
        k1, k2 = final[number][-1][1]
        assert k_end[number] & 0xFFFF == k1 | k2 << 8, f"line {number}: RX_K 0x{k_end[number]:04x} at the end"
        s1 = lines[number].log[-1]["s1"]
        assert s1_end[number] & 0xF == s1, f"line {number}: RX_S1 0x{s1_end[number]:x}, line sends 0x{s1:x}"

    # counters against the model, every report of a frame that ended before the reset delivered once
    for number in (0, 1):
        parser = StmParser(N, tu12=False)
        for frame in h.sent["we"[number]]:
            parser.frame(frame)
        seen = {name: after[number][name] - before[number][name] for name in COUNTERS}
        assert after[number]["overflow"] == before[number]["overflow"], (
            f"line {number}: DCC overflow counters {before[number]['overflow']} to {after[number]['overflow']}")
        expected = model_counts(parser, lines[number].log, range(base - 2, len(parser.records)))
        dut._log.info(f"line {number}: counted {seen}, model {expected}")
        assert seen == expected, f"line {number}: counted {seen}, model {expected}"


@cocotb.test()
async def reset_rx_west_traffic(dut):
    """West receive reset inside a transmit clock period under DCC, K1/K2, S1 and error traffic."""
    await rx_reset_traffic(dut, 0)


@cocotb.test()
async def reset_rx_east_traffic(dut):
    """East receive reset inside a transmit clock period under DCC, K1/K2, S1 and error traffic."""
    await rx_reset_traffic(dut, 1)
