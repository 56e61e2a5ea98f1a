import os
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import IngressScheduler, StmParser, TtbModel  # noqa: E402
from model.sdh import Geometry  # noqa: E402

NOMINAL_HZ = 19.44e6
IN_W = 48
EG_W = 40
ERR_ENTRIES = 256
ERR_W = 58


def half_period_fs(n, ppm):
    return int(round(1e15 / (NOMINAL_HZ * n * (1 + ppm * 1e-6)) / 2))


def _to_int(handle):
    return int(handle.value)


def _unpack(value, count, width):
    raw = value.to_bytes((count * width + 7) // 8, "little")
    if width % 8 == 0:
        return np.frombuffer(raw, np.uint8).reshape(count, width // 8)
    raise ValueError(width)


class Harness:
    """Python side of cpd_tb_top: clocks, resets, frame buffers in and out."""

    def __init__(self, dut, n=None):
        self.dut = dut
        self.n = n if n is not None else int(os.environ.get("CPD_N", "1"))
        self.geo = Geometry(self.n)
        self.frame_cycles = self.geo.frame_bytes
        self.e1s = 63 * self.n
        self.line_sources = {}
        self.shifters = {}
        self.tx_frames = []
        self.egress = []
        self.capture_hooks = []
        self.ttb = TtbModel(self.n)
        self.ingress = None
        self.tasks = {}
        self.sent = {}
        self.keep_sent = True
        self.keep_lines = True
        self.keep_egress = True

    # clocks and resets

    async def start_clocks(self, tx_ppm=0.0, rx_w_ppm=0.0, rx_e_ppm=0.0, loop=False, loop_delay=64,
                           loop_shift=0, rx_w_phase_fs=0, rx_e_phase_fs=0):
        dut = self.dut
        dut.tx_half_fs.value = half_period_fs(self.n, tx_ppm)
        dut.rx_w_half_fs.value = half_period_fs(self.n, rx_w_ppm)
        dut.rx_e_half_fs.value = half_period_fs(self.n, rx_e_ppm)
        dut.rx_w_start_fs.value = int(rx_w_phase_fs)
        dut.rx_e_start_fs.value = int(rx_e_phase_fs)
        dut.loop_en.value = int(loop)
        dut.loop_delay.value = loop_delay
        dut.loop_shift.value = loop_shift
        await Timer(1, "ns")
        dut.tx_rst_n.value = 0
        dut.rx_w_rst_n.value = 0
        dut.rx_e_rst_n.value = 0
        await Timer(1, "ns")
        dut.clocks_go.value = 1
        await self.cycles(8)

    async def cycles(self, count, clock=None):
        if clock is None and count > 16:
            # sleep through all but the last few transmit edges, then count those on the cycle counter
            target = self.cycle() + count
            await Timer((count - 8) * 2 * _to_int(self.dut.tx_half_fs) // 1000, "ps")
            while self.cycle() < target:
                await RisingEdge(self.dut.tx_clk)
            return
        clock = clock if clock is not None else self.dut.tx_clk
        for _ in range(count):
            await RisingEdge(clock)

    async def release_resets(self):
        await RisingEdge(self.dut.tx_clk)
        self.dut.tx_rst_n.value = 1
        self.dut.rx_w_rst_n.value = 1
        self.dut.rx_e_rst_n.value = 1
        await self.cycles(4)

    def cycle(self):
        return _to_int(self.dut.cycle)

    # tributary time base

    async def learn_ttb(self, cycles=None):
        """Fit the TTB against the harness cycle count from trib_time."""
        self.ttb = TtbModel(self.n)
        cycles = cycles or 1215 * 2
        for _ in range(cycles):
            await RisingEdge(self.dut.tx_clk)
            await ReadOnly()
            self.ttb.observe(_to_int(self.dut.cycle), _to_int(self.dut.trib_time))
        await RisingEdge(self.dut.tx_clk)
        return self.ttb

    # line playback

    def play_line(self, port, builder, shifter=None):
        """Queue frames of a model builder on rx port 'w' or 'e' for the rest of the test."""
        self.line_sources[port] = builder
        self.shifters[port] = shifter
        self.stop(f"line_{port}")
        self.tasks[f"line_{port}"] = cocotb.start_soon(self._line_pump(port))

    def _line_frame(self, port):
        frame = self.line_sources[port].next_frame()
        if self.keep_sent:
            self.sent.setdefault(port, []).append(frame)
        shifter = self.shifters.get(port)
        if shifter is not None:
            frame = shifter.feed(frame)
        return int.from_bytes(np.asarray(frame, np.uint8).tobytes(), "little")

    async def _line_pump(self, port):
        dut = self.dut
        nxt = getattr(dut, f"rx_{port}_next")
        nseq = getattr(dut, f"rx_{port}_next_seq")
        taken = getattr(dut, f"rx_{port}_taken_seq")
        sequence = _to_int(nseq)
        while True:
            if sequence - _to_int(taken) < 1:
                nxt.value = self._line_frame(port)
                sequence += 1
                nseq.value = sequence
            await taken.value_change

    # line errors on the loop

    def load_line_errors(self, errors):
        """Load the loop's error inserter with {(frame, index): (west mask, east mask)}.

        Frames are counted on tx_w_data from the first framing word seen, and index is the byte's place in its
        frame. The whole table must be loaded before its first frame is sent.
        """
        table = 0
        entries = sorted(errors.items())
        assert len(entries) <= ERR_ENTRIES, f"{len(entries)} line errors, the inserter holds {ERR_ENTRIES}"
        for number, ((frame, index), (west, east)) in enumerate(entries):
            assert west == east or not west or not east, f"frame {frame} byte {index}: two masks in one entry"
            ports = int(bool(west)) | int(bool(east)) << 1
            word = frame | index << 32 | (west or east) << 48 | ports << 56
            table |= word << (ERR_W * number)
        self.dut.err_table.value = table
        self.dut.err_entries.value = len(entries)

    def line_error_counts(self):
        """Entries applied and missed by the inserter, framing words out of place and missing on tx_w_data."""
        dut = self.dut
        return {"applied": _to_int(dut.err_applied), "missed": _to_int(dut.err_missed),
                "stray": _to_int(dut.tx_word_stray), "missing": _to_int(dut.tx_word_missing),
                "frame": _to_int(dut.tx_frame), "locked": _to_int(dut.tx_locked)}

    # tributary ingress

    def play_ingress(self, sources, seed=1, lead=64, scheduler=None):
        """Start the ingress bus carrying the given E1 sources (position -> E1Source).

        scheduler, if given, makes the bus contents in place of the E1 scheduler from the start cycle.
        """
        start = self.cycle() + lead
        if scheduler is None:
            self.ingress = IngressScheduler(self.n, self.ttb, sources, start, seed=seed)
        else:
            self.ingress = scheduler(start)
        self.ingress_start = start
        self.ingress_faults = {}
        self.stop("ingress")
        # A restart drops the rest of the previous stream and waits for its own start cycle. Otherwise the
        # new buffer is taken at once, and every byte lands in the slot of another E1.
        dut = self.dut
        dut.in_playing.value = 0
        dut.in_index.value = self.frame_cycles
        dut.in_taken_seq.value = _to_int(dut.in_next_seq)
        self.tasks["ingress"] = cocotb.start_soon(self._ingress_pump(start))
        return self.ingress

    def _ingress_buffer(self, first):
        slot, valid, data, stamp = self.ingress.fill(first, self.frame_cycles)
        override = np.zeros(self.frame_cycles, np.int64)
        for index, value in self.ingress_faults.pop(first, {}).items():
            override[index] = 1
            slot[index] = value
        word = (stamp.astype(np.uint64) << np.uint64(32)) | (data.astype(np.uint64) << np.uint64(24))
        word |= (override.astype(np.uint64) << np.uint64(17)) | (valid.astype(np.uint64) << np.uint64(16))
        word |= slot.astype(np.uint64)
        raw = word.astype("<u8").view(np.uint8).reshape(-1, 8)[:, :6].tobytes()
        return int.from_bytes(raw, "little")

    async def _ingress_pump(self, start):
        dut = self.dut
        dut.in_start.value = start
        sequence = _to_int(dut.in_next_seq)
        first = start
        while True:
            if sequence - _to_int(dut.in_taken_seq) < 1:
                dut.in_next.value = self._ingress_buffer(first)
                first += self.frame_cycles
                sequence += 1
                dut.in_next_seq.value = sequence
            await dut.in_taken_seq.value_change

    # capture

    def start_capture(self, keep_lines=True, keep_egress=True):
        self.keep_lines = keep_lines
        self.keep_egress = keep_egress
        self.dut.cap_en.value = 1
        self.stop("capture")
        self.tasks["capture"] = cocotb.start_soon(self._capture_pump())

    async def _capture_pump(self):
        dut = self.dut
        while True:
            await dut.cap_seq.value_change
            base = _to_int(dut.cap_base)
            lines = _unpack(_to_int(dut.cap_line), self.frame_cycles, 16)
            record = {"base": base, "time": _to_int(dut.cap_time)}
            if self.keep_lines:
                record["w"] = lines[:, 0].copy()
                record["e"] = lines[:, 1].copy()
            if self.keep_egress:
                raw = _unpack(_to_int(dut.cap_egress), self.frame_cycles, EG_W)
                slot = raw[:, 0].astype(np.int64) | ((raw[:, 1].astype(np.int64) & 0x3) << 8)
                record["slot"] = slot
                record["valid"] = ((raw[:, 1] >> 2) & 1).astype(bool)
                record["data"] = raw[:, 2].copy()
                record["stamp"] = raw[:, 3].astype(np.int64) | (raw[:, 4].astype(np.int64) << 8)
            self.tx_frames.append(record)
            for hook in self.capture_hooks:
                hook(record)

    async def run_frames(self, count):
        target = len(self.tx_frames) + count
        while len(self.tx_frames) < target:
            await self.dut.cap_seq.value_change
            await ReadOnly()
            await RisingEdge(self.dut.tx_clk)

    def stop(self, name=None):
        for key in list(self.tasks):
            if name is None or key == name:
                self.tasks.pop(key).cancel()

    # analysis of captured data

    def tx_stream(self, port, first=0):
        return np.concatenate([r[port] for r in self.tx_frames[first:]])

    def egress_bytes(self, e1, first=0):
        """(cycle, data, stamp) of every egress byte of one E1."""
        cycles, data, stamps = [], [], []
        for record in self.tx_frames[first:]:
            hits = np.nonzero(record["valid"] & (record["slot"] == e1))[0]
            cycles.append(record["base"] + hits)
            data.append(record["data"][hits])
            stamps.append(record["stamp"][hits])
        if not cycles:
            return np.zeros(0, np.int64), np.zeros(0, np.uint8), np.zeros(0, np.int64)
        return np.concatenate(cycles), np.concatenate(data), np.concatenate(stamps)

    def parse_tx(self, port, positions=None, first=0, tu12=True):
        """Align the captured transmit stream and run it through a model parser."""
        stream = self.tx_stream(port, first)
        at = StmParser.find_alignment(stream, self.geo)
        assert at >= 0, f"no A1/A2 word on tx_{port}"
        parser = StmParser(self.n, tu12=tu12, positions=positions)
        count = (stream.size - at) // self.frame_cycles
        for index in range(count):
            parser.frame(stream[at + index * self.frame_cycles:at + (index + 1) * self.frame_cycles])
        parser.alignment = at
        return parser


def unwrap16(values):
    values = np.asarray(values, np.int64)
    if values.size == 0:
        return values
    steps = (np.diff(values) + 32768) % 65536 - 32768
    return np.concatenate([[values[0]], values[0] + np.cumsum(steps)])


def window_ptp(times, values, window):
    """Largest peak-to-peak of values over any span of the given length in times, which must be in order."""
    times = np.asarray(times)
    values = np.asarray(values)
    if values.size == 0:
        return 0.0
    assert np.all(np.diff(times) >= 0), "times out of order"

    # every span ends at one sample and starts at the first sample within the window before it
    last = np.arange(values.size)
    first = np.searchsorted(times, times - window, side="left")
    level = np.frexp(last - first + 1)[1] - 1

    # maxima and minima over runs of 2^k samples, two overlapping runs per span
    worst = 0.0
    highs = values
    lows = values
    for k in range(int(level.max()) + 1):
        if k:
            half = 1 << (k - 1)
            highs = np.maximum(highs[:-half], highs[half:])
            lows = np.minimum(lows[:-half], lows[half:])
        hit = level == k
        if hit.any():
            begin = first[hit]
            end = last[hit] - (1 << k) + 1
            spread = np.maximum(highs[begin], highs[end]) - np.minimum(lows[begin], lows[end])
            worst = max(worst, float(spread.max()))
    return worst
