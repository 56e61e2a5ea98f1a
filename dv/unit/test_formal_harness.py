"""The formal harnesses of syn/formal run in Verilator, so their concurrent assertions see real traffic."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

FORMAL = HERE.parent.parent / "syn" / "formal"
J2_WORDS = 4 * 63
POISON_BIT = 3
RX_PERIOD_PS = 10_370
RX_FAST_PS = 5_600
TX_PERIOD_PS = 10_000
TBL_J2_TX = 2
TBL_MAPPER = 11


async def reset_pulses(rst, clk, count, rng, low_ns=(3, 80), gap_cycles=(150, 400)):
    """Asynchronous reset pulses at random instants, some shorter than a clock period.

    Edges fall on whole nanoseconds or on the 10.37 ns grid, so an odd picosecond count keeps the release
    off every clock edge and the sampled value is never a race.
    """
    for _ in range(count):
        await ClockCycles(clk, rng.randint(*gap_cycles))
        await Timer(rng.randint(1, 9) * 1000 + 1, unit="ps")
        rst.value = 0
        await Timer(rng.randint(*low_ns) * 1000 + 2 * rng.randint(1, 200), unit="ps")
        rst.value = 1


async def power_on(rst):
    """A falling reset edge before the first clock edge, whatever value the reset started from."""
    rst.value = 1
    await Timer(500, unit="ps")
    rst.value = 0
    await Timer(500, unit="ps")


async def count_rises(signal, clk, box):
    last = 0
    while True:
        await RisingEdge(clk)
        now = int(signal.value)
        if now and not last:
            box[0] += 1
        last = now


@cocotb.test()
async def rst_sync(dut):
    rng = random.Random(11)
    dut.clk.value = 0
    await power_on(dut.rst_in_n)
    Clock(dut.clk, 10, unit="ns").start()
    await Timer(24_503, unit="ps")
    dut.rst_in_n.value = 1
    releases = [0]
    cocotb.start_soon(count_rises(dut.rst_out_n, dut.clk, releases))
    await reset_pulses(dut.rst_in_n, dut.clk, 60, rng, low_ns=(1, 40), gap_cycles=(3, 30))
    await ClockCycles(dut.clk, 10)
    assert releases[0] >= 40, f"only {releases[0]} releases seen"


async def fifo_writer(dut, rng, load):
    while True:
        await FallingEdge(dut.wclk)
        dut.wvalid_i.value = int(rng.random() < load[0])
        dut.wdata_i.value = rng.getrandbits(len(dut.wdata_i))
        dut.pick_i.value = int(rng.random() < load[2])


async def fifo_reader(dut, rng, load):
    while True:
        await FallingEdge(dut.rclk)
        dut.rready_i.value = int(rng.random() < load[1])


@cocotb.test()
async def async_fifo(dut):
    rng = random.Random(23)
    for name in ("wvalid_i", "wdata_i", "rready_i", "pick_i", "rearm_i"):
        getattr(dut, name).value = 0
    dut.wclk.value = 0
    dut.rclk.value = 0
    dut.rrst_in_n.value = 0
    await power_on(dut.wrst_in_n)
    Clock(dut.wclk, 10.0, unit="ns").start()
    Clock(dut.rclk, 10.37, unit="ns").start()

    delivered = [0]
    discarded = [0]
    cocotb.start_soon(count_rises(dut.delivered, dut.rclk, delivered))
    cocotb.start_soon(count_rises(dut.gone, dut.rclk, discarded))
    load = [0.5, 0.5, 0.0]
    cocotb.start_soon(fifo_writer(dut, rng, load))
    cocotb.start_soon(fifo_reader(dut, rng, load))

    # Each round rearms the tracking with both sides in reset, runs traffic, picks a word in the last few
    # cycles before a reset of one side, both sides or neither, and lets the FIFO drain.
    full = 0
    for round_index in range(48):
        dut.wrst_in_n.value = 0
        dut.rrst_in_n.value = 0
        await ClockCycles(dut.wclk, 3)
        dut.rearm_i.value = 1
        await ClockCycles(dut.wclk, 6)
        dut.rearm_i.value = 0
        await ClockCycles(dut.wclk, 2)
        await Timer(1_003, unit="ps")
        dut.wrst_in_n.value = 1
        dut.rrst_in_n.value = 1
        load[0], load[1] = rng.choice(((0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 1.0)))
        for _ in range(rng.randint(60, 200)):
            await RisingEdge(dut.wclk)
            if int(dut.wrst_n.value) and not int(dut.wready.value) and not int(dut.wflush.value):
                full += 1
        load[2] = 0.5
        await ClockCycles(dut.wclk, rng.randint(1, 12))
        load[2] = 0.0
        sides = ((dut.wrst_in_n,), (dut.rrst_in_n,), (dut.wrst_in_n, dut.rrst_in_n), ())[round_index % 4]
        await Timer(rng.randint(0, 9) * 1000 + 1, unit="ps")
        for rst in sides:
            rst.value = 0
        await Timer(rng.randint(3, 40) * 1000 + 2 * rng.randint(1, 200), unit="ps")
        for rst in sides:
            rst.value = 1
        load[0], load[1] = 0.5, 1.0
        await ClockCycles(dut.wclk, 120)
    dut._log.info("tracked words delivered %d, discarded %d, full cycles %d", delivered[0], discarded[0], full)
    assert delivered[0] >= 16, f"only {delivered[0]} tracked words delivered"
    assert discarded[0] >= 8, f"only {discarded[0]} tracked words discarded"
    assert full > 0, "the FIFO never filled"


@cocotb.test()
async def gray_sync(dut):
    rng = random.Random(37)
    dut.step_i.value = 0
    dut.src_clk.value = 0
    dut.dst_clk.value = 0
    await power_on(dut.rst_in_n)
    Clock(dut.src_clk, 10.0, unit="ns").start()
    Clock(dut.dst_clk, 13.7, unit="ns").start()
    await Timer(39_503, unit="ps")
    dut.rst_in_n.value = 1

    rested = [0]
    cocotb.start_soon(count_rises(dut.rested, dut.dst_clk, rested))
    for rate in (1.0, 0.5, 0.05, 0.9, 0.2):
        for _ in range(500):
            await FallingEdge(dut.src_clk)
            dut.step_i.value = int(rng.random() < rate)
        await reset_pulses(dut.rst_in_n, dut.src_clk, 1, rng, gap_cycles=(5, 50))
    assert rested[0] >= 20, f"destination settled only {rested[0]} times"


async def frame_starts(dut, period, rng, aim):
    """Frame starts, and a new free value for every sample of the snapshot that meets a clear or a commit.

    A commit seen here before its flip changes the snapshot within half a transmit cycle, before the next rising
    edge or soon after it, and an edge that follows a change not yet seen by the receive side is the first edge
    after it.
    """
    cycle = 0
    while True:
        await FallingEdge(dut.rx_clk)
        cycle += 1
        dut.rx_fs_i.value = int(cycle % period == 0)
        dut.noise_i.value = rng.getrandbits(3)
        near = int(dut.fresh.value) or (int(dut.commit.value) and not int(dut.flipped.value))
        dut.meet_i.value = int(near and (aim["force"] or rng.random() < 0.5))
        if not near:
            aim["force"] = False


async def transmit_reset(dut, rng, early):
    """A transmit reset pulse. With early set, the receive edge just before it also samples the clear."""
    if early:
        await FallingEdge(dut.rx_clk)
        dut.early_i.value = 1
        await RisingEdge(dut.rx_clk)
        await Timer(rng.randint(1, 4) * 1000 + 7, unit="ps")
    else:
        await Timer(rng.randint(1, 4) * 1000 + 7, unit="ps")
    dut.commit_i.value = 0
    dut.tx_rst_in_n.value = 0
    dut.early_i.value = 0
    await Timer(rng.randint(3, 60) * 1000 + 9, unit="ps")
    dut.tx_rst_in_n.value = 1


async def receive_resets(dut, rng, aim):
    """Receive resets. Once the tracked commit is delivered, half of them meet a transmit reset near the end of
    the start-up wait. The others ask for a commit that changes the snapshot between the sixth and the seventh
    receive edge after the release, where the start-up capture samples it, and hold other commits back until
    the host's spacing allows that one."""
    while True:
        await ClockCycles(dut.rx_clk, rng.randint(300, 900))
        transmit = int(dut.shown.value) and rng.random() < 0.5
        if not transmit:
            aim["hold"] = True
            while not (int(dut.settled.value) and int(dut.tx_up.value) == 6):
                await RisingEdge(dut.rx_clk)
        await Timer(rng.randint(1, 9) * 1000 + 3, unit="ps")
        dut.rx_rst_in_n.value = 0
        await Timer(rng.randint(3, 60) * 1000 + 5, unit="ps")
        dut.rx_rst_in_n.value = 1
        if transmit:
            await ClockCycles(dut.rx_clk, rng.randint(3, 7))
            await transmit_reset(dut, rng, rng.random() < 0.5)
        else:
            await ClockCycles(dut.rx_clk, 5)
            now = get_sim_time(unit="ps")
            aim["window"] = (now + aim["rx_period"], now + 2 * aim["rx_period"])


async def host_commits(dut, rng, stats, aim):
    """Commits whenever the host's spacing allows, now and then a transmit reset instead. A requested commit is
    made at the falling edge half a cycle before the rising edge that falls in its window, if the spacing
    allows it then."""
    while True:
        await FallingEdge(dut.tx_clk)
        dut.commit_i.value = 0
        allowed = int(dut.settled.value) and int(dut.tx_up.value) == 6
        if aim["window"]:
            flip = get_sim_time(unit="ps") + TX_PERIOD_PS // 2
            if aim["window"][0] < flip < aim["window"][1]:
                aim.update(window=None, hold=False)
                if allowed:
                    dut.commit_i.value = 1
                    dut.pick_i.value = int(rng.random() < 0.3)
                    aim["force"] = True
                    stats["commits"] += 1
                    stats["aimed"] += 1
            elif flip >= aim["window"][1]:
                aim.update(window=None, hold=False)
            continue
        if aim["hold"]:
            continue
        if rng.random() < 0.002:
            await transmit_reset(dut, rng, rng.random() < 0.3)
            continue
        if allowed and rng.random() < 0.1:
            dut.commit_i.value = 1
            dut.pick_i.value = int(rng.random() < 0.3)
            stats["commits"] += 1


@cocotb.test()
async def cfg_cdc(dut):
    rng = random.Random(59)
    for name in ("commit_i", "pick_i", "rx_fs_i", "noise_i", "early_i", "meet_i"):
        getattr(dut, name).value = 0
    dut.tx_clk.value = 0
    dut.rx_clk.value = 0
    dut.tx_rst_in_n.value = 0
    dut.rx_rst_in_n.value = 0
    await power_on(dut.por_n)
    Clock(dut.tx_clk, TX_PERIOD_PS, unit="ps").start()
    aim = {"window": None, "force": False, "hold": False, "rx_period": RX_PERIOD_PS}
    cocotb.start_soon(frame_starts(dut, 40, rng, aim))

    # Each round tracks one commit from a fresh start, with resets of either side in mid-traffic. Every other
    # round runs the receive clock faster than the transmit clock, where the toggle of a commit that the
    # start-up capture meets takes more receive edges to arrive.
    stats = {"commits": 0, "delivered": 0, "changes": 0, "start_up_discarded": 0, "poison_staged": 0,
             "aimed": 0, "start_up_met": 0, "start_up_met_fast": 0}
    rx_clock = None
    for round_index in range(6):
        dut.por_n.value = 0
        dut.tx_rst_in_n.value = 0
        dut.rx_rst_in_n.value = 0
        if rx_clock:
            rx_clock.stop()
        aim["rx_period"] = RX_FAST_PS if round_index % 2 else RX_PERIOD_PS
        rx_clock = Clock(dut.rx_clk, aim["rx_period"], unit="ps")
        rx_clock.start()
        await Timer(21_503, unit="ps")
        dut.por_n.value = 1
        dut.tx_rst_in_n.value = 1
        dut.rx_rst_in_n.value = 1
        commits = cocotb.start_soon(host_commits(dut, rng, stats, aim))
        resets = cocotb.start_soon(receive_resets(dut, rng, aim))
        discarded = poisoned = met = 0
        for _ in range(4000):
            await RisingEdge(dut.rx_clk)
            stats["changes"] += int(dut.moved.value)

            # a discarded start-up capture, and a capture of the free value, as the unit holds them
            now = int(dut.boot_discarded.value)
            stats["start_up_discarded"] += now and not discarded
            discarded = now
            now = int(dut.u_dut.staged.value) and (
                (int(dut.u_dut.stage_cfg.value) ^ int(dut.snap.value)) >> POISON_BIT & 1)
            stats["poison_staged"] += now and not poisoned
            poisoned = now

            # a start-up capture of a sample that met a commit, replaced and then applied
            now = int(dut.boot_met.value) and int(dut.cfg_loaded.value)
            if now and not met:
                stats["start_up_met_fast" if round_index % 2 else "start_up_met"] += 1
            met = now
        commits.cancel()
        resets.cancel()
        aim.update(window=None, force=False, hold=False)
        dut.commit_i.value = 0
        dut.early_i.value = 0
        stats["delivered"] += int(dut.shown.value) == 1
    dut._log.info("cfg_cdc %s", stats)
    assert stats["delivered"] >= 4, f"tracked commit delivered in only {stats['delivered']} rounds"
    assert stats["changes"] >= 100 and stats["commits"] >= 200, stats
    assert stats["start_up_discarded"] >= 4 and stats["poison_staged"] >= 10, stats
    assert stats["start_up_met"] + stats["start_up_met_fast"] >= 8 and stats["start_up_met_fast"] >= 3, stats


@cocotb.test()
async def vc4_xc(dut):
    """Each round resets the cross-connect, draws a map and tracks one byte through it."""
    rng = random.Random(61)
    n = int(os.environ.get("CPD_N", "1"))
    map_bits = len(dut.cfg_bits_i) // (3 * n)
    dut.clk.value = 0
    dut.pick_i.value = 0
    dut.data_bits_i.value = 0
    dut.track_port_i.value = 0
    dut.cfg_bits_i.value = 0
    await power_on(dut.rst_n)
    Clock(dut.clk, 10, unit="ns").start()
    checks = [0, 0, 0]
    for _ in range(240):
        dut.rst_n.value = 0
        cfg = 0
        for entry in range(3 * n):
            source = rng.choice([0, 1, 1, 2, 2, 3, 3])
            cfg |= ((source << (map_bits - 3)) | rng.randrange(n)) << (entry * map_bits)
        dut.cfg_bits_i.value = cfg
        dut.track_port_i.value = rng.randrange(3)
        await Timer(7_003, unit="ps")
        dut.rst_n.value = 1
        pick_at = rng.randrange(20 * n * 4)
        for cycle in range(20 * n * 4 + 12):
            await FallingEdge(dut.clk)
            dut.data_bits_i.value = rng.getrandbits(6)
            dut.pick_i.value = int(cycle == pick_at)
            await RisingEdge(dut.clk)
            value = int(dut.checked.value)
            for o in range(3):
                checks[o] += (value >> o) & 1
    dut._log.info("tracked bytes checked per output %s", checks)
    assert min(checks) >= 45, f"checks per output {checks}"


def reg_req(valid, write, tbl, index, wdata):
    return (valid << 54) | (write << 53) | (tbl << 48) | (index << 32) | wdata


async def host(dut, rng, stats):
    """Table accesses held until ready, as the host port holds them."""
    while True:
        await ClockCycles(dut.clk, rng.randint(0, 6))
        await FallingEdge(dut.clk)
        if not int(dut.rst_n.value):
            continue
        tbl = rng.choice([TBL_J2_TX] * 6 + [TBL_MAPPER, 5])
        index = rng.randrange(J2_WORDS + 8)
        dut.reg_req_i.value = reg_req(1, rng.randint(0, 1), tbl, index, rng.getrandbits(32))
        while True:
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                break
            rsp = int(dut.reg_rsp.value)
            if (rsp >> 33) & 1:
                stats["done"] += 1
                stats["refused"] += (rsp >> 32) & 1
                await FallingEdge(dut.clk)
                break
        dut.reg_req_i.value = 0


async def reader(dut, rng):
    """Builder reads and frame starts; one frame is 2,430 cycles in the small build."""
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        cycle += 1
        dut.j2_fs_i.value = int(cycle % 2430 == 0)
        dut.j2_rd_en_i.value = int(rng.random() < 0.3)
        dut.j2_rd_addr_i.value = rng.randrange(J2_WORDS)
        dut.sts_we_i.value = int(rng.random() < 0.1)
        dut.sts_addr_i.value = rng.randrange(63)
        dut.sts_wdata_i.value = rng.getrandbits(9)


@cocotb.test()
async def mapper_tables(dut):
    rng = random.Random(41)
    for name in ("init_done_i", "init_addr_i", "commit_i", "reg_req_i", "j2_rd_en_i", "j2_rd_addr_i",
                 "j2_fs_i", "sts_we_i", "sts_addr_i", "sts_wdata_i"):
        getattr(dut, name).value = 0
    dut.clk.value = 0
    await power_on(dut.rst_n)
    Clock(dut.clk, 10, unit="ns").start()
    await Timer(24_503, unit="ps")
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 20)
    dut.init_done_i.value = 1

    stats = {"done": 0, "refused": 0}
    copies = [0]
    cocotb.start_soon(count_rises(dut.tail, dut.clk, copies))
    cocotb.start_soon(host(dut, rng, stats))
    cocotb.start_soon(reader(dut, rng))

    # commits at random points of the frame, a reset in mid-copy, and commits back to back
    for round_index in range(8):
        await ClockCycles(dut.clk, rng.randint(500, 3000))
        await FallingEdge(dut.clk)
        dut.commit_i.value = 1
        await FallingEdge(dut.clk)
        dut.commit_i.value = 0
        if round_index == 4:
            await ClockCycles(dut.clk, 2430 + 50)
            dut.rst_n.value = 0
            await Timer(13_003, unit="ps")
            dut.rst_n.value = 1
        if round_index == 6:
            await ClockCycles(dut.clk, 2)
            await FallingEdge(dut.clk)
            dut.commit_i.value = 1
            await FallingEdge(dut.clk)
            dut.commit_i.value = 0
    await ClockCycles(dut.clk, 2 * 2430 + 1000)
    dut._log.info("copy-backs %d, host accesses %s", copies[0], stats)
    assert copies[0] >= 5, f"only {copies[0]} copy-backs completed"
    assert stats["done"] >= 200 and stats["refused"] > 0, f"host accesses {stats}"


POS_W = 15


def tx_position(rng, last_share):
    """A transmit position drawn from every class the store reader decides on, not a frame sequence."""
    draw = rng.random()
    if draw < last_share:
        row, col = 2, 269
    elif draw < last_share + 0.03:
        row, col = 3, rng.randrange(6, 9)
    elif draw < last_share + 0.06:
        row, col = 3, rng.randrange(9, 12)
    elif draw < last_share + 0.08:
        row, col = 3, rng.randrange(0, 6)
    elif draw < last_share + 0.14:
        row, col = rng.choice([0, 1, 2, 4, 5, 6, 7, 8]), rng.randrange(9)
    else:
        row, col = rng.randrange(9), rng.randrange(9, 270)
    return (row << 10) | (col << 1)


def rx_beat(row, col, data):
    """A valid receive byte at a line position, for N = 1 (the scrambled copy is unused)."""
    return (1 << 31) | (((row << 10) | (col << 1)) << 16) | data


async def store_writer(dut, rng, plan):
    """After three equal pointers of 0 the interpreter is in NORM and writes every payload byte, so the
    count of payload bytes is the count of writes. A, B and S go on the planned bytes, and J1 is written
    at row 3, column 9, where pointer 0 puts it."""
    while True:
        await FallingEdge(dut.rx_clk)
        if not plan["on"] or not int(dut.rx_rst_n.value):
            dut.rx_beat_i.value = 0
            continue
        if plan["sync"] < 10:
            step = plan["sync"]
            plan["sync"] = step + 1
            if step < 6:
                dut.rx_beat_i.value = rx_beat(3, 0, 0x68) if step % 2 == 0 else rx_beat(3, 3, 0x00)
            else:
                dut.rx_beat_i.value = rx_beat(0, step, 0)
            continue
        if rng.random() >= plan["rate"]:
            dut.rx_beat_i.value = rx_beat(rng.choice([0, 1, 2, 4, 5, 6, 7, 8]), rng.randrange(9), 0)
            continue
        count = plan["count"]
        mark = {plan["pick"]: 1, plan["pick"] + 1: 2, plan["pick"] + 31: 3}.get(count, 0)
        plan["count"] = count + 1
        if rng.random() < 0.02:
            row, col = 3, 9
        else:
            row = rng.randrange(9)
            col = rng.randrange(12 if row == 3 else 9, 270)
        dut.rx_beat_i.value = rx_beat(row, col, (rng.getrandbits(6) << 2) | mark)


async def store_reader(dut, rng, plan):
    shift = len(dut.tm_i) - POS_W
    while True:
        await FallingEdge(dut.tx_clk)
        position = tx_position(rng, plan["last"])
        # a pointer decision right behind the tracked word, where a slip is checked most closely
        ahead = int(dut.picked.value) and int(dut.raddr.value) == int(dut.picked_index.value) % 64
        if plan["steer"] and ahead and not int(dut.after_a.value):
            position = (2 << 10) | (269 << 1)
        dut.tm_i.value = position << shift
        dut.ok_i.value = int(not plan["down"])
        dut.line_fail_i.value = int(rng.random() < plan["fail"])


@cocotb.test()
async def hopp_store(dut):
    """Short rounds from reset, each with one tracked word and a write rate off the read rate."""
    rng = random.Random(67)
    assert len(dut.rx_beat_i) == 1 + POS_W + 16
    for name in ("rx_beat_i", "rx_fail_i", "tm_i", "line_fail_i"):
        getattr(dut, name).value = 0
    dut.ok_i.value = 1
    dut.tx_rst_in_n.value = 1
    dut.rx_clk.value = 0
    dut.tx_clk.value = 0
    await power_on(dut.rst_in_n)
    Clock(dut.rx_clk, 10.0, unit="ns").start()
    Clock(dut.tx_clk, 10.37, unit="ns").start()
    await Timer(39_503, unit="ps")

    plan = {"rate": 0.8, "on": False, "sync": 0, "count": 0, "pick": 0, "last": 0.05, "down": False,
            "fail": 0.0, "steer": False}
    cocotb.start_soon(store_writer(dut, rng, plan))
    cocotb.start_soon(store_reader(dut, rng, plan))
    totals = {"next": 0, "skip": 0, "repeat": 0, "gap": 0}
    for round_index in range(400):
        # every other round drifts fast with few pointer decisions, so the fill is often beyond a slip
        # limit when the tracked word is read and a decision is placed behind it
        if round_index % 2:
            rate, last = rng.choice([0.45, 1.0]), 0.01
        else:
            rate, last = rng.choice([0.55, 0.7, 0.85, 0.95, 1.0]), rng.choice([0.02, 0.1, 0.25])
        plan.update(rate=rate, sync=0, count=0, pick=rng.randrange(40, 300), last=last, down=False,
                    steer=bool(round_index % 2),
                    fail=0.002 if round_index % 7 == 3 else 0.0)
        dut.rst_in_n.value = 1
        plan["on"] = True
        await ClockCycles(dut.tx_clk, 200)
        if round_index % 5 == 1:
            dut.tx_rst_in_n.value = 0
            await Timer(rng.randint(3, 40) * 1000 + 7, unit="ps")
            dut.tx_rst_in_n.value = 1
        if round_index % 5 == 2:
            plan["down"] = True
            await ClockCycles(dut.tx_clk, rng.randint(1, 20))
            plan["down"] = False
        await ClockCycles(dut.tx_clk, 400)
        totals["next"] += int(dut.next_checks.value)
        totals["skip"] += int(dut.skip_checks.value)
        totals["repeat"] += int(dut.repeat_checks.value)
        totals["gap"] += int(dut.gap_checks.value)
        plan["on"] = False
        await Timer(1_003, unit="ps")
        dut.rst_in_n.value = 0
        await Timer(rng.randint(25, 40) * 1000 + 1, unit="ps")
    dut._log.info("hopp store checks %s", totals)
    assert totals["next"] >= 100, f"tracked word followed by B only {totals['next']} times"
    assert totals["skip"] >= 4 and totals["repeat"] >= 4, f"slips after the tracked word {totals}"
    assert totals["gap"] >= 100, f"gaps checked {totals}"


async def transmit_resets(dut, rng):
    while True:
        await ClockCycles(dut.tx_clk, rng.randint(400, 1200))
        await Timer(rng.randint(1, 9) * 1000 + 7, unit="ps")
        dut.tx_rst_in_n.value = 0
        await Timer(rng.randint(3, 60) * 1000 + 9, unit="ps")
        dut.tx_rst_in_n.value = 1


@cocotb.test()
async def line_sts_cdc(dut):
    """Receive resets of any length against a held status, with each synchronizer bit resolving late at random.

    A new status is set only while the receive reset has been held for a few cycles, and the next reset
    waits until the status has crossed, as the harness assumes.
    """
    rng = random.Random(67)
    dut.steady_i.value = rng.getrandbits(len(dut.steady_i))
    dut.tx_clk.value = 0
    dut.rx_clk.value = 0
    dut.tx_rst_in_n.value = 0
    await power_on(dut.rx_rst_in_n)
    # the tallies have no reset, so only their growth counts
    start = (int(dut.window_edges.value), int(dut.masked_clears.value))
    Clock(dut.tx_clk, 10.0, unit="ns").start()
    Clock(dut.rx_clk, 10.37, unit="ns").start()
    await Timer(40_503, unit="ps")
    dut.tx_rst_in_n.value = 1
    dut.rx_rst_in_n.value = 1
    cocotb.start_soon(transmit_resets(dut, rng))

    for _ in range(600):
        await ClockCycles(dut.tx_clk, rng.randint(20, 60))
        await Timer(rng.randint(0, 9) * 1000 + 1, unit="ps")
        dut.rx_rst_in_n.value = 0
        if rng.random() < 0.5:
            await ClockCycles(dut.tx_clk, rng.randint(4, 12))
            dut.steady_i.value = rng.getrandbits(len(dut.steady_i))
            await ClockCycles(dut.tx_clk, rng.randint(0, 4))
            await Timer(rng.randint(0, 9) * 1000 + 3, unit="ps")
        else:
            await Timer(rng.randint(1, 30) * 1000 + 2 * rng.randint(1, 200), unit="ps")
        dut.rx_rst_in_n.value = 1
    await ClockCycles(dut.tx_clk, 40)
    windows = (int(dut.window_edges.value) - start[0]) % (1 << 32)
    masked = (int(dut.masked_clears.value) - start[1]) % (1 << 32)
    dut._log.info("line status windows %d edges, cleared status behind LOS at %d", windows, masked)
    assert windows >= 3000 and masked >= 300, f"{windows} window edges, {masked} masked clears"


def run(toplevel, sources, testcase, seed, n=1, models=()):
    import cpd_sim

    # a model here takes the place of the common wrapper it is named after
    replaced = {model.replace("cpd_fv_", "cpd_") for model in models}
    files = [f for f in cpd_sim.rtl_files(*sources) if f.name not in replaced] + [FORMAL / m for m in models]
    cpd_sim.run(toplevel, files + [FORMAL / f"{toplevel}.sv"], "test_formal_harness",
                toplevel, n=n, seed=seed, testcase=[testcase], test_dir=HERE,
                extra_env={"PYTHONPATH": f"{HERE}:{HERE.parent}"})


def test_rst_sync_harness():
    run("cpd_fv_rst_sync", (), "rst_sync", 501)


def test_async_fifo_harness():
    run("cpd_fv_async_fifo", (), "async_fifo", 502)


def test_gray_sync_harness():
    run("cpd_fv_gray_sync", (), "gray_sync", 503)


def test_cfg_cdc_harness():
    run("cpd_fv_cfg_cdc", ("host/cpd_cfg_cdc.sv",), "cfg_cdc", 505)


def test_vc4_xc_harness():
    run("cpd_fv_vc4_xc", ("hopath/cpd_msp_sel.sv", "hopath/cpd_vc4_xc.sv"), "vc4_xc", 506, n=2)


def test_mapper_tables_harness():
    run("cpd_fv_mapper_tables", ("mapper/cpd_mapper_tables.sv",), "mapper_tables", 504)


def test_hopp_store_harness():
    run("cpd_fv_hopp_store", ("hopp/cpd_hopp_pos.sv", "hopp/cpd_hopp_rx.sv", "hopp/cpd_hopp_tx.sv"), "hopp_store",
        507)


def test_line_sts_cdc_harness():
    run("cpd_fv_line_sts_cdc", ("rxline/cpd_line_sts_cdc.sv",), "line_sts_cdc", 508, models=("cpd_fv_sync_bits.sv",))
