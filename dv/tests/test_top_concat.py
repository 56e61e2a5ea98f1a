import pytest

import top_sim

LARGE = [
    ("concat_4c", 70),
    ("concat_16c", 70),
    ("concat_split_map", 30),
    ("concat_split_forming", 45),
]


@pytest.mark.parametrize("case, frames", LARGE)
def test_concat_large(case, frames):
    top_sim.run(case, n=16, seed=17, frames=frames, module="top_cases_concat")
