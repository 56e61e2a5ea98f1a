import pytest

import top_sim

SMALL = [
    ("msp_mid_multiframe", 180),
    ("msp_mid_multiframe_in_phase", 180),
    ("msp_on_lof", 140),
    ("rei_across_msp", 130),
    ("rei_across_sncp", 150),
    ("stale_after_double_lop", 150),
    ("sncp_handover_phase", 190),
    ("table_commit_mapping", 110),
    ("writes_during_commit", 110),
    ("protection_targets", 200),
    ("reversed_through", 90),
]

LARGE = [
    ("reversed_through", 60),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_small(case, frames):
    top_sim.run(case, n=1, seed=13, frames=frames, module="top_cases_protection")


@pytest.mark.parametrize("case, frames", LARGE)
def test_large(case, frames):
    top_sim.run(case, n=16, seed=17, frames=frames, module="top_cases_protection")
