"""Desynchronizer testbench: C-12 sources through both lanes, checked against the source E1 timelines."""

import os
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import cpd_sim  # noqa: E402
from desync_stim import Path as TuPath, Stimulus  # noqa: E402

HERE = Path(__file__).resolve().parent
FRAME_TTB = 4096
LOOP_CFG = dict(leak_rate=0, acq_frames=120, kp_shift=6, ki_shift=12, acq_kp_shift=1, acq_ki_shift=2)


@cocotb.test()
async def stream(dut):
    """Clock the harness until its stimulus file is used up."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.done)
    assert int(dut.slot_errors.value) == 0, "egress slot did not advance by one every cycle"


def run_rtl(name, stim, sel, rst_n, cfg, seed=1, reg_at=None):
    """Write the stimulus, run the harness, return (bytes, slips, register responses)."""
    build = cpd_sim.BUILD / name
    build.mkdir(parents=True, exist_ok=True)
    stim_file = build / "stim.txt"
    out_file = build / "egress.txt"
    stim.write(stim_file, rst_n, sel)
    plus = [f"+stim={stim_file}", f"+out={out_file}"] + [f"+{k}={v}" for k, v in cfg.items()]
    if reg_at is not None:
        plus.append(f"+reg_at={reg_at}")
    cpd_sim.run("tb_desync", cpd_sim.rtl_files("desync") + [HERE / "tb_desync.sv"], "test_desync", name,
                n=stim.n, seed=seed, plusargs=plus, test_dir=build)
    out, slips, regs = [], [], []
    for line in out_file.read_text().splitlines():
        f = line.split()
        if f[0] == "B":
            out.append(tuple(int(x) for x in f[1:]))
        elif f[0] == "S":
            slips.append(int(f[1]))
        elif f[0] == "R":
            regs.append(tuple(int(x) for x in f[1:]))
    return out, slips, regs
