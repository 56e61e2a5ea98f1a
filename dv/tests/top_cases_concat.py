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
from model import BitShifter, StmBuilder, StmParser  # noqa: E402
from model.concat import (  # noqa: E402
    ConcatSource, au_ais_frames, broken_slots, concat_indicated, container_order, form_group, group_slots,
    parse_groups,
)
from model.sdh import VC4_COLS, Geometry  # noqa: E402
from top_cases import bring_up  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes
HO_CONCAT = 1 << 7


async def until_frame(h, builder, number):
    while builder.number < number:
        await h.run_frames(1)


async def map_slots(host, kind, pairs, source):
    for out_slot, in_slot in pairs:
        await host.set_xc(kind, out_slot, source, in_slot)


def member_errors(leader, width, frame_number, count=3, row=5):
    """Single-bit errors in member payload columns of a group, none on the leader's columns."""
    stride = N // width
    errors = []
    for k in range(count):
        member = 1 + k % (width - 1)
        col = GEO.soh_cols + leader + stride * (member + width * (20 + 9 * k + frame_number % 7))
        errors.append((GEO.at(row + k % 3, col), 1 << (k % 8)))
    return errors


def tx_frames(h, port):
    stream = h.tx_stream(port)
    at = StmParser.find_alignment(stream, GEO)
    assert at >= 0, f"no A1/A2 word on tx_{port}"
    count = (stream.size - at) // FC
    return [stream[at + i * FC:at + (i + 1) * FC] for i in range(count)]


def check_carried(name, tx_monitor, rx_monitor, ndfs, min_containers, settle=0):
    """Transmit VC-4-Xc containers from frame `settle` on are the received ones in order, members flagged.

    Each upstream NDF may cost the container after it and one mixed container, because the transmit NDF
    follows a frame later.
    """
    containers = [c for c in tx_monitor.containers if c[0] >= settle]
    order = container_order(containers, rx_monitor.containers)
    skip = 0
    while skip < len(order) and order[skip] < 0:
        skip += 1
    trail = " ".join(f"{frame}:{index}" for (frame, _), index in zip(containers, order))
    events = [(i, state, event, value) for i, (state, event, value) in enumerate(tx_monitor.pointers)
              if event or state != "NORM"]
    where = f"(frame:container {trail}; pointer events {events})"
    assert skip < len(order), f"{name}: none of {len(order)} containers found in the received stream {where}"
    first = containers[skip][0]
    order = order[skip:]
    assert len(order) >= min_containers, f"{name}: {len(order)} containers matched, {min_containers} expected {where}"
    unmatched = order.count(-1)
    known = [i for i in order if i >= 0]
    steps = np.diff(known)
    assert np.all(steps > 0), f"{name}: container repeated or out of order {where}"
    jumps = int(np.sum(steps != 1))
    assert unmatched <= 2 * ndfs and jumps <= ndfs and np.all(steps <= 2), (
        f"{name}: {unmatched} containers not found and jumps {[int(j) for j in steps if j != 1]} for {ndfs} "
        f"upstream NDFs {where}")
    late = tx_monitor.members_ok[first:]
    assert late and all(late), (
        f"{name}: member H1/H2 without the concatenation indication in "
        f"{late.count(False)} of {len(late)} frames from frame {first}")
    states = {state for state, _, _ in tx_monitor.pointers[first:]}
    assert states == {"NORM"}, f"{name}: pointer states {states} from frame {first} {where}"
    return len(known), unmatched, jumps, first


async def ho_counts(host, line, slots):
    counters = host.counters
    out = {}
    for slot in slots:
        out[slot] = (await host.counter(counters.ptr_inc(line, slot)), await host.counter(counters.ptr_dec(line, slot)),
                     await host.counter(counters.ptr_ndf(line, slot)), await host.counter(counters.b3(line, slot)))
    return out


def count_delta(before, after):
    return {slot: tuple(a - b for a, b in zip(after[slot], before[slot])) for slot in before}


def check_counts(dut, name, event_span, error_span, rx_monitor, slots):
    """Pointer events counted once on the leader, B3 errors as the model counts them, nothing on members."""
    events = count_delta(*event_span)
    errors = count_delta(*error_span)
    model_b3 = sum(e for e in rx_monitor.b3_errors if e)
    leader = slots[0]
    dut._log.info(f"{name} leader slot {leader}: (inc, dec, ndf, B3) {events[leader]} over the pointer events "
                  f"and {errors[leader]} over the errored frames, model B3 {model_b3}")
    assert model_b3 > 0, f"{name}: the model saw no B3 errors"
    assert events[leader][:3] == (1, 1, 1), f"{name} leader counted (inc, dec, ndf) {events[leader][:3]}"
    assert errors[leader] == (0, 0, 0, model_b3), f"{name} leader counted {errors[leader]}, model B3 {model_b3}"
    busy = {slot: (events[slot], errors[slot]) for slot in slots[1:] if any(events[slot]) or any(errors[slot])}
    assert not busy, f"{name} members counted {busy}"


@cocotb.test()
async def concat_4c(dut):
    """VC-4-4c groups west to east (moved to AUG-4 3) and east to west, formed from single AU-4s, with events."""
    h, apb, host = await bring_up(dut, rx_w_ppm=8.0, rx_e_ppm=-8.0)
    west_slots = group_slots(N, 1, 4)
    east_slots = group_slots(N, 2, 4)
    out_west = group_slots(N, 3, 4)

    # single AU-4s at unequal pointers on west, a group from the start on east
    pointers = [522] * N
    for slot, pointer in zip(west_slots, (100, 300, 522, 700)):
        pointers[slot] = pointer
    west = StmBuilder(N, {}, pointers=pointers)
    east = StmBuilder(N, {}, pointers=[520] * N, j0_text="CPD EAST")
    source_w = ConcatSource(4, seed=41, text="CPD WEST 4C")
    source_e = ConcatSource(4, seed=43, text="CPD EAST 4C")
    form_group(east, 2, 4, source_e, 400, ndf=False)
    await map_slots(host, "tx", zip(out_west, west_slots), regs.XC_WEST)
    await map_slots(host, "tx", zip(east_slots, east_slots), regs.XC_EAST)
    await host.commit()
    h.play_line("w", west, BitShifter(2))
    h.play_line("e", east, BitShifter(6))
    h.start_capture(keep_egress=False)
    await h.run_frames(6)

    # group formation on west
    form_group(west, 1, 4, source_w, 200)
    formed = west.number
    settled = None
    while settled is None and west.number < formed + 16:
        await h.run_frames(1)
        status = [await apb.read(regs.ho_sts(0, s)) for s in west_slots]
        if not status[0] & (HO_CONCAT | regs.HO_AU_AIS) and all(s & HO_CONCAT for s in status[1:]):
            settled = west.number
            settled_tx = len(h.tx_frames)
    dut._log.info(f"west HO status of slots {west_slots} after formation: {[hex(s) for s in status]}, settled "
                  f"{None if settled is None else settled - formed} frames after the first group frame was queued")
    assert settled is not None, f"west HO status after formation: {[hex(s) for s in status]}"
    await until_frame(h, west, formed + 10)

    # pointer events on both groups, then b3 errors on member columns only
    start = formed + 12
    snap_w = [await ho_counts(host, 0, west_slots)]
    snap_e = [await ho_counts(host, 1, east_slots)]
    west.script_au(1, "inc")
    east.script_au(2, "dec")
    await until_frame(h, west, start + 5)
    west.script_au(1, "dec")
    east.script_au(2, "inc")
    await until_frame(h, west, start + 10)
    west.script_au(1, "ndf", 450)
    east.script_au(2, "ndf", 610)
    await until_frame(h, west, start + 15)
    snap_w.append(await ho_counts(host, 0, west_slots))
    snap_e.append(await ho_counts(host, 1, east_slots))
    for k in range(3):
        west.error_plan[west.number + 2 + 2 * k] = member_errors(1, 4, west.number + 2 + 2 * k)
        east.error_plan[east.number + 2 + 2 * k] = member_errors(2, 4, east.number + 2 + 2 * k)
    await until_frame(h, west, start + 28)
    snap_w.append(await ho_counts(host, 0, west_slots))
    snap_e.append(await ho_counts(host, 1, east_slots))
    h.stop()

    # receive side against the model
    rx_w = parse_groups(GEO, h.sent["w"], [(1, 4)], first=formed)[1]
    rx_e = parse_groups(GEO, h.sent["e"], [(2, 4)])[2]
    check_counts(dut, "west", snap_w[0:2], snap_w[1:3], rx_w, west_slots)
    check_counts(dut, "east", snap_e[0:2], snap_e[1:3], rx_e, east_slots)

    # transmit side, both ports
    for port in ("w", "e"):
        monitors = parse_groups(GEO, tx_frames(h, port), [(3, 4), (2, 4)])
        matched_w = check_carried(f"tx_{port} slots {out_west} from west", monitors[3], rx_w, 1, 16,
                                  settle=settled_tx + 2)
        matched_e = check_carried(f"tx_{port} slots {east_slots} from east", monitors[2], rx_e, 1, 30, settle=2)
        tx_b3 = [e for e in monitors[3].b3_errors[1:] if e is not None]
        dut._log.info(f"tx_{port}: west group {matched_w}, east group {matched_e} (containers, not found, jumps), "
                      f"B3 errors carried through {sum(tx_b3)}")
    dut._log.info(f"west group formed from received frame {formed}, HO status settled in received frame {settled}, "
                  f"checked on transmit from captured frame {settled_tx + 2}")


@cocotb.test()
async def concat_16c(dut):
    """VC-4-16c west to east, then east to west after a map change, with events and B3 over all 16 slots."""
    h, apb, host = await bring_up(dut, rx_w_ppm=-6.0, rx_e_ppm=6.0)
    west = StmBuilder(N, {})
    east = StmBuilder(N, {}, j0_text="CPD EAST")
    form_group(west, 0, N, ConcatSource(N, seed=51, text="CPD WEST 16C"), 522, ndf=False)
    form_group(east, 0, N, ConcatSource(N, seed=53, text="CPD EAST 16C"), 300, ndf=False)
    slots = list(range(N))
    await map_slots(host, "tx", zip(slots, slots), regs.XC_WEST)
    await host.commit()
    h.play_line("w", west, BitShifter(1))
    h.play_line("e", east, BitShifter(4))
    h.start_capture(keep_egress=False)
    await h.run_frames(6)

    # west to east
    snap_w = [await ho_counts(host, 0, slots)]
    snap_e = [await ho_counts(host, 1, slots)]
    start = west.number + 1
    west.script_au(0, "inc")
    await until_frame(h, west, start + 5)
    west.script_au(0, "dec")
    await until_frame(h, west, start + 10)
    west.script_au(0, "ndf", 90)
    await until_frame(h, west, start + 14)
    snap_w.append(await ho_counts(host, 0, slots))
    for k in range(2):
        west.error_plan[west.number + 1 + 2 * k] = member_errors(0, N, west.number + 1 + 2 * k)
    east.error_plan[east.number + 1] = member_errors(0, N, east.number + 1)
    await until_frame(h, west, start + 25)
    snap_w.append(await ho_counts(host, 0, slots))
    snap_e.append(await ho_counts(host, 1, slots))

    # east to west
    switch_frame = len(h.tx_frames)
    await map_slots(host, "tx", zip(slots, slots), regs.XC_EAST)
    await host.commit()
    start = east.number + 1
    east.script_au(0, "dec")
    await until_frame(h, east, start + 5)
    east.script_au(0, "inc")
    await until_frame(h, east, start + 10)
    east.script_au(0, "ndf", 700)
    await until_frame(h, east, start + 20)
    snap_e.append(await ho_counts(host, 1, slots))
    h.stop()

    # east took its errors before its pointer events
    rx_w = parse_groups(GEO, h.sent["w"], [(0, N)])[0]
    rx_e = parse_groups(GEO, h.sent["e"], [(0, N)])[0]
    check_counts(dut, "west", snap_w[0:2], snap_w[1:3], rx_w, slots)
    check_counts(dut, "east", snap_e[1:3], snap_e[0:2], rx_e, slots)

    for port in ("w", "e"):
        frames = tx_frames(h, port)
        cut = switch_frame - 1
        from_west = parse_groups(GEO, frames[:cut], [(0, N)])[0]
        from_east = parse_groups(GEO, frames[cut + 3:], [(0, N)])[0]
        matched_w = check_carried(f"tx_{port} from west", from_west, rx_w, 1, 14, settle=2)
        matched_e = check_carried(f"tx_{port} from east", from_east, rx_e, 1, 10, settle=1)
        dut._log.info(f"tx_{port}: from west {matched_w}, from east {matched_e} (containers, not found, jumps, "
                      f"first frame)")


def map_table(*parts):
    """Per output slot the (line, slot) it takes, from (output slots, source slots, line) parts."""
    table = [None] * N
    for outs, srcs, line in parts:
        for out, src in zip(outs, srcs):
            table[out] = (line, src)
    return table


@cocotb.test()
async def concat_split_map(dut):
    """A map that breaks a group up or moves part of it sends AU-AIS on those slots and is accepted."""
    h, apb, host = await bring_up(dut, rx_w_ppm=5.0, rx_e_ppm=-5.0)
    west = StmBuilder(N, {})
    east = StmBuilder(N, {}, pointers=[520] * N, j0_text="CPD EAST")
    form_group(west, 1, 4, ConcatSource(4, seed=61), 333, ndf=False)
    form_group(east, 2, 4, ConcatSource(4, seed=63), 444, ndf=False)
    h.play_line("w", west, BitShifter(3))
    h.play_line("e", east, BitShifter(5))

    # members out of order, a partial group, and the same group carried whole
    swapped = list(zip(group_slots(N, 1, 4), [5, 1, 9, 13]))
    partial = list(zip([3, 7, 11], [2, 6, 10]))
    whole = [(s, s) for s in group_slots(N, 2, 4)]
    await map_slots(host, "tx", swapped, regs.XC_WEST)
    await map_slots(host, "tx", partial + whole, regs.XC_EAST)
    await host.commit()
    h.start_capture(keep_egress=False)
    await h.run_frames(12)
    h.stop()

    table = map_table(([s for s, _ in swapped], [s for _, s in swapped], "w"),
                      ([s for s, _ in partial + whole], [s for _, s in partial + whole], "e"))
    blocked = sorted(broken_slots(N, table, {"w": [(1, 4)], "e": [(2, 4)]}))
    assert blocked == sorted(s for s, _ in swapped + partial), f"the rule blocks {blocked}"
    frames = tx_frames(h, "w")[4:]
    seen = {slot: au_ais_frames(GEO, frames, slot).count(False) for slot in blocked}
    dut._log.info(f"frames without AU-AIS per blocked output slot, of {len(frames)}: {seen}")
    rx_e = parse_groups(GEO, h.sent["e"], [(2, 4)])[2]
    carried = check_carried("tx_w slots 2, 6, 10, 14 from east", parse_groups(GEO, tx_frames(h, "w"), [(2, 4)])[2],
                            rx_e, 0, 4, settle=2)
    dut._log.info(f"whole group alongside: {carried} (containers, not found, jumps)")
    assert not any(seen.values()), f"output slots without AU-AIS (frames): {seen}"


@cocotb.test()
async def concat_split_forming(dut):
    """Groups that form from AU-AIS, from single AU-4s and from LOP under maps that break them leak no frame."""
    h, apb, host = await bring_up(dut, rx_w_ppm=4.0, rx_e_ppm=-4.0)
    pointers_w = [522] * N
    for slot, pointer in zip(group_slots(N, 3, 4), (90, 260, 522, 611)):
        pointers_w[slot] = pointer
    west = StmBuilder(N, {}, pointers=pointers_w)
    east = StmBuilder(N, {}, pointers=[500] * N, j0_text="CPD EAST")
    from_ais = form_group(west, 1, 4, ConcatSource(4, seed=71, text="CPD AIS 4C"), 333, ndf=False)
    from_ais.ais = True
    lop_slots = group_slots(N, 2, 4)
    for slot in lop_slots:
        for _ in range(40):
            east.script_au(slot, "invalid")
    h.play_line("w", west, BitShifter(2))
    h.play_line("e", east, BitShifter(7))

    # AUG-4 1 of west swapped, three of AUG-4 3 of west in place, AUG-4 2 of east swapped and also carried whole
    # to AUG-4 0
    parts = [([1, 5, 9, 13], [5, 1, 9, 13], "w"), ([3, 7, 11], [3, 7, 11], "w"),
             ([2, 6, 10, 14], [2, 6, 14, 10], "e"), ([0, 4, 8, 12], lop_slots, "e")]
    for outs, srcs, line in parts:
        await map_slots(host, "tx", zip(outs, srcs), regs.XC_WEST if line == "w" else regs.XC_EAST)
    await map_slots(host, "tx", [(15, 0)], regs.XC_UNEQ)
    await host.commit()
    h.start_capture(keep_egress=False)
    await h.run_frames(10)

    # the three groups form in the same frame
    formed_tx = len(h.tx_frames)
    from_ais.ais = False
    form_group(west, 3, 4, ConcatSource(4, seed=73, text="CPD AU4 4C"), 200)
    form_group(east, 2, 4, ConcatSource(4, seed=75, text="CPD LOP 4C"), 444)
    formed_w = west.number
    formed_e = east.number
    await h.run_frames(20)
    status = {line: [await apb.read(regs.ho_sts(index, s)) for s in range(N)] for index, line in enumerate("we")}
    h.stop()

    # every group formed on its line
    for line, leader in (("w", 1), ("w", 3), ("e", 2)):
        sts = status[line]
        members = group_slots(N, leader, 4)
        assert not sts[leader] & (HO_CONCAT | regs.HO_AU_AIS) and all(sts[s] & HO_CONCAT for s in members[1:]), (
            f"{line} group {members} not formed: status {[hex(sts[s]) for s in members]}")

    table = map_table(*parts)
    groups = {"w": [(1, 4), (3, 4)], "e": [(2, 4)]}
    blocked = broken_slots(N, table, groups)
    assert blocked == {1, 5, 9, 13, 3, 7, 11, 2, 6, 10, 14}, f"the rule blocks {sorted(blocked)}"
    frames = tx_frames(h, "w")
    ais = {slot: au_ais_frames(GEO, frames, slot) for slot in sorted(blocked)}
    dut._log.info(f"groups queued in transmit frame {formed_tx}, AU-AIS per blocked slot and frame: "
                  + " ".join(f"{slot}:" + "".join("a" if a else "-" for a in ais[slot]) for slot in ais))

    # from AU-AIS and from LOP the upstream never sends an AU-4 on these slots
    for slot in [1, 5, 9, 13, 2, 6, 10, 14]:
        leaked = [i for i, a in enumerate(ais[slot]) if i >= 4 and not a]
        assert not leaked, f"blocked slot {slot}: frames {leaked} without AU-AIS"

    # single AU-4s pass until the group's first frame, and never with the concatenation indication. The player
    # holds one line frame behind the one being sent, so the group's first H1 is received within two frames of
    # the queueing, and the transmit frame that takes it is the last that may carry the old AU-4.
    for slot in [3, 7, 11]:
        indicated = [i for i, c in enumerate(concat_indicated(GEO, frames, slot)) if c]
        assert not indicated, f"blocked slot {slot}: concatenation indication in frames {indicated}"
        last = max([i for i, a in enumerate(ais[slot]) if not a], default=-1)
        assert 4 <= last <= formed_tx + 3, (
            f"blocked slot {slot}: last frame without AU-AIS is {last}, groups queued in frame {formed_tx}")
        assert all(ais[slot][last + 1:]), f"blocked slot {slot} left AU-AIS again"

    # the group from LOP carried whole alongside
    rx_e = parse_groups(GEO, h.sent["e"], [(2, 4)], first=formed_e)[2]
    tx_e = parse_groups(GEO, frames, [(0, 4)])[0]
    carried = check_carried("tx_w slots 0, 4, 8, 12 from east AUG-4 2", tx_e, rx_e, 0, 4, settle=formed_tx)
    dut._log.info(f"group from LOP carried whole: {carried} (containers, not found, jumps, first frame); "
                  f"west groups formed from received frame {formed_w}, east from {formed_e}")
