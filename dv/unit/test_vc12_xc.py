"""VC-12 cross-connect tables, add lookup and SNCP selector against a Python table model."""

import copy
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

N = int(os.environ.get("CPD_N", "1"))
E1S = 63 * N
E1_W = (E1S - 1).bit_length()
FRAME = 2430 * N
TBL_VC12_XC = 0
TBL_SNCP_CMD = 1
TBL_J2_TX = 2
TBL_GROUP = 9
TBL_TUG3 = 14
CLEAR, LOCKOUT, FORCED_B, FORCED_A, MANUAL_B, MANUAL_A = range(6)
AIS, LOP, UNEQ, TIM, PLM, EXC, DEG, RDI = (1 << b for b in (7, 6, 5, 4, 3, 2, 1, 0))
TUG3S = 3 * N
GROUPS = 3 * N
SLOT_W = max(1, (N - 1).bit_length())
TRIB_E1, TRIB_E3, TRIB_DS3 = range(3)
V_AIS, V_LOP, V_UNEQ, V_PLM, V_TIM, V_EXC, V_DEG, V_RDI = (1 << b for b in (7, 6, 5, 4, 3, 2, 1, 0))


def addr_word(pos, enable=1):
    slot, rest = divmod(pos, 63)
    k, rest = divmod(rest, 21)
    l, m = divmod(rest, 3)
    return (enable << 31) | (slot << 8) | ((k + 1) << 5) | ((l + 1) << 2) | (m + 1)


def pack_req(valid=1, write=0, tbl=0, index=0, wdata=0):
    return (valid << 54) | (write << 53) | (tbl << 48) | (index << 32) | wdata


TUG3_W = max(1, (TUG3S - 1).bit_length())
ADDR_W = 1 + SLOT_W + 2
LOOKUP_INDICES = ("grp_add_idx", "grp_g1_idx", "tug3_add_idx", "grp_drop_idx", "tug3_drop_idx", "tug3_a_idx",
                  "tug3_b_idx")


def decode_entry(value):
    """Group entry as the model holds it: mode and the add, copy A and copy B addresses."""
    addrs = []
    for side in range(3):
        field = (value >> ((2 - side) * ADDR_W)) & ((1 << ADDR_W) - 1)
        addrs.append((field >> (ADDR_W - 1), (field >> 2) & ((1 << SLOT_W) - 1), field & 3))
    return (value >> (3 * ADDR_W), *addrs)


def decode_grp_view(value):
    """Entry and selection (sel_b, squelch) of a group view."""
    return decode_entry(value >> 2), ((value >> 1) & 1, value & 1)


def decode_tug3_view(value):
    """Structure (add, A, B), add_en, add_group, add_mode, rate_a and rate_b of a TUG-3 view."""
    st = (value >> (7 + TUG3_W)) & 7
    return (((st >> 2) & 1, (st >> 1) & 1, st & 1), (value >> (6 + TUG3_W)) & 1,
            (value >> 6) & ((1 << TUG3_W) - 1), (value >> 4) & 3, (value >> 2) & 3, value & 3)


HOLDOFF_MAX = (1 << 20) - 1
WTR_MAX = (1 << 24) - 1
TIMER_WRAP = 1 << 25


def pack_cfg(holdoff=0, wtr=0, revertive=0, sd_enable=0, tim_sf=0):
    return (holdoff << 27) | (wtr << 3) | (revertive << 2) | (sd_enable << 1) | tim_sf


def sncp_request(cmd, sf_a, sf_b, sd_a, sd_b, sel_b):
    """Copy asked for by the highest request (1 = B), or None without a request, after hold-off."""
    if cmd == LOCKOUT or sf_b:
        return 0
    if cmd in (FORCED_B, FORCED_A):
        return int(cmd == FORCED_B)
    if sf_a:
        return 1
    if sd_a or sd_b:
        return sel_b if sd_a and sd_b else int(sd_a)
    if cmd in (MANUAL_B, MANUAL_A):
        return int(cmd == MANUAL_B)
    return None


class TableModel:
    """Shadow and active copies of the per-E1 table and the add inverse table."""

    def __init__(self):
        self.shadow = {e: [(1, e), (1, e), (1, e)] for e in range(E1S)}
        self.inverse = {e: e for e in range(E1S)}
        self.active_inverse = dict(self.inverse)
        self.active_drop = copy.deepcopy(self.shadow)

    def tu3(self, side, tug3):
        """Structure check of the group tables, none until a group model is attached."""
        return False

    def write(self, e1, word, enable, pos):
        """Returns True when the write is accepted."""
        if enable and self.tu3(word, pos // 21):
            return False
        if word == 0:
            owner = self.inverse.get(pos)
            if enable and owner is not None and owner != e1:
                return False
            old_en, old_pos = self.shadow[e1][0]
            if old_en and self.inverse.get(old_pos) == e1:
                del self.inverse[old_pos]
            if enable:
                self.inverse[pos] = e1
        self.shadow[e1][word] = (enable, pos)
        return True

    def flip_inverse(self):
        self.active_inverse = dict(self.inverse)

    def flip_drop(self):
        self.active_drop = copy.deepcopy(self.shadow)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = TableModel()

    async def start(self):
        d = self.dut
        for name in ("commit", "reg_req", "add_req", "sts_we", "sts_copy", "sts_pos", "sts_value",
                     "probe_e1", "frame_step", "vc3_we", "vc3_copy", "vc3_tug3", "vc3_value", *LOOKUP_INDICES):
            getattr(d, name).value = 0
        d.g1_sweep.value = 1
        d.cfg.value = pack_cfg()
        d.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        await ClockCycles(d.clk, 3)
        for copy_index in (0, 1):
            for pos in range(E1S):
                await self.status(copy_index, pos, 0)
            for t in range(TUG3S):
                await self.vc3_status(copy_index, t, 0)
        d.rst_n.value = 1

    async def vc3_status(self, copy_index, t, value):
        d = self.dut
        d.vc3_we.value = 1
        d.vc3_copy.value = copy_index
        d.vc3_tug3.value = t
        d.vc3_value.value = value
        await RisingEdge(d.clk)
        d.vc3_we.value = 0

    async def look(self, requests):
        """Lookups presented together in one cycle, {port: index}, and their values in the next cycle."""
        d = self.dut
        for port, index in requests.items():
            getattr(d, port + "_idx").value = index
        await RisingEdge(d.clk)
        await ReadOnly()
        values = {port: int(getattr(d, port).value) for port in requests}
        await RisingEdge(d.clk)
        return values

    async def look_all(self, port, indices):
        """Back-to-back lookups on one port, one index a cycle."""
        d = self.dut
        indices = list(indices)
        values = []
        for n in range(len(indices) + 1):
            if n < len(indices):
                getattr(d, port + "_idx").value = indices[n]
            if n > 0:
                await ReadOnly()
                values.append(int(getattr(d, port).value))
            await RisingEdge(d.clk)
        return values

    async def status(self, copy_index, pos, value):
        d = self.dut
        d.sts_we.value = 1
        d.sts_copy.value = copy_index
        d.sts_pos.value = pos
        d.sts_value.value = value
        await RisingEdge(d.clk)
        d.sts_we.value = 0

    async def access(self, tbl, index, write=0, wdata=0, limit=100000):
        d = self.dut
        d.reg_req.value = pack_req(1, write, tbl, index, wdata)
        waited = 0
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            rsp = int(d.reg_rsp.value)
            waited += 1
            if (rsp >> 33) & 1:
                break
            assert waited < limit, "table access never answered"
        await RisingEdge(d.clk)
        d.reg_req.value = 0
        return (rsp >> 32) & 1, rsp & 0xFFFFFFFF, waited

    async def write_addr(self, e1, word, pos, enable=1):
        err, _, _ = await self.access(TBL_VC12_XC, e1 * 4 + word, 1, addr_word(pos, enable))
        accepted = self.model.write(e1, word, enable, pos)
        assert err == (0 if accepted else 1), f"E1 {e1} word {word} -> {pos}: err {err}, model {accepted}"
        return accepted

    async def wait_for(self, name):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            if int(getattr(d, name).value):
                return

    async def lookups(self, positions, expect):
        """Back-to-back lookups; expect(pos, presented_after_add_fs) gives the E1 or None."""
        d = self.dut
        pending = []
        seen_fs = False
        for pos in list(positions) + [None, None]:
            await RisingEdge(d.clk)
            d.add_req.value = ((1 << E1_W) | pos) if pos is not None else 0
            await ReadOnly()
            if len(pending) == 2:
                want_pos, after = pending.pop(0)
                if want_pos is not None:
                    rsp = int(d.add_rsp.value)
                    equipped, e1 = rsp >> E1_W, rsp & ((1 << E1_W) - 1)
                    want = expect(want_pos, after)
                    assert equipped == (want is not None), \
                        f"lookup {want_pos}: equipped {equipped}, want {want}"
                    if want is not None:
                        assert e1 == want, f"lookup {want_pos}: E1 {e1}, want {want}"
            fs_now = int(d.add_fs.value)
            pending.append((pos, seen_fs))
            seen_fs = seen_fs or bool(fs_now)
        await RisingEdge(d.clk)
        d.add_req.value = 0
        return seen_fs

    async def probe(self, e1):
        d = self.dut
        d.probe_e1.value = e1
        await ReadOnly()
        result = (int(d.probe_sel_b.value), int(d.probe_squelch.value), int(d.probe_pos_a.value),
                  int(d.probe_pos_b.value), int(d.probe_switches.value))
        await RisingEdge(d.clk)
        return result

    async def frames(self, count):
        await cycles(self.dut, int(count * FRAME))

    async def frame_count(self):
        await ReadOnly()
        value = int(self.dut.frame_count.value)
        await RisingEdge(self.dut.clk)
        return value

    async def steady_count(self):
        """Frame count after two rotations in which it did not move, with the fast tick off."""
        self.dut.frame_step.value = 0
        while True:
            before = await self.frame_count()
            await ClockCycles(self.dut.clk, 2 * E1S + 20)
            if await self.frame_count() == before:
                return before

    async def run_to(self, target, e1):
        """Fast tick up to just short of target, checking that E1 e1 has not switched on the way."""
        d = self.dut
        switches = (await self.probe(e1))[4]
        for step, guard in ((8192, 1 << 20), (512, 1 << 16), (32, 1 << 12), (1, 4 * E1S)):
            d.frame_step.value = step
            while await self.frame_count() < target - guard:
                await ClockCycles(d.clk, 16)
            d.frame_step.value = 0
            assert (await self.probe(e1))[4] == switches, f"E1 {e1} switched {target - await self.frame_count()} frames early"

    async def switch_after(self, e1, start, setting):
        """Frames from start to the next switch of e1, run one frame per cycle from just before the expiry."""
        d = self.dut
        switches = (await self.probe(e1))[4]
        await self.run_to(start + setting, e1)
        d.frame_step.value = 1
        for _ in range(6 * E1S + 100):
            await RisingEdge(d.clk)
            d.probe_e1.value = e1
            await ReadOnly()
            if int(d.probe_switches.value) != switches:
                break
        await RisingEdge(d.clk)
        d.frame_step.value = 0
        d.probe_e1.value = e1
        await ReadOnly()
        assert int(d.probe_switches.value) == switches + 1, f"E1 {e1} did not switch after {setting} frames"
        at = int(d.probe_switch_frame.value)
        await RisingEdge(d.clk)
        return at - start


async def cycles(dut, count):
    """Long waits on a timer, ending just after a rising edge."""
    if count > 1:
        await Timer((count - 1) * 10, unit="ns")
    await RisingEdge(dut.clk)


async def commit_and_wait(b):
    d = b.dut
    d.commit.value = 1
    await RisingEdge(d.clk)
    d.commit.value = 0
    while True:
        await RisingEdge(d.clk)
        await ReadOnly()
        if not int(d.busy.value):
            break
    await RisingEdge(d.clk)


async def settle(b, frames=0.1):
    await b.frames(frames)
    await ClockCycles(b.dut.clk, 2 * E1S + 20)


@cocotb.test()
async def vc12_xc_tables(dut):
    b = Bench(dut)
    await b.start()
    m = b.model

    # an access in the first cycle after reset waits for the identity sweep
    err, value, waited = await b.access(TBL_VC12_XC, 5 * 4 + 0)
    assert err == 0 and waited >= E1S, f"first access answered after {waited} cycles"
    assert value == addr_word(5), f"reset add word {value:08x}"
    for e in (0, E1S // 2, E1S - 1):
        for word in (0, 1, 2):
            err, value, _ = await b.access(TBL_VC12_XC, e * 4 + word)
            assert err == 0 and value == addr_word(e), f"reset word {word} of E1 {e}: {value:08x}"
        err, value, _ = await b.access(TBL_VC12_XC, e * 4 + 3)
        assert value == (1 << 31) | e, f"reset inverse entry {e}: {value:08x}"
    await b.lookups(range(E1S), lambda pos, after: m.active_inverse.get(pos))

    # refusals
    assert (await b.access(TBL_VC12_XC, E1S * 4))[0] == 1
    assert (await b.access(TBL_VC12_XC, 3 * 4 + 3, 1, 0))[0] == 1
    assert (await b.access(TBL_VC12_XC, 3 * 4 + 1, 1, (1 << 31) | (1 << 5) | (1 << 2)))[0] == 1
    assert (await b.access(TBL_VC12_XC, 3 * 4 + 1, 1, (1 << 31) | (N << 8) | 0x25))[0] == 1
    assert (await b.access(TBL_SNCP_CMD, 3, 1, 6))[0] == 1
    assert (await b.access(TBL_SNCP_CMD, E1S, 1, 0))[0] == 1
    assert (await b.access(TBL_J2_TX, 0))[0] == 1

    # the same add address twice in one frame: the second owner is refused
    await b.write_addr(20, 0, 20, enable=0)
    assert await b.write_addr(10, 0, 20)
    assert not await b.write_addr(11, 0, 20)
    assert await b.write_addr(10, 0, 20)
    assert not await b.write_addr(12, 0, 13)

    # a direct swap is refused, the three-step swap goes through in the same frame
    assert not await b.write_addr(1, 0, 2)
    await b.write_addr(2, 0, 2, enable=0)
    assert await b.write_addr(1, 0, 2)
    assert await b.write_addr(2, 0, 1)
    for e in (1, 2, 10, 20):
        err, value, _ = await b.access(TBL_VC12_XC, e * 4)
        en, pos = m.shadow[e][0]
        assert value == addr_word(pos, en), f"shadow add word of E1 {e}: {value:08x}"
    for pos in (1, 2, 10, 20):
        err, value, _ = await b.access(TBL_VC12_XC, pos * 4 + 3)
        owner = m.inverse.get(pos)
        want = 0 if owner is None else (1 << 31) | owner
        assert value == want, f"shadow inverse entry {pos}: {value:08x} != {want:08x}"

    # drop side change for the same commit
    await b.write_addr(5, 1, 40)
    await b.write_addr(6, 2, 41)

    # nothing is live before the commit
    await b.lookups(range(E1S), lambda pos, after: m.active_inverse.get(pos))

    # commit just after an add frame start so the flip is a frame away
    await b.wait_for("add_fs")
    await RisingEdge(dut.clk)
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    await ReadOnly()
    assert int(dut.busy.value) == 1
    old_inverse = dict(m.active_inverse)
    m.flip_inverse()
    new_inverse = dict(m.active_inverse)

    # lookups across the add frame start see the old map before it and the new map after it
    await cycles(dut, FRAME - 3 * E1S - 40)
    seen = await b.lookups([p % E1S for p in range(3 * E1S + 80)],
                           lambda pos, after: (new_inverse if after else old_inverse).get(pos))
    assert seen, "no add frame start during the lookup window"

    # a write after the commit waits for the flips and the copy-back, and stays in the shadow bank
    err, _, waited = await b.access(TBL_VC12_XC, 30 * 4 + 0, 1, addr_word(30, 0))
    assert err == 0 and waited > E1S, f"write after commit answered after {waited} cycles"
    m.write(30, 0, 0, 30)
    m.flip_drop()
    await RisingEdge(dut.clk)
    await b.lookups(range(E1S), lambda pos, after: new_inverse.get(pos))
    err, value, _ = await b.access(TBL_VC12_XC, 30 * 4 + 3)
    assert value == 0, "held write missing from the shadow inverse bank"

    # drop change is visible on the selector output
    await ClockCycles(dut.clk, 2 * E1S)
    _, _, pos_a, _, _ = await b.probe(5)
    _, _, _, pos_b, _ = await b.probe(6)
    assert pos_a == 40 and pos_b == 41, f"drop addresses {pos_a} {pos_b}"
    assert int(dut.sel_errors.value) == 0, "selector output not aligned with the egress rotation"

    # a second commit brings the held write live
    await commit_and_wait(b)
    m.flip_inverse()
    await b.lookups(range(E1S), lambda pos, after: m.active_inverse.get(pos))

    # mid-traffic reset returns the identity map
    await ClockCycles(dut.clk, 100)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    err, value, waited = await b.access(TBL_VC12_XC, 1 * 4)
    assert err == 0 and value == addr_word(1) and waited >= E1S
    b.model = TableModel()
    await b.lookups(range(E1S), lambda pos, after: b.model.active_inverse.get(pos))


@cocotb.test()
async def sncp_selector(dut):
    b = Bench(dut)
    await b.start()
    await ClockCycles(dut.clk, 2 * E1S)
    e = 3
    sel_b, squelch, pos_a, pos_b, switches = await b.probe(e)
    assert (sel_b, squelch, pos_a, pos_b) == (0, 0, e, e), "clean start not on copy A"

    # SF on A moves the E1 to B at its next evaluation, non-revertive stays on B
    await b.status(0, e, AIS)
    await ClockCycles(dut.clk, E1S + 20)
    sel_b, squelch, _, _, switches = await b.probe(e)
    assert sel_b == 1 and squelch == 0 and switches == 1, "no switch within one rotation of SF"
    await b.status(0, e, 0)
    await settle(b, 2)
    assert (await b.probe(e))[0] == 1, "non-revertive selector left copy B"

    # SF on B returns to a clean A, both copies failed squelch on A
    await b.status(1, e, LOP)
    await settle(b)
    sel_b, squelch, _, _, _ = await b.probe(e)
    assert sel_b == 0 and squelch == 0, "SF on B must return to a clean A"
    await b.status(0, e, UNEQ)
    await settle(b)
    sel_b, squelch, _, _, _ = await b.probe(e)
    assert sel_b == 0 and squelch == 1, "both copies failed must squelch on A"
    await b.status(0, e, 0)
    await b.status(1, e, 0)
    await settle(b)

    # a label mismatch on A is a signal fail, so the clean B is taken
    await b.status(0, e, PLM)
    await settle(b)
    sel_b, squelch, _, _, _ = await b.probe(e)
    assert sel_b == 1 and squelch == 0, "PLM on A must select a clean B"
    await b.status(0, e, 0)

    # revertive with wait-to-restore of 3 frames, counted from the frame of the first clean evaluation
    dut.cfg.value = pack_cfg(wtr=3, revertive=1)
    e = 4
    await b.status(0, e, AIS)
    await settle(b)
    assert (await b.probe(e))[0] == 1
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await b.status(0, e, 0)
    await b.frames(2.9)
    assert (await b.probe(e))[0] == 1, "reverted before the wait-to-restore expired"
    await b.frames(0.1)
    await ClockCycles(dut.clk, 2 * E1S + 20)
    sel_b, _, _, _, switches = await b.probe(e)
    assert sel_b == 0 and switches == 2, "did not revert when the wait-to-restore expired"

    # a clear command during wait-to-restore reverts at once
    e = 8
    dut.cfg.value = pack_cfg(wtr=200, revertive=1)
    await b.status(0, e, AIS)
    await settle(b)
    await b.status(0, e, 0)
    await settle(b, 1)
    assert (await b.probe(e))[0] == 1
    err, value, _ = await b.access(TBL_SNCP_CMD, e)
    assert (value >> 9) & 1 == 1, f"wait-to-restore not shown in the readback {value:08x}"
    assert (await b.access(TBL_SNCP_CMD, e, 1, CLEAR))[0] == 0
    await settle(b)
    assert (await b.probe(e))[0] == 0, "clear did not cancel the wait-to-restore"

    # hold-off of 2 frames from the frame the defect is first seen: a short defect is ignored
    dut.cfg.value = pack_cfg(holdoff=2)
    e = 6
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await b.status(0, e, AIS)
    await b.frames(0.9)
    await b.status(0, e, 0)
    await settle(b, 2)
    sel_b, _, _, _, switches = await b.probe(e)
    assert sel_b == 0 and switches == 0, "switched on a defect shorter than the hold-off"
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await b.status(0, e, LOP)
    await b.frames(1.9)
    assert (await b.probe(e))[0] == 0, "switched before the hold-off expired"
    await b.frames(0.1)
    await ClockCycles(dut.clk, 2 * E1S + 20)
    assert (await b.probe(e))[0] == 1, "no switch when the hold-off expired"
    await b.status(0, e, 0)
    dut.cfg.value = pack_cfg()

    # commands: forced, SF on B over forced, lockout, manual
    e = 7
    assert (await b.access(TBL_SNCP_CMD, e, 1, FORCED_B))[0] == 0
    await settle(b)
    assert (await b.probe(e))[0] == 1, "forced switch to B ignored"
    err, value, _ = await b.access(TBL_SNCP_CMD, e)
    assert value & 7 == FORCED_B and (value >> 8) & 1 == 1, f"command readback {value:08x}"
    await b.status(1, e, AIS)
    await settle(b)
    assert (await b.probe(e))[0] == 0, "SF on B must override a forced switch"
    err, value, _ = await b.access(TBL_SNCP_CMD, e)
    assert (value >> 14) & 1 == 1, f"SF on B not shown in the readback {value:08x}"
    await b.status(1, e, 0)
    await settle(b)
    assert (await b.probe(e))[0] == 1
    assert (await b.access(TBL_SNCP_CMD, e, 1, LOCKOUT))[0] == 0
    await b.status(0, e, AIS)
    await settle(b)
    sel_b, squelch, _, _, _ = await b.probe(e)
    assert sel_b == 0 and squelch == 1, "lockout must hold copy A"
    assert (await b.access(TBL_SNCP_CMD, e, 1, MANUAL_A))[0] == 0
    await settle(b)
    assert (await b.probe(e))[0] == 1, "SF on A must override a manual switch"
    await b.status(0, e, 0)
    await settle(b)
    assert (await b.probe(e))[0] == 0, "manual switch to A not taken"
    assert (await b.access(TBL_SNCP_CMD, e, 1, MANUAL_B))[0] == 0
    await settle(b)
    assert (await b.probe(e))[0] == 1, "manual switch to B not taken"
    assert (await b.access(TBL_SNCP_CMD, e, 1, FORCED_A))[0] == 0
    await settle(b)
    assert (await b.probe(e))[0] == 0, "forced switch to A not taken"
    assert (await b.access(TBL_SNCP_CMD, e, 1, CLEAR))[0] == 0

    # SD and TIM only count when enabled
    e = 9
    await b.status(0, e, EXC)
    await settle(b)
    assert (await b.probe(e))[0] == 0, "SD switched while disabled"
    dut.cfg.value = pack_cfg(sd_enable=1)
    await settle(b)
    assert (await b.probe(e))[0] == 1, "SD on A did not switch"
    await b.status(1, e, EXC | DEG)
    await settle(b)
    assert (await b.probe(e))[0] == 1, "SD on both copies must keep the selection"
    await b.status(0, e, 0)
    await settle(b)
    assert (await b.probe(e))[0] == 0, "SD on B only must select A"
    await b.status(1, e, 0)
    e = 11
    await b.status(0, e, TIM)
    await settle(b)
    assert (await b.probe(e))[0] == 0, "TIM switched while not SF"
    dut.cfg.value = pack_cfg(tim_sf=1)
    await settle(b)
    assert (await b.probe(e))[0] == 1, "TIM did not switch with tim_sf"
    await b.status(0, e, 0)
    dut.cfg.value = pack_cfg()

    # a disabled drop counts as failed, both disabled squelch
    e = 12
    await b.write_addr(e, 1, e, enable=0)
    await commit_and_wait(b)
    await settle(b)
    sel_b, squelch, _, _, _ = await b.probe(e)
    assert sel_b == 1 and squelch == 0, "disabled copy A not bypassed"
    await b.write_addr(e, 2, e, enable=0)
    await commit_and_wait(b)
    await settle(b)
    assert (await b.probe(e))[1] == 1, "E1 without any drop not squelched"
    assert int(dut.sel_errors.value) == 0


@cocotb.test()
async def sncp_timers(dut):
    """Hold-off and wait-to-restore at operator settings and at full range, two of them across the wrap."""
    b = Bench(dut)
    await b.start()
    await ClockCycles(dut.clk, 2 * E1S)
    # a timer ends at the first evaluation at or past its setting, and with one frame per cycle the count
    # moves by a rotation between evaluations, plus the cycles of the selector pipeline
    slack = E1S + 16
    cases = [("hold-off", 80000, 0, 20), ("wait-to-restore", 5760000, 0, 21),
             ("hold-off", HOLDOFF_MAX, TIMER_WRAP - HOLDOFF_MAX // 2, 22),
             ("wait-to-restore", WTR_MAX, 2 * TIMER_WRAP - WTR_MAX // 3, 23)]
    for kind, setting, begin, e in cases:
        if begin:
            await b.run_to(begin, e)
        if kind == "hold-off":
            dut.cfg.value = pack_cfg(holdoff=setting)
            await b.steady_count()
            await b.status(0, e, AIS)
            start = await b.steady_count()
            elapsed = await b.switch_after(e, start, setting)
            sel_b = (await b.probe(e))[0]
            await b.status(0, e, 0)
        else:
            dut.cfg.value = pack_cfg(wtr=setting, revertive=1)
            await b.status(0, e, AIS)
            await settle(b)
            assert (await b.probe(e))[0] == 1, f"E1 {e} did not leave a failed copy A"
            await b.steady_count()
            await b.status(0, e, 0)
            start = await b.steady_count()
            err, value, _ = await b.access(TBL_SNCP_CMD, e)
            assert (value >> 9) & 1 == 1, f"wait-to-restore of E1 {e} not running: {value:08x}"
            elapsed = await b.switch_after(e, start, setting)
            sel_b = 1 - (await b.probe(e))[0]
        wraps = (start + setting) // TIMER_WRAP - start // TIMER_WRAP
        dut._log.info(f"{kind} of {setting} frames from count {start} ({wraps} wrap): switched after {elapsed}")
        assert sel_b == 1, f"{kind} of E1 {e} ended on the wrong copy"
        assert setting <= elapsed < setting + slack, f"{kind} of {setting} frames ended after {elapsed} frames"
        dut.cfg.value = pack_cfg()
        await settle(b)

    # a defect that clears before its hold-off ends, seen again later, starts the count again
    e = 24
    dut.cfg.value = pack_cfg(holdoff=80000)
    await b.steady_count()
    await b.status(0, e, LOP)
    start = await b.steady_count()
    await b.run_to(start + 60000, e)
    await b.status(0, e, 0)
    await settle(b)
    await b.status(0, e, LOP)
    start = await b.steady_count()
    elapsed = await b.switch_after(e, start, 80000)
    assert 80000 <= elapsed < 80000 + slack, f"restarted hold-off ended after {elapsed} frames"
    await b.status(0, e, 0)
    assert int(dut.sel_errors.value) == 0


class CopyModel:
    """One E1 as the selector should see it: command, raw defects per copy, and when each hold-off started."""

    def __init__(self, b, e, holdoff=0):
        self.b, self.e, self.holdoff = b, e, holdoff
        self.cmd = CLEAR
        self.raw = {0: 0, 1: 0}
        self.started = {0: None, 1: None}
        self.sel_b = 0

    async def defect(self, copy_index, value):
        await self.b.status(copy_index, self.e, value)
        if bool(value & (AIS | LOP | UNEQ | PLM | EXC)) != bool(self.raw[copy_index]):
            self.started[copy_index] = await self.b.frame_count() if value else None
        self.raw[copy_index] = value

    async def command(self, cmd):
        assert (await self.b.access(TBL_SNCP_CMD, self.e, 1, cmd))[0] == 0, f"command {cmd} refused"
        self.cmd = cmd

    def after_holdoff(self, copy_index, frame, kinds):
        start = self.started[copy_index]
        return bool(self.raw[copy_index] & kinds) and start is not None and frame - start >= self.holdoff

    async def check(self, what, wtr=None):
        """Selection and squelch against the request table, WTR and hold-off flags in the readback."""
        await settle(self.b)
        frame = await self.b.frame_count()
        sf = [self.after_holdoff(c, frame, AIS | LOP | UNEQ | PLM) for c in (0, 1)]
        sd = [self.after_holdoff(c, frame, EXC) for c in (0, 1)]
        want = sncp_request(self.cmd, sf[0], sf[1], sd[0], sd[1], self.sel_b)
        want = self.sel_b if want is None else want
        sel_b, squelch, _, _, _ = await self.b.probe(self.e)
        raw_sf = bool(self.raw[want] & (AIS | LOP | UNEQ | PLM))
        assert (sel_b, squelch) == (want, int(raw_sf)), (
            f"E1 {self.e} {what}: copy {'AB'[sel_b]} squelch {squelch}, model copy {'AB'[want]} squelch {int(raw_sf)}")
        err, value, _ = await self.b.access(TBL_SNCP_CMD, self.e)
        flags = [(value >> 12) & 1, (value >> 14) & 1, (value >> 13) & 1, (value >> 15) & 1]
        assert err == 0 and flags == [int(sf[0]), int(sf[1]), int(sd[0]), int(sd[1])], (
            f"E1 {self.e} {what}: readback {value:08x}, model SF {sf} SD {sd}")
        if wtr is not None:
            assert (value >> 9) & 1 == wtr, f"E1 {self.e} {what}: wait-to-restore flag in {value:08x}, want {wtr}"
        self.sel_b = sel_b
        self.b.dut._log.info(f"E1 {self.e} {what}: copy {'AB'[sel_b]}, readback {value:08x}")


@cocotb.test()
async def sncp_settings_in_flight(dut):
    """A change of settings in any cycle of the rotation gives an evaluation the old or the new copy whole."""
    b = Bench(dut)
    await b.start()
    await ClockCycles(dut.clk, 2 * E1S)
    e = 5
    await b.status(0, e, AIS)
    await settle(b)
    await b.status(0, e, EXC)
    await settle(b)
    assert (await b.probe(e))[0] == 1, "SF on A did not select B"

    # With SD on A, both copies keep B: the old one ignores SD and does not revert, the new one acts on SD.
    # Only the old requests with the new revert rule would take A back.
    old = pack_cfg()
    new = pack_cfg(sd_enable=1, revertive=1)
    wait_new = 2 * E1S + 20
    wait_old = 3 * E1S - 20
    for phase in range(E1S):
        dut.cfg.value = new
        await cycles(dut, wait_new)
        sel_b, _, _, _, switches = await b.probe(e)
        assert sel_b == 1 and switches == 1, f"E1 {e} left B after a change of settings in phase {phase}"
        dut.cfg.value = old
        # one cycle more than a whole number of rotations, so the next change falls one phase later
        await cycles(dut, wait_old)
    assert (await b.probe(e))[:2] == (1, 0)


@cocotb.test()
async def sncp_timer_requests(dut):
    """Hold-off started by SD and running under each command, wait-to-restore stopped by SD and each command."""
    b = Bench(dut)
    await b.start()
    await ClockCycles(dut.clk, 2 * E1S)

    # SD alone on A, hold-off of 3 frames from a frame start
    dut.cfg.value = pack_cfg(holdoff=3, sd_enable=1)
    m = CopyModel(b, 30, holdoff=3)
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await m.defect(0, EXC)
    await b.frames(2.7)
    await m.check("SD on A during its hold-off")
    await b.frames(0.4)
    await m.check("SD on A after its hold-off")
    assert m.sel_b == 1, "SD on A did not move the E1 once the hold-off ended"
    await m.defect(0, 0)
    await m.check("SD on A cleared, non-revertive")

    # a hold-off that starts under forced and runs under manual, lockout and a clear
    dut.cfg.value = pack_cfg(holdoff=8, sd_enable=1)
    m = CopyModel(b, 32, holdoff=8)
    await m.command(FORCED_B)
    await m.check("forced to B")
    await m.defect(0, AIS)
    await m.check("AIS on A in its hold-off, forced to B")
    await m.command(MANUAL_A)
    await m.check("manual to A, hold-off running")
    await m.command(LOCKOUT)
    await m.check("lockout, hold-off running")
    await m.command(CLEAR)
    await m.check("clear, hold-off running")
    assert m.sel_b == 0 and m.after_holdoff(0, await b.frame_count(), AIS) is False, "hold-off over too early"
    await b.frames(9)
    await m.check("AIS on A after its hold-off")
    assert m.sel_b == 1, "AIS on A did not move the E1 once the hold-off ended"
    await m.defect(0, 0)

    # wait-to-restore stopped by SD on A, then SD on both, then SD on B only
    dut.cfg.value = pack_cfg(wtr=200, revertive=1, sd_enable=1)
    await settle(b)

    async def waiting(e):
        m = CopyModel(b, e)
        await m.defect(0, AIS)
        await m.check("AIS on A")
        await m.defect(0, 0)
        await m.check("A clean, waiting to restore", wtr=1)
        return m

    m = await waiting(31)
    await m.defect(0, EXC)
    await m.check("SD on A while waiting to restore", wtr=0)
    await m.defect(1, EXC)
    await m.check("SD on both", wtr=0)
    await m.defect(0, 0)
    await m.check("SD on B only", wtr=0)
    assert m.sel_b == 0, "SD on B only did not return the E1 to A"
    await m.defect(1, 0)

    m = await waiting(37)
    await m.defect(1, EXC)
    await m.check("SD on B while waiting to restore", wtr=0)
    assert m.sel_b == 0, "SD on B during wait-to-restore did not return the E1 to A"
    await m.defect(1, 0)

    # wait-to-restore stopped by each command
    for e, cmd, name in ((33, FORCED_B, "forced to B"), (34, FORCED_A, "forced to A"), (35, MANUAL_B, "manual to B"),
                         (36, MANUAL_A, "manual to A"), (38, LOCKOUT, "lockout")):
        m = await waiting(e)
        await m.command(cmd)
        await m.check(f"{name} while waiting to restore", wtr=0)
    dut.cfg.value = pack_cfg()
    assert int(dut.sel_errors.value) == 0


def addr_byte(addr):
    en, slot, k = addr
    return (en << 7) | (slot << 2) | k


def group_word(mode, add=(0, 0, 0), a=(0, 0, 0), b=(0, 0, 0)):
    return mode | (addr_byte(add) << 8) | (addr_byte(a) << 16) | (addr_byte(b) << 24)


def tug3_addr(t, en=1):
    return (en, t // 3, t % 3)


OFF = (0, 0, 0)


class GroupModel:
    """Shadow and active group and TUG-3 tables; every check counts references by a full search."""

    def __init__(self, tables):
        self.e1 = tables
        tables.tu3 = lambda side, t: self.tug3[t][side] == 1
        self.grp = {g: (TRIB_E1, OFF, OFF, OFF) for g in range(GROUPS)}
        self.tug3 = {t: (0, 0, 0) for t in range(TUG3S)}
        self.active_add = self.snapshot()
        self.active_drop = self.snapshot()

    def snapshot(self):
        return (dict(self.grp), dict(self.tug3))

    def e1_refs(self, side, t):
        return sum(1 for e in range(E1S) if self.e1.shadow[e][side][0] and self.e1.shadow[e][side][1] // 21 == t)

    def group_refs(self, side, t, skip=None, mode=None):
        count = 0
        for g, entry in self.grp.items():
            en, slot, k = entry[1 + side]
            if g != skip and en and 3 * slot + k == t and (mode is None or entry[0] == mode):
                count += 1
        return count

    def write_group(self, g, word):
        """Returns True when the write is accepted."""
        mode = word & 3
        raw = [(word >> shift) & 0xFF for shift in (8, 16, 24)]
        if g >= GROUPS or mode == 3 or (word >> 2) & 0x3F:
            return False
        addrs = []
        for byte in raw:
            slot, k = (byte >> 2) & 0xF, byte & 3
            if byte & 0x40 or slot >= N or k == 3:
                return False
            addrs.append((byte >> 7, slot, k))
        for side, (en, slot, k) in enumerate(addrs):
            if en and self.tug3[3 * slot + k][side] == 0:
                return False
        en, slot, k = addrs[0]
        if en and self.group_refs(0, 3 * slot + k, skip=g):
            return False
        for side in (1, 2):
            en, slot, k = addrs[side]
            other = {TRIB_E3: TRIB_DS3, TRIB_DS3: TRIB_E3}.get(mode)
            if en and other is not None and self.group_refs(side, 3 * slot + k, skip=g, mode=other):
                return False
        self.grp[g] = (mode, *addrs)
        return True

    def write_tug3(self, t, word):
        if t >= TUG3S or word >> 3:
            return False
        new = tuple((word >> side) & 1 for side in range(3))
        for side in range(3):
            old = self.tug3[t][side]
            if new[side] and not old and self.e1_refs(side, t):
                return False
            if old and not new[side] and self.group_refs(side, t):
                return False
        self.tug3[t] = new
        return True

    def read_group(self, g):
        mode, *addrs = self.grp[g]
        return group_word(mode, *addrs)

    def read_tug3(self, t):
        add, a, b = self.tug3[t]
        return add | (a << 1) | (b << 2)


def model_views(snapshot):
    """TUG-3 views of a table snapshot, each field found by searching every group entry."""
    grp, tug3 = snapshot
    views = {}
    for t in range(TUG3S):
        owners = [g for g, entry in grp.items() if entry[1][0] and 3 * entry[1][1] + entry[1][2] == t]
        assert len(owners) <= 1, f"TUG-3 {t} added by groups {owners}"
        rates = []
        for side in (1, 2):
            modes = {entry[0] for entry in grp.values()
                     if entry[1 + side][0] and 3 * entry[1 + side][1] + entry[1 + side][2] == t and entry[0] != TRIB_E1}
            assert len(modes) <= 1, f"TUG-3 {t} dropped at rates {modes}"
            rates.append(modes.pop() if modes else TRIB_E1)
        owner = owners[0] if owners else 0
        views[t] = (tug3[t], int(bool(owners)), owner, grp[owner][0] if owners else TRIB_E1, *rates)
    return views


class GroupBench(Bench):
    def __init__(self, dut):
        super().__init__(dut)
        self.groups = GroupModel(self.model)
        self.defs = {0: [0] * TUG3S, 1: [0] * TUG3S}

    async def write_group(self, g, word):
        err, _, _ = await self.access(TBL_GROUP, g, 1, word)
        accepted = self.groups.write_group(g, word)
        assert err == (0 if accepted else 1), f"group {g} word {word:08x}: err {err}, model {accepted}"
        return accepted

    async def write_tug3(self, t, word):
        err, _, _ = await self.access(TBL_TUG3, t, 1, word)
        accepted = self.groups.write_tug3(t, word)
        assert err == (0 if accepted else 1), f"TUG-3 {t} word {word:x}: err {err}, model {accepted}"
        return accepted

    async def check_shadow(self, e1s=(), full=False):
        """Group and TUG-3 entries, and the address words of the E1s given, read back as the model holds them.

        The tests use entries 0 to 2 only, so the others are read only when full is set."""
        indices = range(GROUPS) if full else sorted({0, 1, 2, GROUPS - 1})
        for g in indices:
            err, value, _ = await self.access(TBL_GROUP, g)
            assert err == 0 and value == self.groups.read_group(g), f"group {g} reads {value:08x}"
        for t in indices:
            err, value, _ = await self.access(TBL_TUG3, t)
            assert err == 0 and value == self.groups.read_tug3(t), f"TUG-3 {t} reads {value:x}"
        for e in e1s:
            for word in (0, 1, 2):
                err, value, _ = await self.access(TBL_VC12_XC, e * 4 + word)
                en, pos = self.model.shadow[e][word]
                assert value == addr_word(pos, en), f"E1 {e} word {word} reads {value:08x}"

    async def refused(self, tbl, index, word, e1s=()):
        """A write the model refuses, then the shadow tables unchanged."""
        if tbl == TBL_GROUP:
            assert not await self.write_group(index, word)
        else:
            assert not await self.write_tug3(index, word)
        await self.check_shadow(e1s)

    async def set_def(self, copy_index, t, value):
        self.defs[copy_index][t] = value
        await self.vc3_status(copy_index, t, value)

    async def grp_sel(self, g):
        """Selection of group g on the desynchronizer's port, which the mapper's port must repeat."""
        values = await self.look({"grp_drop": g, "grp_add": g})
        drop, add = (decode_grp_view(values[port])[1] for port in ("grp_drop", "grp_add"))
        assert drop == add, f"group {g} selection {drop} on the drop port, {add} on the add port"
        return drop

    async def active(self, side):
        """Active group entries and TUG-3 views of one side, read through every port of that side."""
        d = self.dut
        if side == "add":
            grp_ports, view_ports = ("grp_add", "grp_g1"), ("tug3_add",)
            d.g1_sweep.value = 0
        else:
            grp_ports, view_ports = ("grp_drop",), ("tug3_drop", "tug3_a", "tug3_b")
        grps = [await self.look_all(port, range(GROUPS)) for port in grp_ports]
        views = [await self.look_all(port, range(TUG3S)) for port in view_ports]
        d.g1_sweep.value = 1
        for port, values in zip(grp_ports[1:] + view_ports[1:], grps[1:] + views[1:]):
            first = grps[0] if port.startswith("grp") else views[0]
            assert [v >> 2 for v in values] == [v >> 2 for v in first] if port.startswith("grp") else values == first, \
                f"port {port} differs from its sibling"
        grp = {g: decode_grp_view(v)[0] for g, v in enumerate(grps[0])}
        view = {t: decode_tug3_view(v) for t, v in enumerate(views[0])}
        return (grp, {t: view[t][0] for t in view}), view

    async def check_active(self, side, snapshot, what):
        tables, view = await self.active(side)
        assert tables == snapshot, f"{side} bank {what}: {tables} against {snapshot}"
        assert view == model_views(snapshot), f"{side} views {what}: {view} against {model_views(snapshot)}"

    async def switches(self):
        await ReadOnly()
        value = int(self.dut.switch_count.value)
        await RisingEdge(self.dut.clk)
        return value

    async def free_tug3(self, t, sides=(0, 1, 2)):
        """Disable the address words of the 21 E1s at their reset positions in TUG-3 t."""
        for e in range(21 * t, 21 * t + 21):
            for word in sides:
                assert await self.write_addr(e, word, e, enable=0)


@cocotb.test()
async def group_tables(dut):
    """Group and TUG-3 tables: reset, every refusal with no change, reference counts through moves, commit timing."""
    b = GroupBench(dut)
    await b.start()
    gm = b.groups

    # an access in the first cycle after reset waits for the clear
    err, value, waited = await b.access(TBL_GROUP, GROUPS - 1)
    assert err == 0 and value == 0 and waited >= E1S, f"first group access after {waited} cycles"
    err, value, waited = await b.access(TBL_TUG3, TUG3S - 1)
    assert err == 0 and value == 0
    await b.check_shadow(full=True)

    # index and field range, also with the enable clear
    for tbl in (TBL_GROUP, TBL_TUG3):
        assert (await b.access(tbl, 3 * N))[0] == 1, "read above the last index answered"
        assert (await b.access(tbl, 3 * N, 1, 0))[0] == 1, "write above the last index accepted"
    bad = [3, group_word(TRIB_E3) | 0x4, group_word(TRIB_E1) | 0x80]
    for shift in (8, 16, 24):
        bad += [3 << shift, 0x40 << shift, 0xC3 << shift]
        if N < 16:
            bad.append((N << 2) << shift)
    for word in bad:
        await b.refused(TBL_GROUP, 0, word)
    await b.refused(TBL_TUG3, 0, 0x8)
    await b.refused(TBL_TUG3, 0, 0x1 | (1 << 31))

    # an enabled group address into a TUG-2-structured TUG-3
    await b.refused(TBL_GROUP, 0, group_word(TRIB_E3, a=tug3_addr(1)))
    assert await b.write_group(0, group_word(TRIB_E3, a=tug3_addr(1, en=0)))

    # a TUG-3 with E1 references keeps its TUG-2s, down to the last reference
    await b.refused(TBL_TUG3, 1, 0b010)
    for e in range(22, 42):
        assert await b.write_addr(e, 1, e, enable=0)
    await b.refused(TBL_TUG3, 1, 0b010, e1s=(21,))
    assert await b.write_addr(21, 1, 0)
    assert await b.write_tug3(1, 0b010)

    # E1 addresses into a TU-3-structured TUG-3: refused enabled, accepted disabled, other sides unaffected
    assert not await b.write_addr(22, 1, 25)
    assert not await b.write_addr(0, 1, 21)
    await b.check_shadow(e1s=(0, 22))
    assert await b.write_addr(22, 1, 25, enable=0)
    assert await b.write_addr(22, 2, 25)
    assert await b.write_addr(22, 0, 22)

    # group references hold the TU-3 structure
    assert await b.write_group(0, group_word(TRIB_E3, a=tug3_addr(1)))
    await b.refused(TBL_TUG3, 1, 0)
    assert await b.write_group(0, group_word(TRIB_E3, a=tug3_addr(1)))

    # rates on one drop TUG-3 must agree, whatever the other copy does
    await b.refused(TBL_GROUP, 1, group_word(TRIB_DS3, a=tug3_addr(1)))
    assert await b.write_group(1, group_word(TRIB_E3, a=tug3_addr(1)))
    await b.refused(TBL_GROUP, 0, group_word(TRIB_DS3, a=tug3_addr(1)))
    assert await b.write_group(1, group_word(TRIB_E1, a=tug3_addr(1)))
    assert await b.write_group(0, group_word(TRIB_DS3, a=tug3_addr(1)))
    await b.refused(TBL_GROUP, 1, group_word(TRIB_E3, a=tug3_addr(1)))
    assert await b.write_group(1, group_word(TRIB_DS3, a=tug3_addr(1)))
    await b.refused(TBL_TUG3, 1, 0)

    # one add TUG-3 per group, freed before it is taken
    await b.free_tug3(2, sides=(0,))
    assert await b.write_addr(42, 0, 43)
    await b.refused(TBL_TUG3, 2, 0b001, e1s=(42,))
    assert await b.write_addr(42, 0, 43, enable=0)
    assert await b.write_tug3(2, 0b001)
    assert not await b.write_addr(42, 0, 42)
    assert await b.write_group(0, group_word(TRIB_DS3, add=tug3_addr(2), a=tug3_addr(1)))
    await b.refused(TBL_GROUP, 1, group_word(TRIB_DS3, add=tug3_addr(2), a=tug3_addr(1)))
    assert await b.write_group(0, group_word(TRIB_DS3, add=tug3_addr(2), a=tug3_addr(1)))
    await b.refused(TBL_TUG3, 2, 0)
    assert await b.write_group(0, group_word(TRIB_DS3, a=tug3_addr(1)))
    assert await b.write_group(1, group_word(TRIB_DS3, add=tug3_addr(2), a=tug3_addr(1)))
    await b.refused(TBL_TUG3, 2, 0)

    # counts through moves: copy A of TUG-3 0 holds 22 E1 references after the move of E1 21
    for e in range(0, 21):
        assert await b.write_addr(e, 1, e, enable=0)
    assert await b.write_addr(0, 1, 0, enable=0)
    await b.refused(TBL_TUG3, 0, 0b010, e1s=(21,))
    assert await b.write_addr(21, 1, 7, enable=0)
    assert await b.write_tug3(0, 0b010)
    assert not await b.write_addr(21, 1, 7)

    # a group moved to TUG-3 0 leaves one reference on TUG-3 1, then none
    assert await b.write_group(1, group_word(TRIB_DS3, add=tug3_addr(2), a=tug3_addr(0)))
    await b.refused(TBL_TUG3, 1, 0)
    assert await b.write_group(0, group_word(TRIB_DS3))
    assert await b.write_tug3(1, 0)
    assert await b.write_addr(21, 1, 21)
    await b.check_shadow(e1s=(0, 21, 22, 42))

    # nothing is active before the commit
    await b.check_active("add", gm.active_add, "before the commit")
    await b.check_active("drop", gm.active_drop, "before the commit")

    # commit just after a drop frame start: the drop views flip at the next one, the add views at the next add
    # frame start, so a lookup presented in a frame start cycle still returns the old bank and one presented
    # in the cycle after it the new bank
    new = gm.snapshot()
    views_old, views_new = model_views(gm.active_drop), model_views(new)
    g_changed = next(g for g in range(GROUPS) if new[0][g] != gm.active_drop[0][g])
    t_changed = next(t for t in range(TUG3S) if views_new[t] != views_old[t])
    watch = {"grp_drop": g_changed, "grp_add": g_changed, "tug3_drop": t_changed, "tug3_a": t_changed,
             "tug3_b": t_changed, "tug3_add": t_changed}
    for port, index in watch.items():
        getattr(dut, port + "_idx").value = index
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    old_raw = {port: int(getattr(dut, port).value) for port in watch}
    first_fs = {"tm_fs": None, "add_fs": None}
    flips = {}
    for cycle in list(range(30)) + list(range(FRAME - 40, FRAME + 20)):
        if cycle == FRAME - 40:
            await ClockCycles(dut.clk, FRAME - 70)
        await ReadOnly()
        for port in watch:
            fs = "add_fs" if port.endswith("add") else "tm_fs"
            raw = int(getattr(dut, port).value)
            if port not in flips and raw != old_raw[port]:
                if port.startswith("grp"):
                    assert decode_grp_view(raw)[0] == new[0][g_changed], f"{port} flipped to other contents"
                else:
                    assert decode_tug3_view(raw) == views_new[t_changed], f"{port} flipped to other contents"
                assert first_fs[fs] is not None and cycle == first_fs[fs] + 2, \
                    f"{port} answered the new bank in cycle {cycle}, first {fs} in cycle {first_fs[fs]}"
                flips[port] = cycle
        for fs in first_fs:
            if first_fs[fs] is None and int(getattr(dut, fs).value):
                first_fs[fs] = cycle
        await RisingEdge(dut.clk)
    assert set(flips) == set(watch), f"flips seen: {flips}"
    dut._log.info(f"flips at cycles {flips}, frame starts {first_fs}")
    gm.active_add = gm.active_drop = gm.snapshot()
    while int(dut.busy.value):
        await RisingEdge(dut.clk)
        await ReadOnly()
    await RisingEdge(dut.clk)
    await b.check_active("add", gm.active_add, "after the commit")
    await b.check_active("drop", gm.active_drop, "after the commit")

    # the views name the add owner and the drop rate
    view = model_views(gm.active_add)
    assert view[2][1:4] == (1, 1, TRIB_DS3) and view[0][4] == TRIB_DS3 and view[1][1:] == (0, 0, 0, 0, 0), \
        f"model views {view}"

    # a group write after a commit waits for it and reaches the shadow bank only
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    err, _, waited = await b.access(TBL_GROUP, 2, 1, group_word(TRIB_E3))
    assert err == 0 and waited > E1S, f"write after commit answered after {waited} cycles"
    assert gm.write_group(2, group_word(TRIB_E3))
    await b.check_active("drop", gm.active_drop, "after a held write")
    await commit_and_wait(b)
    await b.frames(1)
    gm.active_add = gm.active_drop = gm.snapshot()
    await b.check_active("drop", gm.active_drop, "after the second commit")
    await b.check_active("add", gm.active_add, "after the second commit")
    await b.check_shadow(e1s=(0, 21, 22), full=True)

    # a group write whose count update is still running at a drop frame start holds the drop flips for a
    # frame, and the add flips still take their own frame start
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, FRAME - 3)
    word = group_word(TRIB_DS3, a=tug3_addr(0))
    dut.reg_req.value = pack_req(1, 1, TBL_GROUP, 2, word)
    for port in ("grp_drop", "grp_add"):
        getattr(dut, port + "_idx").value = 2
    await RisingEdge(dut.clk)
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    assert gm.write_group(2, word)
    old_raw = {port: int(getattr(dut, port).value) for port in ("grp_drop", "grp_add")}
    first_fs = {"tm_fs": [], "add_fs": []}
    flips = {}
    cycle = 0
    for last in (30, FRAME + 20):
        # only the cycles around the held frame start and around the next one are sampled
        if last > 30:
            await ClockCycles(dut.clk, FRAME - 40 - cycle)
            cycle = FRAME - 40
        while cycle < last:
            await ReadOnly()
            rsp = int(dut.reg_rsp.value)
            if (rsp >> 33) & 1:
                assert not (rsp >> 32) & 1, "write refused"
                await RisingEdge(dut.clk)
                dut.reg_req.value = 0
                cycle += 1
                continue
            for fs in first_fs:
                if int(getattr(dut, fs).value):
                    first_fs[fs].append(cycle)
            for port in ("grp_drop", "grp_add"):
                if port not in flips and int(getattr(dut, port).value) != old_raw[port]:
                    flips[port] = cycle
            await RisingEdge(dut.clk)
            cycle += 1
    dut._log.info(f"write at a frame start: frame starts {first_fs}, first changes {flips}")
    assert first_fs["tm_fs"][0] == 0, "the write was not in progress at the frame start"
    assert flips["grp_drop"] == first_fs["tm_fs"][1] + 2, "drop flip not held for one frame"
    assert flips["grp_add"] == first_fs["add_fs"][0] + 2, "add flip not taken at its own frame start"
    while int(dut.busy.value):
        await RisingEdge(dut.clk)
        await ReadOnly()
    await RisingEdge(dut.clk)
    gm.active_add = gm.active_drop = gm.snapshot()
    await b.check_active("drop", gm.active_drop, "after the held flip")
    await b.check_active("add", gm.active_add, "after the held flip")

    # a transmit reset returns every table and count to its reset state
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    b.model = TableModel()
    b.groups = GroupModel(b.model)
    await b.check_shadow(e1s=(21,), full=True)
    await b.refused(TBL_TUG3, 0, 0b100)
    await b.check_active("add", b.groups.active_add, "after reset")
    await b.check_active("drop", b.groups.active_drop, "after reset")
    assert await b.grp_sel(1) == (0, 1), "selection after reset"
    assert int(dut.sel_errors.value) == 0
    assert int(dut.grp_sel_errors.value) == 0, "a group selection changed away from its slot"


@cocotb.test()
async def group_views(dut):
    """Owners and rates of the TUG-3 views after batches of random group and TUG-3 writes, each committed."""
    b = GroupBench(dut)
    await b.start()
    gm = b.groups
    rng = random.Random(11)
    used = list(range(min(TUG3S, 6)))
    for t in used:
        await b.free_tug3(t)
        assert await b.write_tug3(t, 0b111)
    outcome = {True: 0, False: 0}
    for batch in range(8):
        for _ in range(8):
            if rng.random() < 0.15:
                outcome[await b.write_tug3(rng.choice(used), rng.randrange(8))] += 1
            else:
                mode = rng.choice((TRIB_E1, TRIB_E3, TRIB_DS3))
                addrs = [tug3_addr(rng.choice(used), en=int(rng.random() < 0.7)) for _ in range(3)]
                outcome[await b.write_group(rng.randrange(min(GROUPS, 8)), group_word(mode, *addrs))] += 1
        await commit_and_wait(b)
        gm.active_add = gm.active_drop = gm.snapshot()
        await b.check_active("add", gm.active_add, f"after batch {batch}")
        await b.check_active("drop", gm.active_drop, f"after batch {batch}")
        await b.check_shadow(full=batch == 7)
    dut._log.info(f"writes accepted {outcome[True]}, refused {outcome[False]}")
    assert outcome[True] > 15 and outcome[False] > 5, f"too one-sided a mix: {outcome}"
    assert int(dut.grp_sel_errors.value) == 0


async def group_into_tu3(b, g, mode):
    """Free TUG-3 g on all sides, make it a TU-3 and put group g on it, committed."""
    await b.free_tug3(g)
    assert await b.write_tug3(g, 0b111)
    assert await b.write_group(g, group_word(mode, tug3_addr(g), tug3_addr(g), tug3_addr(g)))
    await commit_and_wait(b)
    await settle(b)


async def rotation(b):
    await ClockCycles(b.dut.clk, E1S + 20)


@cocotb.test()
async def group_selector(dut):
    """Group SNCP: defects per copy, hold-off, wait-to-restore, commands on entry 21g, restart on a new path."""
    b = GroupBench(dut)
    await b.start()
    g = 1
    head = 21 * g
    await group_into_tu3(b, g, TRIB_E3)
    assert await b.grp_sel(g) == (0, 0), "group not on a clean copy A"
    assert await b.grp_sel(0) == (0, 1), "group in E1 mode not parked"
    sel_b, squelch, _, _, _ = await b.probe(head + 1)
    assert (sel_b, squelch) == (0, 1), "E1 of a group in E3 mode not parked"

    # SF on A moves the group within one rotation, non-revertive stays
    count = await b.switches()
    await b.set_def(0, g, V_AIS)
    await rotation(b)
    assert await b.grp_sel(g) == (1, 0), "no move within one rotation of SF on A"
    assert await b.switches() == count + 1, "group switch not pulsed once"
    err, value, _ = await b.access(TBL_SNCP_CMD, head)
    assert err == 0 and (value >> 8) & 1 and (value >> 12) & 1, f"entry {head} view {value:08x}"
    await b.set_def(0, g, 0)
    await settle(b, 2)
    assert await b.grp_sel(g) == (1, 0), "non-revertive group left B"

    # SF on B returns to A, both failed squelch on A
    await b.set_def(1, g, V_LOP)
    await settle(b)
    assert await b.grp_sel(g) == (0, 0), "SF on B must return to a clean A"
    await b.set_def(0, g, V_UNEQ)
    await settle(b)
    assert await b.grp_sel(g) == (0, 1), "both failed must squelch on A"
    await b.set_def(0, g, 0)
    await b.set_def(1, g, 0)
    await settle(b)

    # PLM is SF, TIM only with tim_sf, SD only with sd_enable, degraded and RDI never
    for value, cfg, moves in ((V_PLM, {}, 1), (V_TIM, {}, 0), (V_TIM, {"tim_sf": 1}, 1), (V_EXC, {}, 0),
                              (V_EXC, {"sd_enable": 1}, 1), (V_DEG | V_RDI, {"sd_enable": 1}, 0)):
        dut.cfg.value = pack_cfg(**cfg)
        await b.set_def(0, g, value)
        await settle(b)
        assert await b.grp_sel(g) == (moves, 0), f"defect {value:02x} with {cfg}: wrong copy"
        await b.set_def(0, g, 0)
        await b.set_def(1, g, V_AIS)
        await settle(b)
        await b.set_def(1, g, 0)
        await settle(b)
        assert await b.grp_sel(g) == (0, 0)
    dut.cfg.value = pack_cfg()

    # hold-off of 2 frames from the frame of the first evaluation with the defect
    dut.cfg.value = pack_cfg(holdoff=2)
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await b.set_def(0, g, V_AIS)
    await b.frames(0.9)
    await b.set_def(0, g, 0)
    await settle(b, 2)
    assert await b.grp_sel(g) == (0, 0), "moved on a defect shorter than the hold-off"
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await b.set_def(0, g, V_LOP)
    await b.frames(1.9)
    assert (await b.grp_sel(g))[0] == 0, "moved before the hold-off expired"
    await b.frames(0.1)
    await rotation(b)
    assert (await b.grp_sel(g))[0] == 1, "no move when the hold-off expired"

    # revertive, wait-to-restore of 3 frames from the first clean evaluation
    dut.cfg.value = pack_cfg(wtr=3, revertive=1)
    await b.wait_for("tm_fs")
    await RisingEdge(dut.clk)
    await b.set_def(0, g, 0)
    await b.frames(2.9)
    assert (await b.grp_sel(g))[0] == 1, "reverted before the wait-to-restore expired"
    err, value, _ = await b.access(TBL_SNCP_CMD, head)
    assert (value >> 9) & 1, f"wait-to-restore not in the view {value:08x}"
    await b.frames(0.1)
    await rotation(b)
    assert await b.grp_sel(g) == (0, 0), "did not revert when the wait-to-restore expired"
    dut.cfg.value = pack_cfg()

    # commands on entry 21g reach the group, entry 21g + 1 and E1 mode entries stay with the E1s
    assert (await b.access(TBL_SNCP_CMD, head, 1, FORCED_B))[0] == 0
    await settle(b)
    assert await b.grp_sel(g) == (1, 0), "forced to B not taken"
    err, value, _ = await b.access(TBL_SNCP_CMD, head)
    assert value & 7 == FORCED_B and (value >> 8) & 1, f"group view {value:08x}"
    err, value, _ = await b.access(TBL_SNCP_CMD, head + 1)
    assert value & 0x1FF == 0, f"parked E1 view {value:08x}"
    await b.set_def(1, g, V_AIS)
    await settle(b)
    assert await b.grp_sel(g) == (0, 0), "SF on B must override forced to B"
    await b.set_def(1, g, 0)
    assert (await b.access(TBL_SNCP_CMD, head, 1, LOCKOUT))[0] == 0
    await b.set_def(0, g, V_AIS)
    await settle(b)
    assert await b.grp_sel(g) == (0, 1), "lockout must hold A"
    assert (await b.access(TBL_SNCP_CMD, head, 1, MANUAL_A))[0] == 0
    await settle(b)
    assert await b.grp_sel(g) == (1, 0), "SF on A must override manual to A"
    await b.set_def(0, g, 0)
    assert (await b.access(TBL_SNCP_CMD, head, 1, MANUAL_B))[0] == 0
    await settle(b)
    assert await b.grp_sel(g) == (1, 0)
    assert (await b.access(TBL_SNCP_CMD, head, 1, FORCED_A))[0] == 0
    await settle(b)
    assert await b.grp_sel(g) == (0, 0), "forced to A not taken"
    assert (await b.access(TBL_SNCP_CMD, 0, 1, FORCED_B))[0] == 0
    await settle(b)
    assert (await b.probe(0))[0] == 1 and await b.grp_sel(0) == (0, 1), "entry 0 of a group in E1 mode is E1 0's"
    assert (await b.access(TBL_SNCP_CMD, 0, 1, CLEAR))[0] == 0
    assert (await b.access(TBL_SNCP_CMD, head, 1, CLEAR))[0] == 0

    # a new rate starts the group on A with no timer running
    dut.cfg.value = pack_cfg(wtr=200, revertive=1)
    await b.set_def(0, g, V_AIS)
    await settle(b)
    await b.set_def(0, g, 0)
    await settle(b, 1)
    assert await b.grp_sel(g) == (1, 0)
    count = await b.switches()
    assert await b.write_group(g, group_word(TRIB_DS3, tug3_addr(g), tug3_addr(g), tug3_addr(g)))
    await commit_and_wait(b)
    await rotation(b)
    assert await b.grp_sel(g) == (0, 0), "DS3 path did not start on A"
    err, value, _ = await b.access(TBL_SNCP_CMD, head)
    assert (value >> 8) & 3 == 0, f"new path view {value:08x}"

    # a drop address change restarts the same way: both disabled squelch on A
    await b.set_def(0, g, V_AIS)
    await settle(b)
    assert await b.grp_sel(g) == (1, 0)
    assert await b.write_group(g, group_word(TRIB_DS3, tug3_addr(g), tug3_addr(g, en=0), tug3_addr(g, en=0)))
    await commit_and_wait(b)
    await settle(b)
    assert await b.grp_sel(g) == (0, 1), "group without drops not squelched on A"
    await b.set_def(0, g, 0)

    # a command kept across the return to E1 mode
    assert (await b.access(TBL_SNCP_CMD, head, 1, MANUAL_B))[0] == 0
    assert await b.write_group(g, group_word(TRIB_E1, tug3_addr(g), tug3_addr(g, en=0), tug3_addr(g, en=0)))
    await commit_and_wait(b)
    await settle(b)
    err, value, _ = await b.access(TBL_SNCP_CMD, head)
    assert value & 7 == MANUAL_B, f"E1 {head} lost the command: {value:08x}"
    assert await b.grp_sel(g) == (0, 1), "group in E1 mode not parked"
    dut.cfg.value = pack_cfg()
    assert int(dut.sel_errors.value) == 0
    assert int(dut.grp_sel_errors.value) == 0, "a group selection changed away from its slot"


def run(n, seed):
    import cpd_sim
    sources = cpd_sim.rtl_files("vc12xc") + [HERE / "cpd_vc12_xc_tb.sv"]
    cpd_sim.run("cpd_vc12_xc_tb", sources, "test_vc12_xc", f"vc12_xc_n{n}", n=n, seed=seed, test_dir=HERE, public=[])


def test_vc12_xc_n1():
    run(1, 3)


def test_vc12_xc_n16():
    run(16, 4)
