"""Cycle-stepped model of the desynchronizer, written from doc/units/desync.rst."""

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
KP_BASE = 6
KI_BASE = 15
EGRESS_LEAD = 512
ACC_MIN = -(1 << 19)
ACC_MAX = (1 << 19) - 1
PUB_DELAY = 4
VISIT_LAT = 13
T_LAT = 7


def signed(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def sat_acc(v):
    return max(ACC_MIN, min(ACC_MAX, v))


def clamp(v, lo, hi):
    return max(lo, min(hi, v))


def gap_correction(j, p):
    b, q = divmod(j, 35)
    bc = 256 * b + min(256, 8 * max(0, q - 1))
    v = (p + j) // 35 - p // 35
    s = j + v
    c = min(32, max(0, p % 35 - 1))
    return 16 * bc - (((s + 1) * 1820) >> 4) + (((32 * c - 50) * 455) >> 12)


def data_class(p):
    return 1 if 1 <= p % 35 <= 32 else 0


class Destuffer:
    """One lane: per-position destuffing and the published entries."""

    def __init__(self, positions):
        self.state = [None] * positions
        self.pub = [dict(W=0, R=0, adj=0, cls=0, since=0, frame=0) for _ in range(positions)]
        self.store = [bytearray(32) for _ in range(positions)]

    def beat(self, pos, mfi, data, inc, dec, ptr, frame):
        st = self.state[pos]
        restart = (st is None or mfi != st["exp"] or ((frame - st["frame"]) & 0xFFFF) >= 2)
        if st is None:
            st = dict(exp=0, frame=0, sync=0, c1=0, c2=0, W=0, res=0, adj=0, cls=0, since=0, stale=0)
            self.state[pos] = st
        if restart:
            st["sync"] = 0
            st["c1"] = 0
            st["c2"] = 0
            st["since"] = 0
            st["stale"] = 1 if st["W"] & 7 else 0
        if mfi == 0:
            st["sync"] = 1
        nbits, value = 0, 0
        if st["sync"]:
            if mfi == 36:
                st["c1"] = (data >> 7) & 1
                st["c2"] = (data >> 6) & 1
            elif mfi in (71, 106):
                st["c1"] += (data >> 7) & 1
                st["c2"] += (data >> 6) & 1
            if mfi == 106 and st["c1"] < 2:
                nbits, value = 1, data & 1
            elif mfi == 107:
                if st["c2"] < 2:
                    nbits, value = 8, data
                else:
                    nbits, value = 7, data & 0x7F
            elif 2 <= mfi % 35 <= 33 and not (mfi == 106 or mfi == 107):
                nbits, value = 8, data
        if inc:
            st["adj"] = (st["adj"] + 1) & 0xFF
            st["cls"] = data_class((ptr - 1) % 140)
        if dec:
            st["adj"] = (st["adj"] - 1) & 0xFF
            st["cls"] = data_class(ptr)
        if nbits:
            have = st["W"] & 7
            combined = (st["res"] << nbits) | value
            total = have + nbits
            if total >= 8:
                byte = (combined >> (total - 8)) & 0xFF
                st["res"] = combined & ((1 << (total - 8)) - 1)
                self.store[pos][(st["W"] >> 3) & 31] = byte
                if st["stale"]:
                    st["stale"] = 0
                else:
                    st["since"] = min(63, st["since"] + 1)
            else:
                st["res"] = combined
            st["W"] = (st["W"] + nbits) & 0xFFFF
        st["exp"] = (mfi + 1) % 140
        st["frame"] = frame
        self.pub[pos] = dict(W=st["W"], R=gap_correction(mfi, ptr), adj=st["adj"], cls=st["cls"],
                             since=st["since"], frame=frame)


class Egress:
    """Per-E1 NCO state and one visit."""

    def __init__(self, e1s):
        self.state = [dict(run=0) for _ in range(e1s)]
        self.slips = 0

    def visit(self, e, sel, pub, store, t, frame_now, lbit_now, cfg):
        pos_a, pos_b, sel_b, squelch = sel
        st = self.state[e]
        y = sel_b
        pos_y = pos_b if y else pos_a
        py = dict(pub[y][pos_y])
        if ((frame_now - py["frame"]) & 0xFFFF) >= 2:
            py["since"] = 0
        fbit_now = frame_now & 1

        def recentre():
            if py["since"] < CENTRE_BYTES or signed((py["W"] >> 3) - st["I"], 13) < CENTRE_BYTES:
                st.update(ais=1, lane=y, pos=pos_y)
                return False
            st.update(I=((py["W"] >> 3) - CENTRE_BYTES) & 0x1FFF, acc=0, seen=py["adj"],
                      acq=cfg["acq_frames"], ais=0, lane=y, pos=pos_y)
            return True

        if not st["run"]:
            st.update(T=((t + EGRESS_LEAD - 1) & 0xFFFF) << 24, P=P_NOM, acc=0, run=1, ais=1, lane=y,
                      pos=pos_y, I=((py["W"] >> 3) - CENTRE_BYTES) & 0x1FFF, seen=0, acq=0, fbit=0, lbit=0)
        elif st["pos"] != (pos_b if st["lane"] else pos_a):
            st.update(P=P_NOM, acc=0, ais=1, lane=y, pos=pos_y, I=((py["W"] >> 3) - CENTRE_BYTES) & 0x1FFF)
        slip = False
        if squelch:
            st.update(ais=1, lane=y, pos=pos_y, I=(py["W"] >> 3) & 0x1FFF)
        elif st["ais"]:
            recentre()
        elif y != st["lane"]:
            x = st["lane"]
            px = pub[x][st["pos"]]
            d = signed((16 * py["W"] - py["R"]) - (16 * px["W"] - px["R"]), 20)
            k = (d + 64) >> 7
            iy = (st["I"] + k) & 0x1FFF
            r = d - 128 * k
            avail = signed((py["W"] >> 3) - iy, 13)
            if AVAIL_MIN <= avail <= AVAIL_MAX and avail <= py["since"]:
                st.update(I=iy, acc=sat_acc(st["acc"] + 256 * r), seen=py["adj"], lane=y, pos=pos_y)
            else:
                st.update(ais=1, lane=y, pos=pos_y, I=((py["W"] >> 3) - CENTRE_BYTES) & 0x1FFF)
        data_visit = not st["ais"]
        if data_visit:
            d = (py["adj"] - st["seen"]) & 0xFF
            credit = CREDIT_66 if py["cls"] else CREDIT_64
            if d == 1:
                st["acc"] = sat_acc(st["acc"] - credit)
            elif d == 255:
                st["acc"] = sat_acc(st["acc"] + credit)
            st["seen"] = py["adj"]
            avail = signed((py["W"] >> 3) - st["I"], 13)
            if avail < AVAIL_MIN or avail > AVAIL_MAX:
                slip = True
                self.slips += 1
                data_visit = recentre()
        if data_visit:
            fill = signed(16 * py["W"] - py["R"] - 128 * st["I"], 20) + signed((st["T"] >> 24) - t, 16)
            err = ((fill - FILL_CENTRE) << 8) - st["acc"]
            big = err << 16
            if st["acq"]:
                kp, ki = cfg["acq_kp_shift"] + KP_BASE, cfg["acq_ki_shift"] + KI_BASE
            else:
                kp, ki = cfg["kp_shift"] + KP_BASE, cfg["ki_shift"] + KI_BASE
            st["P"] = clamp(st["P"] - (big >> ki), P_MIN, P_MAX)
            pe = clamp(st["P"] - (big >> kp), P_MIN, P_MAX)
            if lbit_now != st["lbit"]:
                if st["acc"] >= LEAK_Q:
                    st["acc"] -= LEAK_Q
                    st["T"] -= 1 << 24
                elif st["acc"] <= -LEAK_Q:
                    st["acc"] += LEAK_Q
                    st["T"] += 1 << 24
        else:
            st["seen"] = py["adj"]
            st["acc"] = 0
            pe = P_NOM
        st["T"] &= (1 << 40) - 1
        out = None
        stamp = ((st["T"] + (1 << 23)) >> 24) & 0xFFFF
        if ((stamp - t) & 0xFFFF) < EGRESS_LEAD:
            if data_visit:
                out = (store[st["lane"]][st["pos"]][st["I"] & 31], stamp)
                st["I"] = (st["I"] + 1) & 0x1FFF
            else:
                out = (0xFF, stamp)
            st["T"] = (st["T"] + pe) & ((1 << 40) - 1)
        st["lbit"] = lbit_now
        if fbit_now != st["fbit"] and st["acq"]:
            st["acq"] -= 1
        st["fbit"] = fbit_now
        return out, slip


def run_model(stim, sel, cfg, rst_n=None):
    """Step the model over the stimulus; return egress records (cycle, e1, data, stamp, time).

    While rst_n is 0 all state is cleared; the unit then spends E1S cycles clearing its RAMs, during
    which beats and visits are ignored.
    """
    n = stim.n
    e1s = stim.e1s
    valid, e1, pa, pb, sb, sq = sel
    fc = stim.frame_cycles
    if rst_n is None:
        rst_n = np.ones(stim.cycles, dtype=np.int64)
    out = []
    slips = []
    ready_at = None
    lanes = [Destuffer(e1s), Destuffer(e1s)]
    egress = Egress(e1s)
    half = 0
    pending = []
    for c in range(stim.cycles):
        if not rst_n[c]:
            lanes = [Destuffer(e1s), Destuffer(e1s)]
            egress = Egress(e1s)
            half = 0
            pending = []
            out = [r for r in out if r[0] < c]
            ready_at = None
            continue
        if ready_at is None:
            ready_at = c + e1s
        ready = c >= ready_at
        for lane in (0, 1):
            b = stim.lanes[lane]
            if b.valid[c] and ready:
                pending.append((c + PUB_DELAY, lane, int(b.pos[c]), int(b.mfi[c]), int(b.data[c]),
                                int(b.inc[c]), int(b.dec[c]), int(b.ptr[c]), (c // fc) & 0xFFFF))
        while pending and pending[0][0] <= c:
            _, lane, pos, mfi, data, inc, dec, ptr, frame = pending.pop(0)
            lanes[lane].beat(pos, mfi, data, inc, dec, ptr, frame)
        if valid[c] and ready:
            e = int(e1[c])
            t = stim.ttb_int(c + VISIT_LAT - T_LAT)
            res, slip = egress.visit(e, (int(pa[c]), int(pb[c]), int(sb[c]), int(sq[c])),
                                     [lanes[0].pub, lanes[1].pub], [lanes[0].store, lanes[1].store], t,
                                     (c // fc) & 0xFFFF, (half >> cfg["leak_rate"]) & 1, cfg)
            if slip:
                slips.append((c + VISIT_LAT, e))
            if res is not None:
                out.append((c + VISIT_LAT, e, res[0], res[1], stim.ttb_int(c + VISIT_LAT)))
        col = c % (270 * n)
        row = (c % fc) // (270 * n)
        if (row == 0 and col == 0) or (row == 4 and col == 135 * n):
            half = (half + 1) & 0xFF
    return out, slips
