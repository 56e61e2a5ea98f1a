"""Frame-exact persistence of the VC-4 POH monitor: C2 label, G1 RDI, H4 multiframe and J1 trace."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

from test_ho_poh import (  # noqa: E402
    C2_TUG, SOH_COLS, TBL_HO_STS, TBL_J1_EXP, TBL_J1_TX, XC_ADD, Bench, N, trace_bytes)

J1_ROW, C2_ROW, G1_ROW, H4_ROW = 0, 2, 3, 5
G1_RDI = 0x08
C2_OTHER = 0x13
WEST = 1
SLOT = N - 1


def persist(values, count, initial):
    """Accepted value after each frame, taken once it has arrived in `count` frames in a row, the first included."""
    accepted, last, run = initial, None, 0
    out = []
    for v in values:
        run = run + 1 if v == last else 1
        last = v
        if run >= count:
            accepted = v
        out.append(accepted)
    return out


async def start(dut):
    bench = Bench(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("commit", "req_valid", "req_write", "req_tbl", "req_index", "req_wdata", "inj_we",
                 "inj_idx", "inj_word", "tim_en", "ais_on_tim", "ais_on_uneq"):
        getattr(dut, name).value = 0
    dut.c2_exp.value = C2_TUG

    # copy A from the add stream, so that G1 goes out with RDI and REI 0
    bench.ctl["xc_a"] = [(XC_ADD, s) for s in range(N)]
    bench.drive_ctl()
    await bench.reset()
    await bench.frames(8)
    return bench


def masks_for(values, nominal):
    return [0 if v is None else v ^ nominal for v in values]


async def send(bench, row, masks, record):
    """Flip bits of one POH byte of west SLOT in the frames that follow, one mask per frame, and record each frame."""
    first = bench.next_frame + 1

    async def schedule(i):
        if i < len(masks) and masks[i]:
            await bench.add_injection(first + i, row, SOH_COLS + SLOT, masks[i], WEST)

    # injections are written one frame ahead, so the eight harness entries are never all in use
    await schedule(0)
    await bench.frame()
    seen = []
    for i in range(len(masks)):
        await schedule(i + 1)
        f = await bench.frame()
        assert f == first + i
        seen.append(await record(f))
    return seen


async def sts_record(bench):
    return bench.sts(0)[SLOT], bench.sts(1)[SLOT]


@cocotb.test()
async def c2_label(dut):
    """C2 taken on the fifth equal frame in a row, never the fourth, with UNEQ, PLM and squelch following it."""
    bench = await start(dut)
    dut.ais_on_uneq.value = 1
    bench.squelch_dont_care = True

    async def record(f):
        west, east = bench.sts(0)[SLOT], bench.sts(1)[SLOT]
        squelch = (dut.ann_end_snap.value.to_unsigned() >> (SLOT * 4 + 3)) & 1
        err, data = await bench.access(TBL_HO_STS, SLOT)
        assert err == 0
        return west, east, squelch, (data >> 8) & 0xFF

    for label in (C2_OTHER, 0x00):
        values = [label] * 4 + [None] * 3 + [label] * 5 + [None] * 4 + [label] * 2 + [None] * 5
        seen = await send(bench, C2_ROW, masks_for(values, C2_TUG), record)
        sent = [C2_TUG if v is None else v for v in values]
        want = persist(sent, 5, C2_TUG)
        for i, ((west, east, squelch, c2), acc) in enumerate(zip(seen, want)):
            where = f"C2 {label:#04x} step {i} (sent {[f'{v:#04x}' for v in sent[:i + 1]]})"
            assert c2 == acc, f"{where}: accepted C2 {c2:#04x}, expected {acc:#04x}"
            assert west["uneq"] == (acc == 0x00), f"{where}: UNEQ {west['uneq']}"
            assert west["plm"] == (acc not in (0x00, 0x01, C2_TUG)), f"{where}: PLM {west['plm']}"
            assert squelch == int(acc != C2_TUG), f"{where}: squelch at row 8 {squelch}"
            assert not (east["uneq"] or east["plm"]), f"{where}: east label defect"
        assert want[10] == C2_TUG and want[11] == label and want[-2] == label and want[-1] == C2_TUG


@cocotb.test()
async def g1_rdi(dut):
    """G1 RDI set on the fifth frame with bit 5 set and cleared on the fifth frame without it."""
    bench = await start(dut)
    values = [G1_RDI] * 4 + [None] * 3 + [G1_RDI] * 5 + [None] * 4 + [G1_RDI] * 2 + [None] * 5
    seen = await send(bench, G1_ROW, masks_for(values, 0x00), lambda f: sts_record(bench))
    want = persist([int(v is not None) for v in values], 5, 0)
    for i, ((west, east), rdi) in enumerate(zip(seen, want)):
        assert west["rdi"] == rdi, f"RDI step {i}: {west['rdi']}, expected {rdi} (bit 5 sent {values[:i + 1]})"
        assert not east["rdi"], f"RDI step {i}: east"
    assert want[11] == 1 and want[10] == 0 and want[-2] == 1 and want[-1] == 0


@cocotb.test()
async def h4_lom(dut):
    """LOM on the fourth frame in a row with an H4 sequence error, cleared on the second frame in sequence."""
    bench = await start(dut)

    # An H4 is in sequence when its offset from the sent phase equals the previous frame's offset, so each
    # change of offset is one sequence error and offset 0 brings the sent sequence back.
    offsets = [1, 2, 0, 0, 0, 0] + [1, 2, 3, 0, 0, 1, 1, 2, 3, 0, 0, 0, 0]
    errors = [int(o != p) for o, p in zip(offsets, [0] + offsets[:-1])]
    want, lom, bad, good = [], 0, 0, 0
    for e in errors:
        bad, good = (bad + 1, 0) if e else (0, good + 1)
        lom = 1 if bad >= 4 else 0 if good >= 2 else lom
        want.append(lom)
    assert want[2] == 0 and want[9] == 1 and want[8] == 0 and want[-3] == 1 and want[-2] == 0

    first = bench.next_frame + 1
    phase = [((first + i) % 4 + 1) % 4 for i in range(len(offsets))]
    masks = [p ^ (p + o) % 4 for p, o in zip(phase, offsets)]
    seen = await send(bench, H4_ROW, masks, lambda f: sts_record(bench))
    for i, ((west, east), lom) in enumerate(zip(seen, want)):
        assert west["lom"] == lom, f"LOM step {i}: {west['lom']}, expected {lom} (errors {errors[:i + 1]})"
        assert not east["lom"], f"LOM step {i}: east"
    assert bench.model.h4[0][SLOT].errors == sum(errors)


@cocotb.test()
async def j1_tim(dut):
    """TIM declared at the end of the third mismatching trace period and cleared at the end of the third clean one."""
    bench = await start(dut)
    rng = random.Random(11)
    dut.tim_en.value = 1
    traces = [trace_bytes(rng) for _ in range(N)]
    await bench.wait_idle()
    await bench.write_trace(TBL_J1_TX, 0, traces)
    await bench.write_trace(TBL_J1_EXP, 0, traces)
    await bench.write_trace(TBL_J1_EXP, 1, traces)
    f = await bench.commit()
    bench.model.pending_trace = (f + 1, [list(t) for t in traces])

    # the generator sends byte f mod 16 in frame f, so a period ends in every frame with f mod 16 = 15
    while bench.next_frame % 16 != 15:
        await bench.frame()
    await bench.frames(16 * 4)
    assert not bench.sts(0)[SLOT]["tim"] and not bench.sts(1)[SLOT]["tim"], "TIM with matching traces"

    periods = [1, 1, 0, 1, 1, 1, 0, 0, 1, 0, 0, 0]
    want_end, tim, bad, good = [], 0, 0, 0
    for p in periods:
        bad, good = (bad + 1, 0) if p else (0, good + 1)
        tim = 1 if bad >= 3 else 0 if good >= 3 else tim
        want_end.append(tim)
    assert want_end[4] == 0 and want_end[5] == 1 and want_end[-2] == 1 and want_end[-1] == 0

    # one flipped character (byte 5) in each mismatching period
    masks = []
    for p in periods:
        masks += [0] * 5 + [0x01 if p else 0] + [0] * 10
    assert bench.next_frame % 16 == 15
    seen = await send(bench, J1_ROW, masks, lambda f: sts_record(bench))
    for i, (west, east) in enumerate(seen):
        done = (i + 1) // 16
        want = want_end[done - 1] if done else 0
        assert west["tim"] == want, \
            f"TIM frame {i % 16} of period {i // 16}: {west['tim']}, expected {want} (periods {periods[:i // 16 + 1]})"
        assert not east["tim"], f"TIM period {i // 16}: east"


def test_ho_poh_persist():
    import cpd_sim
    # some seeds (5 among them) trip an assertion of cpd_tx_timing at time 0, before reset can be driven
    sources = cpd_sim.rtl_files("hopath", "txsoh/cpd_tx_timing.sv") + [HERE / "cpd_ho_poh_tb.sv"]
    cpd_sim.run("cpd_ho_poh_tb", sources, "test_ho_poh_persist", "ho_poh_persist_n1", n=1, seed=3,
                test_dir=HERE, public=[])
