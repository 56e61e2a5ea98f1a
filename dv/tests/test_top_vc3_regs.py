import pytest

import top_sim

SMALL = [
    ("e1_tables_unchanged", 40),
    ("group_refusals", 80),
    ("group_commit", 150),
    ("vc3_status", 200),
    ("group_tx_reset", 80),
    ("group_time_reset", 20),
    ("group_rx_reset", 120),
    ("group_sncp_command", 100),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_vc3_regs_small(case, frames):
    top_sim.run(case, n=1, seed=23, frames=frames, module="top_cases_vc3_regs")
