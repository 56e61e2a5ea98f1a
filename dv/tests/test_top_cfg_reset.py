import pytest

import top_sim

MODULE = "top_cases_cfg_reset"

SMALL = [
    ("cfg_ms_ais_phases", 70),
    ("reset_rx_west_traffic", 90),
    ("reset_rx_east_traffic", 90),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_cfg_reset_small(case, frames):
    top_sim.run(case, n=1, seed=17, frames=frames, module=MODULE)


def test_cfg_slot_map_small():
    # the same seed and steps without the change give the frames that the change must leave alone
    reference = top_sim.cpd_sim.BUILD / "cfg_slot_map_reference.npz"
    reference.unlink(missing_ok=True)
    for role in ("reference", "changed"):
        top_sim.run("cfg_slot_map", n=1, seed=17, frames=40, module=MODULE,
                    plusargs=[f"+cfg_role={role}", f"+cfg_reference={reference}"])


def test_cfg_ms_ais_large():
    top_sim.run("cfg_ms_ais_phases", n=16, seed=19, frames=36, module=MODULE)
