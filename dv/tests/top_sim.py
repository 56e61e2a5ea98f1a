import fcntl
import hashlib
import os
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cpd_sim  # noqa: E402
from cocotb_tools.runner import get_results  # noqa: E402

HERE = Path(__file__).resolve().parent
HARNESS = cpd_sim.REPO / "dv" / "tb" / "cpd_tb_top.sv"
HARNESS_VLT = cpd_sim.REPO / "dv" / "tb" / "cpd_tb_top.vlt"

# a synthesized netlist of cpd_top in place of the RTL, with the platform's cell models and our own tile models
# and flops
GATES = os.environ.get("CPD_GATES")
# netlists of single units (space separated) in place of the RTL modules they define, the rest staying RTL
GATES_UNITS = os.environ.get("CPD_GATES_UNITS", "").split()
GATES_WRAP = cpd_sim.REPO / "dv" / "gates"
STDCELL = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"


class _Verilator(cpd_sim.Verilator):
    """Verilator runner that makes only the harness public.

    With every design signal public the Verilator front end of the whole block runs out of memory, and Python
    needs nothing below the harness.
    """

    # Verilator compiles its model and runtime at -Os. The top-level cases are long runs, and -O2 makes them
    # about an eighth faster for a fifth more compile time. A netlist build is mostly compile time, so it keeps
    # -Os.
    make_args = () if GATES or GATES_UNITS else ("OPT_FAST=-O2", "OPT_GLOBAL=-O2")

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def _modules(path):
    return set(re.findall(r"^\s*module\s+(\w+)", Path(path).read_text(), re.MULTILINE))


def sources(n):
    """Design files of one build, from its file list once it exists, then the harness."""
    cells = sorted(f for f in STDCELL.glob("*RVT*.v") if "_SEQ_" not in f.name)
    cells += [STDCELL / "dff.v", STDCELL / "empty.v", cpd_sim.REPO / "dv" / "gates" / "cpd_seq_cells.v"]
    if GATES:
        common = cpd_sim.RTL / "common"
        tiles = sorted(common.glob("cpd_tile_*_model.sv")) + sorted(common.glob("fake*.sv"))
        return [cpd_sim.RTL / "cpd_pkg.sv"] + tiles + cells + [Path(GATES).resolve(), HARNESS]
    listed = cpd_sim.RTL / ("cpd_small.f" if n == 1 else "cpd_large.f")
    if listed.exists():
        files = []
        for line in listed.read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line or line[0] in "+-":
                continue
            files.append(cpd_sim.RTL / line[4:] if line.startswith("rtl/") else cpd_sim.REPO / line)
    else:
        folders = sorted(p.name for p in cpd_sim.RTL.iterdir() if p.is_dir() and p.name != "common")
        files = cpd_sim.rtl_files(*folders) + [cpd_sim.RTL / "cpd_top.sv"]
    if GATES_UNITS:
        netlists = [Path(f).resolve() for f in GATES_UNITS]
        replaced = set().union(*(_modules(f) for f in netlists))
        dropped = [f for f in files if _modules(f) & replaced]
        assert dropped, f"no RTL file defines {sorted(replaced)}"
        files = [f for f in files if f not in dropped] + cells + [_wrapped(f) for f in netlists]
        files += [GATES_WRAP / f"{name}_wrap.sv" for name in sorted(replaced) if (GATES_WRAP / f"{name}_wrap.sv").exists()]
    return files + [HARNESS]


def _wrapped(netlist):
    """A netlist whose unit has unpacked array ports, renamed so that its wrapper can take the RTL name."""
    (name,) = _modules(netlist)
    if not (GATES_WRAP / f"{name}_wrap.sv").exists():
        return netlist
    text = re.sub(rf"^module\s+{name}\b", f"module {name}_netlist", netlist.read_text(), flags=re.MULTILINE)
    renamed = cpd_sim.BUILD / f"{name}_netlist.v"
    cpd_sim.BUILD.mkdir(parents=True, exist_ok=True)
    if not renamed.exists() or renamed.read_text() != text:
        renamed.write_text(text)
    return renamed


def build(n):
    """One Verilator build of the harness per size, shared by the test processes through a lock."""
    cpd_sim.BUILD.mkdir(parents=True, exist_ok=True)
    build_dir = cpd_sim.BUILD / (f"top_n{n}_gates" if GATES else f"top_n{n}")
    if GATES_UNITS:
        units = sorted(set().union(*(_modules(f) for f in GATES_UNITS)))
        build_dir = cpd_sim.BUILD / "_".join([f"top_n{n}_gates"] + units)
    stamp = build_dir / "built.stamp"
    files = sources(n)
    newest = max(Path(f).stat().st_mtime for f in files + [HARNESS_VLT, cpd_sim.ASSERT_INLINE, Path(__file__)])
    with open(build_dir.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not stamp.exists() or stamp.stat().st_mtime < newest:
            runner = _Verilator()
            runner.build(
                sources=[str(HARNESS_VLT)] + [str(f) for f in files],
                hdl_toplevel="cpd_tb_top",
                build_dir=build_dir,
                defines={"CPD_N": n, **({"CPD_GATES": 1} if GATES or GATES_UNITS else {})},
                build_args=cpd_sim.BUILD_ARGS + ["--timing", "-Wno-ZERODLY"]
                + (["-Wno-SPECIFYIGN"] if GATES or GATES_UNITS else []),
                always=True,
            )
            stamp.touch()
    return build_dir


def run(testcase, n=1, seed=1, frames=400, plusargs=(), module="top_cases"):
    build_dir = build(n)
    # cases that differ only in their plusargs can run side by side under xdist, so they need names of their own
    tag = f"{testcase}_{seed}"
    if plusargs:
        tag += "_" + hashlib.sha1(" ".join(plusargs).encode()).hexdigest()[:8]
    runner = _Verilator()
    results = runner.test(
        test_module=module,
        hdl_toplevel="cpd_tb_top",
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                  f"+max_cycles={frames * 2430 * n}"] + list(plusargs)
        + cpd_sim.coverage_plusargs(build_dir, f"coverage_{module}_{tag}"),
        build_dir=build_dir,
        test_dir=HERE,
        extra_env={"CPD_N": str(n)},
        results_xml=str(build_dir / f"{tag}.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{testcase}: no test ran"
    assert failed == 0, f"{testcase}: {failed} of {total} failed"
