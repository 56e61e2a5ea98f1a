import pytest

import top_sim

SMALL = [
    ("section_status", 140),
    ("k_after_rx_reset", 60),
    ("tx_k_overrides", 80),
    ("j2_crc", 700),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_status_small(case, frames):
    top_sim.run(case, n=1, seed=19, frames=frames, module="top_cases_status")
