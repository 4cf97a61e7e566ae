"""Build and run helpers shared by the common-module benches."""

import json
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

REPO = Path(__file__).resolve().parents[3]
RTL = REPO / "rtl"
BUILD = REPO / "build" / "foundation" / "common"
HERE = Path(__file__).resolve().parent
PERIOD_NS = 10

# two pytest workers share the machine, so each verilated model compiles on one job
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 1


def common_sources(*modules):
    return [RTL / "common" / f"{module}.sv" for module in modules]


def ram_sources():
    """The RAM wrappers with their macro maps and macro models."""
    return [REPO / path for path in (RTL / "common" / "ram.f").read_text().split()]


def run(name, toplevel, sources, test_module, parameters=None, settings=None, expect_tests=1, seed=1, case=None):
    """Build one configuration, run its cocotb tests and fail unless all of them ran and passed."""
    from env.flist import shared_build

    build_dir = BUILD / name
    # cases of one build run side by side, so each keeps its results in a folder of its own
    test_dir = build_dir / case if case else build_dir
    test_dir.mkdir(parents=True, exist_ok=True)
    sim = shared_build(cocotb_runner.get_runner("verilator"), build_dir, sources=sources, hdl_toplevel=toplevel,
                       parameters=parameters or {},
                       build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
                       timescale=("1ns", "1ps"))
    results = sim.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=test_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"BT_SETTINGS": json.dumps(settings or {})},
    )
    tests, failed = get_results(Path(results))
    assert tests == expect_tests, f"{name}: {tests} cocotb tests ran, {expect_tests} expected"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed"


def settings():
    import os

    return json.loads(os.environ.get("BT_SETTINGS", "{}"))


async def start(dut, reset_cycles=3):
    """Start the clock and hold reset; inputs are driven low first."""
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    for _ in range(reset_cycles):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
