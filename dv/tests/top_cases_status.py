import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import First, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import regs  # noqa: E402
from model import BitShifter, tpos_triple, trace_frame  # noqa: E402
from model.sdh import Geometry  # noqa: E402
from model.traces import TracePlan, accepted_traces, crc_ok, spoil_crc, tim_changes  # noqa: E402
from top_cases import access_after, bring_up  # noqa: E402
from top_cases_section import (  # noqa: E402
    PERIOD_PS, LINE_J0_CHANGE, LINE_K_CHANGE, LO_TIM, TBL_J2_EXP, ScriptedLine, accepted_changes, frame_tick,
    j0_changes, line_mask, lo_word, playing, sim_frames, tx_ctrl_word, two_line_traffic, until_frame,
)

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes

IRQ_ENABLE = 0x0804
LINE_OW_CHANGE = 1 << 21
GLOBAL_J2_CHANGE = 1 << 16
LO_J2_SEL = 0x01F0
J2_RX_STS = 0x0A90
TBL_J1_RX = 8


def rx_k(line):
    return 0x0A00 + 64 * line


def rx_ow(line):
    return 0x0A08 + 64 * line


def rx_j0(line, word):
    return 0x0A10 + 64 * line + 4 * word


def j2_rx(word):
    return 0x0A80 + 4 * word


def j2_select(pos, lane=0):
    slot, k, l, m = tpos_triple(pos)
    return (m + 1) | ((l + 1) << 2) | ((k + 1) << 5) | (slot << 8) | (lane << 16)


async def read_trace(apb, address):
    """Word 0 first, so the read buffer holds one accepted trace for words 1 to 3."""
    words = [await apb.read(address(w)) for w in range(4)]
    return b"".join(w.to_bytes(4, "little") for w in words)


def held_values(log, key):
    """(frame, value) of every frame, and the list of value changes in order."""
    values = [(e["number"], e[key]) for e in log]
    changes = [values[0]] + [values[i] for i in range(1, len(values)) if values[i][1] != values[i - 1][1]]
    return values, changes


def accepted_k(log):
    """Accepted RX_K per change: K1 with K2 bits 1 to 5 after 3 equal frames, K2 bits 6 to 8 on their own.

    Each change is (frame, RX_K, whether K1 or K2 bits 1 to 5 changed).
    """
    pairs = accepted_changes([(e["number"], (e["k1"], e["k2"] >> 3)) for e in log], 3, (0, 0))
    codes = accepted_changes([(e["number"], e["k2"] & 7) for e in log], 3, 0)
    merged = sorted([(f, "pair", v) for f, v in pairs] + [(f, "code", v) for f, v in codes])
    k1, top, code = 0, 0, 0
    changes = []
    for frame, kind, value in merged:
        if kind == "pair":
            k1, top = value
        else:
            code = value
        word = k1 | (((top << 3) | code) << 8)
        if changes and changes[-1][0] == frame:
            changes[-1] = (frame, word, changes[-1][2] or kind == "pair")
        else:
            changes.append((frame, word, kind == "pair"))
    return changes


def check_reads(name, expected, reads, required, late=3):
    """Every value read after an event is one the model held in the last `late` frames before the read, and
    every required change (frame, value) is read within `late` frames of its frame.
    """
    def held_at(frame):
        held = [v for f, v in expected if f <= frame]
        return held[-1] if held else None

    for frame, value in reads:
        allowed = {held_at(x) for x in range(frame - late, frame + 1)}
        assert value in allowed, f"{name}: read {value!r} at frame {frame}, model held {allowed}"
    for frame, value in required:
        hits = [f for f, v in reads if v == value and frame <= f <= frame + late]
        assert hits, f"{name}: model value {value!r} of frame {frame} not read within {late} frames"


@cocotb.test()
async def section_status(dut):
    """APS K1/K2 exchange, orderwire sets and J0 read after each interrupt; J1 traces of both lines."""
    h, apb, host = await bring_up(dut)
    west = ScriptedLine(N, {}, j0_text="CPD WEST")
    east = ScriptedLine(N, {}, j0_text="CPD EAST")
    east.vc4s[0].j1 = trace_frame("CPD EAST VC4 0")
    h.play_line("w", west, BitShifter(3))
    h.play_line("e", east, BitShifter(5))
    events = LINE_K_CHANGE | LINE_J0_CHANGE | LINE_OW_CHANGE
    for line in (0, 1):
        await apb.write(line_mask(line), events)
    await apb.write(IRQ_ENABLE, 0b11)
    await until_frame(dut, 12)
    for line in (0, 1):
        await apb.write(regs.line_evt(line), 0xFFFFFFFF)
    base = west.number + 2

    # request, bridge and release as the far end's APS controller sends them
    for offset, k1, k2 in ((0, 0x00, 0x05), (8, 0xC1, 0x05), (16, 0xC1, 0x15), (24, 0x21, 0x15), (32, 0x00, 0x05)):
        west.at(base + offset, k1=k1, k2=k2)
    for offset, k1, k2 in ((4, 0x21, 0x15), (28, 0x00, 0x05)):
        east.at(base + offset, k1=k1, k2=k2)
    for offset, fields in ((2, dict(e1_byte=0x11, f1=0x22, e2=0x33)), (10, dict(e1_byte=0x44)), (11, dict(f1=0x55)),
                           (12, dict(e2=0x66)), (20, dict(e1_byte=0x77, f1=0x88, e2=0x99))):
        west.at(base + offset, **fields)
    for offset, fields in ((6, dict(e1_byte=0xA1, f1=0xA2, e2=0xA3)), (18, dict(e1_byte=0xB1, f1=0xB2, e2=0xB3))):
        east.at(base + offset, **fields)
    west.at(64, j0=trace_frame("CPD WEST 2"))

    # service the interrupt once per received frame
    reads = {(line, kind): [] for line in (0, 1) for kind in ("k", "ow", "j0")}
    irq_frames = []
    while playing(dut) < 120:
        frame = await frame_tick(dut)
        if not int(dut.irq.value):
            continue
        irq_frames.append(frame)
        summary = await apb.read(regs.IRQ_SUMMARY)
        for line in (0, 1):
            if not summary >> line & 1:
                continue
            pending = await apb.read(regs.line_evt(line))
            await apb.write(regs.line_evt(line), pending & events)
            if pending & LINE_K_CHANGE:
                reads[line, "k"].append((frame, await apb.read(rx_k(line))))
            if pending & LINE_OW_CHANGE:
                value = await apb.read(rx_ow(line))
                reads[line, "ow"].append((frame, (value & 0xFF, value >> 8 & 0xFF, value >> 16 & 0xFF)))
            if pending & LINE_J0_CHANGE:
                reads[line, "j0"].append((frame, await read_trace(apb, lambda w: rx_j0(line, w))))

    # j1 of both lines, byte 0 first
    j1 = {}
    for line in (0, 1):
        words = [await host.table_read(TBL_J1_RX, (line << 10) | byte) for byte in range(16)]
        assert all(w >> 8 & 1 for w in words) and not any(w >> 9 & 1 for w in words), (
            f"line {line} J1 flags {[hex(w) for w in words[:2]]}")
        j1[line] = bytes(w & 0xFF for w in words)
    h.stop()

    for line, model in ((0, west), (1, east)):
        log = [e for e in model.log if e["number"] >= 4]
        name = "we"[line]
        k_model = accepted_k(log)
        _, ow_model = held_values(log, "ow")
        j0_model = j0_changes([(e["number"], e["j0"]) for e in log])
        dut._log.info(f"line {name} RX_K: model {[(f, hex(v), pair) for f, v, pair in k_model]}, read "
                      f"{[(f, hex(v)) for f, v in reads[line, 'k']]}")
        dut._log.info(f"line {name} RX_OW: model {ow_model}, read {reads[line, 'ow']}")
        dut._log.info(f"line {name} RX_J0: model {[(f, t[1:].decode().strip()) for f, t in j0_model]}, read "
                      f"{[(f, t[1:].decode(errors='replace').strip()) for f, t in reads[line, 'j0']]}")
        # a change of K2 bits 6 to 8 alone raises no K1/K2 event, so only the other changes must be read
        check_reads(f"line {name} RX_K", [(f, v) for f, v, _ in k_model], reads[line, "k"],
                    [(f, v) for f, v, pair in k_model if pair and f >= base])
        overtaken = [(f, v) for (f, v), (g, _) in zip(ow_model, ow_model[1:] + [(1 << 30, None)]) if g - f > 2]
        check_reads(f"line {name} RX_OW", ow_model, reads[line, "ow"], [c for c in overtaken if c[0] >= base],
                    late=2)
        check_reads(f"line {name} RX_J0", j0_model, reads[line, "j0"], j0_model)
        expected_j1 = bytes(model.vc4s[0].j1)
        assert j1[line] == expected_j1, f"line {name} J1 read {j1[line]!r}, sent {expected_j1!r}"
    dut._log.info(f"interrupts serviced in received frames {irq_frames}; J1 traces read back byte-exact")


async def next_irq(dut, frames):
    """Frames waited for the next rise of irq, or None when it stays low."""
    start = playing(dut, "e")
    rise = RisingEdge(dut.irq)
    if await First(rise, Timer(round(frames * FC * PERIOD_PS), "ps")) is rise:
        await RisingEdge(dut.tx_clk)
        return playing(dut, "e") - start
    return None


@cocotb.test()
async def k_after_rx_reset(dut):
    """A west receive reset alone in mid-traffic: RX_K drops to zero with a K1/K2 event and irq, then returns."""
    h, apb, host = await bring_up(dut)
    west = ScriptedLine(N, {}, j0_text="CPD WEST")
    east = ScriptedLine(N, {}, j0_text="CPD EAST")
    h.play_line("w", west, BitShifter(3))
    h.play_line("e", east, BitShifter(5))
    for line in (0, 1):
        await apb.write(line_mask(line), LINE_K_CHANGE)
    await apb.write(IRQ_ENABLE, 0b11)
    await until_frame(dut, 6, "e")
    west.at(west.number + 1, k1=0xC1, k2=0x15)
    east.at(east.number + 1, k1=0x21, k2=0x15)
    await until_frame(dut, playing(dut, "e") + 8, "e")

    # both lines hold a non-zero RX_K
    held = {}
    for line, model in ((0, west), (1, east)):
        k_model = accepted_k([e for e in model.log if e["number"] >= 4])
        assert k_model and k_model[-1][1], f"line {line}: model accepted no K1/K2 ({k_model})"
        held[line] = k_model[-1][1]
        value = await apb.read(rx_k(line))
        assert value == held[line], f"line {line} RX_K 0x{value:04x}, model 0x{held[line]:04x}"
        await apb.write(regs.line_evt(line), 0xFFFFFFFF)
    await RisingEdge(dut.tx_clk)
    assert not int(dut.irq.value), "irq high with every event cleared"

    # west reset alone for a frame, read RX_K in the first cycle after it
    dut.rx_w_rst_n.value = 0
    await sim_frames(1)
    irq_in_reset = int(dut.irq.value)
    rdata, slverr, waited = await access_after(dut, apb, ("rx_w_clk", "rx_w_rst_n"), rx_k(0))
    assert not slverr, "RX_K read in the first cycle after the west receive reset refused"
    assert rdata == held[0], f"RX_K 0x{rdata:04x} before any report after the reset, held 0x{held[0]:04x}"
    assert not irq_in_reset, "K1/K2 interrupt while the west receive domain was in reset"

    # first report after the reset: RX_K zero, with the event
    frames = await next_irq(dut, 8)
    assert frames is not None, "no interrupt within 8 frames of the west receive reset"
    events = await apb.read(regs.line_evt(0))
    value = await apb.read(rx_k(0))
    dut._log.info(f"irq {frames} frames after the reset: LINE_EVT 0x{events:x}, RX_K 0x{value:04x}")
    assert events & LINE_K_CHANGE, f"irq without the K1/K2 event, LINE_EVT 0x{events:x}"
    assert value == 0, f"RX_K 0x{value:04x} at the first K1/K2 event after the reset, expected zero"
    await apb.write(regs.line_evt(0), LINE_K_CHANGE)
    await RisingEdge(dut.tx_clk)
    assert not int(dut.irq.value), "irq stays high after the event is cleared"

    # acceptance after three frames brings the value back with a second event
    again = await next_irq(dut, 8)
    assert again is not None, "no K1/K2 event when the west line accepted its K1/K2 again"
    events = await apb.read(regs.line_evt(0))
    value = await apb.read(rx_k(0))
    dut._log.info(f"irq {again} frames later: LINE_EVT 0x{events:x}, RX_K 0x{value:04x}")
    assert events & LINE_K_CHANGE and value == held[0], f"RX_K 0x{value:04x} after re-acceptance"
    east_events = await apb.read(regs.line_evt(1))
    assert not east_events & LINE_K_CHANGE, "K1/K2 event on the east line, which was not reset"
    assert await apb.read(rx_k(1)) == held[1], "east RX_K changed"
    h.stop()


@cocotb.test()
async def tx_k_overrides(dut):
    """Written K1 and K2 on both ports, MS-RDI forced and automatic, forced MS-AIS, each released."""
    h, apb, host = await bring_up(dut)
    west = ScriptedLine(N, {}, j0_text="CPD WEST")
    east = ScriptedLine(N, {}, j0_text="CPD EAST")
    h.play_line("w", west, BitShifter(2))
    h.play_line("e", east, BitShifter(4))
    h.start_capture(keep_egress=False)
    written = {0: (0xC1, 0x15), 1: (0x21, 0x1D)}
    for port, (k1, k2) in written.items():
        await apb.write(regs.tx_k(port), k1 | (k2 << 8))
    await host.commit()
    await h.run_frames(8)

    # (step, per-port tx_ctrl fields, west line lost)
    steps = [
        ("written", {}, False),
        ("MS-RDI forced on west", {0: dict(force_ms_rdi=1)}, False),
        ("MS-RDI released, MS-AIS forced on east", {1: dict(force_ms_ais=1)}, False),
        ("MS-AIS released, MS-RDI forced on east and MS-AIS on west", {0: dict(force_ms_ais=1),
                                                                      1: dict(force_ms_rdi=1)}, False),
        ("all released", {}, False),
        ("west line lost", {}, True),
        ("west line back", {}, False),
    ]
    marks = []
    for name, ctrl, lost in steps:
        for port in (0, 1):
            await apb.write(regs.tx_ctrl(port), tx_ctrl_word(**ctrl.get(port, {})))
        await host.commit()
        west.los = lost
        marks.append((name, ctrl, lost, len(h.tx_frames)))
        await h.run_frames(10 if lost or name == "west line back" else 5)
    h.stop()

    def expected(port, ctrl, lost):
        k1, k2 = written[port]
        fields = ctrl.get(port, {})
        if fields.get("force_ms_ais"):
            return 0xFF, 0xFF
        if fields.get("force_ms_rdi") or (lost and port == 0):
            return k1, (k2 & 0xF8) | 0b110
        return k1, k2

    for port, name in ((0, "w"), (1, "e")):
        parser = h.parse_tx(name, tu12=False)
        seen = [(r["k1"], r["k2"]) for r in parser.records]
        offset = parser.alignment
        for index, (step, ctrl, lost, first) in enumerate(marks):
            last = marks[index + 1][3] if index + 1 < len(marks) else len(h.tx_frames)
            window = seen[first:last - 1]
            want = expected(port, ctrl, lost)
            before = expected(port, marks[index - 1][1], marks[index - 1][2]) if index else want
            assert window[-2:] == [want, want], f"tx_{name} {step}: K1/K2 {window[-2:]}, expected {want}"
            assert all(v in (before, want) for v in window), f"tx_{name} {step}: K1/K2 {window} between {before} and {want}"
            changes = sum(1 for a, b in zip(window, window[1:]) if a != b)
            assert changes <= 1 if not lost else changes <= 2, f"tx_{name} {step}: K1/K2 {window}"
        dut._log.info(f"tx_{name} K1/K2 per frame from alignment {offset}: "
                      f"{[(hex(a), hex(b)) for a, b in seen]}")


@cocotb.test()
async def j2_crc(dut):
    """J2 with CRC-7: bad messages never accepted nor judged for TIM, the selected VC-12 read back."""
    active = [5, 17, 29, 41]
    selected, wrong, spoiled, one_bad = active
    h, apb, host, west, east, sources = await two_line_traffic(dut, 161, active)
    for pos in active:
        for index, byte in enumerate(trace_frame(f"CPD E1 {pos}")):
            assert await host.table_write(TBL_J2_EXP, pos * 16 + index, byte), f"J2 expected write of {pos} refused"
    await apb.write(regs.LO, lo_word(tim_en=1))
    await apb.write(LO_J2_SEL, j2_select(selected))
    await host.commit()
    h.start_capture(keep_lines=False, keep_egress=False)
    await h.run_frames(8)
    await apb.write(regs.GLOBAL_EVT, 0xFFFFFFFF)

    # message plans from the next whole message on
    new = trace_frame("CPD SELECTED")
    other = trace_frame("CPD OTHER")
    first = west.vc12s[selected].number // 16 + 1
    plans = {
        selected: TracePlan(west.vc12s[selected], first, [spoil_crc(new)] * 3 + [new]),
        wrong: TracePlan(west.vc12s[wrong], first, [other]),
        spoiled: TracePlan(west.vc12s[spoiled], first, [spoil_crc(other)]),
        one_bad: TracePlan(west.vc12s[one_bad], first, [other, other, spoil_crc(other), other]),
    }
    end = (first + 7) * 16
    reads = []
    tim = {}
    status_after_bad = None
    while west.vc12s[selected].number < end:
        await h.run_frames(2)
        made = {pos: west.vc12s[pos].number for pos in active}
        if (await apb.read(regs.GLOBAL_EVT)) & GLOBAL_J2_CHANGE:
            await apb.write(regs.GLOBAL_EVT, GLOBAL_J2_CHANGE)
            reads.append((made[selected], await read_trace(apb, j2_rx), await apb.read(J2_RX_STS)))
        if status_after_bad is None and made[selected] >= (first + 4) * 16:
            status_after_bad = await apb.read(J2_RX_STS)
        for pos in (wrong, spoiled, one_bad):
            word = await host.table_read(regs.TBL_LO_STS_A, 2 * pos)
            if word & LO_TIM and pos not in tim:
                tim[pos] = made[pos]
    h.stop()

    sent = plans[selected].sent
    model = accepted_traces(sent)
    dut._log.info(f"selected VC-12 {selected}: messages "
                  f"{[(m, t[1:].decode().strip() if crc_ok(t) else 'bad CRC') for m, t in sent]}")
    dut._log.info(f"accepted J2: model {[(m, t[1:].decode().strip()) for m, t in model]}, read after events "
                  f"{[(c // 16, t[1:].decode(errors='replace').strip(), s) for c, t, s in reads]}, "
                  f"J2_RX_STS after the bad messages {status_after_bad}")
    assert [t for _, t in model] == [new], f"model accepted {model}"
    assert [t for _, t, _ in reads] == [new], f"read after J2 events {[t for _, t, _ in reads]}, expected {new!r}"
    assert reads[0][2] & 1, "J2_RX_STS clear after the accepting event"
    assert reads[0][0] >= (model[0][0] + 1) * 16 - 1, (
        f"J2 accepted when only {reads[0][0]} containers were made, message {model[0][0]} ends at "
        f"{(model[0][0] + 1) * 16}")
    assert status_after_bad is not None and not status_after_bad & 1, (
        f"J2_RX_STS {status_after_bad} after three identical messages with a bad CRC")

    expected_tim = {pos: tim_changes(plans[pos].sent, trace_frame(f"CPD E1 {pos}")) for pos in (wrong, spoiled, one_bad)}
    dut._log.info(f"TIM first seen when (containers made): {tim}; model TIM edges (message, level) "
                  f"{expected_tim}")
    assert spoiled not in tim, f"TIM on position {spoiled}, whose mismatching messages all had a bad CRC"
    for pos in (wrong, one_bad):
        assert expected_tim[pos] and expected_tim[pos][0][1], f"model gives no TIM for {pos}"
        assert pos in tim, f"no TIM on position {pos}"
        message = expected_tim[pos][0][0]
        assert tim[pos] >= (message + 1) * 16 - 1, (
            f"TIM on {pos} when {tim[pos]} containers were made, model declares it at the end of message {message}")
    assert tim[one_bad] - tim[wrong] >= 8, (
        f"TIM on {one_bad} only {tim[one_bad] - tim[wrong]} multiframes after {wrong}, though its bad message "
        f"should not count")
