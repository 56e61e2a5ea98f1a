import os
import resource
import time

import pytest

import cpd_sim

# Slow tests are dispatched first, so that none of them starts late and holds up the end of a parallel run.
# The order follows the CPU seconds of each test in a coverage run (pytest with -n 2). The first large-build
# case starts the build of the large harness, and unit benches keep the other workers busy until it is done.
DISPATCH_ORDER = (
    "test_second_counters_small",
    "test_top_concat.py::test_concat_large[concat_16c",
    "test_top_concat.py::test_concat_large[concat_4c",
    "test_top.py::test_large[reset_rx_east",
    "test_top.py::test_large[reset_rx_west",
    "test_hopp.py::test_hopp_large",
    "test_ho_poh.py::test_ho_poh_n16",
    "test_host.py::test_host_counters_large",
    "test_vc4_xc.py::test_vc4_xc_n16",
    "test_msp_wtr.py::test_msp_wtr",
    "test_mapper.py::test_mapper_large",
    "test_lo_rx.py::test_lo_rx_n16",
    "test_rx_framer.py::test_rx_framer_stm16",
    "test_desync.py::test_desync_large_build",
    "test_vc12_xc.py::test_vc12_xc_n16",
    "test_desync.py::test_desync_traffic_jitter_leak",
    "test_hopp.py::test_hopp_small",
    "test_lo_rx.py::test_lo_rx_n1",
    "test_mapper.py::test_mapper_small",
    "test_top_concat.py",
    "test_top.py::test_large[add_path",
    "test_top.py::test_large[reset_tx",
    "test_top.py::test_large[framing",
    "test_top_section.py::test_section_large[dcc_receive",
    "test_top.py::test_large[sncp_switch",
    "test_top.py::test_large[pointer_events",
    "test_top.py::test_large[msp_switch",
    "test_top.py::test_large[loop",
    "test_top_protection.py::test_large[reversed_through",
    "test_top_section.py::test_section_large[dcc_transmit",
    "test_top_jitter.py::test_jitter_e1",
    "test_top_protection.py::test_small[msp_on_lof",
    "test_top_section.py::test_section_small[lo_path_defects",
    "test_top_section.py::test_section_small[ho_path_defects",
    "test_top_protection.py::test_small[sncp_handover_phase",
    "test_mapper.py::test_mapper_margin",
    "test_top.py::test_small[framing",
    "test_top.py::test_small[loop",
)


def pytest_configure(config):
    config.addinivalue_line("markers", "release: long case that make test-release runs and CI leaves out")
    # Without a chunk limit xdist hands each worker a run of consecutive tests, and the slowest ones would then
    # queue behind each other on the first worker.
    if getattr(config.option, "maxschedchunk", 0) is None:
        config.option.maxschedchunk = 1


def pytest_collection_modifyitems(items):
    # A serial run keeps the file order, so a mutant run reaches a file's small build before its large one.
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    if workers < 2:
        return

    def rank(item):
        for index, pattern in enumerate(DISPATCH_ORDER):
            if pattern in item.nodeid:
                return index
        return len(DISPATCH_ORDER)

    items.sort(key=rank)

    # xdist picks the next test of a worker when the worker starts its current one. A model test, which takes
    # well under a second, after each simulation leaves that choice until the worker is free again.
    quick = [item for item in items if item.nodeid.startswith("dv/model/")]
    merged = []
    for item in items:
        if item.nodeid.startswith("dv/model/"):
            continue
        merged.append(item)
        if quick:
            merged.append(quick.pop(0))
    items[:] = merged + quick


# CPU seconds of each test, with its simulator and any build it started, of which the worker's own Python
CPU_TABLE = cpd_sim.BUILD / "test_cpu.tsv"


def pytest_sessionstart(session):
    # the controller starts the table, and each worker appends its own tests
    if hasattr(session.config, "workerinput"):
        return
    CPU_TABLE.parent.mkdir(parents=True, exist_ok=True)
    CPU_TABLE.write_text("test\tcpu_s\tworker_s\tbuild_s\twall_s\n")


def _cpu_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime, children.ru_utime + children.ru_stime


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    cpd_sim.build_cpu = 0.0
    (own, children), wall = _cpu_seconds(), time.monotonic()
    yield
    (own_end, children_end), wall = _cpu_seconds(), time.monotonic() - wall
    own = own_end - own
    line = f"{item.nodeid}\t{own + children_end - children:.1f}\t{own:.1f}\t{cpd_sim.build_cpu:.1f}\t{wall:.1f}\n"
    # one short append per test, so lines of parallel workers do not mix
    with open(CPU_TABLE, "a") as table:
        table.write(line)
