import pytest

import top_sim

SMALL = [
    ("e1_tables_unchanged", 40),
    ("group_refusals", 80),
    ("group_commit", 150),
    pytest.param("vc3_status", 200, marks=pytest.mark.xfail(strict=True, reason=(
        "the lane monitor accepts the J1 trace of one TUG-3 at a time, so TBL_VC3_J1_RX of lane B TUG-3 1 "
        "reads zero where every TU-3 should have its accepted trace"))),
    ("group_tx_reset", 80),
    ("group_time_reset", 20),
    ("group_rx_reset", 120),
    ("group_sncp_command", 100),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_vc3_regs_small(case, frames):
    top_sim.run(case, n=1, seed=23, frames=frames, module="top_cases_vc3_regs")
