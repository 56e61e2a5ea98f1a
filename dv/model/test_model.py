import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import (  # noqa: E402
    BitShifter, E1Source, Geometry, StmBuilder, StmParser, bip2, bip8, bip24n, c12_demap, c12_map, crc7,
    match_stream, scrambler_sequence, trace_frame,
)
from model.sdh import Au4Interpreter, PointerInterpreter, pointer_word  # noqa: E402
from model.vc12 import TU12_VC4_INDEX, vc4_column_info  # noqa: E402


def test_scrambler_start():
    assert list(scrambler_sequence(8)) == [0xFE, 0x04, 0x18, 0x51, 0xE4, 0x59, 0xD4, 0xFA]
    assert np.array_equal(scrambler_sequence(254)[:127], scrambler_sequence(254)[127:])


def test_scramble_mask_skips_first_soh_row():
    geo = Geometry(1)
    assert not geo.scramble_mask[:9].any()
    assert geo.scramble_mask[9] == 0xFE
    geo16 = Geometry(16)
    assert not geo16.scramble_mask[:144].any()
    assert geo16.scramble_mask[144] == 0xFE


def test_bip8_small_case():
    assert bip8([0x0F, 0xF0, 0x01]) == 0xFE
    assert bip8([0xAA, 0xAA]) == 0x00


def test_b2_excludes_rsoh():
    geo = Geometry(1)
    frame = np.zeros(geo.frame_bytes, np.uint8)
    frame[geo.at(1, 4)] = 0xFF
    frame[geo.at(4, 5)] = 0x81
    frame[geo.at(7, 100)] = 0x03
    frame[geo.at(2, 20)] = 0x40
    b2 = bip24n(frame, geo)
    assert list(b2) == [0x00, 0x03, 0x81 ^ 0x40]


def test_b2_stm16_interleave():
    geo = Geometry(16)
    frame = np.zeros(geo.frame_bytes, np.uint8)
    frame[geo.at(5, 47)] = 0x10
    frame[geo.at(5, 48 + 47)] = 0x01
    b2 = bip24n(frame, geo)
    assert b2.size == 48
    assert b2[47] == 0x11
    assert b2[:47].sum() == 0


def test_bip2_small_cases():
    assert bip2([0x80]) == 0b10
    assert bip2([0x40]) == 0b01
    assert bip2([0xFF]) == 0b00
    assert bip2([0x80, 0x20, 0x01]) == 0b01


def test_crc7_divides():
    frame = trace_frame("ADM WEST 1")
    bits = np.unpackbits(np.frombuffer(frame, np.uint8))
    crc_bits = bits[1:8].copy()
    bits[1:8] = 0
    message = np.concatenate([bits, crc_bits]).tolist()
    poly = [1, 0, 0, 0, 1, 0, 0, 1]
    for i in range(len(message) - 7):
        if message[i]:
            for j, p in enumerate(poly):
                message[i + j] ^= p
    assert not any(message[-7:])
    assert frame[0] & 0x80
    assert all(b & 0x80 == 0 for b in frame[1:])
    assert crc7(frame) == frame[0] & 0x7F


def test_pointer_codec():
    assert pointer_word(522) == (0x6A, 0x0A)
    interp = PointerInterpreter(783)
    for _ in range(3):
        interp.frame(*pointer_word(100))
    assert interp.state == "NORM" and interp.value == 100
    assert interp.frame(*pointer_word(100, invert=0b1010101010)) == "inc"
    assert interp.value == 101
    assert interp.frame(*pointer_word(101, invert=0b0101010101)) == "dec"
    assert interp.frame(*pointer_word(300, ndf=0b1001)) == "ndf"
    assert interp.frame(*pointer_word(301, ndf=0b1000)) == "ndf"
    for _ in range(3):
        interp.frame(0xFF, 0xFF)
    assert interp.state == "AIS"


def test_au4_interpreter_runs():
    interp = Au4Interpreter()
    for _ in range(3):
        interp.frame(*pointer_word(100))
    assert interp.state == "NORM"

    # conforming events, an increment right after an NDF included, keep NORM
    for word in [pointer_word(300, ndf=0b1001), pointer_word(300, invert=0b1010101010), pointer_word(301)] * 6:
        interp.frame(*word)
    assert interp.state == "NORM" and interp.offset == 301

    # the eighth NDF in a row declares LOP and is not reported
    events = [interp.frame(*pointer_word(10 + k, ndf=0b1001)) for k in range(8)]
    assert events == ["ndf"] * 7 + [None] and interp.state == "LOP"

    # a mixed run of NDFs and invalid words declares LOP at its eighth frame
    for _ in range(3):
        interp.frame(*pointer_word(200))
    mixed = [pointer_word(210, ndf=0b1001), pointer_word(1000)] * 4
    for k, word in enumerate(mixed):
        interp.frame(*word)
        assert interp.state == ("LOP" if k == 7 else "NORM")

    # random words leave NORM within eight frames unless one carries the active offset
    rng = np.random.default_rng(3)
    late = 0
    for _ in range(400):
        interp = Au4Interpreter()
        for _ in range(3):
            interp.frame(*pointer_word(500))
        frames = 0
        while interp.state == "NORM":
            interp.frame(int(rng.integers(256)), int(rng.integers(256)))
            frames += 1
        late += frames > 8
    assert late <= 4


def test_vc4_column_map():
    kinds = [vc4_column_info(c)[0] for c in range(261)]
    assert kinds.count("poh") == 1
    assert kinds.count("stuff") == 8
    assert kinds.count("tu") == 252
    assert vc4_column_info(9) == ("tu", 0, 0, 0, 0)
    assert vc4_column_info(12) == ("tu", 0, 1, 0, 0)
    assert vc4_column_info(30) == ("tu", 0, 0, 1, 0)
    used = np.sort(TU12_VC4_INDEX.reshape(-1))
    assert np.unique(used).size == 63 * 36


@pytest.mark.parametrize("count", [1023, 1024, 1025])
def test_c12_known_sequence(count):
    bits = np.tile(np.array([1, 0, 0, 1, 1, 1, 0, 1, 0], np.uint8), 200)[:count]
    vc12 = c12_map(bits, count)
    assert np.array_equal(c12_demap(vc12), bits)
    c_bits = [(vc12[i] >> 7) & 1 for i in (36, 71, 106)]
    assert c_bits == [0 if count == 1025 else 1] * 3


def test_c12_demap_majority():
    bits = np.ones(1024, np.uint8)
    vc12 = c12_map(bits, 1024)
    vc12[71] ^= 0x40
    assert np.array_equal(c12_demap(vc12), bits)


@pytest.mark.parametrize("ppm", [0, 50, -50])
def test_c12_offsets_recovered(ppm):
    source = E1Source(7, ppm)
    counts = [source.bits_for_multiframe(k) for k in range(4000)]
    if ppm == 0:
        assert set(counts) == {1024}
    else:
        assert abs(sum(counts) - 4000 * 1024 * (1 + ppm * 1e-6)) < 1
    recovered = []
    for count in counts[:200]:
        recovered.append(c12_demap(c12_map(source.take(count), count)))
    bits = np.concatenate(recovered)
    assert np.array_equal(bits, source.bits(0, bits.size))


def _run(n, frames, positions, script=None, shift=None, pointers=None, tu_pointers=None):
    sources = {p: E1Source(1000 + p, (-50, 0, 50)[p % 3]) for p in positions}
    builder = StmBuilder(n, sources, pointers=pointers, tu_pointers=tu_pointers)
    parser = StmParser(n, positions=positions)
    for f in range(frames):
        if script:
            script(f, builder)
        parser.frame(builder.next_frame())
    return sources, builder, parser


def _check_clean(sources, parser, min_bits):
    for pos, source in sources.items():
        bits = parser.e1_bits(pos)
        result = match_stream(bits, source, 16384)
        assert result is not None and result[3] is None, (pos, result)
        assert result[2] >= min_bits
        assert not any(parser.tu[pos].bip_errors[1:])
        assert all(v["label"] == 0b010 for v in parser.tu[pos].v5)


def test_round_trip_stm1():
    sources, builder, parser = _run(1, 48, range(63))
    records = parser.records
    assert all(r["a1a2_ok"] and r["y_ok"] for r in records)
    assert all(r["b1_errors"] == 0 and r["b2_errors"] == 0 for r in records[1:])
    assert not any(parser.b3_errors[0][1:])
    assert set(parser.c2[0]) == {0x02}
    assert parser.h4_errors == [0]
    _check_clean(sources, parser, 7 * 1024)


def test_round_trip_stm16_subset():
    positions = [0, 62, 63 * 7 + 30, 63 * 15 + 62]
    sources, builder, parser = _run(16, 24, positions, pointers=[522 - s for s in range(16)])
    assert all(r["b2_errors"] == 0 for r in parser.records[1:])
    assert all(not any(e[1:]) for e in parser.b3_errors)
    _check_clean(sources, parser, 2 * 1024)


def test_pointer_events_keep_every_bit():
    def script(f, builder):
        if f == 10:
            builder.script_au(0, "inc")
        if f == 14:
            builder.script_au(0, "dec")
            for pos in builder.tu12s:
                builder.script_tu(pos, "inc")
        if f == 30:
            for pos in builder.tu12s:
                builder.script_tu(pos, "dec")
    sources, builder, parser = _run(1, 60, range(0, 63, 5), script, tu_pointers={p: (p * 11) % 140 for p in range(63)})
    events = [r["pointers"][0]["event"] for r in parser.records]
    assert events[10] == "inc" and events[14] == "dec"
    for pos in sources:
        assert [e[0] for e in parser.tu[pos].events] == ["new", "inc", "dec"]
    _check_clean(sources, parser, 10 * 1024)


def test_injected_errors_counted():
    geo = Geometry(1)
    sources = {0: E1Source(3)}
    builder = StmBuilder(1, sources)
    parser = StmParser(1, positions=[0])
    for f in range(12):
        if f == 6:
            builder.add_errors([(geo.at(5, 40), 0x81), (geo.at(1, 1), 0x10)])
        parser.frame(builder.next_frame())
    b1 = [r["b1_errors"] for r in parser.records]
    b2 = [r["b2_errors"] for r in parser.records]
    assert b1[7] == 3 and sum(b1[1:]) == 3
    assert b2[7] == 2 and sum(b2[1:]) == 2
    assert sum(e for e in parser.b3_errors[0] if e) == 2


def test_bit_shifter_and_alignment():
    geo = Geometry(1)
    builder = StmBuilder(1, {})
    frames = [builder.next_frame() for _ in range(3)]
    shifter = BitShifter(3)
    shifted = np.concatenate([shifter.feed(f) for f in frames])
    bits = np.unpackbits(shifted)[3:]
    realigned = np.packbits(bits[:8 * geo.frame_bytes])
    assert StmParser.find_alignment(realigned, geo) == 0
    assert np.array_equal(realigned, frames[0])


def test_false_word_lands_off_grid():
    geo = Geometry(1)
    sources = {p: E1Source(p) for p in range(63)}
    builder = StmBuilder(1, sources)
    builder.place_false_word(5, 1)
    parser = StmParser(1)
    frames = [builder.next_frame() for _ in range(40)]
    for frame in frames:
        parser.frame(frame)
    bits = np.unpackbits(frames[-1])
    word = np.unpackbits(np.array([0xF6] * 3 + [0x28] * 3, np.uint8))
    start = 8 * geo.at(5, 10) + 1
    assert np.array_equal(bits[start:start + word.size], word)
    assert not any(parser.b3_errors[0][1:])
    _check_clean(sources, parser, 5 * 1024)


def test_concatenated_group_round_trip():
    builder = StmBuilder(4, {}, concat=True)
    parser = StmParser(4, concat=True)
    for f in range(30):
        if f == 8:
            builder.script_au(0, "inc")
        if f == 14:
            builder.script_au(0, "dec")
        if f == 20:
            builder.script_au(0, "ndf", 100)
        rec = parser.frame(builder.next_frame())
        if f > 0:
            assert rec["b1_errors"] == 0 and rec["b2_errors"] == 0
    events = [r["pointers"][0]["event"] for r in parser.records]
    assert events[8] == "inc" and events[14] == "dec" and events[20] == "ndf"
    assert len(parser.records[0]["pointers"]) == 1
    assert all(parser.concat_ok)
    b3 = [e for e in parser.b3_errors[0] if e is not None]
    assert len(b3) > 20 and not any(b3)


def test_broken_slots_examples():
    """The examples of the interface for an AU-4-4c in west AUG-4 1, and an AU-4-16c."""
    from model.concat import broken_slots

    def table(outs, srcs, line="w"):
        entries = [None] * 16
        for out, src in zip(outs, srcs):
            entries[out] = (line, src)
        return entries

    group = {"w": [(1, 4)]}
    assert broken_slots(16, table([1, 5, 9, 13], [1, 5, 9, 13]), group) == set()
    assert broken_slots(16, table([3, 7, 11, 15], [1, 5, 9, 13]), group) == set()
    assert broken_slots(16, table([1, 5, 9, 13], [5, 1, 9, 13]), group) == {1, 5, 9, 13}
    assert broken_slots(16, table([3, 7, 11], [1, 5, 9]), group) == {3, 7, 11}
    assert broken_slots(16, table([4, 8, 12, 0], [1, 5, 9, 13]), group) == {0, 4, 8, 12}
    assert broken_slots(16, table([1, 5, 9, 13], [1, 5, 9, 13], "e"), group) == set()
    whole = table(range(16), range(16))
    assert broken_slots(16, whole, {"w": [(0, 16)]}) == set()
    whole[7] = ("e", 7)
    assert broken_slots(16, whole, {"w": [(0, 16)]}) == set(range(16)) - {7}
