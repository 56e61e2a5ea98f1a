import top_sim


def test_cbit_errors(tmp_path):
    """The case runs once without its majority flips and once with them, and compares the egress phase."""
    saved = tmp_path / "reference.npz"
    for reference in (1, 0):
        top_sim.run("cbit_errors", n=1, seed=47, frames=310, module="top_cases_vc3_cbit",
                    plusargs=[f"+cbit_file={saved}", f"+cbit_reference={reference}"])
