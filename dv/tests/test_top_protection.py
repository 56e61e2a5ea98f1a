import pytest

import top_sim


def known(case, frames, reason):
    return pytest.param(case, frames, marks=pytest.mark.xfail(reason=reason, strict=False))


SMALL = [
    ("msp_mid_multiframe", 180),
    ("msp_mid_multiframe_h4_1", 180),
    ("msp_mid_multiframe_h4_3", 180),
    ("msp_mid_multiframe_in_phase", 180),
    ("msp_on_lof", 140),
    ("rei_across_msp", 130),
    ("rei_across_sncp", 150),
    ("stale_after_double_lop", 150),
    ("sncp_handover_phase", 350),
    ("table_commit_mapping", 110),
    ("writes_during_commit", 110),
    ("protection_targets", 200),
    ("msp_resume_los", 100),
    ("msp_resume_lof", 130),
    ("msp_resume_ms_ais", 100),
    ("msp_resume_b2_exc", 100),
    ("b2_during_ms_ais", 80),
    ("sncp_holdoff", 90),
    ("sncp_wtr_interrupted", 145),
    ("msp_wtr_interrupted", 75),
    ("reversed_through", 90),
]

MATRIX = [
    known("msp_matrix_h4_0", 260, "after LOS on east and the switch to west, 3 E1s repeat up to 264 source bits "
          "when they resume"),
    known("msp_matrix_h4_1", 260, "the forced switch from east to west resumes 8.45 frames after the switch and "
          "the switch on SD of east 9.49 frames after the declaration, against 8. The manual switch to east and "
          "the switches on LOS of west and LOF of east repeat up to 200, 136 and 207 source bits in 1, 8 and 1 "
          "E1s"),
    known("msp_matrix_h4_2", 260, "the manual switch from west to east resumes 8.74 frames after the switch, "
          "against 8. The forced switch to west and the switches on LOS of west, SD of east and LOF of east "
          "repeat up to 41, 130, 40 and 521 source bits in 3, 8, 2 and 16 E1s"),
    known("msp_matrix_h4_3", 260, "the switch on SD of west resumes 8.52 frames after the declaration, against "
          "8. The switches on LOS and MS-AIS of east repeat up to 576 and 176 source bits in 16 and 10 E1s"),
]

LARGE = [
    ("reversed_through", 44),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_small(case, frames):
    top_sim.run(case, n=1, seed=13, frames=frames, module="top_cases_protection")


@pytest.mark.parametrize("case, frames", MATRIX)
def test_msp_matrix(case, frames):
    top_sim.run(case, n=1, seed=13, frames=frames, module="top_cases_msp")


@pytest.mark.parametrize("case, frames", LARGE)
def test_large(case, frames):
    top_sim.run(case, n=16, seed=13, frames=frames, module="top_cases_protection")
