import sys
from pathlib import Path

import numpy as np
import cocotb

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from model import E1Source  # noqa: E402
from model.e1 import TTB_WRAP, UI, match_stream  # noqa: E402
from model.stm import StmParser  # noqa: E402
from model.vc3 import C3_COLS, MAPPINGS, VC3_BYTES, VC3_COLS, Vc3StmParser  # noqa: E402
from model.vc3_loop import C3DropChain  # noqa: E402
from top_cases import bring_up, check_bits  # noqa: E402
from top_cases_vc3 import (  # noqa: E402
    E1S, FC, GEO, GROUPS, N, TRACES, configure, e1_group_sources, group_sources, group_times,
)
from vc3_sim import (  # noqa: E402
    RecordingReceiver, Vc3Counters, check_add_tu3, check_frame_for_frame, check_in_order, cumulative,
    expect_trace, g1_rei, group_sink, play_mixed_ingress, vc3_status, check_vc3_status,
)

# Minority flips go into every second frame from the first one, on every opportunity of an E3 and on three of
# the nine DS3 rows in turn. Each group then gets one majority flip, on the C bits of S2 of the second E3
# subframe and of the S of DS3 row 2. Whether that S carried data is read from the line by the model.
MINORITY_FRAMES = 9
# the majority flips fall after the group loop's 180-frame acquisition at the reset settings, as the
# model's do, so both loops answer them with the tracking gains
MAJORITY_AT = {0: 188, 1: 194}
MODEL_FIRST_VC3 = 198
MAJORITY_OPPORTUNITY = {0: 3, 1: 2}
AFTER_FRAMES = 72
REFERENCE_FRAMES = 16
MOVE_LIMIT = 0.25
MEAN_LIMIT = 3 / 32


def control_bits(mapping, opportunity):
    return np.nonzero(mapping.control & (mapping.group == opportunity))[0]


def cbit_plan(first_frame, seed, majority=True):
    """C-3 bits to flip, {group: {inserter frame: [bit index in the C-3]}}."""
    rng = np.random.default_rng(seed)
    plan = {g: {} for g in GROUPS}
    for g, name in GROUPS.items():
        mapping = MAPPINGS[name]
        for number in range(MINORITY_FRAMES):
            opportunities = range(mapping.opportunities) if name == "E3" else range(number % 3, 9, 3)
            flips = []
            for j in opportunities:
                count = 1 + (j + number + g) % 2
                flips += [int(b) for b in rng.choice(control_bits(mapping, j), count, replace=False)]
            plan[g][first_frame + 2 * number] = sorted(flips)
        chosen = rng.choice(control_bits(mapping, MAJORITY_OPPORTUNITY[g]), 3, replace=False)
        if majority:
            plan[g][first_frame + MAJORITY_AT[g]] = sorted(int(b) for b in chosen)
    return plan


def place(bit):
    """Row, column and mask of a C-3 bit."""
    row, rest = divmod(bit, 8 * C3_COLS)
    col, offset = divmod(rest, 8)
    return row, col, 0x80 >> offset


def inserter_table(plan):
    """West-only inserter entries. The add VC-4 sits at AU-4 pointer 522 and each TU-3 at 595, so C-3 row r,
    column c of TUG-3 k is frame row r, column 18 + 3c + k."""
    errors = {}
    for g, frames in plan.items():
        for frame, flips in frames.items():
            for bit in flips:
                row, col, mask = place(bit)
                key = (frame, GEO.at(row, GEO.soh_cols + 9 + 3 * col + g))
                errors[key] = (errors.get(key, (0, 0))[0] | mask, 0)
    return errors


class Bits:
    """Stands in for a source in match_stream, past its end with values that match no bit."""

    def __init__(self, bits):
        self.data = np.asarray(bits, np.uint8)

    def bits(self, start, count):
        out = np.full(count, 2, np.uint8)
        part = self.data[start:start + count]
        out[:part.size] = part
        return out


def turned_opportunities(clean, corrupt):
    """(C-3 number, opportunity, carried data before) of each decision that the flips turn over."""
    return [(v, int(j), bool(a[j])) for v, (a, b) in enumerate(zip(clean.parser.decisions, corrupt.parser.decisions))
            for j in np.nonzero(a != b)[0]]


def event_bit(receiver, number, opportunity):
    """Index in the demapped stream of the S bit of opportunity in C-3 number, as the clean stream has it."""
    mapping = receiver.parser.mapping
    before = sum(part.size for part in receiver.parser.parts[:number])
    s_bit = np.nonzero(mapping.opportunity & (mapping.group == opportunity))[0][0]
    return before + int(mapping.carriers(receiver.parser.decisions[number])[:s_bit].sum())


def predicted_stream(clean_bits, at, lost, extra=0):
    """The clean stream with bit at removed, or with extra inserted before it."""
    if lost:
        return np.concatenate([clean_bits[:at], clean_bits[at + 1:]])
    return np.concatenate([clean_bits[:at], [extra], clean_bits[at:]]).astype(np.uint8)


def source_index(index, at, lost):
    """Source bit carried by each bit of the predicted stream, the inserted bit taking its successor's."""
    index = np.asarray(index)
    if at is None:
        return index
    if lost:
        return np.where(index < at, index, index + 1)
    return np.where(index <= at, index, index - 1)


def egress_phase(records, predicted, at, lost, rate, search):
    """Cycles and output phase in UI of the egress bytes matched to the predicted stream, against the source
    bit that the first bit of each carries, with the cycle of the byte that holds bit at (None for no event)."""
    cycles = np.array([r[0] for r in records], np.int64)
    data = np.array([r[1] for r in records], np.uint8)
    stamps = np.array([r[2] for r in records], np.int64)
    result = match_stream(np.unpackbits(data), Bits(predicted), search)
    assert result is not None and result[1] >= 0 and result[3] is None, f"egress against the prediction: {result}"
    first = result[0] // 8
    cycles, stamps = cycles[first:], stamps[first:]
    starts = result[1] + 8 * np.arange(cycles.size)
    event = None
    if at is not None:
        hit = np.nonzero((starts <= at) & (at < starts + 8))[0]
        assert hit.size == 1, f"event bit {at} not among the matched egress bits from {result[1]}"
        event = int(cycles[hit[0]])
    unwrapped = np.unwrap(stamps.astype(float), period=TTB_WRAP)
    phase = (unwrapped - source_index(starts, at, lost) * float(UI) / float(rate)) / float(UI)
    return cycles, phase, event, result


def parse_line(stream, at, receivers):
    parser = Vc3StmParser(N, receivers)
    for index in range((stream.size - at) // FC):
        parser.frame(stream[at + index * FC:at + (index + 1) * FC])
    return parser


class FlippedChain(C3DropChain):
    """Model drop chain with bits of one VC-3 flipped on the line, {VC-3 number: [(byte index, mask)]}."""

    def __init__(self, *args, flips=None, **options):
        super().__init__(*args, **options)
        self.flips = flips or {}

    def _destuff(self):
        cycles, tags, data = (np.concatenate(x) for x in (self.cycles, self.tags, self.data))
        starts = np.nonzero(tags % 10000 - 1000 == 0)[0]
        for number, flips in self.flips.items():
            for index, mask in flips:
                data[starts[number] + index] ^= mask
        self.cycles, self.tags, self.data = [cycles], [tags], [data]
        super()._destuff()

    def vc3_decisions(self, number):
        tags, data = np.concatenate(self.tags), np.concatenate(self.data)
        first = np.nonzero(tags % 10000 - 1000 == 0)[0][number]
        c3 = data[first:first + VC3_BYTES].reshape(-1, VC3_COLS)[:, 1:].reshape(-1)
        return self.mapping.demap(c3.astype(np.uint8))[1]


def model_move(name, group, opportunity, data, flips, frames):
    """Phase move in UI of the model loop's egress after the flips turn one decision over, against cycles from
    the egress of the byte that holds the event bit.

    The model line carries its own stream, so the flips go into the first VC-3 from number 198 with an
    opportunity that is data exactly where the block's was, on the same ranks of that opportunity's C bits.
    """
    mapping = MAPPINGS[name]
    probe = FlippedChain(name, E1Source(7, 0.0), k=group, group=group)
    probe.send(frames)
    ranks = [int(np.nonzero(control_bits(mapping, opportunity) == bit)[0][0]) for bit in flips]
    choices = [(v, j) for v in range(MODEL_FIRST_VC3, frames - AFTER_FRAMES)
               for j in sorted(range(mapping.opportunities), key=lambda j: j != opportunity)
               if probe.vc3_decisions(v)[j] == data]
    assert choices, f"model {name}: no opportunity {'data' if data else 'stuff'} from VC-3 {MODEL_FIRST_VC3}"
    number, opportunity = choices[0]
    chosen = control_bits(mapping, opportunity)[ranks]
    masks = [(row * VC3_COLS + 1 + col, mask) for row, col, mask in map(place, chosen)]
    source = E1Source(7, 0.0)
    runs = {}
    for key, chain_flips in (("clean", {}), ("flipped", {number: masks})):
        chain = FlippedChain(name, E1Source(7, 0.0), k=group, group=group, flips=chain_flips)
        chain.run(frames)
        runs[key] = chain
    assert runs["flipped"].vc3_decisions(number)[opportunity] != data, f"model {name}: decision not turned"

    decisions = [runs["clean"].vc3_decisions(v) for v in range(number + 1)]
    s_bit = np.nonzero(mapping.opportunity & (mapping.group == opportunity))[0][0]
    at = sum(int(mapping.carriers(d).sum()) for d in decisions[:-1])
    at += int(mapping.carriers(decisions[-1])[:s_bit].sum())
    flipped_bits = runs["flipped"].bits
    expected = predicted_stream(runs["clean"].bits, at, data, int(flipped_bits[at]))
    size = min(flipped_bits.size, expected.size)
    assert np.array_equal(flipped_bits[:size], expected[:size]), f"model {name}: flipped chain stream"

    search = (frames + 40) * mapping.capacity[1]
    c_cycles, c_phase, _, _ = egress_phase(runs["clean"].records, runs["clean"].bits, None, data, source.rate,
                                           search)
    f_cycles, f_phase, event, _ = egress_phase(runs["flipped"].records, expected, at, data, source.rate, search)
    after = f_cycles >= event
    move = f_phase[after] - np.interp(f_cycles[after], c_cycles, c_phase)
    return f_cycles[after] - event, move


@cocotb.test()
async def cbit_errors(dut):
    """C bits flipped on the loop between the add and drop paths: a minority outvoted, a majority predicted.

    The case runs twice with the same sources, first without the majority flips, and the second run holds
    the egress phase against the first.
    """
    reference = int(cocotb.plusargs.get("cbit_reference", 0)) == 1
    saved = cocotb.plusargs["cbit_file"]
    h, apb, host = await bring_up(dut, loop=True, loop_delay=301, loop_shift=3,
                                  rx_w_phase_fs=7777000 // N, rx_e_phase_fs=20000000 // N)
    times = await group_times(h)
    for g in GROUPS:
        await expect_trace(host, g, TRACES[g])
    h.start_capture()
    start = await configure(h, host, add=True, drop=True)
    sources = group_sources(53, 0.0)
    e1s = e1_group_sources(53, 0.0)
    play_mixed_ingress(h, e1s, {g: (GROUPS[g], sources[g]) for g in GROUPS}, times, seed=11)

    # the inserter's frame count against the harness cycle, to find its frames in the captured stream
    state = h.line_error_counts()
    assert state["locked"], f"line error inserter not locked to tx_w: {state}"
    anchor = (int(dut.cycle.value), int(dut.tx_frame.value), int(dut.tx_pos.value))
    plan = cbit_plan(state["frame"] + 20, 61, majority=not reference)
    errors = inserter_table(plan)
    h.load_line_errors(errors)
    # the reference run without the majority flips lasts as long, so it covers every frame after them
    last_event = max(max(max(numbers) for numbers in plan.values()), state["frame"] + 20 + max(MAJORITY_AT.values()))
    frames = last_event - state["frame"] + AFTER_FRAMES + 8
    counters = Vc3Counters(host, [(lane, t) for lane in (0, 1) for t in GROUPS])
    await counters.poll(h, frames)
    status = []
    for g, name in GROUPS.items():
        for lane in (0, 1):
            status.append(await vc3_status(host, lane, g, 595, f"{name} lane {'AB'[lane]}"))
    state = h.line_error_counts()
    h.stop()
    assert state["applied"] == len(errors) and not state["missed"], f"inserter {state}, {len(errors)} entries"
    assert not state["stray"] and not state["missing"], f"framing word out of place on tx_w: {state}"
    for word, expected, name in status:
        check_vc3_status(word, expected, name)

    # the transmit line as sent, and as copy A received it with the same bytes flipped
    stream = h.tx_stream("w")
    aligned = StmParser.find_alignment(stream, GEO)
    assert aligned >= 0, "no A1/A2 word on tx_w"
    cycle, frame, pos = anchor

    def parsed_frame(number):
        index = cycle - pos + (number - frame) * FC - int(h.tx_frames[0]["base"])
        parsed = int(round((index - aligned) / FC))
        assert abs(index - aligned - parsed * FC) <= 16, f"inserter frame {number} not on a captured frame start"
        return parsed

    runs = {} if reference else dict(np.load(saved))
    flipped = stream.copy()
    for (number, index), (mask, _) in errors.items():
        flipped[aligned + parsed_frame(number) * FC + index] ^= mask
    clean = {(0, g): RecordingReceiver(MAPPINGS[GROUPS[g]], expected_j1=TRACES[g]) for g in GROUPS}
    corrupt = {(0, g): RecordingReceiver(MAPPINGS[GROUPS[g]], expected_j1=TRACES[g]) for g in GROUPS}
    parse_line(stream, aligned, clean)
    parse_line(flipped, aligned, corrupt)

    for e in E1S:
        _, data, _ = h.egress_bytes(e)
        check_bits(np.unpackbits(data.astype(np.uint8)), e1s[e], f"looped E1 {e}", (frames - 60) * 256)

    for g, name in GROUPS.items():
        mapping = MAPPINGS[name]
        model, seen = clean[(0, g)], corrupt[(0, g)]
        where = f"{name} group {g}"
        first = check_add_tu3(model, f"{where} on tx_w", TRACES[g])
        begin, origin, _, _ = check_in_order(model.parser.bits(), sources[g], f"{where} on tx_w",
                                             (frames - 12) * mapping.fixed_bits,
                                             search=(frames + 8) * mapping.capacity[1])
        begin += int(np.flatnonzero(model.parser.bits() == 0)[0])

        # the flipped bits are exactly the planned C bits, in the planned frames and nowhere else
        wanted = {parsed_frame(number): flips for number, flips in plan[g].items()}
        differ = {index: np.nonzero(np.unpackbits(a[:, 2:]) ^ np.unpackbits(b[:, 2:]))[0].tolist()
                  for index, (a, b) in enumerate(zip(model.tug3s, seen.tug3s))}
        differ = {index: bits for index, bits in differ.items() if bits}
        assert differ, f"{where}: no C-3 bit flipped in the model's frames"
        lag = min(wanted) - min(differ)
        assert {index + lag: bits for index, bits in differ.items()} == wanted, (
            f"{where}: flipped C-3 bits by frame {differ}, planned {wanted}")
        assert all(mapping.control[bits].all() for bits in differ.values()), f"{where}: a flipped bit is no C bit"

        # the model's stream as copy A carries it: one decision turned, one bit lost or one inserted
        turned = turned_opportunities(model, seen)
        assert len(turned) == (0 if reference else 1), f"{where}: model turns decisions {turned}"
        received = seen.parser.bits()
        at, data = None, True
        # the egress can run a few VC-3s past the last one that the parser completes
        expected = sources[g].bits(0, origin + received.size + 4 * mapping.capacity[1])
        if turned:
            number, opportunity, data = turned[0]
            bit = event_bit(model, number, opportunity)
            assert bit >= begin, f"{where}: event bit {bit} in the leading all-ones of the line"

            # the prediction counts source bits, since the egress may begin before the model parser has the TU-3
            at = origin + bit - begin
            expected = predicted_stream(expected, at, data, int(received[bit]))
            dut._log.info(f"{where}: majority flip turns opportunity {opportunity} of C-3 {number} from "
                          f"{'data' if data else 'stuff'} to {'stuff' if data else 'data'}, source bit {at} "
                          f"{'lost' if data else 'inserted'}")
        span = received.size - begin
        assert np.array_equal(received[begin:], expected[origin:origin + span]), (
            f"{where}: the model's copy A stream is not the source with the predicted event")

        # egress: every bit of the prediction in order across the flips, and the egress rule kept
        sink = group_sink(h, g, sources[g], times[name], from_cycle=start + 2 * 63 * N)
        faults = sink.rule_faults()
        assert not faults, f"{where}: {len(faults)} egress bytes break the egress rule, first {faults[0]}"
        search = (frames + 40) * mapping.capacity[1]
        cycles, phase, event, result = egress_phase(sink.records, expected, at, data, sources[g].rate, search)
        dut._log.info(f"{where}: {result[2]} egress bits follow the prediction from source bit {result[1]}")
        if reference:
            runs[f"cycles_{g}"], runs[f"phase_{g}"] = cycles, phase
            continue
        tail = result[1] + result[2] - at
        assert tail >= (AFTER_FRAMES - 20) * mapping.fixed_bits, f"{where}: only {tail} bits after the event"

        # the loop after the event: the phase moves by the bit and returns as the model's loop does
        before, behind = runs[f"cycles_{g}"], runs[f"phase_{g}"]
        common = np.isin(cycles, before)
        lead = common & (cycles < event) & (cycles >= event - REFERENCE_FRAMES * FC)
        assert lead.sum() > 100 and np.array_equal(phase[lead], behind[np.isin(before, cycles[lead])]), (
            f"{where}: the two runs differ before the event")
        after = common & (cycles >= event)
        block = phase[after] - behind[np.isin(before, cycles[after])]
        offsets, move = model_move(name, g, opportunity, data, plan[g][max(plan[g])],
                                   max(MAJORITY_AT.values()) + 40 + AFTER_FRAMES)
        keep = (cycles[after] - event) <= offsets[-1]
        off = block[keep] - np.interp(cycles[after][keep] - event, offsets, move)
        marks = [np.argmin(np.abs(offsets - f * FC)) for f in (0, 8, 16, 32, 48, 64) if f * FC <= offsets[-1]]
        dut._log.info(f"{where}: model move at 0, 8, 16, 32, 48 and 64 frames "
                      f"{' '.join(f'{move[i]:+.2f}' for i in marks)} UI, the block off it by {off.mean():+.3f} UI "
                      f"on average, at most {np.abs(off).max():.3f} UI")
        assert np.abs(off).max() <= MOVE_LIMIT, f"{where}: phase {np.abs(off).max():.3f} UI off the model's loop"
        late = off[(cycles[after][keep] - event) >= (AFTER_FRAMES - 24) * FC]
        assert late.size and abs(late.mean()) <= MEAN_LIMIT, f"{where}: late phase {late.mean():+.3f} UI off"

    # copy A counts the B3 errors that the model finds on the flipped line, copy B none, and both receive the
    # add side's REI of them
    last = last_event + 8
    for (lane, t), reads in counters.reads.items():
        where = f"lane {'AB'[lane]} TUG-3 {t}"
        b3 = (corrupt if lane == 0 else clean)[(0, t)].monitor.b3_errors
        if lane == 0:
            assert sum(e or 0 for e in b3) > 0, f"{where}: the model finds no B3 error on the flipped line"
        else:
            assert not any(b3), f"{where}: B3 errors on the clean line {b3}"
        counted = check_frame_for_frame([r[1] for r in reads], cumulative(b3), f"{where} B3")
        rei = check_frame_for_frame([r[2] for r in reads], cumulative(clean[(0, t)].monitor.rei), f"{where} REI")
        dut._log.info(f"{where}: B3 and REI counts follow the model at offsets {counted} and {rei}, "
                      f"last {reads[-1][1:]}")
    for g, name in GROUPS.items():
        model = clean[(0, g)]
        first = check_add_tu3(model, f"{name} group {g} on tx_w", TRACES[g])
        sent = [r for r in g1_rei(model, first + 1) if r]
        errors_a = [e for e in corrupt[(0, g)].monitor.b3_errors if e]
        assert sent == errors_a, f"{name} group {g}: G1 REI sent {sent}, copy A B3 errors {errors_a}"
    assert last < state["frame"], f"run ended at tx_w frame {state['frame']}"
    if reference:
        np.savez(saved, **runs)
