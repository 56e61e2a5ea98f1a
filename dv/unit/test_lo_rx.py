"""Low-order receive lane against an independent VC-4/TU-12 builder and reference receiver."""

import json
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

from model import tu12 as lv  # noqa: E402
from model import sdh as msdh  # noqa: E402
from model import stm as mstm  # noqa: E402
from model import vc3 as m3  # noqa: E402
from model import vc12 as mvc12  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
PTR_BITS = 8
FRAME = 2430 * N
TBL_J2_EXP = 3
TBL_LO_STS_A = 4
TBL_J1_TX = 6
EXC_THR = 8
DEG_THR = 2
LABEL_EXP = 0b010
TRACE = lv.trace_message("copepod")
TRACE_OTHER = lv.trace_message("mismatch")
# a foreign trace whose CRC-7 no longer matches, so TIM must ignore it
TRACE_BAD_CRC = TRACE_OTHER[:3] + [TRACE_OTHER[3] ^ 0x01] + TRACE_OTHER[4:]
READ_LAG = 5


def scenario(n):
    """Frame numbers of the timeline, shared by the stream builder and the cocotb driver."""
    if n == 1:
        return {"frames": 340, "squelch": (240, 244), "mf_lost": (260, 262), "au_ais": (271, 274), "renew": 274,
                "relabel": 300, "reset": 320 * 2430 + 2430 // 2, "reads": [66, 120, 236, 242, 272, 290, 312, 330]}
    return {"frames": 20, "squelch": None, "mf_lost": None, "au_ais": None, "renew": 13, "relabel": 13,
            "reset": None, "reads": [6, 19]}


def pack_req(valid=1, write=0, tbl=0, index=0, wdata=0):
    return (valid << 54) | (write << 53) | (tbl << 48) | (index << 32) | wdata


J2_SEL_W = 12
# J2 of slot 0, K 1, L 7, M 3 (position 20) goes to the host
J2_SEL = (1 << 5) | (7 << 2) | 3


def pack_cfg(tim_en=1, ais_on_tim=0, ais_on_uneq=0):
    fields = (LABEL_EXP << 19) | (tim_en << 18) | (ais_on_tim << 17) | (ais_on_uneq << 16) | (EXC_THR << 8) | DEG_THR
    return (fields << J2_SEL_W) | J2_SEL


def set_bip(mask):
    def event(tu):
        tu.gen.bip_mask = mask
    return event


def set_attr(name, value):
    def event(tu):
        setattr(tu.gen, name, value)
    return event


def build_stream(n, seed):
    """Returns the builder and the per-position notes the checker needs."""
    rng = random.Random(seed)
    sc = scenario(n)
    builder = lv.LineBuilder(n)
    notes = {"truth": {}, "injected": {}}

    def pointers(slot):
        ptrs = [(p * 37 + slot * 11) % 140 for p in range(63)]
        if slot == 0:
            ptrs[:8] = [0, 34, 35, 69, 70, 104, 105, 139]
            ptrs[22], ptrs[23] = 0, 139
        return ptrs

    sources = [lv.Source(rng, s, (s * 377 + 100) % lv.VC4_BYTES, s % 4, pointers(s)) for s in range(n)]

    # NDF on the first multiframe for half the positions, three equal pointers for the rest
    for s, src in enumerate(sources):
        for p, tu in enumerate(src.tu):
            if p % 2 == 0:
                tu.events[0] = ("ndf", tu.ptr)
    a = sources[0].tu
    if n == 1:
        a[10].events.update({6: "inc", 10: "dec", 12: "inc"})
        a[11].events[8] = ("ndf", 77)
        a[12].events[8] = ("new", 50)
        a[13].events.update({m: "ais" for m in range(8, 12)})
        a[14].events.update({m: "inv" for m in range(8, 17)})
        a[15].events.update({12: set_bip(1), 14: set_bip(2), 15: set_bip(3), 30: set_bip(1)})
        a[16].events.update({10: set_attr("rei", 1), 14: set_attr("rei", 0)})
        a[17].events[10] = set_attr("label", 0b000)
        a[18].events[10] = set_attr("label", 0b011)
        a[19].events[10] = set_attr("rdi", 1)
        a[20].gen.trace = TRACE_OTHER
        a[20].gen.count = 14
        a[31].gen.trace = TRACE_BAD_CRC
        a[31].gen.count = 14
        a[21].events[8] = ("ndf1", 20)
        a[22].events[8] = "dec"
        a[23].events[8] = "inc"
        a[24].events.update({m: set_bip(3) for m in range(10, 31)})
        a[25].events.update({12: set_bip(1), 13: set_bip(1), 14: set_bip(1)})
        a[26].events[10] = set_attr("erdi", 0b101)
        a[27].events[10] = set_attr("rfi", 1)
        a[28].events.update({6: "inc", 10: "inc"})
        a[29].events.update({8: "ais", 9: "ais"})
        # V1 and V2 of multiframe 65 go by without a multiframe phase: a decrement there, and an increment
        # and a decrement as the first pointer words after the loss
        a[32].events[65] = "dec"
        a[30].events[66] = "inc"
        a[33].events[66] = "dec"
        # an increment at 64 and a word with I bits 9, 7 and 5 inverted at 66, which is too soon after it
        # although the pointer word of 65 was never seen
        a[34].events.update({64: "inc", 66: ("err", 0b1010100000)})
        # the same word at 67, after a normal pointer that the loss made the first pointer word
        a[35].events.update({64: "inc", 67: ("err", 0b1010100000)})
        # from acquisition to the squelch, and after the relabelled source took over
        notes["truth"] = {p: [(0, 235 * FRAME)] for p in list(range(10)) + [11, 21, 22, 23, 28]}
        notes["truth"][10] = [(0, 11 * 4 * FRAME)]
        for p in (30, 32, 33):
            notes["truth"][p] = [(262 * FRAME, 270 * FRAME)]
        for p in (34, 35):
            notes["truth"][p] = [(0, 235 * FRAME), (262 * FRAME, 271 * FRAME)]
            notes.setdefault("loss_ptr", {})[p] = (a[p].ptr + 1) % 140
        for p in range(63):
            notes["truth"].setdefault(p, []).append((300 * FRAME, 320 * FRAME))
    else:
        frame = 2430 * n
        notes["truth"] = {p: [(0, sc["relabel"] * frame)] for p in range(63 * n)}
        for p in range(63 * n):
            if (p // 63) % 2 == 1:
                notes["truth"][p].append((sc["relabel"] * frame, sc["frames"] * frame))

    current = list(sources)
    for f in range(sc["frames"]):
        plans = []
        for s in range(n):
            squelch = sc["squelch"] is not None and sc["squelch"][0] <= f < sc["squelch"][1]
            au_ais = sc["au_ais"] is not None and sc["au_ais"][0] <= f < sc["au_ais"][1]
            mf_lost = sc["mf_lost"] is not None and sc["mf_lost"][0] <= f < sc["mf_lost"][1]
            # at N = 16 even slots change source with renew and odd slots are relabelled
            renew = f == sc["renew"] and (n == 1 or s % 2 == 0)
            relabel = f == sc["relabel"] and (n == 1 or s % 2 == 1)
            if renew:
                current[s] = lv.Source(rng, s, (s * 991 + 1500) % lv.VC4_BYTES, (s + 2) % 4,
                                       [(p * 53 + 7) % 140 for p in range(63)])
            if relabel:
                old = current[s]
                current[s] = lv.Source(rng, s, (old.au_offset + 700 + 13 * s) % lv.VC4_BYTES, old.mf_phase,
                                       [tu.ptr for tu in old.tu])
                for tu, prev in zip(current[s].tu, old.tu):
                    tu.gen.count = prev.gen.count
                    tu.gen.trace = prev.gen.trace
            plans.append(lv.SlotPlan(current[s], au_ais=au_ais, squelch=squelch, renew=renew, mf_lost=mf_lost))
        builder.frame(f, plans)
    notes["injected"][15] = 1 + 1 + 2 + 1
    return builder, notes


async def host_access(dut, tbl, index, write=0, wdata=0, limit=200000):
    """One table access; returns (err, rdata, cycles waited, played when answered)."""
    dut.reg_req.value = pack_req(1, write, tbl, index, wdata)
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        rsp = int(dut.reg_rsp.value)
        waited += 1
        if (rsp >> 33) & 1:
            break
        assert waited < limit, "table access never answered"
    result = ((rsp >> 32) & 1, rsp & 0xFFFFFFFF, waited, int(dut.read_played.value))
    await RisingEdge(dut.clk)
    dut.reg_req.value = 0
    return result


async def wait_played(dut, index):
    while int(dut.played.value) < index:
        await ClockCycles(dut.clk, 64)


async def watch_clearing(dut, box):
    """Counts cycles with a beat or a mark on vc12_o while the lane clears its RAMs after a reset."""
    width = len(dut.vc12)
    await RisingEdge(dut.clk)
    await ReadOnly()
    while int(dut.u_dut.init.value):
        value = int(dut.vc12.value)
        if (value >> (width - 1)) & 1 or (value >> PTR_BITS) & 0b111:
            box[0] += 1
        await RisingEdge(dut.clk)
        await ReadOnly()
    box[1] += 1


@cocotb.test()
async def lo_rx_run(dut):
    sc = scenario(N)
    log = {"reads": [], "checks": []}
    dut.play.value = 0
    dut.sweep.value = 0
    dut.cfg.value = pack_cfg()
    dut.commit.value = 0
    dut.reg_req.value = 0
    dut.sts_addr.value = 17 if N == 1 else 0
    dut.pub_addr.value = 15 if N == 1 else 0
    dut.hold_off.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    dut.hold_off.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1
    clearing = [0, 0]
    cocotb.start_soon(watch_clearing(dut, clearing))

    # an access in the first cycle after reset waits for the sweep
    err, _, waited, _ = await host_access(dut, TBL_LO_STS_A, 0)
    log["checks"].append(["first access after reset", err == 0 and waited >= 63 * N * 16, waited])

    # expected traces, then the refusals
    for p in range(63 * N):
        for i, byte in enumerate(TRACE):
            await host_access(dut, TBL_J2_EXP, p * 16 + i, 1, byte)
    err, value, _, _ = await host_access(dut, TBL_J2_EXP, 5 * 16 + 3)
    log["checks"].append(["J2 readback", err == 0 and value == TRACE[3], value])
    err, _, _, _ = await host_access(dut, TBL_J2_EXP, 63 * N * 16)
    log["checks"].append(["J2 index range", err == 1, err])
    err, _, _, _ = await host_access(dut, TBL_LO_STS_A, 2, 1, 0)
    log["checks"].append(["status write refused", err == 1, err])
    err, _, _, _ = await host_access(dut, TBL_J1_TX, 0)
    log["checks"].append(["foreign table refused", err == 1, err])
    err, _, _, _ = await host_access(dut, 5, 0)
    log["checks"].append(["other lane status refused", err == 1, err])

    dut.play.value = 1
    await ClockCycles(dut.clk, 10)
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    await ReadOnly()
    log["checks"].append(["busy after commit", int(dut.busy.value) == 1, 0])
    await RisingEdge(dut.clk)

    # a write between the commit and the flip waits, and stays in the shadow bank
    victim = 21 if N == 1 else 1
    err, _, waited, _ = await host_access(dut, TBL_J2_EXP, victim * 16 + 3, 1, 0x55)
    log["checks"].append(["write held while busy", err == 0 and waited > FRAME - 20, waited])
    err, value, _, _ = await host_access(dut, TBL_J2_EXP, victim * 16 + 3)
    log["checks"].append(["held write in shadow", value == 0x55, value])

    reset_done = False
    for frame in sc["reads"]:
        if sc["reset"] is not None and not reset_done and frame * FRAME > sc["reset"]:
            await wait_played(dut, sc["reset"])
            dut.rst_in_n.value = 0
            await ClockCycles(dut.clk, 7)
            dut.rst_in_n.value = 1
            cocotb.start_soon(watch_clearing(dut, clearing))
            err, _, waited, _ = await host_access(dut, TBL_LO_STS_A, 1)
            log["checks"].append(["access after mid-traffic reset", err == 0 and waited >= 63 * N * 16, waited])
            reset_done = True
        await wait_played(dut, frame * FRAME + FRAME // 3)
        for p in range(0, 63 * N, 1 if N == 1 else 37):
            for word in (0, 1):
                err, value, _, played = await host_access(dut, TBL_LO_STS_A, p * 2 + word)
                log["reads"].append([p, word, value, played])
        log.setdefault("j2", []).append([frame, int(dut.j2.value)])

    log["checks"].append(["no beat or mark while clearing", clearing[0] == 0 and clearing[1] == 1 + reset_done, clearing])
    await wait_played(dut, sc["frames"] * FRAME - 1)
    await ClockCycles(dut.clk, 20)
    await ReadOnly()
    log["sts"] = int(dut.sts.value)
    log["sts_addr"] = int(dut.sts_addr.value)
    log["pub_addr"] = int(dut.pub_addr.value)
    log["pub"] = int(dut.pub.value)
    log["changes"] = int(dut.changes.value)
    Path(os.environ["LO_RX_LOG"]).write_text(json.dumps(log))


def parse_capture(path):
    outputs = {}
    markers = []
    resets = 0
    with open(path) as fh:
        for line in fh:
            part = line.split()
            if part[0] == "B":
                pos, mfi, data, inc, dec, ndf, ptr, played = map(int, part[1:])
                outputs.setdefault(pos, []).append((mfi, data, inc, dec, ndf, resets, played))
            else:
                markers.append((part[0], int(part[1])))
                resets += part[0] == "R"
    return outputs, markers


class LaneReference:
    """Runs the reference receiver over the recorded TU-12 bytes of every position."""

    def __init__(self, builder, markers, tim_expected):
        self.builder = builder
        self.resets = []
        pending = None
        for kind, value in markers:
            if kind == "R":
                pending = value
            elif kind == "I" and pending is not None:
                self.resets.append((pending, value - 1))
                pending = None
        self.tim_expected = tim_expected

    def run(self, position, points=()):
        """Expected output segments (one per reset epoch), the final state and the host words at points."""
        tu, mon = lv.RefTu(), lv.RefMon(EXC_THR, DEG_THR)
        mon.tim_en = True
        expected = self.tim_expected(position, 0)
        segments = [[]]
        snaps = {}
        todo = sorted(points)
        epoch = 0
        for index, idx, data, truth, renew, squelch, gen, sync in self.builder.events.get(position, []):
            while todo and index > todo[0]:
                snaps[todo.pop(0)] = host_words(tu, mon)
            if epoch < len(self.resets) and index >= self.resets[epoch][0] - 8:
                reset_at, first = self.resets[epoch]
                if index < reset_at:
                    segments[-1].append(("maybe", index, None))
                    continue
                if index < first:
                    continue
                epoch += 1
                segments.append([])
                tu, mon = lv.RefTu(), lv.RefMon(EXC_THR, DEG_THR)
                mon.tim_en = True
                tu.gen = gen
                expected = self.tim_expected(position, epoch)
            out = tu.byte(idx, data, renew, squelch, gen, sync)
            if tu.state != tu.NORM or squelch:
                mon.lost()
            if out is not None:
                mfi, byte, inc, dec, ndf, j2_idx, early = out
                mon.byte(mfi, byte, ndf, j2_idx, early, expected)
                defects = defects_of(tu, mon)
                segments[-1].append(("out", index, (mfi, byte, int(inc), int(dec), int(ndf)), truth,
                                     ((defects >> 4) & 1, (defects >> 5) & 1)))
        for point in todo:
            snaps[point] = host_words(tu, mon)
        return segments, tu, mon, snaps


def host_words(tu, mon):
    word0 = defects_of(tu, mon) | (mon.accepted("label") << 8) | (mon.accepted("erdi") << 11)
    word0 |= (mon.accepted("rfi") << 14) | (tu.state << 16) | (tu.ptr << 24)
    word1 = (mon.rei_total << 16) | (mon.bip_total & 0xFFFF)
    return word0, word1


def defects_of(tu, mon, squelch=False):
    masked = tu.state != tu.NORM or squelch
    ais = tu.state == tu.AIS or squelch
    lop = tu.state == tu.LOP and not squelch
    label = mon.accepted("label")
    uneq = not masked and label == 0
    plm = not masked and label not in (0, LABEL_EXP, 1)
    tim = not masked and mon.tim
    rdi = not masked and mon.accepted("rdi") == 1
    bits = [ais, lop, uneq, tim, plm, mon.exc, mon.deg, rdi]
    return sum(int(b) << (7 - i) for i, b in enumerate(bits))


def check_lane(builder, notes, capture, log_path, n):
    log = json.loads(Path(log_path).read_text())
    failures = [c for c in log["checks"] if not c[1]]
    assert not failures, f"directed checks failed: {failures}"
    outputs, markers = parse_capture(capture)
    reset_count = sum(1 for kind, _ in markers if kind == "R")

    def tim_expected(position, epoch):
        if epoch > 0:
            return [0] * 16
        return TRACE

    ref = LaneReference(builder, markers, tim_expected)
    assert len(ref.resets) == (1 if n == 1 else 0), "mid-traffic reset not seen in the capture"
    reads = {}
    for p, word, value, played in log["reads"]:
        reads.setdefault(p, []).append((word, value, played))
    mismatches = []
    delivered = 0
    checked = 0
    for position in range(63 * n):
        points = [played - READ_LAG for _, _, played in reads.get(position, [])]
        segments, _, _, snaps = ref.run(position, points)
        got = outputs.get(position, [])
        got_segments = [[] for _ in range(reset_count + 1)]
        for item in got:
            got_segments[item[5]].append(item[:5])
        for seg_index, (want, have) in enumerate(zip(segments, got_segments)):
            certain = [w[2] for w in want if w[0] == "out"]
            maybe = [w for w in want if w[0] == "maybe"]
            if maybe and seg_index < len(segments) - 1:
                cut = [w[2] for w in want if w[0] == "out" and w[1] < min(m[1] for m in maybe)]
                ok = have[:len(cut)] == cut and len(have) - len(cut) <= len(maybe)
            else:
                ok = have == certain
            if not ok:
                first = next((i for i, (a, b) in enumerate(zip(have, certain)) if a != b),
                             min(len(have), len(certain)))
                mismatches.append((position, seg_index, len(have), len(certain), first,
                                   have[first:first + 2], certain[first:first + 2]))
            delivered += len(have)
        for low, stop in notes["truth"].get(position, []):
            outs = [w for w in segments[0] if w[0] == "out" and low <= w[1] < stop]
            assert outs, f"position {position} never acquired"
            start = outs[0][1]
            truth = [(ev[3], ev[2]) for ev in builder.events[position]
                     if start <= ev[0] < stop and ev[3] is not None]
            got_truth = [(w[2][0], w[2][1]) for w in outs]
            assert got_truth == truth, \
                f"position {position}: VC-12 bytes from {low} not delivered exactly once in order"

        # host status words against the reference at the instant of each read
        for word, value, played in reads.get(position, []):
            if any(r[0] - 8 <= played <= r[1] + 8 for r in ref.resets):
                continue
            want = snaps[played - READ_LAG][word]
            mask = 0xFFFFFF7F if word == 0 else 0xFFFFFFFF
            assert value & mask == want & mask, \
                f"status word {word} of {position} at {played}: {value:08x} != {want:08x}"
            checked += 1
    assert not mismatches, f"{len(mismatches)} positions differ from the reference, first {mismatches[:3]}"
    assert delivered > 0
    assert checked >= len(log["reads"]) // 2, "too few status reads could be checked"

    # published count and status port at the end of the run
    _, tu, mon, _ = ref.run(log["pub_addr"])
    assert (log["pub"] >> 2) & 0xFF == mon.bip_total & 0xFF, "published BIP-2 count"
    _, tu, mon, _ = ref.run(log["sts_addr"])
    assert log["sts"] == defects_of(tu, mon), "status port"
    return log


def scenario_checks(builder, notes, log, capture):
    """Spec-level expectations of the N=1 timeline, independent of the reference receiver."""
    reads = {}
    for p, word, value, played in log["reads"]:
        reads.setdefault((p, word), []).append((played, value))

    def at(p, word, frame):
        for played, value in reads[(p, word)]:
            if frame * FRAME <= played < (frame + 1) * FRAME:
                return value
        raise AssertionError(f"no read of {p} in frame {frame}")

    w = lambda p: at(p, 0, 236)
    assert (w(17) >> 5) & 1, "UNEQ not declared for label 000"
    assert (w(18) >> 3) & 1, "PLM not declared for label 011"
    assert (w(20) >> 4) & 1, "TIM not declared for a foreign trace"
    assert not (w(31) >> 4) & 1, "TIM declared on messages that fail the CRC-7 check"
    assert not (w(21) >> 4) & 1, "an uncommitted expected trace went live"
    assert (w(19) & 1), "RDI not accepted"
    assert (w(24) >> 2) & 1, "BIP-2 excessive not declared"
    assert (w(25) >> 1) & 1 and not (w(25) >> 2) & 1, "BIP-2 degraded expected without excessive"
    assert (w(26) >> 11) & 7 == 0b101, "ERDI code not accepted"
    assert (w(27) >> 14) & 1, "RFI not accepted"
    assert w(22) >> 24 == 139 and w(23) >> 24 == 0, "pointer wrap on decrement or increment"
    assert w(11) >> 24 == 77 and w(12) >> 24 == 50 and w(21) >> 24 == 20, "new pointers not taken"
    assert all((w(p) >> 16) & 3 == 0 for p in range(30)), "a position is not in NORM"
    assert at(15, 1, 236) & 0xFFFF == notes["injected"][15], "BIP-2 count differs from the injected errors"
    assert at(16, 1, 236) >> 16 == 4, "REI count differs from the REI bits sent"
    assert (at(14, 0, 66) >> 16) & 3 == 2, "eight invalid pointers did not give LOP"
    assert (at(13, 0, 66) >> 16) & 3 == 0, "AIS then three equal pointers did not return to NORM"
    for p in range(0, 63, 9):
        assert (at(p, 0, 242) >> 7) & 1, "squelch did not show TU-AIS"
    assert all((at(p, 0, 290) >> 16) & 3 == 0 for p in range(63)), "lane not back in NORM after the source change"
    for p, ptr in notes["loss_ptr"].items():
        assert at(p, 0, 272) >> 24 == ptr, f"position {p}: a word too soon after an increment moved the pointer"
    assert log["changes"] > 0

    # the selected VC-12's J2 is accepted only after three whole messages
    j2 = dict(log["j2"])
    trace = sum(b << (8 * i) for i, b in enumerate(TRACE_OTHER))
    assert not j2[120] >> 129, "J2 accepted before three messages could arrive"
    assert j2[236] >> 129 and j2[236] & ((1 << 128) - 1) == trace, f"accepted J2 0x{j2[236]:x}"

    # after AU-AIS and a source change with renew, every path resumes on its first pointer
    renew_checks(capture, 274, range(63), 2430)


def renew_checks(capture, frame, positions, frame_cycles):
    outputs, _ = parse_capture(capture)
    start = frame * frame_cycles
    worst = 0
    for p in positions:
        # beats already in the pipeline at the frame start still leave from the old source
        first = next(o for o in outputs[p] if o[6] >= start + 16)
        assert first[4] == 1, f"position {p}: first byte after the source change lacks the ndf mark"
        worst = max(worst, first[6] - start)
    assert worst <= 6 * frame_cycles, f"a path waited {worst / frame_cycles:.2f} frames after the source change"
    print(f"longest wait after renew: {worst / frame_cycles:.2f} frames")


def run_lane(n, seed, name):
    import cpd_sim
    builder, notes = build_stream(n, seed)
    work = cpd_sim.BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    capture = work / "capture.txt"
    log_path = work / "log.json"
    builder.write(beats)
    sources = cpd_sim.rtl_files("lorx") + [HERE / "cpd_lo_rx_tb.sv"]
    cpd_sim.run("cpd_lo_rx_tb", sources, "test_lo_rx", name, n=n, seed=seed, testcase="lo_rx_run",
                plusargs=[f"+beats={beats}", f"+capture={capture}"],
                test_dir=HERE, extra_env={"LO_RX_LOG": str(log_path)}, public=["cpd_lo_rx.init"])
    log = check_lane(builder, notes, capture, log_path, n)
    return builder, notes, log, capture


# The lane's beats trail the timing generator, whose frame end flips the settings, by about 24 cycles. The
# flips lead the lane's frame starts by a row and more instead, so that every position has bytes after a flip
# and before the frame start it is meant for.
FLIP_LEAD = 300
OWN_FRAME_SEED = 11


@cocotb.test()
async def lo_rx_own_frame_run(dut):
    """Plays the N = 1 line with consequent TU-AIS enables flipped FLIP_LEAD beats ahead of frame starts."""
    flips = json.loads(os.environ["LO_RX_FLIPS"])
    end = int(os.environ["LO_RX_END"])
    dut.play.value = 0
    dut.sweep.value = 0
    dut.cfg.value = pack_cfg()
    dut.commit.value = 0
    dut.reg_req.value = 0
    dut.sts_addr.value = 0
    dut.pub_addr.value = 0
    dut.hold_off.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    dut.hold_off.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1
    for p in range(63 * N):
        for i, byte in enumerate(TRACE):
            await host_access(dut, TBL_J2_EXP, p * 16 + i, 1, byte)
    dut.play.value = 1
    await ClockCycles(dut.clk, 10)
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0

    # each setting is in force from the cycle in which its beat is played
    for index, word in flips:
        await wait_played(dut, index - 200)
        await ReadOnly()
        while int(dut.played.value) != index - 1:
            await RisingEdge(dut.clk)
            await ReadOnly()
        await RisingEdge(dut.clk)
        dut.cfg.value = word
    await wait_played(dut, end)


def own_frame_plan(ref):
    """Flips of ais_on_uneq and ais_on_tim at frames where UNEQ on 17 and TIM on 20 hold in the reference."""
    settled = 0
    for position, bit in ((17, 1), (20, 0)):
        outs = [w for w in ref.run(position)[0][0] if w[0] == "out" and w[1] < 236 * FRAME]
        settled = max(settled, max(w[1] for w in outs if not w[4][bit]) // FRAME + 2)
    plan = {settled: {"ais_on_uneq": 1}, settled + 2: {"ais_on_tim": 1}, settled + 3: {"ais_on_uneq": 0},
            settled + 5: {"ais_on_tim": 0}}
    assert settled + 8 < 236, f"UNEQ and TIM settle only in frame {settled}"
    return plan, settled + 7


def test_lo_rx_own_frame():
    import cpd_sim
    builder, _ = build_stream(1, OWN_FRAME_SEED)
    ref = LaneReference(builder, [], lambda position, epoch: TRACE)
    plan, end_frame = own_frame_plan(ref)
    settings = {"ais_on_tim": 0, "ais_on_uneq": 0}
    flips, starts = [], []
    for frame in sorted(plan):
        settings = {**settings, **plan[frame]}
        flips.append([frame * FRAME - FLIP_LEAD, pack_cfg(**settings)])
        starts.append((frame * FRAME, dict(settings)))

    name = "lo_rx_own_frame"
    work = cpd_sim.BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    capture = work / "capture.txt"
    builder.write(beats)
    sources = cpd_sim.rtl_files("lorx") + [HERE / "cpd_lo_rx_tb.sv"]
    cpd_sim.run("cpd_lo_rx_tb", sources, "test_lo_rx", name, n=1, seed=OWN_FRAME_SEED, testcase="lo_rx_own_frame_run",
                plusargs=[f"+beats={beats}", f"+capture={capture}"], test_dir=HERE,
                extra_env={"LO_RX_FLIPS": json.dumps(flips), "LO_RX_END": str(end_frame * FRAME)},
                public=["cpd_lo_rx.init"])

    def in_force(index, lead=0):
        now = {"ais_on_tim": 0, "ais_on_uneq": 0}
        for start, values in starts:
            if index >= start - lead:
                now = values
        return now

    def passes(w, lead=0):
        tim, uneq = w[4]
        now = in_force(w[1], lead)
        return not (tim and now["ais_on_tim"]) and not (uneq and now["ais_on_uneq"])

    # every VC-12 byte played two frames before the end, with the settings of its own frame
    outputs, _ = parse_capture(capture)
    cut = (end_frame - 2) * FRAME
    exposed = 0
    dropped = {17: set(), 20: set()}
    for position in range(63):
        outs = [w for w in ref.run(position)[0][0] if w[0] == "out" and w[1] < cut]
        want = [w[2] for w in outs if passes(w)]
        have = [o[:5] for o in outputs.get(position, [])][:len(want)]
        first = next((i for i, (a, b) in enumerate(zip(have, want)) if a != b), None)
        assert len(have) == len(want) and first is None, \
            f"position {position}: byte {first} of {len(want)} is {have[first:first + 2]}, expected {want[first:first + 2]}"
        exposed += sum(passes(w) != passes(w, FLIP_LEAD) for w in outs)
        if position in dropped:
            dropped[position] = {w[1] // FRAME for w in outs if not passes(w)}
    settled = min(plan)
    assert dropped == {17: {settled, settled + 1, settled + 2}, 20: {settled + 2, settled + 3, settled + 4}}, dropped
    assert exposed > 0, "no byte behind a flip belongs to the frame before it"


def test_lo_rx_n1():
    builder, notes, log, capture = run_lane(1, 11, "lo_rx_n1")
    scenario_checks(builder, notes, log, capture)


def test_lo_rx_n16():
    _, _, _, capture = run_lane(16, 5, "lo_rx_n16")
    renew_checks(capture, 13, [p for p in range(63 * 16) if (p // 63) % 2 == 0], 2430 * 16)


# an MSP switch from a healthy west line to the east line, which carries a few defects of its own
HIT_FRAMES = 64
HIT_SWITCH = 28
HIT_LENGTH = 5
HIT_AIS_LONG = 5
HIT_AIS_NEW = 9
HIT_AIS_OLD = 12
HIT_NO_PTR = 16
HIT_LOP = 20
HIT_UNEQ = 24
HIT_READS = {"during": 30, "after": 35, "declared": 41, "lop": 62}
HIT_LATENCY = 16 + 63


def build_hit_lines(seed):
    rng = random.Random(seed)
    west = lv.Source(rng, 0, 100, 0, [(p * 37 + 3) % 140 for p in range(63)])
    east = lv.Source(rng, 0, 1500, 2, [(p * 53 + 7) % 140 for p in range(63)])
    for src in (west, east):
        for tu in src.tu:
            tu.events[0] = ("ndf", tu.ptr)
    # east multiframe m spans frames 4m - 2 to 4m + 1, west multiframe m frames 4m to 4m + 3
    east.tu[HIT_AIS_LONG].events.update({m: "ais" for m in range(0, 40)})
    east.tu[HIT_AIS_NEW].events.update({m: "ais" for m in range(8, 40)})
    east.tu[HIT_NO_PTR].events.update({m: "inv" for m in range(4, 7)})
    east.tu[HIT_LOP].events.update({m: "inv" for m in range(5, 40)})
    west.tu[HIT_AIS_OLD].events.update({m: "ais" for m in range(4, 40)})
    west.tu[HIT_UNEQ].gen.label = 0b000
    east.tu[HIT_UNEQ].gen.label = 0b000
    line_w = lv.LineBuilder(1)
    line_e = lv.LineBuilder(1)
    for f in range(HIT_FRAMES):
        line_w.frame(f, [lv.SlotPlan(west)])
        line_e.frame(f, [lv.SlotPlan(east, renew=(f == HIT_SWITCH))])
    return line_w, line_e


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def lo_rx_hit_run(dut):
    log = {"reads": []}
    dut.play.value = 0
    dut.sweep.value = 1
    dut.cfg.value = pack_cfg(tim_en=0)
    dut.commit.value = 0
    dut.reg_req.value = 0
    dut.sts_addr.value = 0
    dut.pub_addr.value = 0
    dut.hold_off.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    dut.hold_off.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1
    await host_access(dut, TBL_LO_STS_A, 0)
    dut.play.value = 1
    for name, frame in HIT_READS.items():
        await wait_played(dut, frame * FRAME + FRAME // 3)
        for p in range(63):
            _, value, _, played = await host_access(dut, TBL_LO_STS_A, p * 2)
            log["reads"].append([name, p, value, played])
    await wait_played(dut, HIT_FRAMES * FRAME - 1)
    Path(os.environ["LO_RX_LOG"]).write_text(json.dumps(log))


def pointer_words(record, start):
    """Beat index of every V2 from start on whose V1 also came at or after start, with the word."""
    words = []
    v1 = None
    for index, idx, data, *_ in record:
        if index < start:
            continue
        if idx == 0:
            v1 = data
        elif idx == 36 and v1 is not None:
            words.append((index, v1, data))
            v1 = None
    return words


def hit_checks(line_e, capture, log):
    switch = HIT_SWITCH * FRAME
    hit_start = switch + 9
    hit_end = (HIT_SWITCH + HIT_LENGTH) * FRAME
    sts, pub, changes = {}, {}, []
    with open(capture) as fh:
        for line in fh:
            part = line.split()
            if part[0] == "S":
                sts.setdefault(int(part[1]), []).append(int(part[2]))
            elif part[0] == "P":
                pub.setdefault(int(part[1]), []).append(int(part[2]))
            elif part[0] == "C":
                changes.append(int(part[1]))

    # instants the rules give, taken from what the east line sent
    first_byte = {p: next(e[0] for e in line_e.events[p] if e[0] >= switch) for p in range(63)}
    ais_words = [w for w in pointer_words(line_e.events[HIT_AIS_NEW], switch) if w[1] == w[2] == 0xFF]
    ais_declared = ais_words[2][0]
    lop_declared = pointer_words(line_e.events[HIT_LOP], switch)[7][0]
    expected_changes = sorted([first_byte[HIT_AIS_LONG], first_byte[HIT_AIS_OLD], ais_declared, lop_declared])
    last = HIT_FRAMES * FRAME - 1

    # the selector sees the hit on every position and nothing after it on a healthy one
    quiet = [p for p in range(63) if p not in (HIT_AIS_LONG, HIT_AIS_NEW, HIT_LOP)]
    visits = (hit_end - 10 - hit_start - HIT_LATENCY) // 63 - 1
    for p in range(63):
        seen = [t for t in sts.get(p, []) if hit_start + HIT_LATENCY <= t < hit_end - 10]
        assert len(seen) >= visits, f"position {p}: hit seen by the selector {len(seen)} times, {visits} expected"
    for p in quiet:
        early = p != HIT_AIS_OLD
        late = [t for t in sts.get(p, []) if (early and t < hit_start) or t >= hit_end + HIT_LATENCY]
        assert not late, f"position {p}: selector TU-AIS outside the hit at {late[:3]}"

    # RDI only for the real defects, from the instants they are declared, and UNEQ on both lines throughout
    for p in range(63):
        if p not in (HIT_AIS_LONG, HIT_AIS_NEW, HIT_AIS_OLD, HIT_LOP, HIT_UNEQ):
            assert not pub.get(p), f"position {p}: RDI at {pub[p][:3]} from the hit alone"
    for p, start in ((HIT_AIS_LONG, first_byte[HIT_AIS_LONG]), (HIT_AIS_NEW, ais_declared),
                     (HIT_LOP, lop_declared)):
        times = pub.get(p, [])
        assert times, f"position {p}: no RDI"
        assert start <= times[0] <= start + HIT_LATENCY, f"position {p}: RDI from {times[0]}, declared at {start}"
    old = pub.get(HIT_AIS_OLD, [])
    assert old and old[0] < switch, "TU-AIS of the old line sent no RDI before the switch"
    assert old[-1] <= first_byte[HIT_AIS_OLD] + HIT_LATENCY, f"RDI of the old line's TU-AIS lasted to {old[-1]}"
    uneq = pub.get(HIT_UNEQ, [])
    watch = (HIT_SWITCH - 2) * FRAME
    gaps = [(a, b) for a, b in zip([watch] + uneq, uneq + [last]) if b - a > 63 + 8]
    assert not gaps, f"RDI of UNEQ on both lines broke off between {gaps[:3]}"

    # one change pulse for each defect that appeared or went, none for the hit
    assert len(changes) == len(expected_changes), f"change pulses at {changes}, expected near {expected_changes}"
    for seen, expected in zip(changes, expected_changes):
        assert expected <= seen <= expected + 16, f"change pulse at {seen}, expected at {expected}"

    # host word 0: bit 15 for exactly the hit, bit 7 for the declared TU-AIS, bit 6 for TU-LOP
    reads = {(name, p): (value, played) for name, p, value, played in log["reads"]}
    ais_by = {"during": {HIT_AIS_LONG}, "after": {HIT_AIS_LONG}, "declared": {HIT_AIS_LONG, HIT_AIS_NEW},
              "lop": {HIT_AIS_LONG, HIT_AIS_NEW}}
    for (name, p), (value, played) in reads.items():
        assert (value >> 15) & 1 == int(hit_start < played < hit_end), f"{name}: hit bit of {p} is {value >> 15 & 1}"
        assert (value >> 7) & 1 == int(p in ais_by[name]), f"{name}: TU-AIS bit of {p} in 0x{value:08x}"
        assert (value >> 5) & 1 == int(p == HIT_UNEQ), f"{name}: UNEQ bit of {p} in 0x{value:08x}"
    value, _ = reads[("lop", HIT_LOP)]
    assert (value >> 6) & 1 and (value >> 16) & 3 == 2, f"TU-LOP of the east line not shown: 0x{value:08x}"
    print(f"RDI of the TU-AIS that began in the hit: {(ais_declared - switch) / FRAME:.2f} frames after the switch")


def test_lo_rx_hit():
    import cpd_sim
    line_w, line_e = build_hit_lines(7)
    work = cpd_sim.BUILD / "lo_rx_hit"
    work.mkdir(parents=True, exist_ok=True)
    west, east = work / "west.hex", work / "east.hex"
    capture = work / "capture.txt"
    log_path = work / "log.json"
    line_w.write(west)
    line_e.write(east)
    sources = cpd_sim.rtl_files("lorx") + [HERE / "cpd_lo_rx_tb.sv"]
    cpd_sim.run("cpd_lo_rx_tb", sources, "test_lo_rx", "lo_rx_hit", n=1, seed=7, testcase="lo_rx_hit_run",
                plusargs=[f"+beats={west}", f"+beats_b={east}", f"+switch={HIT_SWITCH * FRAME}",
                          f"+watch={(HIT_SWITCH - 2) * FRAME}", f"+capture={capture}"],
                test_dir=HERE, extra_env={"LO_RX_LOG": str(log_path)}, public=["cpd_lo_rx.init"])
    hit_checks(line_e, capture, json.loads(log_path.read_text()))


# per position, one V5 or K4 field and its new value, sent in runs of multiframes that alternate with the old one
PERSIST_FRAMES = 136
PERSIST_START = 8
PERSIST_RUNS = [4, 3, 5, 4, 2, 6]
PERSIST_CASES = {3: ("label", 0b000), 4: ("label", 0b011), 5: ("rdi", 1), 6: ("rfi", 1), 7: ("erdi", 0b101)}
PERSIST_GUARD = 32


def build_persist_line(seed):
    rng = random.Random(seed)
    source = lv.Source(rng, 0, 100, 0, [(p * 37 + 3) % 140 for p in range(63)])
    for tu in source.tu:
        tu.events[0] = ("ndf", tu.ptr)
    for p, (name, value) in PERSIST_CASES.items():
        old = getattr(source.tu[p].gen, name)
        m = PERSIST_START
        for i, run in enumerate(PERSIST_RUNS):
            source.tu[p].events[m] = set_attr(name, value if i % 2 == 0 else old)
            m += run
    line = lv.LineBuilder(1)
    for f in range(PERSIST_FRAMES):
        line.frame(f, [lv.SlotPlan(source)])
    return line


def persist(values, count, initial):
    """Accepted value after each arrival, taken once it arrived in `count` multiframes in a row, the first included."""
    accepted, last, run = initial, None, 0
    out = []
    for v in values:
        run = run + 1 if v == last else 1
        last = v
        if run >= count:
            accepted = v
        out.append(accepted)
    return out


@cocotb.test()
async def lo_rx_persist_run(dut):
    log = {"reads": []}
    dut.play.value = 0
    dut.sweep.value = 0
    dut.cfg.value = pack_cfg(tim_en=0)
    dut.commit.value = 0
    dut.reg_req.value = 0
    dut.sts_addr.value = 0
    dut.pub_addr.value = 0
    dut.hold_off.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    dut.hold_off.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1
    await host_access(dut, TBL_LO_STS_A, 0)
    dut.play.value = 1

    # four reads per frame, so every multiframe has reads clear of each position's V5 and K4
    for step in range(4 * PERSIST_START * 4, 4 * (PERSIST_FRAMES - 1)):
        await wait_played(dut, step * FRAME // 4 + 100)
        for p in PERSIST_CASES:
            _, value, _, played = await host_access(dut, TBL_LO_STS_A, p * 2)
            log["reads"].append([p, value, played])
    Path(os.environ["LO_RX_LOG"]).write_text(json.dumps(log))


def persist_checks(line, log):
    field = {"label": lambda v5: (v5 >> 1) & 7, "rdi": lambda v5: v5 & 1, "rfi": lambda v5: (v5 >> 4) & 1,
             "erdi": lambda k4: (k4 >> 1) & 7}
    initial = {"label": 0b010, "rdi": 0, "rfi": 0, "erdi": 0}
    for p, (name, value) in PERSIST_CASES.items():
        mfi = lv.MFI_K4 if name == "erdi" else 0
        arrivals = [(index, field[name](data)) for index, _, data, truth, *_ in line.events[p] if truth == mfi]
        values = [v for _, v in arrivals]
        accepted = persist(values, 5, initial[name])

        # the stimulus must hold the runs it was built with, so that both the fourth and the fifth are met
        runs = []
        for v in values:
            if runs and runs[-1][0] == v:
                runs[-1][1] += 1
            else:
                runs.append([v, 1])
        new_runs = [count for v, count in runs if v == value]
        assert new_runs == PERSIST_RUNS[0::2], f"position {p}: runs of {name} sent {runs}"

        judged = set()
        for q, word, played in log["reads"]:
            if q != p:
                continue
            near = [i for i, (index, _) in enumerate(arrivals) if abs(index - played) < PERSIST_GUARD]
            if near:
                continue
            done = [i for i, (index, _) in enumerate(arrivals) if index <= played - PERSIST_GUARD]
            if not done:
                continue
            i = done[-1]
            want = accepted[i]
            where = f"position {p} {name} after arrival {i} (sent {values[max(0, i - 6):i + 1]}) read at {played}"
            if name == "label":
                assert (word >> 8) & 7 == want, f"{where}: accepted label {(word >> 8) & 7:03b}, expected {want:03b}"
                assert (word >> 5) & 1 == int(want == 0), f"{where}: UNEQ in 0x{word:08x}"
                plm = want not in (0b000, 0b001, LABEL_EXP)
                assert (word >> 3) & 1 == int(plm), f"{where}: PLM in 0x{word:08x}"
            elif name == "rdi":
                assert word & 1 == want, f"{where}: RDI in 0x{word:08x}"
            elif name == "rfi":
                assert (word >> 14) & 1 == want, f"{where}: RFI in 0x{word:08x}"
            else:
                assert (word >> 11) & 7 == want, f"{where}: K4 code {(word >> 11) & 7:03b}, expected {want:03b}"
            judged.add(i)

        # every arrival from the first new value on is followed by a read before the next one
        first = values.index(value)
        missing = [i for i in range(first, len(arrivals) - 1) if i not in judged]
        assert not missing, f"position {p}: no read after arrivals {missing}"


def test_lo_rx_persist():
    import cpd_sim
    line = build_persist_line(17)
    work = cpd_sim.BUILD / "lo_rx_persist"
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    log_path = work / "log.json"
    line.write(beats)
    sources = cpd_sim.rtl_files("lorx") + [HERE / "cpd_lo_rx_tb.sv"]
    cpd_sim.run("cpd_lo_rx_tb", sources, "test_lo_rx", "lo_rx_persist", n=1, seed=17, testcase="lo_rx_persist_run",
                plusargs=[f"+beats={beats}"], test_dir=HERE, extra_env={"LO_RX_LOG": str(log_path)},
                public=["cpd_lo_rx.init"])
    persist_checks(line, json.loads(log_path.read_text()))


# a VC-4 with a TU-3 in TUG-3 1 and TU-12s in TUG-3s 0 and 2, behind an AU-4 that moves once each way
TBL_VC3_STS = 15
TBL_VC3_J1_EXP = 17
TBL_VC3_J1_RX = 18
VC3_K = 1
VC3_FRAMES = 72
VC3_AU_INC = 14
VC3_AU_DEC = 24
VC3_AU_PTR = 522
# VC-4 container number: TU-3 pointer action
VC3_TU_EVENTS = {35: "inc", 45: "dec", 50: "dec"}
# VC-3 number: bytes hit after its B3 was taken, so the next VC-3's B3 shows them
VC3_ERRORS = {10: [(300, 0x01)], 11: [(500, 0x81)], 25: [(400, 0xFF)], 26: [(100, 0x01), (200, 0x10)]}
VC3_REI = {12: 3, 13: 8, 30: 5, 31: 12}
VC3_TRACE_SELECT = 2
VC3_TRACE_FIX = 68
VC3_STS_READ = 60
# LOM of the carrying VC-4, whose status leads and trails the squelch on the stream by 20 cycles, then a squelch
# for another reason
VC3_LOM = (30, 34)
VC3_LOM_LEAD = 20
VC3_SQUELCH = (64, 66)


class RandomC3:
    def __init__(self, rng):
        self.rng = rng

    def next(self):
        return self.rng.integers(0, 256, m3.C3_BYTES, dtype=np.uint8)


class NominalE1:
    def __init__(self, rng):
        self.rng = rng

    def bits_for_multiframe(self, number):
        return mvc12.NOMINAL_BITS

    def take(self, count):
        return self.rng.integers(0, 2, count, dtype=np.uint8)


class ScriptedVc3(m3.Vc3Source):
    def __init__(self, c3s, rei):
        super().__init__(c3s)
        self.rei_script = rei

    def next(self):
        self.rei = self.rei_script.get(self.number, 0)
        return super().next()


class Vc3Line:
    """Lane input at N = 1: model VC-4 containers behind a labelled AU-4, with the model's TU-3 receiver fed."""

    SPLIT = 6 * msdh.VC4_COLS

    def __init__(self, seed):
        rng = np.random.default_rng(seed)
        tu12s = [None] * 63
        for p in range(63):
            if p // 21 != VC3_K:
                source = mvc12.Vc12Source(NominalE1(rng), j2_text=f"CPD VC12 {p}")
                tu12s[p] = mstm.Tu12Placer(source, pointer=(p * 29) % 140)
        self.vc3 = ScriptedVc3(RandomC3(rng), VC3_REI)
        self.vc3.errors = {m: list(e) for m, e in VC3_ERRORS.items()}
        self.tu3 = m3.Tu3Placer(self.vc3, ndf=True)
        self.vc4 = m3.MixedVc4Source(tu12s, {VC3_K: self.tu3}, npi=True, phase=0)
        self.receiver = m3.Tu3Receiver()
        # the lane arms its interpreter when the TUG-3 becomes TU-3-structured, at the first frame start
        self.receiver.interp.arm()
        self.received = []
        record = self.receiver.monitor.vc3

        def keep(vc3):
            self.received.append(np.asarray(vc3, np.uint8).reshape(-1).copy())
            record(vc3)
        self.receiver.monitor.vc3 = keep
        self.layout = lv.BeatLayout(1)
        self.beats = []
        self.containers = 0
        self.index = (self.SPLIT - 3 * VC3_AU_PTR) % msdh.VC4_BYTES
        self.current = self._next_container()
        self.row_frames = {1: {}, 3: {}}
        self.scripted = True

    def _next_container(self):
        if self.containers in VC3_TU_EVENTS:
            self.tu3.script(VC3_TU_EVENTS[self.containers])
        vc4 = self.vc4.next()
        self.receiver.frame(vc4[m3.TUG3_VC4_INDEX[VC3_K]])
        self.containers += 1
        return vc4

    def _take(self):
        number, index = self.containers - 1, self.index
        data = int(self.current[index])
        self.index += 1
        if self.index == msdh.VC4_BYTES:
            self.current = self._next_container()
            self.index = 0
        return data, number, index

    def frame(self, f):
        event = "inc" if f == VC3_AU_INC else "dec" if f == VC3_AU_DEC else None
        lom = VC3_LOM[0] <= f < VC3_LOM[1]
        squelch = int(lom or VC3_SQUELCH[0] <= f < VC3_SQUELCH[1])
        if not self.scripted:
            event, lom, squelch = None, False, 0
        lay = self.layout
        for row in range(9):
            for col in range(270):
                fs = int(row == 0 and col == 0)
                if col < 9 and row != 3:
                    self.beats.append(lay.pack(fs=fs, row=row, col=col, soh=1))
                    continue
                if (col < 9 and not (col >= 6 and event == "dec")) or (event == "inc" and 9 <= col < 12 and row == 3):
                    self.beats.append(lay.pack(row=row, col=col, hptr=int(col < 9), squelch=squelch * int(col < 9)))
                    continue
                data, number, index = self._take()
                vrow, vcol = divmod(index, msdh.VC4_COLS)
                if vrow in self.row_frames and vcol >= 3 and (vcol - 3) % 3 == VC3_K:
                    self.row_frames[vrow].setdefault(number, set()).add(f)
                self.beats.append(lay.pack(row=row, col=col, hptr=int(col < 9), pl=1, j1=int(index == 0), data=data,
                                           mf_valid=int(not lom), mf=self.vc4.phase_of(number), vc4_col=vcol,
                                           vc4_row=vrow, squelch=squelch))

    def write(self, path):
        digits = (self.layout.width + 3) // 4
        with open(path, "w") as fh:
            for b in self.beats:
                fh.write(f"{b:0{digits}x}\n")


async def toggle_tim_en(dut, frames):
    """Flips cfg.tim_en early in each of the given frames."""
    tim_en = 1
    for f in frames:
        await wait_played(dut, f * FRAME)
        tim_en ^= 1
        dut.cfg.value = pack_cfg(tim_en=tim_en)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def lo_rx_vc3_run(dut):
    log = {"checks": [], "sts": [], "lo_sts": [], "trace": []}
    t = VC3_K
    dut.play.value = 0
    dut.sweep.value = 0
    dut.cfg.value = pack_cfg()
    dut.commit.value = 0
    dut.reg_req.value = 0
    dut.sts_addr.value = 0
    dut.pub_addr.value = 0
    dut.hold_off.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    dut.hold_off.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1

    # expected trace, committed, and the refused accesses
    trace = m3.trace_frame("CPD VC3")
    for i, byte in enumerate(trace):
        err, _, _, _ = await host_access(dut, TBL_VC3_J1_EXP, t * 64 + i, 1, byte)
        log["checks"].append([f"J1 expected write {i}", err == 0, err])
    err, value, _, _ = await host_access(dut, TBL_VC3_J1_EXP, t * 64 + 5)
    log["checks"].append(["J1 expected readback", err == 0 and value == trace[5], value])
    for name, tbl, index, write in (("status write", TBL_VC3_STS, 2 * t, 1), ("status range", TBL_VC3_STS, 2 * 3, 0),
                                    ("expected range", TBL_VC3_J1_EXP, 3 * 64, 0), ("trace write", TBL_VC3_J1_RX, 64 * t, 1),
                                    ("trace range", TBL_VC3_J1_RX, 3 * 64 + 1, 0)):
        err, _, _, _ = await host_access(dut, tbl, index, write, 0)
        log["checks"].append([f"{name} refused", err == 1, err])
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    dut.play.value = 1
    toggles = [int(f) for f in os.environ.get("LO_RX_TIM_TOGGLE", "").split(",") if f]
    if toggles:
        cocotb.start_soon(toggle_tim_en(dut, toggles))

    await wait_played(dut, VC3_TRACE_SELECT * FRAME)
    _, value, _, _ = await host_access(dut, TBL_VC3_J1_RX, t * 64)
    log["checks"].append(["no trace before acceptance", value == 0, value])

    await wait_played(dut, VC3_STS_READ * FRAME + FRAME // 2)
    for tug3 in range(3):
        for word in (0, 1):
            _, value, _, played = await host_access(dut, TBL_VC3_STS, 2 * tug3 + word)
            log["sts"].append([tug3, word, value, played])
    for p in range(21 * t, 21 * t + 21):
        for word in (0, 1):
            _, value, _, _ = await host_access(dut, TBL_LO_STS_A, 2 * p + word)
            log["lo_sts"].append([p, word, value])
    _, value, _, _ = await host_access(dut, TBL_LO_STS_A, 2 * 3)
    log["checks"].append(["TU-12 of a TUG-2 TUG-3 in NORM", value != 0 and (value >> 16) & 3 == 0, value])

    await wait_played(dut, VC3_TRACE_FIX * FRAME)
    for i in range(16):
        _, value, _, _ = await host_access(dut, TBL_VC3_J1_RX, t * 64 + i)
        log["trace"].append(value)

    await wait_played(dut, VC3_FRAMES * FRAME - 1)
    await ClockCycles(dut.clk, 40)
    _, value, _, _ = await host_access(dut, TBL_VC3_STS, 2 * t + 1)
    log["final"] = value
    Path(os.environ["LO_RX_LOG"]).write_text(json.dumps(log))


def vc3_checks(line, capture, log):
    for name, ok, value in log["checks"]:
        assert ok, f"{name}: {value}"
    t = VC3_K
    beats, counts, changes, vc12, defs, pubs = [], {}, [], set(), [], []
    with open(capture) as fh:
        for text in fh:
            part = text.split()
            if part[0] == "V":
                beats.append(tuple(map(int, part[1:])))
            elif part[0] == "K":
                tug3, b3, rei, inc, dec, ndf, played = map(int, part[1:])
                counts.setdefault(tug3, []).append((b3, rei, inc, dec, ndf, played))
            elif part[0] == "E":
                changes.append(int(part[1]))
            elif part[0] == "D":
                defs.append(tuple(map(int, part[1:])))
            elif part[0] == "U":
                pubs.append(tuple(map(int, part[1:])))
            elif part[0] == "B":
                vc12.add(int(part[1]))

    # VC-3 bytes: whole VC-3s in order, each equal to the next one the model's receiver assembled
    assert beats and all(b[0] == t for b in beats), "VC-3 beats from a TUG-3 that carries TU-12s"
    got, ends = [], []
    current = None
    for tug3, row, col, data, inc, dec, ndf, ptr, _, played in beats:
        index = row * m3.VC3_COLS + col
        if index == 0:
            current = [data]
        elif current is not None and len(current) == index:
            current.append(data)
        else:
            current = None
        if current is not None and len(current) == m3.VC3_BYTES:
            got.append(np.array(current, np.uint8))
            ends.append(played)
            current = None
    first = next(i for i, vc3 in enumerate(line.received) if np.array_equal(vc3, got[0]))
    assert first <= 1, f"first whole VC-3 out is the model's number {first}"
    before = [vc3 for vc3, end in zip(got, ends) if end < VC3_SQUELCH[0] * FRAME]
    for i, vc3 in enumerate(before):
        assert np.array_equal(vc3, line.received[first + i]), f"VC-3 {i} differs from the model's {first + i}"
    assert len(before) >= VC3_SQUELCH[0] - 3, f"only {len(before)} VC-3s out before the squelch"
    # after the squelch the TU-3 goes through AIS, and what it delivers again must still be the model's, in order
    later = first + len(before)
    for vc3 in got[len(before):]:
        match = next((j for j in range(later, len(line.received)) if np.array_equal(vc3, line.received[j])), None)
        assert match is not None, "VC-3 after the squelch out of order or unknown"
        later = match + 1
    assert max(ends) > VC3_SQUELCH[1] * FRAME, "no VC-3 after the squelch"

    # B3 and REI per frame of the drop stream, from the model's monitor and the frame of each B3 and G1 byte
    expect_b3, expect_rei, expect_adj = {}, {}, {}
    monitor = line.receiver.monitor
    for number, event in enumerate(line.receiver.events):
        if event in ("inc", "dec") and number in line.row_frames[1]:
            expect_adj[min(line.row_frames[1][number])] = event
    assert sorted(expect_adj.values()) == ["dec", "dec", "inc"], expect_adj
    for i, number in enumerate(line.receiver.arrivals):
        for table, row, value in ((expect_b3, 1, monitor.b3_errors[i] or 0), (expect_rei, 3, monitor.rei[i])):
            frames = line.row_frames[row].get(number)
            if frames is None:
                continue
            assert len(frames) == 1, f"row {row} of VC-4 {number} spans frames {frames}"
            f = min(frames)
            table[f] = table.get(f, 0) + value
    lane = counts[t]
    assert len(lane) >= VC3_FRAMES, f"{len(lane)} count pulses"
    compared = 0
    for b3, rei, inc, dec, ndf, played in lane:
        f = played // FRAME - 1
        if 3 <= f < VC3_FRAMES - 2:
            assert b3 == expect_b3.get(f, 0), f"frame {f}: B3 errors {b3}, model {expect_b3.get(f, 0)}"
            assert rei == expect_rei.get(f, 0), f"frame {f}: REI {rei}, model {expect_rei.get(f, 0)}"
            assert (inc, dec) == (expect_adj.get(f) == "inc", expect_adj.get(f) == "dec"), f"frame {f}: inc {inc} dec {dec}"
            assert ndf == 0, f"frame {f}: NDF counted"
            compared += 1
    assert compared >= VC3_FRAMES - 6
    injected = sum(v for f, v in expect_b3.items() if 3 <= f < VC3_FRAMES - 2)
    assert injected == 1 + 2 + 8 + 2, f"model B3 errors {injected}"
    assert sum(c[0] for c in lane) == injected
    for tug3 in (0, 2):
        assert all(c[:5] == (0, 0, 0, 0, 0) for c in counts[tug3]), f"counts on TUG-2 TUG-3 {tug3}"

    # host status of the TU-3 and the zero words of everything TUG-2 related
    defects = line.receiver.defects()
    assert not any(defects.values()), defects
    c2 = monitor.c2_filter.accepted
    offset = line.receiver.interp.offset
    want0 = (c2 << 8) | (offset << 20)
    read_frame = VC3_STS_READ
    b3_before = sum(v for f, v in expect_b3.items() if f <= read_frame)
    rei_before = sum(v for f, v in expect_rei.items() if f <= read_frame)
    for tug3, word, value, played in log["sts"]:
        if tug3 != t:
            assert value == 0, f"status of TUG-2 TUG-3 {tug3} word {word}: 0x{value:08x}"
        elif word == 0:
            assert value == want0, f"status word 0 0x{value:08x}, model 0x{want0:08x}"
        else:
            assert value == (rei_before << 16) | b3_before, f"status word 1 0x{value:08x}"
    for p, word, value in log["lo_sts"]:
        assert value == 0, f"TU-12 position {p} of the TU-3 TUG-3 reads 0x{value:08x}"
    b3_total = sum(v for f, v in expect_b3.items())
    rei_total = sum(v for f, v in expect_rei.items() if f < VC3_FRAMES)
    assert log["final"] == (rei_total << 16) | b3_total, f"final word 1 0x{log['final']:08x}"

    # the publication's running B3 count steps by the model's errors, modulo 256, and the other TUG-3s stay at 0
    sums = [b3 for tug3, _, b3, _ in pubs if tug3 == t]
    assert sums and sums[-1] == b3_total % 256, f"b3_sum {sums[-1] if sums else None}, model {b3_total % 256}"
    assert all(b3 == 0 for tug3, _, b3, _ in pubs if tug3 != t), "b3_sum on a TUG-2 TUG-3"

    # accepted trace, fixed by the read of byte 0
    accepted = monitor.trace.accepted
    assert accepted is not None
    assert [v & 0xFF for v in log["trace"]] == list(accepted), log["trace"]
    assert all((v >> 8) == 1 for v in log["trace"]), "accepted flag"

    # no VC-12 byte from the TU-3 TUG-3, and VC-12 bytes from the others
    assert not [p for p in vc12 if p // 21 == t], "VC-12 bytes from the TU-3 TUG-3"
    assert len(vc12) == 42, f"{len(vc12)} positions delivered VC-12 bytes"

    # every beat carries the AU-4 pointer modulo 87 at its byte, 522 and 523 between the two adjustments
    for b in beats:
        f = b[-1] // FRAME
        if f < VC3_AU_INC - 1 or VC3_AU_DEC + 2 < f:
            assert b[8] == VC3_AU_PTR % 87, f"AU-4 phase {b[8]} in frame {f}"
        elif VC3_AU_INC + 2 <= f < VC3_AU_DEC - 1:
            assert b[8] == (VC3_AU_PTR + 1) % 87, f"AU-4 phase {b[8]} in frame {f}"

    # defect levels: the TU-3 is clear once acquired, and the TUG-2 TUG-3s never show any
    assert all(tug3 == t for tug3, _, _ in defs), defs
    squelch_from, squelch_to = VC3_SQUELCH[0] * FRAME, VC3_FRAMES * FRAME
    assert all(p < FRAME or squelch_from <= p < squelch_to for _, _, p in defs), defs
    assert [v for _, v, p in defs if p < FRAME][-1] == 0, defs
    assert any(v & 0x80 and p < squelch_from + FRAME for _, v, p in defs if p >= squelch_from), defs
    assert defs[-1][1] == 0, defs

    # The host word changes while the TU-3 is acquired, once more when C2 is accepted at the fifth equal
    # frame after that, and from the squelch on
    assert all(p < 3 * FRAME or squelch_from <= p for p in changes if not 3 * FRAME <= p < 10 * FRAME), changes
    assert len([p for p in changes if 3 * FRAME <= p < 10 * FRAME]) == 1, changes
    assert any(squelch_from <= p < squelch_from + FRAME for p in changes), changes


def run_vc3(name, plusargs=(), tim_toggle=()):
    import cpd_sim
    line = Vc3Line(23)
    for f in range(VC3_FRAMES):
        line.frame(f)
    work = cpd_sim.BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    capture = work / "capture.txt"
    log_path = work / "log.json"
    line.write(beats)
    sources = cpd_sim.rtl_files("lorx") + [HERE / "cpd_lo_rx_tb.sv"]
    cpd_sim.run("cpd_lo_rx_tb", sources, "test_lo_rx", name, n=1, seed=23, testcase="lo_rx_vc3_run",
                plusargs=[f"+beats={beats}", f"+capture={capture}", f"+tu3={1 << VC3_K:x}", "+line_source",
                          f"+lom_from={VC3_LOM[0] * FRAME - VC3_LOM_LEAD}",
                          f"+lom_to={VC3_LOM[1] * FRAME - VC3_LOM_LEAD}", *plusargs], test_dir=HERE,
                extra_env={"LO_RX_LOG": str(log_path), "LO_RX_TIM_TOGGLE": ",".join(map(str, tim_toggle))},
                public=["cpd_lo_rx.init"])
    return line, capture, json.loads(log_path.read_text())


def test_lo_rx_vc3():
    vc3_checks(*run_vc3("lo_rx_vc3"))


# The TIM enable is cleared and set again twice while the TU-3 is clean, which changes no host view, so the
# change event must stay quiet as in the plain run
def test_lo_rx_vc3_tim_en_toggle():
    vc3_checks(*run_vc3("lo_rx_vc3_tim_en_toggle", tim_toggle=(8, 9, 40, 41)))


# The carrying VC-4 shows TIM or UNEQ beside its LOM, each with its HO AIS enable clear, so the only HO
# consequent action is the LOM, which leaves the TU-3 alone.
@pytest.mark.parametrize("cause", ["tim", "uneq"])
def test_lo_rx_vc3_lom_cause(cause):
    vc3_checks(*run_vc3(f"lo_rx_vc3_lom_{cause}", [f"+lom_cause={cause}"]))


# With ho.ais_on_tim set the same TIM is a consequent action of its own, and the TU-3 goes to AIS
def test_lo_rx_vc3_lom_tim_ais():
    line, capture, log = run_vc3("lo_rx_vc3_lom_tim_ais", ["+lom_cause=tim", "+ho_ais_on_tim"])
    beats, defs = [], []
    with open(capture) as fh:
        for text in fh:
            part = text.split()
            if part[0] == "V":
                beats.append(int(part[-1]))
            elif part[0] == "D":
                defs.append((int(part[2]), int(part[3])))
    lom_from, lom_to = VC3_LOM[0] * FRAME, VC3_LOM[1] * FRAME
    assert any(v & 0x80 and lom_from - FRAME <= p < lom_from + FRAME for v, p in defs), defs
    quiet = [p for p in beats if lom_from + 30 <= p < lom_to]
    assert not quiet, f"{len(quiet)} VC-3 beats during the TIM squelch, first at {quiet[0]}"
    assert any(p > lom_to + 4 * FRAME for p in beats), "no VC-3 after the squelch"


# TU-3s with traces of their own in TUG-3s 0 and 2, TU-12s in TUG-3 1, no pointer or defect events
TRACE_TEXTS = {0: "CPD VC3 ZERO", 2: "CPD VC3 TWO"}
TRACE_FRAMES = 72
TRACE_READ = 70


class TraceLine(Vc3Line):
    """Two TU-3s, each with its own model receiver, at the fixed AU-4 pointer of Vc3Line."""

    def __init__(self, seed):
        rng = np.random.default_rng(seed)
        tu12s = [None] * 63
        for p in range(63):
            if p // 21 not in TRACE_TEXTS:
                source = mvc12.Vc12Source(NominalE1(rng), j2_text=f"CPD VC12 {p}")
                tu12s[p] = mstm.Tu12Placer(source, pointer=(p * 29) % 140)
        self.tu3s = {k: m3.Tu3Placer(m3.Vc3Source(RandomC3(rng), j1_text=text), ndf=True)
                     for k, text in TRACE_TEXTS.items()}
        self.vc4 = m3.MixedVc4Source(tu12s, self.tu3s, npi=True, phase=0)
        self.receivers = {k: m3.Tu3Receiver() for k in TRACE_TEXTS}
        for receiver in self.receivers.values():
            receiver.interp.arm()
        self.layout = lv.BeatLayout(1)
        self.beats = []
        self.containers = 0
        self.index = (self.SPLIT - 3 * VC3_AU_PTR) % msdh.VC4_BYTES
        self.current = self._next_container()
        self.row_frames = {1: {}, 3: {}}
        self.scripted = False

    def _next_container(self):
        vc4 = self.vc4.next()
        for k, receiver in self.receivers.items():
            receiver.frame(vc4[m3.TUG3_VC4_INDEX[k]])
        self.containers += 1
        return vc4


async def trace_bytes(dut, tug3, first, count):
    return [(await host_access(dut, TBL_VC3_J1_RX, tug3 * 64 + i))[1] for i in range(first, first + count)]


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def lo_rx_traces_run(dut):
    log = {"early": None, "reads": []}
    dut.play.value = 0
    dut.sweep.value = 0
    dut.cfg.value = pack_cfg()
    dut.commit.value = 0
    dut.reg_req.value = 0
    dut.sts_addr.value = 0
    dut.pub_addr.value = 0
    dut.hold_off.value = 0
    dut.rst_in_n.value = 0
    await Timer(1, unit="ns")
    dut.hold_off.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_in_n.value = 1

    for k, text in TRACE_TEXTS.items():
        for i, byte in enumerate(m3.trace_frame(text)):
            await host_access(dut, TBL_VC3_J1_EXP, k * 64 + i, 1, byte)
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    dut.play.value = 1

    await wait_played(dut, 2 * FRAME)
    log["early"] = await trace_bytes(dut, 2, 3, 1)

    # live bytes of TUG-3 2 first, then each trace fixed by its byte 0, then TUG-3 0 live again
    await wait_played(dut, TRACE_READ * FRAME)
    for name, tug3, first, count in (("live 2", 2, 1, 19), ("fixed 0", 0, 0, 20), ("fixed 2", 2, 0, 20),
                                     ("live 0", 0, 1, 19), ("tug2", 1, 0, 4)):
        log["reads"].append([name, tug3, first, await trace_bytes(dut, tug3, first, count)])
    Path(os.environ["LO_RX_LOG"]).write_text(json.dumps(log))


def test_lo_rx_traces():
    import cpd_sim
    line = TraceLine(31)
    for f in range(TRACE_FRAMES):
        line.frame(f)
    work = cpd_sim.BUILD / "lo_rx_traces"
    work.mkdir(parents=True, exist_ok=True)
    beats = work / "beats.hex"
    capture = work / "capture.txt"
    log_path = work / "log.json"
    line.write(beats)
    mask = sum(1 << k for k in TRACE_TEXTS)
    sources = cpd_sim.rtl_files("lorx") + [HERE / "cpd_lo_rx_tb.sv"]
    cpd_sim.run("cpd_lo_rx_tb", sources, "test_lo_rx", "lo_rx_traces", n=1, seed=31, testcase="lo_rx_traces_run",
                plusargs=[f"+beats={beats}", f"+capture={capture}", f"+tu3={mask:x}", "+line_source"],
                test_dir=HERE, extra_env={"LO_RX_LOG": str(log_path)}, public=["cpd_lo_rx.init"])
    log = json.loads(log_path.read_text())

    # the model's accepted traces, which must differ for the case to mean anything
    accepted = {k: line.receivers[k].monitor.trace.accepted for k in TRACE_TEXTS}
    for k, text in TRACE_TEXTS.items():
        assert accepted[k] is not None and list(accepted[k][:16]) == list(m3.trace_frame(text)), k
    assert list(accepted[0]) != list(accepted[2])

    assert log["early"] == [0], f"TUG-3 2 byte 3 before acceptance reads {log['early']}"
    for name, tug3, first, got in log["reads"]:
        if tug3 in accepted:
            want = [0x100 | b for b in accepted[tug3][:16]] + [0] * 4
        else:
            want = [0] * 20
        assert got == want[first:first + len(got)], f"{name}: {[hex(v) for v in got]}"
