"""Frame-exact acceptance of the receive SOH filters: the K2 code at its K2 byte and the J0 trace."""

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import cocotb  # noqa: E402

from model import section as model  # noqa: E402
from rxline_bench import PUBLIC, Bench, build_n  # noqa: E402
from test_rx_soh import Line, filter_run, play_line, prepare, reports, trace_run  # noqa: E402

# Status may follow its K2 byte by a few register stages. The interface places the declaration at the K2
# byte, so only this many cycles are allowed between the byte and the level on sts_o.
STS_LAG = 4
MS_AIS = 0b111
MS_RDI = 0b110


@cocotb.test()
async def k2_code_at_k2_byte(dut):
    """MS-AIS and MS-RDI set and cleared at the K2 byte of the third equal frame, never the second."""
    n = build_n()
    codes = ([0] * 6 + [MS_AIS] * 2 + [0] * 3 + [MS_AIS] * 3 + [0] * 2 + [MS_AIS] + [0] * 3
             + [MS_RDI] * 2 + [0] * 2 + [MS_RDI] * 3 + [0] * 2 + [MS_RDI] + [0] * 3 + [0] * 4)
    frames = len(codes)

    def settings(source, c):
        source.k1 = 0x2B
        source.k2 = 0x48 | codes[c]

    line = Line(n, frames, seed=41, settings=settings)
    bench = Bench(dut)
    await play_line(bench, line)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    seen = list(range(first_frame, frames))
    accepted = dict(zip(seen, (code for code, _ in filter_run([line.k2[c] & 7 for c in seen], 3, 0))))

    # the stimulus itself: set on the third equal frame, held through two frames of another code
    ais_run = 6 + 2 + 3
    rdi_run = ais_run + 3 + 2 + 1 + 3 + 2 + 2
    assert accepted[ais_run + 1] == 0 and accepted[ais_run + 2] == MS_AIS
    assert accepted[ais_run + 3 + 2 + 1 + 1] == MS_AIS and accepted[ais_run + 3 + 2 + 1 + 2] == 0
    assert accepted[rdi_run + 1] == 0 and accepted[rdi_run + 2] == MS_RDI
    assert accepted[rdi_run + 3 + 2 + 1 + 1] == MS_RDI and accepted[rdi_run + 3 + 2 + 1 + 2] == 0

    k2_at = np.nonzero((cap.valid == 1) & (cap.row == 4) & (cap.col == 6 * n))[0]
    starts_at = {frame: index for index, frame in starts}
    checked = 0
    for frame in seen[1:-1]:
        if frame not in starts_at or frame + 1 not in starts_at:
            continue
        begin = int(k2_at[np.searchsorted(k2_at, starts_at[frame])])
        end = int(k2_at[np.searchsorted(k2_at, starts_at[frame + 1])])
        code = accepted[frame]
        window = slice(begin + STS_LAG, end + 1)
        ais = set(cap.ms_ais[window].tolist())
        rdi = set(cap.ms_rdi[window].tolist())
        sent = codes[max(0, frame - 3):frame + 1]
        assert ais == {int(code == MS_AIS)}, f"frame {frame}: MS-AIS {ais} after K2 codes {sent}"
        assert rdi == {int(code == MS_RDI)}, f"frame {frame}: MS-RDI {rdi} after K2 codes {sent}"
        checked += 1
    assert checked >= frames - first_frame - 3, f"only {checked} frames checked"


@cocotb.test()
async def j0_two_repeats(dut):
    """A J0 trace sent in two whole frames is never accepted, and one sent in three is, in the third's report."""
    n = build_n()
    first = model.trace_frame("WEST-ADM-01")
    second = model.trace_frame("EAST-ADM-02")
    third = model.trace_frame("SPARE-03")
    plan = [first] * 4 + [second] * 2 + [third] * 3
    frames = 16 * len(plan) + 8

    def settings(source, c):
        source.trace = plan[min(c // 16, len(plan) - 1)]

    line = Line(n, frames, seed=43, settings=settings)
    bench = Bench(dut)
    await play_line(bench, line)
    cap = await bench.dump()
    latency, starts, first_frame = prepare(cap, line)
    rpts = reports(bench, n)
    seen = list(range(first_frame + 1, frames))
    want = dict(zip(seen, trace_run([line.j0[c] for c in seen])))
    as_word = lambda trace: sum(b << (8 * i) for i, b in enumerate(trace)) if trace else 0

    changes = []
    for j, (index, frame) in enumerate(starts[:len(rpts)]):
        covered = frame - 1
        accepted, changed = want.get(covered, (None, False))
        assert rpts[j]["j0"] != as_word(second), f"report {j} frame {covered}: trace sent twice was accepted"
        assert rpts[j]["j0_change"] == changed, f"report {j} frame {covered}: j0_change {rpts[j]['j0_change']}"
        assert rpts[j]["j0"] == as_word(accepted), f"report {j} frame {covered}: accepted J0 0x{rpts[j]['j0']:032x}"
        if changed:
            changes.append((covered, accepted))
    assert [trace for _, trace in changes] == [first, third], "accepted traces"
    assert changes[1][0] == 16 * 9 - 1, f"third trace accepted in frame {changes[1][0]}"


def run(n, seed, testcase=None):
    import cpd_sim

    name = f"rxline_soh_persist_n{n}"
    test_dir = cpd_sim.BUILD.parent / "rxline" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    cpd_sim.run("cpd_rxline_tb", cpd_sim.rtl_files("rxline") + [HERE / "cpd_rxline_tb.sv"],
                "test_rx_soh_persist", name, n=n, seed=seed, testcase=testcase, test_dir=test_dir,
                extra_env={"PYTHONPATH": f"{HERE}:{HERE.parent}"}, public=PUBLIC)


def test_rx_soh_persist():
    run(1, seed=241)
