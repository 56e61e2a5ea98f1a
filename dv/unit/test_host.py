"""Host unit: APB, configuration commit, table port, counters, alarm tree, DCC FIFOs and cfg_cdc."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

N = int(os.environ.get("CPD_N", "1"))
FRAME = 9 * 270 * N
SECOND_FRAMES = 3
UNITS = 6
PERIOD_PS = 10000
RX_PERIODS_PS = (10004, 9998)
# A receive copy is loaded 12 receive edges after the receive reset input releases, two in the reset
# synchronizer and ten in cpd_cfg_cdc. One more transmit cycle covers the phase of the receive clock.
RX_LOAD_CYCLES = 13

# register offsets, as documented
ID, BUILD, SCRATCH, COMMIT, COMMIT_COUNT = 0x0000, 0x0004, 0x0008, 0x0010, 0x0014
TBL_CTRL, TBL_INDEX, TBL_WDATA, TBL_RDATA = 0x0020, 0x0024, 0x0028, 0x002C
IRQ_SUMMARY, IRQ_ENABLE = 0x0800, 0x0804
LINE_STS, LINE_EVT, LINE_MASK = 0x0810, 0x0814, 0x0818
GLOBAL_STS, GLOBAL_EVT, GLOBAL_MASK = 0x0830, 0x0834, 0x0838
HO_SUMMARY, HO_MASK = 0x0840, 0x0844
HO_STS, HO_EVT = 0x0900, 0x0980
CNT_STATUS = 0x0C00
TBL_COUNTERS = 12
TBL_J1_RX = 8


class Layout:
    """Packed struct with its first field in the most significant bits."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word, pos = 0, self.width
        for name, w in self.fields:
            pos -= w
            word |= (values.get(name, 0) & ((1 << w) - 1)) << pos
        return word

    def unpack(self, word):
        out, pos = {}, self.width
        for name, w in self.fields:
            pos -= w
            out[name] = (word >> pos) & ((1 << w) - 1)
        return out


REQ = Layout([("valid", 1), ("write", 1), ("tbl", 5), ("index", 16), ("wdata", 32)])
RSP = Layout([("ready", 1), ("err", 1), ("rdata", 32)])
RPT = Layout([("b1_err", 4), ("b2_err", 10), ("m1_rei", 10), ("k1", 8), ("k2", 8),
              ("k_change", 1), ("s1", 4), ("s1_change", 1), ("j0_change", 1),
              ("j0", 128), ("e1", 8), ("f1", 8), ("e2", 8), ("ow_valid", 1),
              ("ptr_inc", N), ("ptr_dec", N), ("ptr_ndf", N)])
J1_PUB = Layout([("valid", 1), ("slot", max(1, (N - 1).bit_length())), ("pos", 6), ("data", 8),
                 ("last", 1), ("len64", 1)])
J2_ACC = Layout([("valid", 1), ("change", 1), ("trace", 128)])
LINE_FIELDS = ["los", "oof", "lof", "ms_ais", "ms_rdi", "b2_exc", "b2_deg", "j0_tim"]
HO_FIELDS = ["ais", "lop", "tim", "uneq", "plm", "rdi", "lom", "concat"]
STATUS = Layout([("line", 16), ("rx_reset", 2), ("clk_dead", 2), ("ho", 16 * N),
                 ("hopp_slip", 2 * N), ("msp_east", 1), ("msp_switch", 1), ("trib_seq_err", 1),
                 ("dcc_ovf", 4), ("lo_change", 2), ("sncp_switch", 1), ("desync_slip", 1),
                 ("mapper_slip", 1), ("vc3_change", 2)])
TUG3S = 3 * N
TUG3_W = max(1, (TUG3S - 1).bit_length())
VC3_BEAT = Layout([("valid", 1), ("tug3", TUG3_W), ("b3_err", 4), ("rei", 4), ("inc", 1), ("dec", 1),
                   ("ndf", 1)])

# the number of every counter, as documented
LINE_CNT = 3 + 5 * N
EVT_BASE = 2 * LINE_CNT
EVT_FIXED = EVT_BASE + 2 * N
VC3_BASE = EVT_FIXED + 9
VC3_LANE_CNT = 5 * TUG3S
CNT = VC3_BASE + 2 * VC3_LANE_CNT
VC3_FIELDS = ("b3_err", "rei", "inc", "dec", "ndf")


def vc3_counter(lane, field, tug3):
    return VC3_BASE + lane * VC3_LANE_CNT + VC3_FIELDS.index(field) * TUG3S + tug3


def framer_struct(oof_bad, if_good, lof_set, lof_clr, los_bits):
    return (oof_bad << 28) | (if_good << 24) | (lof_set << 16) | (lof_clr << 8) | los_bits


def framer_reg(oof_bad, if_good, lof_set, lof_clr, los_bits):
    return oof_bad | (if_good << 4) | (lof_set << 8) | (lof_clr << 16) | (los_bits << 24)


# (offset, mask, reset) of every shadow configuration register
def cfg_registers():
    regs = [(0x0100, 0xFFFFFFFF, framer_reg(4, 2, 24, 24, 255)),
            (0x0104, 0x03FF03FF, 100 | (10 << 16)),
            (0x0108, 0x0000010F, 8)]
    for line in range(2):
        regs += [(0x0110 + 16 * line + 4 * w, 0xFFFFFFFF, 0) for w in range(4)]
    for port in range(2):
        base = 0x0140 + 64 * port
        regs += [(base, 0x00000F1F, 0x4 | (0xF << 8)), (base + 4, 0x0000FFFF, 0),
                 (base + 8, 0x00FFFFFF, 0)]
        regs += [(base + 0x10 + 4 * w, 0xFFFFFFFF, 0) for w in range(4)]
    regs += [(0x01C0, 0x000FFFFF, 0x0202), (0x01C4, (1 << N) - 1, 0),
             (0x01D0, 0x00000077, 0), (0x01D4, 0x00FFFF77, 0x2 | (8 << 8) | (2 << 16)),
             (0x01D8, 0x00000700, 0), (0x01E8, 0x000FFFFF, 0), (0x01EC, 0x00FFFFFF, 40000),
             (0x01DC, 0xFFFFFF07, (16 << 8) | (6 << 16) | (12 << 20) | (3 << 24) | (8 << 28)),
             (0x01E0, 0x000000FF, 32), (0x01E4, 0x00FFFFFF, 2400000), (0x01F0, 0x00010F7F, 0),
             (0x01F4, 0x00000001, 0)]
    slot_mask = 0x7 | (((1 << max(1, (N - 1).bit_length())) - 1) << 8)
    for s in range(N):
        regs += [(0x0200 + 4 * s, slot_mask, 3 | (s << 8)), (0x0240 + 4 * s, slot_mask, 1 | (s << 8)),
                 (0x0280 + 4 * s, slot_mask, 2 | (s << 8))]
    return regs


class Host:
    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk
        self.cycle = 0
        self.busy = 0
        self.rsp = [0] * UNITS
        self.status = {}
        self.log = []

    async def start(self):
        d = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "commit_busy", "tbl_rsp",
                     "status", "rpt_valid", "rpt", "ho_cnt_valid", "ho_cnt", "vc3_cnt",
                     "dcc_pop", "j1_pub", "j2"):
            getattr(d, name).value = 0
        # hold the harness resets from time zero, then give each a falling edge before the clocks run
        d.hold_off.value = 0
        for value in (1, 0):
            d.tx_rst_in_n.value = value
            d.rx_w_rst_in_n.value = value
            d.rx_e_rst_in_n.value = value
            await Timer(300, unit="ps")
            d.hold_off.value = 1
            await Timer(300, unit="ps")
        Clock(d.clk, PERIOD_PS, unit="ps").start()
        Clock(d.rx_w_clk, RX_PERIODS_PS[0], unit="ps").start()
        Clock(d.rx_e_clk, RX_PERIODS_PS[1], unit="ps").start()
        await Timer(50, unit="ns")
        d.rx_w_rst_in_n.value = 1
        d.rx_e_rst_in_n.value = 1
        await RisingEdge(d.clk)
        d.tx_rst_in_n.value = 1
        for _ in range(3):
            await RisingEdge(d.clk)

    async def access(self, addr, write, data=0, max_wait=200000):
        """One APB transfer; returns read data, slave error and the number of wait states."""
        d = self.dut
        d.psel.value = 1
        d.penable.value = 0
        d.pwrite.value = int(write)
        d.paddr.value = addr
        d.pwdata.value = data if write else 0
        await RisingEdge(self.clk)
        d.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if int(d.pready.value):
                rdata, err = int(d.prdata.value), int(d.pslverr.value)
                break
            await RisingEdge(self.clk)
            waits += 1
            assert waits < max_wait, f"no pready at 0x{addr:04x}"
        await RisingEdge(self.clk)
        d.psel.value = 0
        d.penable.value = 0
        return rdata, err, waits

    async def read(self, addr, expect_err=0):
        rdata, err, waits = await self.access(addr, False)
        assert err == expect_err, f"read 0x{addr:04x}: pslverr {err}, expected {expect_err}"
        return rdata

    async def write(self, addr, data, expect_err=0):
        _, err, waits = await self.access(addr, True, data)
        assert err == expect_err, f"write 0x{addr:04x}: pslverr {err}, expected {expect_err}"
        return waits

    async def wait_commit(self):
        for _ in range(4 * FRAME):
            if not (await self.read(COMMIT)) & 1:
                return
        raise AssertionError("commit never completed")


def run_sim(test, n=1, seed=1):
    import cpd_sim
    sources = cpd_sim.rtl_files("host", "txsoh/cpd_tx_timing.sv")
    sources.append(Path(__file__).resolve().parent / "cpd_host_tb.sv")
    cpd_sim.run("cpd_host_tb", sources, "test_host", f"txhost_host_{test}_n{n}", n=n, seed=seed,
                testcase=test, extra_build_args=[f"-GSECOND_FRAMES={SECOND_FRAMES}"],
                test_dir=Path(__file__).resolve().parent,
                public=["cpd_tile_1r1w_model.mem", "cpd_host_vc3_pend.forward"])


@cocotb.test()
async def apb_basics(dut):
    """Wait states, identification, scratch, refusals, and pready held low through reset."""
    h = Host(dut)
    await h.start()

    assert await h.read(ID) == 0x43504441
    assert await h.read(BUILD) == (N | ((63 * N) << 16))
    _, _, waits = await h.access(SCRATCH, False)
    assert waits == 1, f"{waits} wait states"
    assert await h.write(SCRATCH, 0xDEADBEEF) == 1
    assert await h.read(SCRATCH) == 0xDEADBEEF

    # refusals change nothing
    await h.write(ID, 0x1234, expect_err=1)
    await h.read(0x0FF0, expect_err=1)
    await h.read(0x0009, expect_err=1)
    await h.write(0x010C, 1, expect_err=1)
    await h.read(0x0040, expect_err=1)
    await h.write(0x0044, 1, expect_err=1)
    await h.write(0x0500, 0, expect_err=1)
    await h.read(0x0200 + 4 * N, expect_err=1)
    await h.write(0x0200 + 4 * N, 1, expect_err=1)
    await h.read(HO_STS + 4 * N, expect_err=1)
    await h.write(IRQ_SUMMARY, 1, expect_err=1)
    assert await h.read(SCRATCH) == 0xDEADBEEF

    # an access that starts in the reset and one in the first cycle after it
    await RisingEdge(dut.clk)
    dut.tx_rst_in_n.value = 0
    dut.psel.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = SCRATCH
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(6):
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready high in reset"
        await RisingEdge(dut.clk)
    dut.tx_rst_in_n.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.pready.value):
            break
        await RisingEdge(dut.clk)
        waits += 1
    assert int(dut.prdata.value) == 0 and int(dut.pslverr.value) == 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert 2 <= waits <= 4, f"access across reset took {waits} wait states"

    await RisingEdge(dut.clk)
    dut.tx_rst_in_n.value = 0
    await RisingEdge(dut.clk)
    dut.tx_rst_in_n.value = 1
    rdata, err, waits = await h.access(ID, False)
    assert (rdata, err) == (0x43504441, 0) and waits >= 2
    dut._log.info("apb: access in the first cycle after reset took %d wait states", waits)


@cocotb.test()
async def config_registers(dut):
    """Reset values, field masks, shadow against active, refusal while pending."""
    h = Host(dut)
    await h.start()
    rng = random.Random(11)
    regs = cfg_registers()
    for addr, mask, reset in regs:
        assert await h.read(addr) == reset, f"shadow 0x{addr:04x} reset"
        assert await h.read(addr + 0x400) == reset, f"active 0x{addr:04x} reset"

    written = {}
    for addr, mask, reset in regs:
        value = rng.getrandbits(32)
        await h.write(addr, value)
        written[addr] = value & mask
    for addr, mask, reset in regs:
        assert await h.read(addr) == written[addr], f"shadow 0x{addr:04x}"
        assert await h.read(addr + 0x400) == reset, f"active 0x{addr:04x} moved before commit"

    await h.write(COMMIT, 1)
    await h.write(0x0100, 0, expect_err=1)
    await h.write(COMMIT, 1, expect_err=1)
    await h.wait_commit()
    for addr, mask, reset in regs:
        assert await h.read(addr + 0x400) == written[addr], f"active 0x{addr:04x} after commit"
    assert await h.read(COMMIT_COUNT) == 1
    assert int(dut.cfg_j1_len64.value) == written[0x01F4], "vc3.j1_len64 of the active copy"

    # the other value of VC3 bit 0 through one more commit, with every unused bit set
    value = written[0x01F4] ^ 1
    await h.write(0x01F4, 0xFFFFFFFE | value)
    assert await h.read(0x01F4) == value
    await h.write(COMMIT, 1)
    await h.wait_commit()
    assert await h.read(0x05F4) == value and int(dut.cfg_j1_len64.value) == value


@cocotb.test()
async def commit_at_frame_start(dut):
    """The active copy moves exactly in a frame-start cycle, once per commit, and waits for the owners."""
    h = Host(dut)
    await h.start()
    changes = []
    commits = []
    toggles = []

    async def monitor():
        last = None
        last_toggle = None
        while True:
            await ReadOnly()
            value = int(dut.cfg_framer.value)
            if last is not None and value != last:
                changes.append((h.cycle, int(dut.fs.value), value))
            if int(dut.commit.value):
                commits.append(h.cycle)
            toggle = int(dut.cfg_toggle.value)
            if last_toggle is not None and toggle != last_toggle:
                toggles.append(h.cycle)
            last, last_toggle = value, toggle
            await RisingEdge(dut.clk)
            h.cycle += 1

    cocotb.start_soon(monitor())
    rng = random.Random(5)
    expected = []
    for i in range(4):
        fields = (rng.randrange(16), rng.randrange(16), rng.randrange(256), rng.randrange(256),
                  rng.randrange(256))
        await h.write(0x0100, framer_reg(*fields))
        expected.append(framer_struct(*fields))
        for _ in range(rng.randrange(FRAME)):
            await RisingEdge(dut.clk)
        if i == 2:
            # an owner holds the commit after the flip
            await h.write(COMMIT, 1)
            dut.commit_busy.value = 0b000100
            for _ in range(FRAME + 100):
                await RisingEdge(dut.clk)
            status = await h.read(COMMIT)
            assert status & 1 and not status & 2 and (status >> 8) & 0x3F == 0b000100
            await h.write(0x0100, 0, expect_err=1)
            dut.commit_busy.value = 0
        else:
            await h.write(COMMIT, 1)
        await h.wait_commit()

    assert [v for _, _, v in changes] == expected, f"changes {changes}"
    assert all(fs == 1 for _, fs, _ in changes), f"change outside a frame start: {changes}"
    assert len(commits) == 4 and len(toggles) == 4
    for (c, _, _), commit, toggle in zip(changes, commits, toggles):
        assert 0 < c - commit <= FRAME + 1 and toggle == c + 1
    assert await h.read(COMMIT_COUNT) == 4
    events = await h.read(GLOBAL_EVT)
    assert events & (1 << 15), "commit-done event"
    dut._log.info("commit: flips at cycles %s", [c for c, _, _ in changes])


@cocotb.test()
async def table_access(dut):
    """Routing, request held until ready, read data, refusals, and the waiting TBL_RDATA read."""
    h = Host(dut)
    await h.start()
    rng = random.Random(3)
    # None is a low-order lane table, port 2 or 3 by index bit 15
    routes = {0: 0, 1: 0, 2: 1, 3: None, 4: 2, 5: 3, 6: 4, 7: 4, 9: 0, 10: 5, 11: 1, 13: 4, 14: 0,
              15: None, 16: 1, 17: None, 18: None}
    seen = []

    async def responder():
        answered = False
        while True:
            await ReadOnly()
            if answered:
                answered = False
                await RisingEdge(dut.clk)
                dut.tbl_rsp.value = 0
                continue
            reqs = [REQ.unpack((int(dut.tbl_req.value) >> (REQ.width * u)) & ((1 << REQ.width) - 1))
                    for u in range(UNITS)]
            active = [u for u in range(UNITS) if reqs[u]["valid"]]
            await RisingEdge(dut.clk)
            dut.tbl_rsp.value = 0
            assert len(active) <= 1, f"two requests {active}"
            if active:
                u = active[0]
                r = reqs[u]
                if not seen or seen[-1][1] is not None:
                    seen.append([u, None, r])
                    wait = 60 if r["index"] & 1 else rng.randrange(0, 10)
                    seen[-1].append(wait)
                entry = seen[-1]
                assert entry[2] == r, "request changed while held"
                if entry[3] == 0:
                    err = int(r["index"] & 0xFF == 0xEE)
                    rdata = (r["tbl"] << 24) | (u << 16) | (r["index"] & 0xFFFF)
                    dut.tbl_rsp.value = RSP.pack(ready=1, err=err, rdata=rdata) << (RSP.width * u)
                    entry[1] = (err, rdata)
                    answered = True
                else:
                    entry[3] -= 1

    cocotb.start_soon(responder())
    for tbl in range(32):
        for high in (0, 1):
            for write in (0, 1):
                index = (high << 15) | rng.randrange(0x7F00)
                if rng.random() < 0.2:
                    index = (index & 0xFF00) | 0xEE
                wdata = rng.getrandbits(32)
                await h.write(TBL_INDEX, index)
                await h.write(TBL_WDATA, wdata)
                before = len(seen)
                await h.write(TBL_CTRL, tbl | (write << 8) | (1 << 16))
                if tbl == TBL_COUNTERS:
                    continue
                if tbl == TBL_J1_RX:
                    # served by the host itself, and no trace has been accepted yet
                    while (await h.read(TBL_CTRL)) & (1 << 17):
                        pass
                    refused = write or index >> 11 or (index >> 6) & 0xF >= N
                    rdata = await h.read(TBL_RDATA, expect_err=int(bool(refused)))
                    assert refused or rdata == 0, f"J1 byte 0x{rdata:x} before any trace"
                    assert len(seen) == before, "J1 table request reached a unit"
                    continue
                port = routes.get(tbl, -1)
                if port is None:
                    port = 3 if high else 2
                if port == -1:
                    ctrl = await h.read(TBL_CTRL)
                    assert ctrl & (1 << 18) and ctrl & (1 << 19) and not ctrl & (1 << 17)
                    await h.read(TBL_RDATA, expect_err=1)
                    assert len(seen) == before, "refused table reached a unit"
                    continue
                ctrl = await h.read(TBL_CTRL)
                if index & 1:
                    assert ctrl & (1 << 17), "busy during a long access"
                    await h.write(TBL_INDEX, 0, expect_err=1)
                    await h.write(TBL_CTRL, 1 << 16, expect_err=1)
                err = index & 0xFF == 0xEE
                if write:
                    while (await h.read(TBL_CTRL)) & (1 << 17):
                        pass
                    await h.read(TBL_RDATA, expect_err=int(err))
                else:
                    rdata = await h.read(TBL_RDATA, expect_err=int(err))
                    if not err:
                        assert rdata == (tbl << 24) | (port << 16) | index
                u, result, req = seen[-1][:3]
                assert len(seen) == before + 1 and u == port, f"table {tbl} went to {u}, not {port}"
                assert req == {"valid": 1, "write": write, "tbl": tbl, "index": index,
                               "wdata": wdata}, req
                ctrl = await h.read(TBL_CTRL)
                assert bool(ctrl & (1 << 18)) == err and ctrl & (1 << 19)
    dut._log.info("tables: %d accesses reached units", len(seen))


class CounterModel:
    """Interval sums by arrival cycle, the interval changing at every second mark."""

    def __init__(self):
        self.intervals = [[0] * CNT]
        self.total = [0] * CNT

    def sec(self):
        self.intervals.append([0] * CNT)

    def add(self, index, value):
        self.intervals[-1][index] += value
        self.total[index] += value


@cocotb.test()
async def counters(dut):
    """Counter banks across second boundaries against sums of the stimulus."""
    h = Host(dut)
    await h.start()
    rng = random.Random(9)
    model = CounterModel()
    state = {"cycle": 0}

    plan = {"rpt": [-1, -1], "ho": [-1, -1], "phase": 0}
    driven = {}
    # VC-3 beats of each lane, (cycle, TUG-3) in emission order, one a cycle at the earliest at that cycle
    beats = [[], []]
    last_tug3 = [None, None]
    since_reset = {"cycles": 0}
    batch_seconds = {}

    def vc3_batch(lane, second_next):
        """One beat per TUG-3, spread from a start that can lie just before the next frame start."""
        draw = rng.random()
        if draw < (0.6 if second_next else 0.2):
            start = FRAME - 1 - rng.randrange(2 * TUG3S + 2)
        elif draw < 0.4:
            start = 0
        else:
            start = rng.randrange(FRAME - 1)
        order = rng.sample(range(TUG3S), TUG3S)
        # the same TUG-3 back to back when the previous batch is still draining
        if last_tug3[lane] is not None and rng.random() < 0.5:
            order.remove(last_tug3[lane])
            order.insert(0, last_tug3[lane])
        last_tug3[lane] = order[-1]
        at = state["cycle"] + start
        batch = len(batch_seconds)
        batch_seconds[batch] = set()
        for t in order:
            beats[lane].append((at, t, batch))
            at += rng.randrange(1, 4)

    async def stimulus():
        # arrivals are booked after the cycle they appear in shows whether it opens a new second
        adds = []
        batches = []
        while True:
            await ReadOnly()
            sec = int(dut.sec.value)
            fs = int(dut.fs.value)
            since_reset["cycles"] = since_reset["cycles"] + 1 if int(dut.tx_rst_sync_n.value) else 0
            if sec:
                model.sec()
            for index, value in adds:
                # the pending store sweep ignores VC-3 beats in the first 3N cycles out of reset
                if index >= VC3_BASE and since_reset["cycles"] <= TUG3S:
                    continue
                model.add(index, value)
            adds = []
            for batch in batches:
                batch_seconds[batch].add(len(model.intervals))
            batches = []
            await RisingEdge(dut.clk)
            state["cycle"] += 1
            if state.get("stop"):
                for name in ("rpt_valid", "rpt", "ho_cnt_valid", "ho_cnt", "vc3_cnt", "status"):
                    getattr(dut, name).value = 0
                state["stopped"] = True
                return
            if fs:
                plan["phase"] = 0
                plan["frames"] = 0 if sec else plan.get("frames", 0) + 1
                plan["rpt"] = [rng.randrange(FRAME - 1) if rng.random() < 0.9 else -1 for _ in range(2)]
                plan["ho"] = [rng.randrange(FRAME - 1) if rng.random() < 0.9 else -1 for _ in range(2)]
                for lane in range(2):
                    if rng.random() < 0.9:
                        vc3_batch(lane, plan["frames"] == SECOND_FRAMES - 1)
            else:
                plan["phase"] += 1
            rv, ho_v = 0, 0
            rpts, hos = 0, 0
            status = {}
            for line in range(2):
                if plan["rpt"][line] == plan["phase"]:
                    f = dict(b1_err=rng.randrange(9), b2_err=rng.randrange(24 * N + 1),
                             m1_rei=rng.randrange(24 * N + 1), ptr_inc=rng.getrandbits(N),
                             ptr_dec=rng.getrandbits(N), ptr_ndf=rng.getrandbits(N))
                    rv |= 1 << line
                    rpts |= RPT.pack(**f) << (RPT.width * line)
                    base = line * LINE_CNT
                    adds.append((base + 0, f["b1_err"]))
                    adds.append((base + 1, f["b2_err"]))
                    adds.append((base + 2, f["m1_rei"]))
                    for s in range(N):
                        adds.append((base + 3 + s, (f["ptr_inc"] >> s) & 1))
                        adds.append((base + 3 + N + s, (f["ptr_dec"] >> s) & 1))
                        adds.append((base + 3 + 2 * N + s, (f["ptr_ndf"] >> s) & 1))
                if plan["ho"][line] == plan["phase"]:
                    ho_v |= 1 << line
                    for s in range(N):
                        b3, g1 = rng.randrange(16), rng.randrange(16)
                        hos |= ((b3 << 4) | g1) << (8 * (s + N * line))
                        adds.append((line * LINE_CNT + 3 + 3 * N + s, b3))
                        adds.append((line * LINE_CNT + 3 + 4 * N + s, g1))
            vc3s = 0
            for lane in range(2):
                if beats[lane] and beats[lane][0][0] <= state["cycle"]:
                    _, t, batch = beats[lane].pop(0)
                    batches.append(batch)
                    f = dict(b3_err=rng.randrange(16), rei=rng.randrange(16),
                             inc=int(rng.random() < 0.2), dec=int(rng.random() < 0.2),
                             ndf=int(rng.random() < 0.2))
                    vc3s |= VC3_BEAT.pack(valid=1, tug3=t, **f) << (VC3_BEAT.width * lane)
                    for name in VC3_FIELDS:
                        adds.append((vc3_counter(lane, name, t), f[name]))
            slips = 0
            for bit in range(2 * N):
                if rng.random() < 0.002:
                    slips |= 1 << bit
                    adds.append((EVT_BASE + bit, 1))
            pulses = {}
            for k, name in enumerate(("msp_switch", "sncp_switch", "trib_seq_err", "desync_slip",
                                      "mapper_slip")):
                pulses[name] = int(rng.random() < (0.3 if name == "trib_seq_err" else 0.001))
                adds.append((EVT_FIXED + k, pulses[name]))
            ovf = 0
            for bit in range(4):
                if rng.random() < 0.002:
                    ovf |= 1 << bit
                    adds.append((EVT_FIXED + 5 + bit, 1))
            # inputs are written only when they change, which keeps the large build fast
            values = {"rpt_valid": rv, "rpt": rpts, "ho_cnt_valid": ho_v, "ho_cnt": hos,
                      "vc3_cnt": vc3s,
                      "status": STATUS.pack(hopp_slip=slips, dcc_ovf=ovf, **pulses)}
            for name, value in values.items():
                if driven.get(name) != value:
                    getattr(dut, name).value = value
                    driven[name] = value

    cocotb.start_soon(stimulus())

    async def read_counter(bank, index):
        await h.write(TBL_INDEX, (bank << 14) | index)
        await h.write(TBL_CTRL, TBL_COUNTERS | (1 << 16))
        return await h.read(TBL_RDATA)

    # before the first second the snapshot bank reads as zero
    assert (await h.read(CNT_STATUS)) & 0x1FFFF == 0
    assert await read_counter(0, 1) == 0
    await h.write(TBL_INDEX, CNT)
    await h.write(TBL_CTRL, TBL_COUNTERS | (1 << 16))
    await h.read(TBL_RDATA, expect_err=1)
    await h.write(TBL_INDEX, 3 << 14)
    await h.write(TBL_CTRL, TBL_COUNTERS | (1 << 16))
    await h.read(TBL_RDATA, expect_err=1)
    await h.write(TBL_CTRL, TBL_COUNTERS | (1 << 8) | (1 << 16))
    await h.read(TBL_RDATA, expect_err=1)

    def ram_word(addr):
        grid = dut.u_dut.u_counters.u_ram.g_tiles.u_grid
        return grid.g_row_tiles[addr // 128].g_col_tiles[0].g_128x64.u_tile.u_model.mem[addr % 128]

    async def preload_totals():
        """Move total words close below 2^32 after a frame start, while the pass is in the current bank."""
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.fs.value):
                break
        state["fs_cycle"] = state["cycle"]
        await RisingEdge(dut.clk)
        # every TUG-3 at N = 1, twelve words of each field otherwise
        picks = []
        for name in VC3_FIELDS:
            words = [vc3_counter(lane, name, t) for lane in range(2) for t in range(TUG3S)]
            picks += words if N == 1 else rng.sample(words, 12)
        picks += [0, EVT_FIXED + 2]
        offsets = {}
        for index in picks:
            word = ram_word(2 * CNT + index)
            old = int(word.value) & 0xFFFFFFFF
            # pointer events come at most once a frame, so those words start one below the wrap
            field = VC3_FIELDS[(index - VC3_BASE) % VC3_LANE_CNT // TUG3S] if index >= VC3_BASE else None
            sparse = field in (None, "inc", "dec", "ndf")
            target = (1 << 32) - 1 - (0 if sparse else rng.randrange(8))
            word.value = target
            offsets[index] = ((target - old) % (1 << 32), target)
        return offsets

    async def pass_length():
        """Update running from the preload's frame start; a read is booked about 2 cycles after it samples."""
        running = []
        while True:
            status = await h.read(CNT_STATUS)
            running.append((state["cycle"] - state["fs_cycle"], bool(status & (1 << 17))))
            if not running[-1][1]:
                break
        assert running[0][1], "no update running after a frame start"
        busy = max(c for c, r in running if r)
        assert busy <= 2 * CNT + 3 + 3 and running[-1][0] <= 2 * CNT + 3 + 6, f"update pass: {running}"
        dut._log.info("counters: update running seen %d cycles after the frame start, %d counters", busy, CNT)

    checked = 0
    for interval in range(1, 4 if N == 1 else 3):
        while ((await h.read(CNT_STATUS)) & 0xFFFF) < interval:
            pass
        while (await h.read(CNT_STATUS)) & (1 << 17):
            pass
        status = await h.read(CNT_STATUS)
        assert status & (1 << 16) and status & 0xFFFF == interval
        indices = range(CNT) if N == 1 else sorted(rng.sample(range(VC3_BASE), 40)
                                                   + rng.sample(range(VC3_BASE, CNT), 40))
        for index in indices:
            got = await read_counter(0, index)
            assert got == model.intervals[interval - 1][index], \
                f"interval {interval} counter {index}: {got}, expected {model.intervals[interval - 1][index]}"
            checked += 1
        assert ((await h.read(CNT_STATUS)) & 0xFFFF) == interval, "reads ran past the next second"
        if interval == 1:
            preloaded = await preload_totals()
            await pass_length()

    split = sum(len(seconds) > 1 for seconds in batch_seconds.values())
    assert split, "no batch of VC-3 beats ran across a second boundary"
    dut._log.info("counters: %d of %d batches of VC-3 beats ran across a second boundary", split,
                  len(batch_seconds))

    # the total and current banks once the stimulus stops and its last frame is folded in
    before = (await h.read(CNT_STATUS)) & 0xFFFF
    state["stop"] = True
    while not state.get("stopped"):
        await RisingEdge(dut.clk)
    for _ in range(FRAME + 2 * CNT + 10):
        await RisingEdge(dut.clk)
    advanced = ((await h.read(CNT_STATUS)) & 0xFFFF) - before
    assert advanced in (0, 1)
    wrapped = {}
    finals = range(CNT) if N == 1 else sorted(set(preloaded) | set(rng.sample(range(CNT), 80)))
    for index in finals:
        expected = (model.total[index] + preloaded.get(index, (0, 0))[0]) % (1 << 32)
        assert await read_counter(2, index) == expected, f"total {index}"
        if index in preloaded and expected < preloaded[index][1]:
            field = VC3_FIELDS[(index - VC3_BASE) % VC3_LANE_CNT // TUG3S] if index >= VC3_BASE else index
            wrapped[field] = wrapped.get(field, 0) + 1
        current = model.intervals[-1][index] if advanced == 0 else 0
        assert await read_counter(1, index) == current, f"current {index}"
    assert set(wrapped) == set(VC3_FIELDS) | {0, EVT_FIXED + 2}, f"totals wrapped: {wrapped}"
    dut._log.info("counters: totals wrapped %s", wrapped)

    # a transmit reset clears every bank and the interval count
    dut.tx_rst_in_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.tx_rst_in_n.value = 1
    assert (await h.read(CNT_STATUS)) & 0x1FFFF == 0
    for index in range(0, CNT, 5 if N == 1 else 23):
        for bank in (0, 1, 2):
            assert await read_counter(bank, index) == 0, f"bank {bank} counter {index} after reset"
    dut._log.info("counters: %d snapshot values checked", checked)

    # a beat on every cycle across the next reset, counted from the 3N-th cycle out of reset on, lane A
    # sending each TUG-3 twice in a row
    dut.tx_rst_in_n.value = 0
    expected = {}
    up = 0
    forwarded = 0
    for k in range(TUG3S + 20):
        t0, t1 = k // 2 % TUG3S, TUG3S - 1 - k % TUG3S
        dut.vc3_cnt.value = (VC3_BEAT.pack(valid=1, tug3=t0, b3_err=1)
                             | VC3_BEAT.pack(valid=1, tug3=t1, rei=2) << VC3_BEAT.width)
        if k == 8:
            dut.tx_rst_in_n.value = 1
        await ReadOnly()
        up = up + 1 if int(dut.tx_rst_sync_n.value) else 0
        if up > TUG3S:
            for index, value in ((vc3_counter(0, "b3_err", t0), 1), (vc3_counter(1, "rei", t1), 2)):
                expected[index] = expected.get(index, 0) + value
        forwarded += int(dut.u_dut.u_counters.g_vc3[0].u_pend.forward.value)
        await RisingEdge(dut.clk)
        if up >= TUG3S + 4:
            break
    dut.vc3_cnt.value = 0
    assert 0 < up < 3 * TUG3S and expected, f"beats ran {up} cycles out of reset"
    assert forwarded, "no beat met the write of the one before"
    for _ in range(FRAME + 2 * CNT + 10):
        await RisingEdge(dut.clk)
    assert (await h.read(CNT_STATUS)) & 0xFFFF == 0, "a second passed before the check"
    picks = [vc3_counter(lane, name, t) for lane in range(2) for name in ("b3_err", "rei") for t in range(TUG3S)]
    for index in picks:
        assert await read_counter(1, index) == expected.get(index, 0), \
            f"counter {index} after the beats across reset: {expected}"
    dut._log.info("counters: beats across a reset counted as %s", expected)


@cocotb.test()
async def alarm_tree(dut):
    """Status levels, change events, W1C, masks, summaries and irq."""
    h = Host(dut)
    await h.start()
    rng = random.Random(21)

    def line_word(los=0, oof=0, lof=0, ms_ais=0, ms_rdi=0, b2_exc=0, b2_deg=0, j0_tim=0):
        v = dict(los=los, oof=oof, lof=lof, ms_ais=ms_ais, ms_rdi=ms_rdi, b2_exc=b2_exc,
                 b2_deg=b2_deg, j0_tim=j0_tim)
        return sum(v[name] << (7 - i) for i, name in enumerate(LINE_FIELDS))

    async def settle():
        for _ in range(4):
            await RisingEdge(dut.clk)

    # clear whatever reset left behind
    for line in range(2):
        await h.write(LINE_EVT + 16 * line, 0x1FFFFF)
        for s in range(N):
            await h.write(HO_EVT + 64 * line + 4 * s, 0x1FF)
    await h.write(GLOBAL_EVT, 0xFFFF)
    assert await h.read(LINE_EVT) == 0 and int(dut.irq.value) == 0

    # a level raises an event on each edge and is readable as status
    los_lof = line_word(los=1, lof=1)
    dut.status.value = STATUS.pack(line=los_lof << 8, rx_reset=0b10)
    await settle()
    assert await h.read(LINE_STS + 16) == 0b101 | (1 << 8)
    assert await h.read(LINE_EVT + 16) == 0b101 | (1 << 8)
    assert await h.read(LINE_EVT) == 0
    assert int(dut.irq.value) == 0, "irq without enable"
    await h.write(LINE_MASK + 16, 0b100)
    await h.write(IRQ_ENABLE, 0b00010)
    await settle()
    assert await h.read(IRQ_SUMMARY) == 0b00010 and int(dut.irq.value) == 1
    await h.write(LINE_EVT + 16, 0b100)
    await settle()
    assert await h.read(LINE_EVT + 16) == 0b001 | (1 << 8) and int(dut.irq.value) == 0

    # the falling edge sets the event again
    dut.status.value = STATUS.pack(line=line_word(los=1) << 8, rx_reset=0b10)
    await settle()
    assert await h.read(LINE_EVT + 16) & 0b100 and int(dut.irq.value) == 1
    await h.write(LINE_EVT + 16, 0x1FFFFF)
    await settle()
    assert int(dut.irq.value) == 0

    # report pulses, dcc overflow and the global group
    rpt = RPT.pack(k_change=1, j0_change=1)
    dut.rpt.value = rpt
    dut.rpt_valid.value = 0b01
    dut.status.value = STATUS.pack(line=line_word(los=1) << 8, rx_reset=0b10, dcc_ovf=0b0010,
                                   msp_east=1, sncp_switch=1)
    await RisingEdge(dut.clk)
    dut.rpt_valid.value = 0
    dut.status.value = STATUS.pack(line=line_word(los=1) << 8, rx_reset=0b10, msp_east=1)
    await settle()
    assert await h.read(LINE_EVT) == (1 << 16) | (1 << 18) | (1 << 20)
    assert await h.read(LINE_STS) == 0
    assert await h.read(GLOBAL_STS) == 1
    assert await h.read(GLOBAL_EVT) == 1 | (1 << 9)
    await h.write(GLOBAL_MASK, 1 << 9)
    await h.write(IRQ_ENABLE, 0b10000)
    await settle()
    assert int(dut.irq.value) == 1 and await h.read(IRQ_SUMMARY) == 0b10000
    await h.write(GLOBAL_EVT, 1 << 9)
    await settle()
    assert int(dut.irq.value) == 0

    # high-order paths, one slot at a time
    await h.write(HO_MASK + 4, 0x1FF)
    await h.write(IRQ_ENABLE, 0b01000)
    for trial in range(4):
        s = rng.randrange(N)
        bit = rng.randrange(8)
        ho = (1 << (7 - bit)) << (8 * (s + N))
        dut.status.value = STATUS.pack(line=line_word(los=1) << 8, rx_reset=0b10, msp_east=1,
                                       ho=ho)
        await settle()
        assert await h.read(HO_STS + 64 + 4 * s) == 1 << bit
        assert await h.read(HO_EVT + 64 + 4 * s) == 1 << bit
        assert await h.read(HO_SUMMARY) == 1 << (16 + s)
        assert int(dut.irq.value) == 1
        dut.status.value = STATUS.pack(line=line_word(los=1) << 8, rx_reset=0b10, msp_east=1,
                                       hopp_slip=1 << (s + N))
        await RisingEdge(dut.clk)
        dut.status.value = STATUS.pack(line=line_word(los=1) << 8, rx_reset=0b10, msp_east=1)
        await settle()
        assert await h.read(HO_EVT + 64 + 4 * s) == (1 << bit) | (1 << 8)
        await h.write(HO_EVT + 64 + 4 * s, 0x1FF)
        await settle()
        assert int(dut.irq.value) == 0 and await h.read(HO_SUMMARY) == 0

    # a change in the same cycle as its clear keeps the event
    await h.write(LINE_MASK, 1 << 16)
    await h.write(IRQ_ENABLE, 0b00001)
    dut.rpt.value = RPT.pack(k_change=1)
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = LINE_EVT
    dut.pwdata.value = 1 << 16
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    await RisingEdge(dut.clk)
    dut.rpt_valid.value = 0b01
    await RisingEdge(dut.clk)
    dut.rpt_valid.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    await settle()
    assert await h.read(LINE_EVT) & (1 << 16), "clear won over a new event"

    # VC-3 status change of each lane, global bits 17 and 18
    levels = dict(line=line_word(los=1) << 8, rx_reset=0b10, msp_east=1)
    await h.write(GLOBAL_MASK, 0xFFFFFFFF)
    assert await h.read(GLOBAL_MASK) == 0x7FF01, "global mask width"
    await h.write(GLOBAL_MASK, 0)
    await h.write(LINE_MASK + 16, 0xFFFFFFFF)
    assert await h.read(LINE_MASK + 16) == 0x3F03FF, "line mask width"
    await h.write(LINE_MASK + 16, 0)
    await h.write(LINE_EVT, 0xFFFFFFFF)
    await h.write(GLOBAL_EVT, 0xFFFFFFFF)
    await h.write(IRQ_ENABLE, 0b10000)
    await settle()
    assert await h.read(GLOBAL_EVT) == 0 and int(dut.irq.value) == 0
    for lane in (0, 1):
        bit = 1 << (17 + lane)
        dut.status.value = STATUS.pack(vc3_change=1 << lane, **levels)
        await RisingEdge(dut.clk)
        dut.status.value = STATUS.pack(**levels)
        await settle()
        assert await h.read(GLOBAL_EVT) == bit, f"lane {lane} VC-3 change event"
        assert await h.read(GLOBAL_STS) == 1, "a pulse source shows in GLOBAL_STS"
        assert int(dut.irq.value) == 0, "masked event raised irq"
        await h.write(GLOBAL_MASK, 1 << (18 - lane))
        await settle()
        assert int(dut.irq.value) == 0, "the other lane's mask raised irq"
        await h.write(GLOBAL_MASK, bit)
        await settle()
        assert int(dut.irq.value) == 1 and await h.read(IRQ_SUMMARY) == 0b10000
        await h.write(GLOBAL_EVT, 1 << (18 - lane))
        assert await h.read(GLOBAL_EVT) == bit, "W1C of the other lane cleared this one"
        await h.write(GLOBAL_EVT, bit)
        await settle()
        assert await h.read(GLOBAL_EVT) == 0 and int(dut.irq.value) == 0
        await h.write(GLOBAL_MASK, 0)


RX_K, RX_S1, RX_OW, RX_J0 = 0x0A00, 0x0A04, 0x0A08, 0x0A10
J2_RX, J2_RX_STS, LO_J2_SEL = 0x0A80, 0x0A90, 0x01F0


def trace_word(trace, w):
    return sum(b << (8 * i) for i, b in enumerate(trace[4 * w:4 * w + 4]))


async def send_report(dut, line, **fields):
    await RisingEdge(dut.clk)
    dut.rpt.value = RPT.pack(**fields) << (RPT.width * line)
    dut.rpt_valid.value = 1 << line
    await RisingEdge(dut.clk)
    dut.rpt_valid.value = 0


async def read_trace(h, base):
    words = [await h.read(base + 4 * w) for w in range(4)]
    return [(words[i // 4] >> (8 * (i % 4))) & 0xFF for i in range(16)]


@cocotb.test()
async def receive_status(dut):
    """RX_K, RX_S1, RX_OW and RX_J0 from the reports, orderwire event, read buffers, J2 lane selection."""
    h = Host(dut)
    await h.start()
    rng = random.Random(21)
    traces = [[0x80 | rng.randrange(128)] + [rng.randrange(128) for _ in range(15)] for _ in range(3)]

    def j0(trace):
        return sum(b << (8 * i) for i, b in enumerate(trace))

    for line in (0, 1):
        k1, k2, s1 = rng.randrange(256), rng.randrange(256), rng.randrange(16)
        ow = [rng.randrange(256) for _ in range(3)]
        await h.write(LINE_EVT + 16 * line, 0xFFFFFFFF)
        await send_report(dut, line, k1=k1, k2=k2, s1=s1, j0=j0(traces[line]), e1=ow[0], f1=ow[1],
                          e2=ow[2], ow_valid=1, k_change=1)
        assert await h.read(RX_K + 64 * line) == k1 | (k2 << 8), f"line {line} RX_K"
        assert await h.read(RX_S1 + 64 * line) == s1, f"line {line} RX_S1"
        assert await h.read(RX_OW + 64 * line) == ow[0] | (ow[1] << 8) | (ow[2] << 16)
        assert await read_trace(h, RX_J0 + 64 * line) == traces[line], f"line {line} RX_J0"
        evt = await h.read(LINE_EVT + 16 * line)
        assert evt & (1 << 21) and evt & (1 << 16), f"line {line} events 0x{evt:x}"

        # the same set again raises nothing, and a report without the bytes leaves them alone
        await h.write(LINE_EVT + 16 * line, 0xFFFFFFFF)
        await send_report(dut, line, k1=k1, k2=k2, s1=s1, j0=j0(traces[line]), e1=ow[0], f1=ow[1],
                          e2=ow[2], ow_valid=1)
        await send_report(dut, line, k1=k1, k2=k2, s1=s1, j0=j0(traces[line]), e1=ow[0] ^ 1,
                          f1=ow[1], e2=ow[2], ow_valid=0)
        assert await h.read(RX_OW + 64 * line) == ow[0] | (ow[1] << 8) | (ow[2] << 16)
        assert not (await h.read(LINE_EVT + 16 * line)) & (1 << 21), "orderwire event without a change"
        assert not (await h.read(LINE_EVT + 16 * line)) & (1 << 16), "K1/K2 event without a change"

        # a report that changes RX_K raises the K1/K2 event without k_change, as after a receive reset
        for k_word in ((k1 ^ 0x5A) | (k2 << 8), 0):
            await h.write(LINE_EVT + 16 * line, 0xFFFFFFFF)
            await send_report(dut, line, k1=k_word & 0xFF, k2=k_word >> 8, s1=s1, j0=j0(traces[line]))
            assert await h.read(RX_K + 64 * line) == k_word, f"line {line} RX_K after 0x{k_word:04x}"
            assert (await h.read(LINE_EVT + 16 * line)) & (1 << 16), f"no K1/K2 event for RX_K 0x{k_word:04x}"
        await h.write(LINE_EVT + 16 * line, 0xFFFFFFFF)
        await send_report(dut, line, s1=s1, j0=j0(traces[line]))
        assert not (await h.read(LINE_EVT + 16 * line)) & (1 << 16), "K1/K2 event for an unchanged zero RX_K"

    # a new trace between the word reads stays out of the buffer
    first = await h.read(RX_J0)
    await send_report(dut, 0, j0=j0(traces[2]))
    rest = [await h.read(RX_J0 + 4 * w) for w in (1, 2, 3)]
    assert [first] + rest == [trace_word(traces[0], w) for w in range(4)], "RX_J0 mixed two traces"
    assert await read_trace(h, RX_J0) == traces[2]
    assert await read_trace(h, RX_J0 + 64) == traces[1], "east trace disturbed"

    # J2 of the selected lane, its buffer and its event
    await h.write(GLOBAL_EVT, 0xFFFFFFFF)
    lanes = [traces[0], traces[1]]

    async def drive_j2(change=0):
        await RisingEdge(dut.clk)
        dut.j2.value = (J2_ACC.pack(valid=1, change=change, trace=j0(lanes[0]))
                        | (J2_ACC.pack(valid=1, change=0, trace=j0(lanes[1])) << J2_ACC.width))
        await RisingEdge(dut.clk)
        dut.j2.value = (J2_ACC.pack(valid=1, change=0, trace=j0(lanes[0]))
                        | (J2_ACC.pack(valid=1, change=0, trace=j0(lanes[1])) << J2_ACC.width))

    await drive_j2(change=1)
    assert await h.read(J2_RX_STS) == 1
    assert await read_trace(h, J2_RX) == lanes[0]
    assert (await h.read(GLOBAL_EVT)) & (1 << 16), "no J2 change event"
    first = await h.read(J2_RX)
    lanes[0] = traces[2]
    await drive_j2()
    rest = [await h.read(J2_RX + 4 * w) for w in (1, 2, 3)]
    assert [first] + rest == [trace_word(traces[0], w) for w in range(4)], "J2_RX mixed two traces"
    await h.write(LO_J2_SEL, 1 << 16)
    await h.write(COMMIT, 1)
    await h.wait_commit()
    assert await read_trace(h, J2_RX) == lanes[1], "lane B not selected"


async def send_j1(dut, line, slot, pos, data, last, len64=0):
    """One J1 byte; bytes of one slot are kept a few cycles apart, as the monitor does."""
    await RisingEdge(dut.clk)
    dut.j1_pub.value = J1_PUB.pack(valid=1, slot=slot, pos=pos, data=data, last=last,
                                   len64=len64) << (J1_PUB.width * line)
    await RisingEdge(dut.clk)
    dut.j1_pub.value = 0
    for _ in range(2):
        await RisingEdge(dut.clk)


async def send_period(dut, line, slot, trace, skip=None, len64=0):
    for pos, b in enumerate(trace):
        if pos != skip:
            await send_j1(dut, line, slot, pos, b, pos == len(trace) - 1, len64)


async def j1_read(h, line, slot, pos, expect_err=0):
    await h.write(TBL_INDEX, (line << 10) | (slot << 6) | pos)
    await h.write(TBL_CTRL, TBL_J1_RX | (1 << 16))
    return await h.read(TBL_RDATA, expect_err=expect_err)


async def j1_trace(h, line, slot, length=16):
    return [await j1_read(h, line, slot, pos) for pos in range(length)]


@cocotb.test()
async def j1_traces(dut):
    """Acceptance after three identical periods, broken periods, the fixed trace, 64-byte mode, refusals."""
    h = Host(dut)
    await h.start()
    rng = random.Random(5)
    slot = N - 1

    def trace16():
        return [0x80 | rng.randrange(128)] + [rng.randrange(128) for _ in range(15)]

    t1, t2, t3 = trace16(), trace16(), trace16()
    for _ in range(2):
        await send_period(dut, 0, slot, t1)
    assert await j1_read(h, 0, slot, 0) == 0, "accepted after two periods"
    await send_period(dut, 0, slot, t1)
    assert await j1_trace(h, 0, slot) == [0x100 | b for b in t1]
    assert await j1_read(h, 0, slot, 16) == 0x100, "byte beyond a 16-byte trace"
    assert await j1_read(h, 1, slot, 0) == 0, "the other line has a trace"

    # a period with a missing byte does not count
    await send_period(dut, 0, slot, t2)
    await send_period(dut, 0, slot, t2, skip=5)
    await send_period(dut, 0, slot, t2)
    await send_period(dut, 0, slot, t2)
    assert await j1_trace(h, 0, slot) == [0x100 | b for b in t1], "broken period counted"
    await send_period(dut, 0, slot, t2)
    assert await j1_trace(h, 0, slot) == [0x100 | b for b in t2]

    # byte 0 fixes the trace for the reads that follow
    first = await j1_read(h, 0, slot, 0)
    for _ in range(3):
        await send_period(dut, 0, slot, t3)
    rest = [await j1_read(h, 0, slot, pos) for pos in range(1, 16)]
    assert [first] + rest == [0x100 | b for b in t2], "J1 read mixed two traces"
    assert await j1_trace(h, 0, slot) == [0x100 | b for b in t3]

    # 64-byte trace on the east line
    long_trace = [rng.randrange(32, 127) for _ in range(62)] + [0x0D, 0x0A]
    for _ in range(3):
        await send_period(dut, 1, slot, long_trace, len64=1)
    assert await j1_trace(h, 1, slot, 64) == [0x300 | b for b in long_trace]
    assert await j1_trace(h, 0, slot) == [0x100 | b for b in t3], "west trace disturbed"

    # refusals
    await h.write(TBL_INDEX, slot << 6)
    await h.write(TBL_CTRL, TBL_J1_RX | (1 << 8) | (1 << 16))
    await h.read(TBL_RDATA, expect_err=1)
    await h.write(TBL_INDEX, 1 << 11)
    await h.write(TBL_CTRL, TBL_J1_RX | (1 << 16))
    await h.read(TBL_RDATA, expect_err=1)
    if N < 16:
        await j1_read(h, 0, N, 0, expect_err=1)


@cocotb.test()
async def transmit_dcc(dut):
    """Bytes written through APB leave in order, a full FIFO refuses, and the level is shown."""
    h = Host(dut)
    await h.start()
    rng = random.Random(4)
    sent = {i: [] for i in range(4)}
    for fifo in range(4):
        addr = 0x0040 + 8 * fifo
        for i in range(32):
            value = rng.randrange(256)
            await h.write(addr, value)
            sent[fifo].append(value)
        await h.write(addr, 0x55, expect_err=1)
        assert await h.read(addr + 4) == 32
    got = {i: [] for i in range(4)}
    pop = 0
    for _ in range(400):
        await ReadOnly()
        avail = int(dut.dcc_avail.value)
        data = int(dut.dcc_byte.value)
        await RisingEdge(dut.clk)
        last_pop, pop = pop, 0
        for fifo in range(4):
            if avail >> fifo & 1 and not last_pop >> fifo & 1 and rng.random() < 0.4:
                pop |= 1 << fifo
                got[fifo].append((data >> (8 * fifo)) & 0xFF)
        dut.dcc_pop.value = pop
    await RisingEdge(dut.clk)
    dut.dcc_pop.value = 0
    assert got == sent
    assert await h.read(0x0044) == 0


@cocotb.test()
async def cfg_cdc_resets(dut):
    """Each reset alone after an odd and an even number of commits, with an access right after it."""
    h = Host(dut)
    await h.start()
    rng = random.Random(13)
    reset_value = framer_struct(4, 2, 24, 24, 255)

    def rx_framer(line):
        return (int(dut.cfg_rx_framer.value) >> (32 * line)) & 0xFFFFFFFF

    async def frames(count):
        for _ in range(int(count * FRAME * 1.1)):
            await RisingEdge(dut.clk)

    async def commit_value():
        fields = (rng.randrange(16), rng.randrange(16), rng.randrange(256), rng.randrange(256),
                  rng.randrange(256))
        await h.write(0x0100, framer_reg(*fields))
        await h.write(COMMIT, 1)
        await h.wait_commit()
        return framer_struct(*fields)

    await frames(1)
    assert rx_framer(0) == reset_value and rx_framer(1) == reset_value
    active = reset_value
    commits = 0
    for count in (1, 2, 3, 2):
        for _ in range(count):
            active = await commit_value()
            commits += 1
        await frames(2)
        assert rx_framer(0) == active and rx_framer(1) == active, "receive copies after commit"

        # receive reset alone, west then east
        for line, name in ((0, "rx_w_rst_in_n"), (1, "rx_e_rst_in_n")):
            getattr(dut, name).value = 0
            await frames(0.1)
            assert rx_framer(line) == reset_value, "receive copy in reset"
            getattr(dut, name).value = 1
            for _ in range(RX_LOAD_CYCLES):
                await RisingEdge(dut.clk)
            assert rx_framer(line) == active, \
                f"after {commits} commits the receive reset did not load the snapshot"

        # transmit reset alone: the receive side keeps its copy until the first commit after it
        dut.tx_rst_in_n.value = 0
        await frames(0.1)
        assert rx_framer(0) == active and rx_framer(1) == active
        dut.tx_rst_in_n.value = 1
        await RisingEdge(dut.clk)
        rdata, err, waits = await h.access(0x0100, False)
        assert (rdata, err) == (framer_reg(4, 2, 24, 24, 255), 0)
        await frames(2)
        assert rx_framer(0) == active and rx_framer(1) == active, \
            f"after {commits} commits the transmit reset changed the receive copy"
        await h.write(COMMIT, 1)
        await h.wait_commit()
        await frames(2)
        active = reset_value
        assert rx_framer(0) == active and rx_framer(1) == active, "first commit after reset"
        commits = 0

    # a commit whose flip lands while a receive domain is in reset reaches it on release
    await h.write(0x0100, framer_reg(1, 1, 1, 1, 1))
    dut.rx_e_rst_in_n.value = 0
    await h.write(COMMIT, 1)
    await h.wait_commit()
    dut.rx_e_rst_in_n.value = 1
    for _ in range(RX_LOAD_CYCLES):
        await RisingEdge(dut.clk)
    assert rx_framer(1) == framer_struct(1, 1, 1, 1, 1)


def test_host_apb():
    run_sim("apb_basics")


def test_host_config():
    run_sim("config_registers")


def test_host_config_large():
    run_sim("config_registers", n=16)


def test_host_commit():
    run_sim("commit_at_frame_start")


def test_host_tables():
    run_sim("table_access")


def test_host_counters():
    run_sim("counters")


def test_host_counters_large():
    run_sim("counters", n=16)


def test_host_alarms():
    run_sim("alarm_tree")


def test_host_alarms_large():
    run_sim("alarm_tree", n=16)


def test_host_receive_status():
    run_sim("receive_status")


def test_host_j1_traces():
    run_sim("j1_traces")


def test_host_j1_traces_large():
    run_sim("j1_traces", n=16)


def test_host_dcc():
    run_sim("transmit_dcc")


def test_host_cfg_cdc():
    run_sim("cfg_cdc_resets")
