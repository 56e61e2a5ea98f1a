from dataclasses import dataclass, replace

import numpy as np

CENTRE_BYTES = 13
FILL_CENTRE = 2176
AVAIL_MIN = 2
AVAIL_MAX = 24
P_NOM = 128 << 24
P_MIN = 120 << 24
P_MAX = 136 << 24
CREDIT_64 = 29127
CREDIT_66 = 30037
LEAK_Q = 256
ACQ_KP_BASE = 6
ACQ_KI_BASE = 15
KP_BASE = 7
KI_BASE = 15
EGRESS_LEAD = 512
STORE_BYTES = 32
ACC_MIN = -(1 << 19)
ACC_MAX = (1 << 19) - 1
T_MASK = (1 << 40) - 1
PUB_DELAY = 4
VISIT_LATENCY = 13
TIME_LEAD = 7


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def beat_age(n):
    """Mean age of the last beat at a visit, in TTB units."""
    return 60 + (10 * 2048 + 1215 * n // 2) // (1215 * n)


def sat_acc(value):
    return max(ACC_MIN, min(ACC_MAX, value))


def data_bits(mfi):
    """Fixed data bits of a VC-12 byte, S1 and S2 excluded."""
    if 2 <= mfi <= 33 or 37 <= mfi <= 68 or 72 <= mfi <= 103 or 108 <= mfi <= 138:
        return 8
    return 0


def gap_correction(mfi, ptr):
    block, q = divmod(mfi, 35)
    nominal = 256 * block + min(256, 8 * max(0, q - 1))
    v_bytes = (ptr + mfi) // 35 - ptr // 35
    slots = mfi + v_bytes
    column = min(32, max(0, ptr % 35 - 1))
    mean = ((32 * column - 50) * 455) >> 12
    return signed(16 * nominal - (((slots + 1) * 1820) >> 4) + mean, 12)


def data_next_to_v(ptr):
    return 1 <= ptr % 35 <= 32


@dataclass
class Published:
    W: int = 0
    R: int = 0
    adj: int = 0
    cls: int = 0
    since: int = 0
    frame: int = 0
    ttb: int = 0


class Destuffer:
    """C-12 destuffing of one position of one lane, with its store and published entry."""

    def __init__(self):
        self.seen = False
        self.last_mfi = 0
        self.last_frame = 0
        self.waiting = True
        self.c1_votes = 0
        self.c2_votes = 0
        self.partial = 0
        self.stale = False
        self.store = np.zeros(STORE_BYTES, np.uint8)
        self.pub = Published()
        self.restarts = 0

    def _restart(self):
        self.c1_votes = 0
        self.c2_votes = 0
        self.pub.since = 0
        self.waiting = True
        self.stale = self.pub.W % 8 != 0
        self.restarts += 1

    def _append(self, bits):
        for bit in bits:
            self.partial = ((self.partial << 1) | int(bit)) & 0xFF
            self.pub.W = (self.pub.W + 1) & 0xFFFF
            if self.pub.W % 8 == 0:
                self.store[((self.pub.W >> 3) - 1) % STORE_BYTES] = self.partial
                if self.stale:
                    self.stale = False
                else:
                    self.pub.since = min(63, self.pub.since + 1)

    def beat(self, mfi, data, frame, ptr, inc=False, dec=False, ttb=0):
        if (not self.seen or mfi != (self.last_mfi + 1) % 140
                or ((frame - self.last_frame) & 0xFFFF) >= 2):
            self._restart()
        self.seen = True
        self.last_mfi = mfi
        self.last_frame = frame
        if inc:
            self.pub.adj = (self.pub.adj + 1) & 0xFF
            self.pub.cls = int(data_next_to_v((ptr - 1) % 140))
        if dec:
            self.pub.adj = (self.pub.adj - 1) & 0xFF
            self.pub.cls = int(data_next_to_v(ptr))
        if mfi == 0:
            self.waiting = False
        if mfi == 36:
            self.c1_votes = 0
            self.c2_votes = 0
        if not self.waiting:
            if mfi in (36, 71, 106):
                self.c1_votes += (data >> 7) & 1
                self.c2_votes += (data >> 6) & 1
            if mfi == 106 and self.c1_votes <= 1:
                self._append([data & 1])
            elif mfi == 107:
                bits = [(data >> b) & 1 for b in range(7, -1, -1)]
                self._append(bits if self.c2_votes <= 1 else bits[1:])
            elif data_bits(mfi):
                self._append([(data >> b) & 1 for b in range(7, -1, -1)])
        self.pub.R = gap_correction(mfi, ptr)
        self.pub.frame = frame & 0xFFFF
        self.pub.ttb = ttb & 0xFFF


@dataclass
class DesyncConfig:
    leak_rate: int = 0
    acq_frames: int = 16
    kp_shift: int = 6
    ki_shift: int = 12
    acq_kp_shift: int = 3
    acq_ki_shift: int = 8


@dataclass
class Nco:
    run: int = 0
    ais: int = 1
    lane: int = 0
    pos: int = 0
    I: int = 0
    lag: int = 0
    held: int = 0
    T: int = 0
    P: int = P_NOM
    acc: int = 0
    seen: int = 0
    acq: int = 0
    fbit: int = 0
    lbit: int = 0
    slips: int = 0


class EgressLoop:
    """One E1 of the egress side, steps 1 to 12 of a visit, bit for bit."""

    def __init__(self, cfg=None, n=1):
        self.cfg = cfg or DesyncConfig()
        self.nco = Nco()
        self.beat_age = beat_age(n)

    def _recentre(self, y, pos_y, pub):
        s = self.nco
        s.lane = y
        s.pos = pos_y
        s.lag = 0
        if pub.since >= CENTRE_BYTES and signed((pub.W >> 3) - s.I, 13) >= CENTRE_BYTES:
            s.I = ((pub.W >> 3) - CENTRE_BYTES) & 0x1FFF
            s.acc = 0
            s.seen = pub.adj
            s.acq = self.cfg.acq_frames
            s.ais = 0
            return True
        s.ais = 1
        return False

    def visit(self, t, frame_bit, leak_bit, pos_a, pos_b, sel_b, squelch, pub_a, pub_b, stores, frame=None):
        """One visit; returns (stamp, byte) when a byte is issued, else None.

        With frame given, an entry published two or more frames earlier counts as freshly restarted.
        """
        s = self.nco
        cfg = self.cfg
        y = int(sel_b)
        pos_y = pos_b if y else pos_a
        pub_y = pub_b if y else pub_a
        pub_x = pub_b if s.lane else pub_a
        if frame is not None and ((frame - pub_y.frame) & 0xFFFF) >= 2:
            pub_y = replace(pub_y, since=0)

        # path start
        if not s.run:
            s.T = ((t + 511) << 24) & T_MASK
            s.P = P_NOM
            s.acc = 0
            s.run = 1
            s.ais = 1
            s.lane = y
            s.pos = pos_y
            s.I = ((pub_y.W >> 3) - CENTRE_BYTES) & 0x1FFF
            s.lag = 0
            s.seen = 0
            s.acq = 0
            s.fbit = 0
            s.lbit = 0
        elif s.pos != (pos_b if s.lane else pos_a):
            s.P = P_NOM
            s.acc = 0
            s.ais = 1
            s.lane = y
            s.pos = pos_y
            s.I = ((pub_y.W >> 3) - CENTRE_BYTES) & 0x1FFF
            s.lag = 0

        # squelch, AIS exit, hand-over
        old = None
        entry = False
        if squelch:
            s.ais = 1
            s.lane = y
            s.pos = pos_y
            s.I = (pub_y.W >> 3) & 0x1FFF
            s.lag = 0
        elif s.ais:
            entry = self._recentre(y, pos_y, pub_y)
        elif y != s.lane:
            # each copy's corrected fill is carried forward from its last beat, one sixteenth per TTB unit,
            # and the new copy is entered at the nearest bit
            beats = signed(pub_x.ttb - pub_y.ttb, 12)
            diff = signed((16 * pub_y.W - pub_y.R) - (16 * pub_x.W - pub_x.R) + beats, 20)
            bit_y = (8 * s.I - s.lag + (diff >> 4) + ((diff >> 3) & 1)) & 0xFFFF
            index_y = ((bit_y >> 3) + (1 if bit_y & 7 else 0)) & 0x1FFF
            lag_y = -bit_y & 7
            r = signed(diff, 4)
            avail = signed((pub_y.W >> 3) - index_y, 13)
            trusted = avail <= pub_y.since if lag_y == 0 else avail < pub_y.since
            previous = (s.lane, s.I, s.lag, s.held)
            s.lane = y
            s.pos = pos_y
            if AVAIL_MIN <= avail <= AVAIL_MAX and trusted:
                s.I = index_y
                s.lag = lag_y
                s.acc = sat_acc(s.acc + 256 * r)
                s.seen = pub_y.adj
                old = previous
            else:
                s.ais = 1
                s.I = ((pub_y.W >> 3) - CENTRE_BYTES) & 0x1FFF
                s.lag = 0

        # credit and slip
        data_visit = not s.ais
        if data_visit:
            d = (pub_y.adj - s.seen) & 0xFF
            credit = CREDIT_66 if pub_y.cls else CREDIT_64
            if d == 1:
                s.acc = sat_acc(s.acc - credit)
            elif d == 255:
                s.acc = sat_acc(s.acc + credit)
            s.seen = pub_y.adj
            avail = ((pub_y.W >> 3) - s.I) & 0x1FFF
            if avail < AVAIL_MIN or avail > AVAIL_MAX:
                s.slips += 1
                old = None
                data_visit = self._recentre(y, pos_y, pub_y)
                entry = data_visit

        # fill, error, loop filter, leak
        if data_visit:
            fill = signed(16 * pub_y.W - pub_y.R - 128 * s.I + 16 * s.lag, 20) + signed((s.T >> 24) - t, 16)
            # the phase found on entry goes to the leak accumulator, so the loop filter starts from zero error
            if entry:
                s.acc = sat_acc((fill + ((t - pub_y.ttb) & 0xFFF) - self.beat_age - FILL_CENTRE) << 8)
            error = ((fill - FILL_CENTRE) << 8) - s.acc
            big = error << 16
            if s.acq:
                kp = cfg.acq_kp_shift + ACQ_KP_BASE
                ki = cfg.acq_ki_shift + ACQ_KI_BASE
            else:
                kp = cfg.kp_shift + KP_BASE
                ki = cfg.ki_shift + KI_BASE
            s.P = max(P_MIN, min(P_MAX, s.P - (big >> ki)))
            period = max(P_MIN, min(P_MAX, s.P - (big >> kp)))
            if leak_bit != s.lbit or s.acq:
                if s.acc >= LEAK_Q:
                    s.acc -= LEAK_Q
                    s.T = (s.T - (1 << 24)) & T_MASK
                elif s.acc <= -LEAK_Q:
                    s.acc += LEAK_Q
                    s.T = (s.T + (1 << 24)) & T_MASK
        else:
            s.seen = pub_y.adj
            s.acc = 0
            period = P_NOM

        # issue
        issued = None
        stamp = ((s.T + (1 << 23)) >> 24) & 0xFFFF
        due = ((stamp - t) & 0xFFFF) < EGRESS_LEAD
        if due:
            if not data_visit:
                byte = 0xFF
            elif old is not None:
                # the hand-over visit still sends the old copy's next byte
                lane, index, lag, held = old
                byte = (((held << 8) | int(stores[lane][index % STORE_BYTES])) >> lag) & 0xFF
            else:
                byte = (((s.held << 8) | int(stores[s.lane][s.I % STORE_BYTES])) >> s.lag) & 0xFF
            if data_visit:
                s.I = (s.I + 1) & 0x1FFF
            s.T = (s.T + period) & T_MASK
            issued = (stamp, byte)
        if data_visit and (due or old is not None):
            s.held = int(stores[s.lane][(s.I - 1) % STORE_BYTES]) & 0x7F

        # frame and leak bits
        s.lbit = leak_bit
        if frame_bit != s.fbit and s.acq:
            s.acq -= 1
        s.fbit = frame_bit
        return issued


class DesyncUnit:
    """Both lanes and every E1 of the unit, stepped cycle by cycle from a bench stimulus."""

    def __init__(self, e1s, cfg, n=1):
        self.e1s = e1s
        self.cfg = cfg
        self.lanes = [[Destuffer() for _ in range(e1s)] for _ in range(2)]
        self.loops = [EgressLoop(cfg, n) for _ in range(e1s)]
        self.pending = []
        self.half = 0

    def publish(self, cycle):
        while self.pending and self.pending[0][0] <= cycle:
            _, lane, pos, mfi, data, inc, dec, ptr, frame, ttb = self.pending.pop(0)
            self.lanes[lane][pos].beat(mfi, data, frame, ptr, bool(inc), bool(dec), ttb)

    def visit(self, e1, pos_a, pos_b, sel_b, squelch, t, frame, leak_bit):
        a = self.lanes[0][pos_a]
        b = self.lanes[1][pos_b]
        loop = self.loops[e1]
        slips = loop.nco.slips
        issued = loop.visit(t, frame & 1, leak_bit, pos_a, pos_b, sel_b, squelch, a.pub, b.pub,
                            [a.store, b.store], frame)
        return issued, loop.nco.slips != slips


def run_unit(stim, sel, cfg, rst_n=None, leak_schedule=(), trace=None):
    """Egress records (cycle, e1, data, stamp, time) and slips (cycle, e1) of the unit for a bench stimulus.

    While rst_n is low every state is cleared, and the unit then spends one cycle per E1 clearing its RAMs,
    during which beats and visits are dropped. leak_schedule lists (cycle, leak_rate) pairs, each rate
    taking effect in its cycle. trace maps an E1 to a list that receives (cycle, acc) after each of its visits.
    """
    if isinstance(cfg, dict):
        cfg = DesyncConfig(**cfg)
    leak_at = dict(leak_schedule)
    leak_rate = cfg.leak_rate
    n = stim.n
    valid, e1, pos_a, pos_b, sel_b, squelch = sel
    frame_cycles = stim.frame_cycles
    if rst_n is None:
        rst_n = np.ones(stim.cycles, dtype=np.int64)
    out = []
    slips = []
    ready_at = None
    unit = DesyncUnit(stim.e1s, cfg, n)
    for c in range(stim.cycles):
        if not rst_n[c]:
            unit = DesyncUnit(stim.e1s, cfg, n)
            out = [r for r in out if r[0] < c]
            ready_at = None
            continue
        if ready_at is None:
            ready_at = c + stim.e1s
        ready = c >= ready_at
        frame = (c // frame_cycles) & 0xFFFF

        for lane in (0, 1):
            beats = stim.lanes[lane]
            if beats.valid[c] and ready:
                unit.pending.append((c + PUB_DELAY, lane, int(beats.pos[c]), int(beats.mfi[c]),
                                     int(beats.data[c]), int(beats.inc[c]), int(beats.dec[c]),
                                     int(beats.ptr[c]), frame, stim.ttb_int(c)))
        unit.publish(c)

        leak_rate = leak_at.get(c, leak_rate)
        if valid[c] and ready:
            e = int(e1[c])
            t = stim.ttb_int(c + VISIT_LATENCY - TIME_LEAD)
            leak_bit = (unit.half >> leak_rate) & 1
            issued, slip = unit.visit(e, int(pos_a[c]), int(pos_b[c]), int(sel_b[c]), int(squelch[c]), t, frame,
                                      leak_bit)
            if trace is not None and e in trace:
                trace[e].append((c, unit.loops[e].nco.acc))
            if slip:
                slips.append((c + VISIT_LATENCY, e))
            if issued is not None:
                stamp, byte = issued
                out.append((c + VISIT_LATENCY, e, byte, stamp, stim.ttb_int(c + VISIT_LATENCY)))

        col = c % (270 * n)
        row = (c % frame_cycles) // (270 * n)
        if (row == 0 and col == 0) or (row == 4 and col == 135 * n):
            unit.half = (unit.half + 1) & 0xFF
    return out, slips


class DropChain:
    """One E1 of the small build from source E1 to egress stamps: C-12, TU-12 at a fixed VC-4 phase,
    destuffer and egress loop, on the cycle grid of the transmit domain.

    A beat is seen by visits presented 3 or more cycles after it, and t is the TTB 6 cycles after the visit
    is presented (7 before its byte reaches the port).
    """

    FRAME = 2430
    HALF = 1215

    def __init__(self, source, pointer=70, local=0, visit_phase=5, cfg=None):
        from .stm import Tu12Placer
        from .vc12 import TU12_COLUMNS, Vc12Source

        class Indexes:
            def next(self):
                return np.arange(140, dtype=np.uint8)

        self.source = source
        self.data = Tu12Placer(Vc12Source(source), pointer)
        self.index = Tu12Placer(Indexes(), pointer)
        self.columns = TU12_COLUMNS[local]
        self.visit_phase = visit_phase
        self.destuffer = Destuffer()
        self.loop = EgressLoop(cfg)
        self.frame = 0
        self.out = []

    def script(self, event, value=None):
        self.data.script(event, value)
        self.index.script(event, value)

    @staticmethod
    def ttb(cycle):
        return (cycle * 2048 // 1215) & 0xFFFF

    def _beats(self, frame):
        phase = frame % 4
        data = self.data.frame(phase)
        index = self.index.frame(phase)
        event = self.data.event if phase == 2 else None
        mask = [False] + [True] * 35
        if event == "dec":
            mask[0] = True
        if event == "inc":
            mask[1] = False
        beats = []
        for i in range(36):
            if not mask[i]:
                continue
            row, tucol = divmod(i, 4)
            cycle = frame * self.FRAME + row * 270 + 9 + int(self.columns[tucol])
            flags = (event == "inc" and i == 2, event == "dec" and i == 0)
            beats.append((cycle, int(index[i]), int(data[i]), flags))
        return beats

    def run(self, frames):
        for _ in range(frames):
            frame = self.frame
            start = frame * self.FRAME
            events = [(c + 3, 0, b) for c, *b in self._beats(frame)]
            first = start + (self.visit_phase - start) % 63
            events += [(c, 1, None) for c in range(first, start + self.FRAME, 63)]
            events.sort(key=lambda item: (item[0], item[1]))
            for cycle, kind, beat in events:
                if kind == 0:
                    mfi, data, (inc, dec) = beat
                    self.destuffer.beat(mfi, data, frame & 0xFFFF, self.data.pointer, inc, dec, self.ttb(cycle))
                    continue
                half_frames = -(-cycle // self.HALF)
                leak_bit = (half_frames >> self.loop.cfg.leak_rate) & 1
                issued = self.loop.visit(
                    self.ttb(cycle + 6), frame & 1, leak_bit, 0, 0, 0, 0,
                    self.destuffer.pub, Published(), [self.destuffer.store, np.zeros(STORE_BYTES, np.uint8)])
                if issued:
                    self.out.append((cycle, issued[0], issued[1], self.loop.nco.acc))
            self.frame += 1
        return self.out
