import pytest

import top_sim

SMALL = [
    ("add_path", 120),
    ("drop_path", 200),
    ("framing", 260),
    ("error_counts", 200),
    ("loop", 200),
    ("commit_frame_boundary", 120),
    ("reset_rx_west", 200),
    ("reset_rx_east", 200),
    ("reset_tx", 200),
    ("pointer_leak", 260),
    ("pointer_events", 200),
    ("pointer_events_tu_close", 200),
    ("msp_switch", 200),
    ("add_table_swap", 120),
    ("sncp_switch", 200),
    ("pointer_events_tu_sweep", 200),
    ("pointer_events_tu_sweep_east", 200),
]

# CI runs add_path and loop at STM-16, and make test-release runs the rest before a release
RELEASE = pytest.mark.release

LARGE = [
    ("add_path", 60),
    ("loop", 90),
    pytest.param("framing", 90, marks=RELEASE),
    pytest.param("pointer_events", 75, marks=RELEASE),
    pytest.param("msp_switch", 55, marks=RELEASE),
    pytest.param("sncp_switch", 60, marks=RELEASE),
    pytest.param("reset_rx_west", 60, marks=RELEASE),
    pytest.param("reset_rx_east", 60, marks=RELEASE),
    # the model's parser needs about 16 frames after the reset to lock the AU-4 and TU-12 pointers
    pytest.param("reset_tx", 72, marks=RELEASE),
    pytest.param("pointer_events_tu_close", 75, marks=RELEASE),
]


@pytest.mark.parametrize("case, frames", SMALL)
def test_small(case, frames):
    top_sim.run(case, n=1, seed=7, frames=frames)


@pytest.mark.parametrize("case, frames", LARGE)
def test_large(case, frames):
    top_sim.run(case, n=16, seed=9, frames=frames)
