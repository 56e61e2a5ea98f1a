"""Break masks of the VC-4 cross-connect for concatenated groups that a slot map does not carry."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

import cpd_sim  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
SLOT_W = 1 if N == 1 else (N - 1).bit_length()
XC_UNEQ, XC_WEST, XC_EAST, XC_ADD, XC_MSP = range(5)
OUTPUTS = ("tx", "a", "b")
FRAME = 64
AUG = 4


def pack_map(entries):
    v = 0
    for s, (src, slot) in enumerate(entries):
        v |= ((src << SLOT_W) | slot) << (s * (3 + SLOT_W))
    return v


def bits(slots):
    return sum(1 << s for s in slots)


def resolve(entry, east):
    src, slot = entry
    if src == XC_MSP:
        src = XC_EAST if east else XC_WEST
    return (src, slot) if src in (XC_WEST, XC_EAST) and slot < N else None


def groups(concat):
    """Members of every group on one line, keyed by leader, from the leader rule of the pointer processor."""
    found = {}
    # slot 0 and every slot of a build below N = 16 can never be a member
    for s in range(1, N if N == 16 else 0):
        if not concat >> s & 1:
            continue
        lead = s % AUG if s >= AUG and not concat >> (s % AUG) & 1 else 0
        found.setdefault(lead, {lead}).add(s)
    return found


def expected_mask(table, concat, east):
    """Output slots that take a member of a group without carrying the whole group onto the same grid."""
    taken = [resolve(e, east) for e in table]
    mask = 0
    for j, t in enumerate(taken):
        if t is None:
            continue
        line, s = t
        for lead, members in groups(concat[line]).items():
            if s not in members:
                continue
            if any(m % AUG != lead % AUG for m in members):
                whole = all(taken[k] == (line, k) for k in range(N))
                carried = whole and j == s
            else:
                carried = s // AUG == j // AUG and all(
                    taken[j % AUG + AUG * i] == (line, lead + AUG * i) for i in range(AUG))
            if not carried:
                mask |= 1 << j
    return mask


def labels(concat):
    """Group of every slot of one line as its pointer processor labels the bytes: 0 none, 1 AU-4-4c, 2 AU-4-16c."""
    kinds = [0] * N
    for lead, members in groups(concat).items():
        kind = 2 if any(m % AUG != lead % AUG for m in members) else 1
        for m in members:
            kinds[m] = kind
    return kinds


def expected_breaks(table, east):
    """Output slots whose map carries no AU-4-4c (no AU-4-16c) of the slot they take."""
    if N != 16:
        return 0, 0
    taken = [resolve(e, east) for e in table]
    break_4c = break_16c = 0
    for j, t in enumerate(taken):
        if t is None:
            continue
        line, s = t
        if not all(taken[j % AUG + AUG * i] == (line, s % AUG + AUG * i) for i in range(AUG)):
            break_4c |= 1 << j
        if not all(taken[k] == (line, k) for k in range(N)):
            break_16c |= 1 << j
    return break_4c, break_16c


def masked(table, breaks, concat, east):
    """Output slots whose labelled bytes the cross-connect replaces with AU-AIS."""
    break_4c, break_16c = breaks
    mask = 0
    for j, entry in enumerate(table):
        t = resolve(entry, east)
        if t is None:
            continue
        kind = labels(concat[t[0]])[t[1]]
        if (kind == 1 and break_4c >> j & 1) or (kind == 2 and break_16c >> j & 1):
            mask |= 1 << j
    return mask


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.maps = {o: [(XC_UNEQ, 0)] * N for o in OUTPUTS}
        self.concat = {XC_WEST: 0, XC_EAST: 0}
        self.east = 0
        self.last = {o: (0, 0) for o in OUTPUTS}

    def apply(self):
        for o in OUTPUTS:
            getattr(self.dut, f"cfg_{o}").value = pack_map(self.maps[o])
        self.dut.msp_east.value = self.east

    def expect(self):
        return {o: expected_breaks(self.maps[o], self.east) for o in OUTPUTS}

    async def read(self):
        await ReadOnly()
        got = {o: (int(getattr(self.dut, f"break_4c_{o}").value), int(getattr(self.dut, f"break_16c_{o}").value))
               for o in OUTPUTS}
        await RisingEdge(self.dut.clk)
        return got

    async def frame(self, change_at=1):
        """One frame with its start in cycle 0, inputs changed in cycle change_at; returns the mask of every cycle."""
        seen = []
        for c in range(FRAME):
            if c == change_at:
                self.apply()
            self.dut.fs.value = int(c == 0)
            seen.append(await self.read())
        return seen


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.fs.value = 0
    bench = Bench(dut)
    bench.apply()
    await Timer(35, unit="ns")
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await bench.frame()
    return bench


def check_frame(seen, before, after, what):
    """The old mask holds through the read-side frame start, N cycles after fs, and the new one after it."""
    for c, got in enumerate(seen):
        want = before if c <= N else after
        assert got == want, f"{what}: cycle {c} of the frame shows {got}, expected {want}"


async def run_case(bench, what, log=True):
    """Apply the current maps at the frame start, check that the breaks take them for this frame, and return
    the output slots whose group bytes are masked, which must follow the rule of the interface."""
    old = bench.last
    want = bench.expect()
    seen = await bench.frame()
    check_frame(seen, old, want, what)
    bench.last = want
    mask = {o: masked(bench.maps[o], seen[-1][o], bench.concat, bench.east) for o in OUTPUTS}
    rule = {o: expected_mask(bench.maps[o], bench.concat, bench.east) for o in OUTPUTS}
    assert mask == rule, f"{what}: masked {mask}, the rule gives {rule}"
    if log:
        bench.dut._log.info(f"{what}: tx {mask['tx']:04x} a {mask['a']:04x} b {mask['b']:04x}")
    return mask


def map_slots(table, pairs, src):
    table = list(table)
    for out, slot in pairs:
        table[out] = (src, slot)
    return table


@cocotb.test()
async def group_examples(dut):
    """The interface examples for a 4c in west AUG-4 1 on every output, then 16c, MSP and shared slots."""
    bench = await start(dut)
    if N == 1:
        bench.maps = {o: [(XC_WEST, 0)] for o in OUTPUTS}
        bench.concat = {XC_WEST: 1, XC_EAST: 1}
        want = await run_case(bench, "small build")
        assert want == {o: 0 for o in OUTPUTS}
        return

    aug1 = [1, 5, 9, 13]
    bench.concat = {XC_WEST: bits(aug1[1:]), XC_EAST: 0}
    examples = [
        ("carried", [1, 5, 9, 13], [1, 5, 9, 13], set()),
        ("moved to AUG-4 3", [3, 7, 11, 15], [1, 5, 9, 13], set()),
        ("members swapped", [1, 5, 9, 13], [5, 1, 9, 13], {1, 5, 9, 13}),
        ("three of four", [3, 7, 11], [1, 5, 9], {3, 7, 11}),
        ("off the grid", [4, 8, 12, 0], [1, 5, 9, 13], {4, 8, 12, 0}),
    ]
    for index, output in enumerate(OUTPUTS):
        for name, outs, srcs, blocked in examples:
            for o in OUTPUTS:
                bench.maps[o] = [(XC_EAST, s) for s in range(N)]
            bench.maps[output] = map_slots(bench.maps[output], zip(outs, srcs), XC_WEST)
            want = await run_case(bench, f"{output}: {name}")
            # the table of the interface gives the same answer as the rule
            assert want[output] == bits(blocked), f"{output}: {name} gives {want[output]:04x}"
            assert all(want[o] == 0 for o in OUTPUTS if o != output)

    # a whole group carried and one member copied to a further slot
    bench.concat = {XC_WEST: 0, XC_EAST: bits([6, 10, 14])}
    table = [(XC_WEST, s) for s in range(N)]
    table = map_slots(table, [(s, s) for s in (2, 6, 10, 14)], XC_EAST)
    table = map_slots(table, [(3, 2), (7, 6), (11, 10)], XC_EAST)
    bench.maps = {o: list(table) for o in OUTPUTS}
    want = await run_case(bench, "whole and partial copies")
    assert want["tx"] == bits([3, 7, 11])

    # 16c carried only in place, from one line
    bench.concat = {XC_WEST: bits(range(1, N)), XC_EAST: bits(range(1, N))}
    bench.maps = {"tx": [(XC_WEST, s) for s in range(N)], "a": [(XC_EAST, s) for s in range(N)],
                  "b": [(XC_WEST, (s + 4) % N) for s in range(N)]}
    want = await run_case(bench, "16c in place and rotated")
    assert want == {"tx": 0, "a": 0, "b": bits(range(N))}
    bench.maps["a"] = map_slots(bench.maps["a"], [(7, 7)], XC_WEST)
    want = await run_case(bench, "16c with one slot from the other line")
    assert want["a"] == bits(range(N))

    # the MSP line follows the selection of the frame
    bench.concat = {XC_WEST: bits(aug1[1:]), XC_EAST: 0}
    bench.maps = {o: [(XC_MSP, s) for s in range(N)] for o in OUTPUTS}
    bench.maps["tx"] = map_slots(bench.maps["tx"], [(5, 1), (1, 5)], XC_MSP)
    bench.maps["b"] = map_slots(bench.maps["b"], [(13, 13)], XC_WEST)
    want = await run_case(bench, "MSP on west")
    assert want["tx"] == bits(aug1) and want["a"] == 0 and want["b"] == 0
    bench.east = 1
    want = await run_case(bench, "MSP on east")
    assert want == {"tx": 0, "a": 0, "b": bits([13])}
    bench.concat = {XC_WEST: 0, XC_EAST: bits(aug1[1:])}
    want = await run_case(bench, "MSP on east, group on east")
    assert want == {"tx": bits(aug1), "a": 0, "b": bits(aug1[:3])}


@cocotb.test()
async def group_timing(dut):
    """A map change is taken up to N - 2 cycles after the frame start and otherwise held for a further frame."""
    bench = await start(dut)
    if N == 1:
        return
    bench.concat = {XC_WEST: bits([5, 9, 13]), XC_EAST: 0}
    bench.maps = {o: [(XC_WEST, s) for s in range(N)] for o in OUTPUTS}
    await run_case(bench, "identity", log=False)
    bench.maps["tx"] = map_slots(bench.maps["tx"], [(1, 5), (5, 1)], XC_WEST)
    seen = await bench.frame(change_at=N - 2)
    want = bench.expect()
    check_frame(seen, bench.last, want, f"change {N - 2} cycles after the frame start")
    bench.last = want

    bench.maps["tx"] = [(XC_WEST, s) for s in range(N)]
    seen = await bench.frame(change_at=N - 1)
    check_frame(seen, bench.last, bench.last, f"change {N - 1} cycles after the frame start")
    seen = await bench.frame(change_at=FRAME)
    check_frame(seen, bench.last, bench.expect(), "the frame after")
    bench.last = bench.expect()
    assert bench.last["tx"] == (0, 0)


@cocotb.test()
async def group_random(dut):
    """Random group patterns and maps that keep groups nearly whole, against the rule."""
    bench = await start(dut)
    if N == 1:
        return
    rng = random.Random(7)
    shapes = {"none": 0, "aug": 0, "16c": 0, "mixed": 0}
    blocked = 0
    for trial in range(160):
        concat = {}
        for line in (XC_WEST, XC_EAST):
            kind = rng.choice(["none", "aug", "16c", "mixed"])
            shapes[kind] += 1
            if kind == "aug":
                v = 0
                for a in rng.sample(range(AUG), rng.randint(1, 3)):
                    v |= bits([a + AUG * i for i in range(1, AUG)])
            elif kind == "16c":
                v = bits(range(1, N))
            elif kind == "mixed":
                v = rng.getrandbits(N) & ~1
            else:
                v = 0
            concat[line] = v
        bench.concat = concat
        bench.east = rng.getrandbits(1)
        for o in OUTPUTS:
            src = rng.choice([XC_WEST, XC_EAST, XC_MSP])
            b, a = rng.randrange(AUG), rng.randrange(AUG)
            if rng.random() < 0.5:
                table = [(src, s) for s in range(N)]
            else:
                table = [(src, (s - s % AUG) + (s % AUG + a - b) % AUG) for s in range(N)]
            for _ in range(rng.choice([0, 0, 1, 2, 3])):
                table[rng.randrange(N)] = (rng.choice([XC_UNEQ, XC_WEST, XC_EAST, XC_ADD, XC_MSP, 5]),
                                           rng.randrange(N))
            bench.maps[o] = table
        want = await run_case(bench, f"random {trial}", log=False)
        blocked += sum(bin(v).count("1") for v in want.values())
    dut._log.info(f"random: line patterns {shapes}, {blocked} blocked output slots over 160 frames")
    assert blocked > 0


def run(n):
    rtl = cpd_sim.RTL
    sources = [rtl / "cpd_pkg.sv", rtl / "common/cpd_pipe.sv", rtl / "hopath/cpd_vc4_xc_group.sv",
               HERE / "cpd_vc4_xc_group_tb.sv"]
    cpd_sim.run("cpd_vc4_xc_group_tb", sources, "test_vc4_xc_group", f"vc4_xc_group_n{n}", n=n, test_dir=HERE)


def test_vc4_xc_group_n1():
    run(1)


def test_vc4_xc_group_n16():
    run(16)
