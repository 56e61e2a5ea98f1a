import os
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import regs  # noqa: E402
from model import StmParser, trace_frame  # noqa: E402
from model.sdh import Geometry  # noqa: E402
from model.vc3 import TUG3_COLS, TUG3_VC4_INDEX  # noqa: E402
from model.vc3_tables import (  # noqa: E402
    TBL_GROUP, TBL_TUG3, TBL_VC12_XC, TRIB_DS3, TRIB_E1, TRIB_E3, GroupTables, e1_word, group_address, group_word,
    tug3_word,
)
from top_cases import bring_up, idle_cycles, tx_frame_start  # noqa: E402
from vc3_sim import mask_groups  # noqa: E402

N = int(os.environ.get("CPD_N", "1"))
GEO = Geometry(N)
FC = GEO.frame_bytes
TUG3S = 3 * N

TBL_VC3_STS = 15
TBL_VC3_J1_TX = 16
TBL_VC3_J1_EXP = 17
TBL_VC3_J1_RX = 18
VC3 = 0x01F4
LANE_B = 1 << 15

CTRL_WRITE = 1 << 8
CTRL_GO = 1 << 16
CTRL_BUSY = 1 << 17
CTRL_ERROR = 1 << 18
CTRL_DONE = 1 << 19
COMMIT_FLIP_PENDING = 1 << 1
COMMIT_XC_BUSY = 1 << 8

LO_TIM_EN = 1 << 4
LO_RESET = 0b010 | (8 << 8) | (2 << 16)

STS_AIS = 1 << 0
STS_TIM = 1 << 3
STS_RDI = 1 << 7
TU3_POINTER = 595
H1_NDF = 0x9A
H1_NORMAL = 0x6A
H2_TU3 = 0x53
C2_ASYNC = 0x04

SNCP_CLEAR = 0
SNCP_LOCKOUT = 1
SNCP_ON_B = 1 << 8
SNCP_SF_A = 1 << 12
SNCP_SF_B = 1 << 14


def sts_word0(flags=0, c2=C2_ASYNC, state=0, pointer=TU3_POINTER):
    return flags | (c2 << 8) | (state << 18) | (pointer << 20)


class Tables:
    """Table accesses through the host port, each checked against the model of the shadow bank."""

    def __init__(self, apb, host, model):
        self.apb = apb
        self.host = host
        self.model = model
        self.active = set()
        self.leaving = set()

    def group_modes(self):
        """Groups in E3 or DS3 mode in the shadow bank."""
        return {g for g, word in enumerate(self.model.group) if (word & 3) != TRIB_E1}

    def mask(self):
        """Egress slots left out of the E1 stamp-lead check of the harness.

        A group is masked from the commit that takes it out of E1 mode. One that returns to E1 mode stays
        masked until two frames after that commit, because its old mode stays on the egress bus up to the flip.
        """
        mask_groups(self.apb.tb, self.active | self.leaving)

    def committing(self):
        self.active = self.group_modes()
        self.mask()

    async def unmask_later(self):
        settled = set(self.leaving)
        await ClockCycles(self.apb.tb.tx_clk, 2 * FC)
        self.leaving -= settled - self.active
        self.mask()

    def committed(self):
        cocotb.start_soon(self.unmask_later())

    def reset(self):
        self.model.reset()
        self.active = set()
        self.leaving = set()
        self.mask()

    async def write(self, table, index, value, accept, what):
        before = self.group_modes()
        assert self.model.write(table, index, value) == accept, f"model disagrees with the case: {what}"
        self.leaving |= before - self.group_modes()
        accepted = await self.host.table_write(table, index, value)
        assert accepted == accept, f"{what}: {'accepted' if accepted else 'refused'}"
        await self.apb.read(regs.TBL_RDATA, expect_error=not accept)

    async def refused(self, table, index, what, value=None):
        """A read (value None) or write that must end with err and pslverr on TBL_RDATA."""
        await self.apb.write(regs.TBL_INDEX, index)
        if value is not None:
            await self.apb.write(regs.TBL_WDATA, value)
        await self.apb.write(regs.TBL_CTRL, table | CTRL_GO | (CTRL_WRITE if value is not None else 0))
        await self.apb.read(regs.TBL_RDATA, expect_error=True)
        ctrl = await self.apb.read(regs.TBL_CTRL)
        assert ctrl & CTRL_ERROR and ctrl & CTRL_DONE, f"{what}: TBL_CTRL 0x{ctrl:08x}"

    async def compare(self, what, e1s=(), groups=True):
        for table in (TBL_GROUP, TBL_TUG3) if groups else ():
            for index in range(TUG3S):
                value = await self.host.table_read(table, index)
                expected = self.model.read(table, index)
                assert value == expected, f"{what}: table {table} entry {index} reads 0x{value:08x}, not 0x{expected:08x}"
        for e in e1s:
            for word in range(4):
                value = await self.host.table_read(TBL_VC12_XC, 4 * e + word)
                expected = self.model.read(TBL_VC12_XC, 4 * e + word)
                assert value == expected, f"{what}: E1 {e} word {word} reads 0x{value:08x}, not 0x{expected:08x}"

    async def free_tug3(self, t, sides=(0, 1, 2), keep=None):
        """Disable the address words of E1s 21t to 21t + 20 on the given sides, except keep = (e1, side)."""
        for e in range(21 * t, 21 * t + 21):
            for side in sides:
                if (e, side) != keep:
                    await self.write(TBL_VC12_XC, 4 * e + side, e1_word(e, False), True, f"disable E1 {e} word {side}")

    async def e3_setup(self, g, mode=TRIB_E3, sides=(0, 1, 2)):
        """The setup sequence after reset: free the group's E1s, structure TUG-3 g, then the group entry."""
        await self.free_tug3(g)
        await self.write(TBL_TUG3, g, tug3_word(*(side in sides for side in range(3))), True, f"TUG-3 {g} to TU-3")
        address = [group_address(g // 3, g % 3) if side in sides else 0 for side in range(3)]
        await self.write(TBL_GROUP, g, group_word(mode, *address), True, f"group {g} entry")


class Tug3Parser(StmParser):
    """Transmit line parser that keeps the three TUG-3s of slot 0 of every VC-4."""

    def __init__(self, n):
        super().__init__(n, tu12=False)
        self.tug3 = []

    def _vc4(self, slot, vc4):
        super()._vc4(slot, vc4)
        if slot == 0:
            self.tug3.append((len(self.records), vc4[TUG3_VC4_INDEX].reshape(3, 9, TUG3_COLS)))


def parse_tug3s(h, port="w"):
    """TUG-3s of slot 0 per transmit frame, with the cycle at which each frame starts."""
    stream = h.tx_stream(port)
    at = StmParser.find_alignment(stream, GEO)
    assert at >= 0, f"no framing word on tx_{port}"
    parser = Tug3Parser(N)
    for index in range((stream.size - at) // FC):
        parser.frame(stream[at + index * FC:at + (index + 1) * FC])
    first = h.tx_frames[0]["base"] + at
    return [(first + record * FC, tug3) for record, tug3 in parser.tug3]


async def commit_mid_frame(h, apb, origin, tables, phase=0.5):
    """Commit half a frame away from any transmit frame start, so its flip frame is known."""
    target = origin + ((h.cycle() - origin) // FC + 1) * FC + int(phase * FC)
    await h.cycles(target - h.cycle())
    cycle = h.cycle()
    tables.committing()
    await apb.write(regs.COMMIT, 1)
    for _ in range(100000):
        if not (await apb.read(regs.COMMIT)) & 1:
            tables.committed()
            return cycle
    raise AssertionError("commit still pending")


class Generations:
    """Active add structure, equipping groups and J1 settings per commit, looked up by frame start."""

    def __init__(self, model, trace_len=16, traces=None):
        self.commits = []
        self.states = [self._state(model, trace_len, traces)]

    @staticmethod
    def _state(model, trace_len, traces):
        _, groups, tug3s = model.active
        present = [bool(tug3s[t] & 1) for t in range(TUG3S)]
        equipped = {}
        for g, word in enumerate(groups):
            mode, tug3_of = model._group_fields(word)
            if mode != TRIB_E1 and tug3_of[0] is not None and present[tug3_of[0]]:
                equipped[tug3_of[0]] = (g, mode)
        return {"present": present, "equipped": equipped, "trace_len": trace_len, "traces": dict(traces or {})}

    def commit(self, cycle, model, trace_len=16, traces=None):
        model.commit()
        self.commits.append(cycle)
        self.states.append(self._state(model, trace_len, traces))

    def at(self, start):
        near = [c for c in self.commits if abs(start - c) < FC // 4]
        assert not near, f"commit at {near} too close to the frame starting at {start}"
        return self.states[sum(1 for c in self.commits if c < start)]


def check_tu3_frames(frames, generations, what, slot=0):
    """TU-3 pointer, NDF, C2 and J1 of every parsed frame against the active tables of its frame."""
    before = None
    j1_index = {}
    counts = {"present": 0, "ndf": 0, "j1": 0}
    for start, tug3 in frames:
        state = generations.at(start)
        for t in range(3 * slot, 3 * slot + 3):
            column = tug3[t % 3]
            h1, h2 = int(column[0, 0]), int(column[1, 0])
            where = f"{what}, TUG-3 {t}, frame at cycle {start}"
            if not state["present"][t]:
                assert (h1, h2) not in ((H1_NDF, H2_TU3), (H1_NORMAL, H2_TU3)), f"{where}: TU-3 pointer in a TUG-2 TUG-3"
                j1_index.pop(t, None)
                continue
            counts["present"] += 1
            fresh = before is None or not before["present"][t]
            owner = state["equipped"].get(t)
            if before is not None and owner is not None and before["equipped"].get(t) != owner:
                fresh = True
            if before is None:
                fresh = None
            assert h2 == H2_TU3 and h1 in (H1_NDF, H1_NORMAL), f"{where}: H1 H2 0x{h1:02x} 0x{h2:02x}"
            assert int(column[2, 0]) == 0, f"{where}: H3 0x{int(column[2, 0]):02x}"
            assert not column[3:, 0].any(), f"{where}: fixed stuff {column[3:, 0].tolist()}"
            if fresh is not None:
                assert (h1 == H1_NDF) == fresh, f"{where}: H1 0x{h1:02x}, NDF expected {fresh}"
                counts["ndf"] += fresh
            c2, j1 = int(column[2, 1]), int(column[0, 1])
            if owner is None:
                assert c2 == 0 and j1 == 0, f"{where}: unequipped VC-3 with C2 0x{c2:02x} J1 0x{j1:02x}"
                j1_index.pop(t, None)
                continue
            assert c2 == C2_ASYNC, f"{where}: C2 0x{c2:02x}"
            trace = state["traces"].get(owner[0])
            if trace is None:
                continue
            assert j1 in trace, f"{where}: J1 0x{j1:02x} is not a byte of the trace"
            index = trace.index(j1)
            assert index < state["trace_len"], f"{where}: J1 byte {index} of a {state['trace_len']}-byte trace"
            previous = j1_index.get(t)
            if previous is not None:
                assert index % 16 == (previous[0] + 1) % 16, f"{where}: J1 byte {index} after byte {previous[0]}"
                if previous[1] == state["trace_len"]:
                    assert index == (previous[0] + 1) % state["trace_len"], f"{where}: J1 byte {index} after {previous[0]}"
            j1_index[t] = (index, state["trace_len"])
            counts["j1"] += 1
        before = state
    return counts


# refusals of the group configuration and their accepted counterparts

async def refusal_steps(tables, commit):
    """The refusal cases in order, with commit() called where the shadow bank is committed."""
    model = tables.model
    await tables.compare("after reset", e1s=range(63 * N))
    t0, t1, t2 = 0, 1, 2
    a0, a1, a2 = (group_address(0, k) for k in range(3))

    # structure change to TU-3 under E1 references
    for side in range(3):
        await tables.write(TBL_TUG3, t0, 1 << side, False, f"TU-3 on side {side} under 21 E1 references")
    await tables.free_tug3(t0, keep=(7, 0))
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), False, "TU-3 under one E1 add reference")
    await tables.write(TBL_TUG3, t0, tug3_word(True), False, "add side TU-3 under one E1 add reference")
    await tables.write(TBL_TUG3, t0, tug3_word(False, True, True), True, "drop sides TU-3 without E1 drop references")
    await tables.write(TBL_VC12_XC, 4 * 7, e1_word(7, False), True, "disable the last E1 add reference")
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), True, "add side TU-3 once it is free")

    # E1 address words into a TU-3 TUG-3
    for side in range(3):
        await tables.write(TBL_VC12_XC, 4 * 7 + side, e1_word(7), False, f"E1 word {side} into a TU-3 TUG-3")
        await tables.write(TBL_VC12_XC, 4 * 30 + side, e1_word(5), False, f"E1 30 word {side} into a TU-3 TUG-3")
    await tables.write(TBL_VC12_XC, 4 * 7 + 1, e1_word(7, False), True, "disabled E1 word rewritten")
    await tables.write(TBL_TUG3, t0, tug3_word(), True, "TUG-3 0 back to TUG-2s")
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), True, "TUG-3 0 to TU-3 again, no E1 counted")
    await tables.compare("after the E1 refusals", e1s=(5, 7, 30))

    # structure change to TU-3 under an E1 drop reference, then with that reference moved away
    await tables.free_tug3(t2, keep=(50, 1))
    await tables.write(TBL_TUG3, t2, tug3_word(a=True), False, "copy A TU-3 under one E1 drop reference")
    await tables.write(TBL_TUG3, t2, tug3_word(True, False, True), True, "add and copy B TU-3")
    await tables.write(TBL_VC12_XC, 4 * 50 + 1, e1_word(30), True, "E1 50 drop moved into TUG-3 1")
    await tables.write(TBL_TUG3, t2, tug3_word(True, True, True), True, "copy A TU-3 once the drop moved")

    # group entries with an address into a TUG-2 TUG-3
    await tables.write(TBL_GROUP, 1, group_word(TRIB_E3, add=a1), False, "group add address into a TUG-2 TUG-3")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_E1, a=a1), False, "E1-mode group drop into a TUG-2 TUG-3")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0, a0, a1), False, "copy B drop into a TUG-2 TUG-3")
    await tables.write(TBL_TUG3, t0, tug3_word(), True, "TUG-3 0 to TUG-2s, no group counted")
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), True, "TUG-3 0 to TU-3 again")

    # accepted group entries and structure changes under group references
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0, a0, a0), True, "group 0 E3 in TUG-3 0")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0, a0, a0), True, "group 0 rewritten")
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), True, "TUG-3 0 rewritten")
    for side in range(3):
        await tables.write(TBL_TUG3, t0, tug3_word(True, True, True) & ~(1 << side), False,
                           f"side {side} to TUG-2 under a group reference")
    await tables.write(TBL_TUG3, t0, tug3_word(), False, "all sides to TUG-2 under group references")
    await commit()
    await tables.compare("after the first commit", e1s=(5, 7, 30, 50))

    # two groups with one add TUG-3
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, add=a0), False, "second group on add TUG-3 0")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_E3, add=a0, a=a2), False, "second group on add TUG-3 0, E3")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, 0, a0, a0), True, "group 0 frees its add TUG-3")
    await tables.write(TBL_TUG3, t0, tug3_word(False, True, True), True, "add side to TUG-2, no group counted")
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), True, "add side back to TU-3")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0, a0, a0), True, "group 0 takes its add TUG-3 again")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a2, a2), True, "group 2 DS3 in TUG-3 2")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a2, a2, a2), True, "group 2 adds its copy B drop")

    # E3 and DS3 groups on one drop TUG-3
    await tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a=a0), False, "DS3 group drops the E3 copy A TUG-3")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, b=a0), False, "DS3 group drops the E3 copy B TUG-3")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_E3, a=a0, b=a0), True, "second E3 group drops TUG-3 0")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a=a0, b=a0), False, "that group turns DS3")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a2, a0, a2), False, "DS3 group 2 drops TUG-3 0 on A")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_E3, a2, a0, a2), True, "group 2 turns E3 and drops TUG-3 0")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a2, a2, a2), True, "group 2 back to DS3 in TUG-3 2")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0, a0), True, "group 0 leaves copy B of TUG-3 0")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_E3, a=a0), True, "group 1 leaves copy B of TUG-3 0")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a2, a2, a0), True, "DS3 on copy B beside E3 on copy A")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_E1, a=a0), True, "group 1 to E1 mode")
    await tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a2, a2, a2), True, "group 2 leaves copy B of TUG-3 0")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0), True, "group 0 leaves copy A of TUG-3 0")
    await tables.write(TBL_TUG3, t0, tug3_word(True, False, True), False, "copy A to TUG-2 under the E1-mode group")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_E1), True, "group 1 cleared")
    await tables.write(TBL_TUG3, t0, tug3_word(True), True, "drop sides to TUG-2, no group counted")
    await tables.write(TBL_TUG3, t0, tug3_word(True, True, True), True, "drop sides back to TU-3")
    await commit()
    await tables.compare("after the second commit")

    # a TUG-3 freed and taken in one commit
    await tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a0, b=a0), False, "taking write before the freeing one")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E1), True, "group 0 frees TUG-3 0")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a0, b=a0), True, "group 1 takes TUG-3 0")
    await commit()
    await tables.compare("after the third commit")

    # fields out of range and reserved bits
    bad_slot = group_address(1, 0, False) if N == 1 else group_address(15, 0, False)
    cases = [
        (group_word(TRIB_E1, bad_slot), "add slot out of range, enable clear"),
        (group_word(TRIB_E1, a=bad_slot | 0x80), "copy A slot out of range"),
        (group_word(TRIB_E1, b=group_address(0, 3, False)), "copy B k = 3, enable clear"),
        (group_word(TRIB_E1, add=group_address(0, 3)), "add k = 3"),
        (group_word(3), "mode 3"),
        (group_word(TRIB_E1) | (1 << 2), "reserved bit 2"),
        (group_word(TRIB_E1) | (1 << 7), "reserved bit 7"),
        (group_word(TRIB_E1, a=0x40), "reserved bit 6 of the copy A address"),
        (group_word(TRIB_E1, add=0x40 | a2), "reserved bit 6 of an enabled add address"),
    ]
    for value, what in cases:
        await tables.write(TBL_GROUP, 0, value, False, what)
    for value in (1 << 3, 1 << 31, 0x8 | tug3_word(True, True, True)):
        await tables.write(TBL_TUG3, t1, value, False, f"TUG-3 reserved bits 0x{value:08x}")
    for index in (TUG3S, LANE_B, 0xFFFF):
        for table in (TBL_GROUP, TBL_TUG3):
            await tables.refused(table, index, f"table {table} write to index 0x{index:x}", value=0)
            await tables.refused(table, index, f"table {table} read of index 0x{index:x}")
            assert not model.write(table, index, 0) and model.read(table, index) is None
    await tables.compare("after the field refusals")
    await commit()
    await tables.compare("after the fourth commit", e1s=range(63 * N))


@cocotb.test()
async def group_refusals(dut):
    """Every refusal rule of the group and TUG-3 tables, with no change to either bank or to any count."""
    h, apb, host = await bring_up(dut, loop=True)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    origin = tx_frame_start(h)
    generations = Generations(model)

    # the looped copies show the active drop structure in TBL_VC3_STS
    async def commit():
        generations.commit(await commit_mid_frame(h, apb, origin, tables), model)
        await h.run_frames(3)
        for lane in (0, 1):
            for t in range(TUG3S):
                view = await host.table_read(TBL_VC3_STS, lane * LANE_B + 2 * t)
                tu3 = bool(model.active[2][t] & (2 << lane))
                assert bool(view) == tu3, f"lane {lane} TUG-3 {t} status 0x{view:08x} with TU-3 {tu3} active"

    await refusal_steps(tables, commit)
    await h.run_frames(3)
    h.stop()
    counts = check_tu3_frames(parse_tug3s(h), generations, "tx_w")
    dut._log.info(f"TU-3 frames checked: {counts}")
    assert counts["present"] and counts["ndf"], f"no TU-3 seen on tx_w: {counts}"


# shadow reads, commit at a frame boundary, writes held by a busy commit

@cocotb.test()
async def group_commit(dut):
    """Reads return the shadow bank, the active tables and VC3 change at the flip, writes wait for a busy commit."""
    h, apb, host = await bring_up(dut)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    origin = tx_frame_start(h)
    trace = bytes(0x80 | i for i in range(64))
    traces = {1: trace}
    generations = Generations(model)

    assert await apb.read(VC3) == 0 and await apb.read(regs.CFG_ACTIVE + VC3) == 0, "VC3 register not reset"
    await tables.e3_setup(1)
    for byte in range(64):
        assert await host.table_write(TBL_VC3_J1_TX, 64 + byte, trace[byte]), f"J1 TX byte {byte} refused"
    for byte in range(64):
        value = await host.table_read(TBL_VC3_J1_TX, 64 + byte)
        assert value == trace[byte], f"J1 TX shadow byte {byte} reads 0x{value:x}"
    await tables.compare("written, not committed", e1s=range(21, 42))
    await h.run_frames(2)
    generations.commit(await commit_mid_frame(h, apb, origin, tables), model, traces=traces)
    await tables.compare("committed", e1s=range(21, 42))
    await h.run_frames(18)

    await apb.write(VC3, 0xFFFFFFFF)
    assert await apb.read(VC3) == 1, "VC3 shadow does not read bit 0 alone"
    assert await apb.read(regs.CFG_ACTIVE + VC3) == 0, "VC3 active before the commit"
    await tables.free_tug3(0, sides=(0,))
    await h.run_frames(2)
    generations.commit(await commit_mid_frame(h, apb, origin, tables), model, trace_len=64, traces=traces)
    assert await apb.read(regs.CFG_ACTIVE + VC3) == 1, "VC3 active after the commit"
    await h.run_frames(20)

    # a write issued while the commit is busy lands after the flip, in the shadow bank only
    target = origin + ((h.cycle() - origin) // FC + 1) * FC + FC // 2
    await h.cycles(target - h.cycle())
    commit_cycle = h.cycle()
    tables.committing()
    await apb.write(regs.COMMIT, 1)
    generations.commit(commit_cycle, model, trace_len=64, traces=traces)
    assert model.write(TBL_TUG3, 0, tug3_word(True))
    await apb.write(regs.TBL_INDEX, 0)
    await apb.write(regs.TBL_WDATA, tug3_word(True))
    await apb.write(regs.TBL_CTRL, TBL_TUG3 | CTRL_WRITE | CTRL_GO)
    while True:
        ctrl = await apb.read(regs.TBL_CTRL)
        if not ctrl & CTRL_BUSY:
            break
    done_cycle = h.cycle()
    status = await apb.read(regs.COMMIT)
    dut._log.info(f"write during the commit done {done_cycle - commit_cycle} cycles after it, COMMIT 0x{status:x}")
    assert ctrl & CTRL_DONE and not ctrl & CTRL_ERROR, f"held write ended with TBL_CTRL 0x{ctrl:08x}"
    assert done_cycle - commit_cycle > FC // 4, f"held write done {done_cycle - commit_cycle} cycles after the commit"
    assert not status & COMMIT_FLIP_PENDING, f"COMMIT 0x{status:x} after the held write"
    while (await apb.read(regs.COMMIT)) & 1:
        pass
    tables.committed()
    await tables.compare("held write in the shadow bank")
    await h.run_frames(3)
    generations.commit(await commit_mid_frame(h, apb, origin, tables), model, trace_len=64, traces=traces)
    await h.run_frames(4)
    h.stop()
    counts = check_tu3_frames(parse_tug3s(h), generations, "tx_w")
    dut._log.info(f"TU-3 frames checked: {counts}")
    assert counts["ndf"] == 2 and counts["j1"] > 30, f"TU-3 frames on tx_w: {counts}"
    for index, state in enumerate(generations.states):
        dut._log.info(f"generation {index}: present {state['present']} equipped {state['equipped']}")


# VC-3 status and trace tables, in a loop of the block's own TU-3s

async def loop_groups(h, apb, host, tables, origin, lo=LO_RESET):
    """Group 0 E3 in TUG-3 0 dropped from copy A, group 1 DS3 in TUG-3 1 dropped from copy B."""
    a0, a1 = group_address(0, 0), group_address(0, 1)
    await tables.free_tug3(0)
    await tables.free_tug3(1)
    await tables.write(TBL_TUG3, 0, tug3_word(True, True), True, "TUG-3 0 add and copy A TU-3")
    await tables.write(TBL_TUG3, 1, tug3_word(True, False, True), True, "TUG-3 1 add and copy B TU-3")
    await tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a0, a0), True, "group 0 E3")
    await tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a1, b=a1), True, "group 1 DS3")
    if lo != LO_RESET:
        await apb.write(regs.LO, lo)
    return await commit_mid_frame(h, apb, origin, tables)


@cocotb.test()
async def vc3_status(dut):
    """TBL_VC3_STS, the VC-3 trace tables and the TU-12 status of TU-3 TUG-3s, with both lines looped."""
    h, apb, host = await bring_up(dut, loop=True)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    origin = tx_frame_start(h)

    for lane in (0, LANE_B):
        for index in range(2 * TUG3S):
            value = await host.table_read(TBL_VC3_STS, lane | index)
            assert value == 0, f"VC-3 status 0x{lane | index:x} of a TUG-2 TUG-3 reads 0x{value:x}"
    for index in (2 * TUG3S, 2 * TUG3S + 1, LANE_B | 2 * TUG3S, 0x7FFF):
        await tables.refused(TBL_VC3_STS, index, f"VC-3 status read of index 0x{index:x}")
    await tables.refused(TBL_VC3_STS, 0, "VC-3 status write", value=0)

    traces = {0: trace_frame("CPD E3 GROUP 0"), 1: trace_frame("CPD DS3 GROUP 1")}
    expected = {(0, 0): traces[0], (1, 1): trace_frame("CPD NOT GROUP 1")}
    for g, trace in traces.items():
        for byte, value in enumerate(trace):
            assert await host.table_write(TBL_VC3_J1_TX, 64 * g + byte, value), f"J1 TX {g} byte {byte} refused"
    for (lane, t), trace in expected.items():
        for byte, value in enumerate(trace):
            index = lane * LANE_B + 64 * t + byte
            assert await host.table_write(TBL_VC3_J1_EXP, index, value), f"J1 EXP 0x{index:x} refused"
    for g, trace in traces.items():
        back = bytes([await host.table_read(TBL_VC3_J1_TX, 64 * g + byte) for byte in range(16)])
        assert back == trace, f"J1 TX group {g} reads {back}"
    for (lane, t), trace in expected.items():
        back = bytes([await host.table_read(TBL_VC3_J1_EXP, lane * LANE_B + 64 * t + byte) for byte in range(16)])
        assert back == trace, f"J1 EXP lane {lane} TUG-3 {t} reads {back}"
    for index in (64 * TUG3S, 0xFFFF & ~LANE_B):
        await tables.refused(TBL_VC3_J1_TX, index, f"J1 TX write of index 0x{index:x}", value=0x55)
        await tables.refused(TBL_VC3_J1_TX, index, f"J1 TX read of index 0x{index:x}")
    for index in (64 * TUG3S, LANE_B | 64 * TUG3S, 0xFFFF):
        await tables.refused(TBL_VC3_J1_EXP, index, f"J1 EXP write of index 0x{index:x}", value=0x55)
        await tables.refused(TBL_VC3_J1_EXP, index, f"J1 EXP read of index 0x{index:x}")
        await tables.refused(TBL_VC3_J1_RX, index, f"J1 RX read of index 0x{index:x}")
    await tables.refused(TBL_VC3_J1_RX, 0, "J1 RX write", value=0)

    await loop_groups(h, apb, host, tables, origin, lo=LO_RESET | LO_TIM_EN)
    await h.run_frames(90)

    views = {(0, 0): sts_word0(), (LANE_B, 1): sts_word0(STS_TIM | STS_RDI)}
    for lane in (0, LANE_B):
        for t in range(TUG3S):
            words = [await host.table_read(TBL_VC3_STS, lane | 2 * t + word) for word in (0, 1)]
            view = views.get((lane, t))
            where = f"VC-3 status lane {lane >> 15} TUG-3 {t}"
            if view is None:
                assert words == [0, 0], f"{where} of a TUG-2 TUG-3 reads {[hex(w) for w in words]}"
            else:
                assert words[0] == view, f"{where} word 0 reads 0x{words[0]:08x}, not 0x{view:08x}"
                assert words[1] == 0, f"{where} counts 0x{words[1]:08x} on a clean loop"
    for table, first in ((regs.TBL_LO_STS_A, 0), (regs.TBL_LO_STS_B, 21)):
        for pos in range(first, first + 21):
            for word in (0, 1):
                value = await host.table_read(table, 2 * pos + word)
                assert value == 0, f"table {table} TU-12 position {pos} word {word} in a TU-3 reads 0x{value:x}"

    for index, trace in ((0, traces[0]), (LANE_B | 64, traces[1])):
        back = [await host.table_read(TBL_VC3_J1_RX, index + byte) for byte in range(20)]
        wanted = [0x100 | b for b in trace] + [0] * 4
        assert back == wanted, f"J1 RX 0x{index:x} reads {[hex(b) for b in back]}"
    for index in (64, LANE_B):
        back = [await host.table_read(TBL_VC3_J1_RX, index + byte) for byte in range(16)]
        assert not any(back), f"J1 RX 0x{index:x} of a TUG-2 TUG-3 reads {back}"
    h.stop()


# transmit and receive resets

async def first_cycle_access(h, apb, table, index, value=None):
    """Release the transmit reset and start a table access in the first cycle after it."""
    dut = h.dut
    await RisingEdge(dut.tx_clk)
    dut.tx_rst_n.value = 1
    await RisingEdge(dut.tx_clk)
    released = h.cycle()
    await apb.write(regs.TBL_INDEX, index)
    if value is not None:
        await apb.write(regs.TBL_WDATA, value)
    await apb.write(regs.TBL_CTRL, table | CTRL_GO | (CTRL_WRITE if value is not None else 0))
    rdata, slverr, _ = await apb.access(regs.TBL_RDATA)
    return h.cycle() - released, rdata, slverr


@cocotb.test()
async def group_tx_reset(dut):
    """A transmit reset alone clears the group configuration, and a first-cycle access waits for the clear."""
    h, apb, host = await bring_up(dut)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    origin = tx_frame_start(h)
    await tables.e3_setup(0)
    await tables.e3_setup(2, mode=TRIB_DS3, sides=(0, 2))
    assert await host.table_write(TBL_VC3_J1_TX, 5, 0x33), "J1 TX write refused"
    await apb.write(VC3, 1)
    await commit_mid_frame(h, apb, origin, tables)
    await h.run_frames(3)
    h.stop()

    for attempt, value in enumerate((None, group_word(TRIB_DS3))):
        dut.tx_rst_n.value = 0
        mask_groups(dut, ())
        await idle_cycles(h, FC)
        assert int(dut.trib_time_e3.value) == 0 and int(dut.trib_time_ds3.value) == 0, "group time bases in reset"
        waited, rdata, slverr = await first_cycle_access(h, apb, TBL_GROUP, 0, value)
        dut._log.info(f"table access {attempt} after the transmit reset: {waited} cycles, 0x{rdata:x}, pslverr {slverr}")
        assert not slverr, f"first access {attempt} after the transmit reset refused"
        assert waited >= 63 * N, f"first access {attempt} done {waited} cycles after the reset, before the clear"
        if value is None:
            assert rdata == 0, f"group 0 reads 0x{rdata:x} after the transmit reset"
        tables.reset()
    model.write(TBL_GROUP, 0, group_word(TRIB_DS3))
    await tables.compare("after the transmit reset", e1s=range(63 * N))
    assert await host.table_read(TBL_VC3_J1_TX, 5) == 0, "J1 TX kept across the transmit reset"
    assert await apb.read(VC3) == 0 and await apb.read(regs.CFG_ACTIVE + VC3) == 0, "VC3 kept across the reset"

    h.tx_frames = []
    h.start_capture(keep_egress=False)
    await h.run_frames(4)
    h.stop()
    generations = Generations(model)
    counts = check_tu3_frames(parse_tug3s(h), generations, "tx_w after the transmit reset")
    assert counts["present"] == 0


@cocotb.test()
async def group_time_reset(dut):
    """Both group time bases are zero through a transmit reset and count from zero after it."""
    h, apb, host = await bring_up(dut)
    await h.cycles(3 * FC // 2)
    samples = []
    await RisingEdge(dut.tx_clk)
    dut.tx_rst_n.value = 0
    for _ in range(64):
        await RisingEdge(dut.tx_clk)
        await ReadOnly()
        assert int(dut.trib_time_e3.value) == 0 and int(dut.trib_time_ds3.value) == 0, "group time bases in reset"
    await RisingEdge(dut.tx_clk)
    dut.tx_rst_n.value = 1
    for _ in range(3 * FC // 2):
        await RisingEdge(dut.tx_clk)
        await ReadOnly()
        samples.append((int(dut.trib_time_e3.value), int(dut.trib_time_ds3.value)))
    await RisingEdge(dut.tx_clk)
    zeros = next((i for i, s in enumerate(samples) if s != (0, 0)), None)
    assert zeros, f"group time bases {samples[0]} first, then {samples[-1]} after the reset"
    for n, (e3, ds3) in enumerate(samples[zeros - 1:]):
        assert e3 == (11456 * n // (405 * N)) % 65536, f"trib_time_e3 {e3} in cycle {n} after the reset"
        assert ds3 == (14912 * n // (405 * N)) % 65536, f"trib_time_ds3 {ds3} in cycle {n} after the reset"
    dut._log.info(f"group time bases: {len(samples) - zeros + 1} cycles from zero, {zeros - 1} zero cycles first")


@cocotb.test()
async def group_rx_reset(dut):
    """A receive reset alone leaves the group configuration and the add TU-3s as they were."""
    h, apb, host = await bring_up(dut, loop=True)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    origin = tx_frame_start(h)
    generations = Generations(model)
    generations.commit(await loop_groups(h, apb, host, tables, origin), model)
    await h.run_frames(24)
    before = await host.table_read(TBL_VC3_STS, 0)
    assert before == sts_word0(), f"lane A TUG-3 0 status 0x{before:08x} before the reset"

    dut.rx_w_rst_n.value = 0
    await h.run_frames(3)
    during = await host.table_read(TBL_VC3_STS, 0)
    assert during & STS_AIS and (during >> 18) & 3 == 1, f"lane A TUG-3 0 status 0x{during:08x} in the reset"
    await tables.compare("west receive domain in reset")
    await RisingEdge(dut.rx_w_clk)
    dut.rx_w_rst_n.value = 1
    await h.run_frames(30)
    after = await host.table_read(TBL_VC3_STS, 0)
    assert after == sts_word0(), f"lane A TUG-3 0 status 0x{after:08x} after the reset"
    await tables.compare("after the west receive reset", e1s=range(42))
    h.stop()
    counts = check_tu3_frames(parse_tug3s(h), generations, "tx_w across the receive reset")
    assert counts["present"] > 40, f"TU-3 frames on tx_w: {counts}"


# entry 21g of TBL_SNCP_CMD while the group is in E3 or DS3 mode

async def sncp_view(h, host, g, what, command, on_b, sf_b):
    """Entry 21g a few rotations after the last change, with copy A always in SF."""
    await h.cycles(3 * 63 * N)
    view = await host.table_read(regs.TBL_SNCP_CMD, 21 * g)
    expected = command | (SNCP_ON_B if on_b else 0) | SNCP_SF_A | (SNCP_SF_B if sf_b else 0)
    mask = 0x7 | SNCP_ON_B | SNCP_SF_A | SNCP_SF_B
    assert view & mask == expected, f"{what}: TBL_SNCP_CMD {21 * g} reads 0x{view:04x}, expected 0x{expected:04x}"


@cocotb.test()
async def group_sncp_command(dut):
    """Entry 21g of TBL_SNCP_CMD is the group's selector in E3 and DS3 mode, and its command survives mode changes."""
    h, apb, host = await bring_up(dut, loop=True)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    h.start_capture(keep_egress=False)
    await h.run_frames(2)
    origin = tx_frame_start(h)
    g = 1
    a1 = group_address(0, 1)
    await loop_groups(h, apb, host, tables, origin)
    await h.run_frames(24)
    h.stop()

    # group 1 has copy A disabled and copy B healthy, while E1 21 has both drops disabled
    await sncp_view(h, host, g, "DS3 group, no command", SNCP_CLEAR, True, False)
    assert await host.table_write(regs.TBL_SNCP_CMD, 21 * g, SNCP_LOCKOUT), "lockout refused"
    await sncp_view(h, host, g, "DS3 group, lockout", SNCP_LOCKOUT, False, False)
    await tables.write(TBL_GROUP, g, group_word(TRIB_E3, a1, b=a1), True, "group 1 to E3")
    await commit_mid_frame(h, apb, origin, tables)
    await sncp_view(h, host, g, "E3 group, lockout kept", SNCP_LOCKOUT, False, False)
    assert await host.table_write(regs.TBL_SNCP_CMD, 21 * g, SNCP_CLEAR), "clear refused"
    await sncp_view(h, host, g, "E3 group, cleared", SNCP_CLEAR, True, False)
    assert await host.table_write(regs.TBL_SNCP_CMD, 21 * g, SNCP_LOCKOUT), "second lockout refused"
    await sncp_view(h, host, g, "E3 group, second lockout", SNCP_LOCKOUT, False, False)
    await tables.write(TBL_GROUP, g, group_word(TRIB_E1, a1, b=a1), True, "group 1 to E1 mode")
    await commit_mid_frame(h, apb, origin, tables)
    await sncp_view(h, host, g, "E1 21 after the group left E3 mode", SNCP_LOCKOUT, False, True)
    assert await host.table_write(regs.TBL_SNCP_CMD, 21 * g, SNCP_CLEAR), "clear of E1 21 refused"
    await tables.write(TBL_GROUP, g, group_word(TRIB_DS3, a1, b=a1), True, "group 1 back to DS3")
    await commit_mid_frame(h, apb, origin, tables)
    await sncp_view(h, host, g, "DS3 group after E1 mode", SNCP_CLEAR, True, False)


# E1 tables as in release 1.0

@cocotb.test()
async def e1_tables_unchanged(dut):
    """The E1 connection table keeps its identity reset, readback and refusals beside the new rules."""
    h, apb, host = await bring_up(dut)
    model = GroupTables(N)
    tables = Tables(apb, host, model)
    await tables.compare("after reset", e1s=range(63 * N), groups=False)
    await tables.write(TBL_VC12_XC, 4 * 3, e1_word(3), True, "identity add word rewritten")
    await tables.write(TBL_VC12_XC, 4 * 3, e1_word(4), False, "duplicate add position")
    await tables.write(TBL_VC12_XC, 4 * 3 + 1, e1_word(4), True, "duplicate drop position")
    await tables.write(TBL_VC12_XC, 4 * 3 + 3, 0, False, "write to word 3")
    await tables.write(TBL_VC12_XC, 4 * 3 + 2, e1_word(3) | (1 << 7), False, "reserved bit 7")
    await tables.write(TBL_VC12_XC, 4 * 3 + 2, e1_word(3, False) & ~3, False, "M = 0, enable clear")
    await tables.write(TBL_VC12_XC, 4 * 3 + 2, e1_word(3) | (1 << 8 if N == 1 else 0xF00), False, "slot out of range")
    await tables.write(TBL_VC12_XC, 4 * 63 * N, e1_word(0), False, "E1 beyond the build")
    await tables.write(TBL_VC12_XC, 4 * 3, e1_word(3, False), True, "E1 3 add disabled")
    await tables.write(TBL_VC12_XC, 4 * 9, e1_word(3), True, "E1 9 moved to position 3")
    await tables.write(TBL_VC12_XC, 4 * 3, e1_word(9), True, "E1 3 moved to position 9")
    await tables.compare("after the swap", e1s=(3, 9), groups=False)
    await host.commit()
    await tables.compare("after the commit", e1s=range(63 * N), groups=False)
