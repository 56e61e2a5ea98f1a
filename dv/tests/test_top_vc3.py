import pytest

import top_sim

CASES = [("add_path", 80), ("drop_path", 130), ("loop", 120)]
OFFSETS = {-20: 4, 0: 5, 20: 6}


def test_group_time_bases():
    top_sim.run("group_time_bases", n=1, seed=3, frames=12, module="top_cases_vc3")


@pytest.mark.parametrize("ppm", list(OFFSETS))
@pytest.mark.parametrize("case, frames", CASES)
def test_small(case, frames, ppm):
    top_sim.run(case, n=1, seed=OFFSETS[ppm], frames=frames, plusargs=[f"+vc3_ppm={ppm}"], module="top_cases_vc3")
