import pytest

import top_sim


@pytest.mark.parametrize("case, frames", [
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
    ("msp_switch", 200),
    ("add_table_swap", 120),
])
def test_small(case, frames):
    top_sim.run(case, n=1, seed=7, frames=frames)


@pytest.mark.parametrize("case, frames", [
    ("add_path", 60),
    ("loop", 80),
])
def test_large(case, frames):
    top_sim.run(case, n=16, seed=9, frames=frames)
