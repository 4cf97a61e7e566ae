"""Runs the HARQ unit bench and the top-level tests with the checkers of this folder bound in."""

import fcntl
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent
BUILD = Path(os.environ.get("BT_FORMAL_SIM", ROOT / "build" / "formal_sim")).resolve()

for folder in (ROOT / "dv", ROOT / "dv" / "top", ROOT / "dv" / "unit" / "harq"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import test_harq  # noqa: E402
import test_top  # noqa: E402
from env.flist import read_file_list  # noqa: E402

CHECKERS = [HERE / name for name in ("bt_haz_fv.sv", "bt_haz_bind_fv.sv", "bt_slot_fv.sv", "bt_slot_bind_fv.sv")]
TOP_CHECKERS = CHECKERS + [HERE / "bt_rob_fv.sv", HERE / "bt_rob_bind_fv.sv"]
BUILD_ARGS = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique", "-DBT_SVA", "-j", "2"]


def test_harq_bound():
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    build = BUILD / "harq"
    runner = get_runner("verilator")
    runner.build(
        sources=test_harq.sources() + CHECKERS,
        hdl_toplevel="tb_harq",
        build_dir=build,
        build_args=BUILD_ARGS,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="harq_tests",
        hdl_toplevel="tb_harq",
        build_dir=build,
        test_dir=build,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={"PYTHONPATH": f"{test_harq.HERE}:{ROOT / 'dv'}"},
    )
    tests, failed = get_results(Path(results))
    assert tests == len(test_harq.TESTS), f"{tests} cocotb tests ran, {len(test_harq.TESTS)} expected"
    assert failed == 0, f"{failed} of {tests} cocotb tests failed"


@pytest.fixture(scope="module")
def top_runner():
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = test_top.PortsOnly()
    build = BUILD / "top"
    build.mkdir(parents=True, exist_ok=True)
    with open(build / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=read_file_list("rtl/bt_top.f") + [ROOT / "dv" / "top" / "tb_top.sv"] + TOP_CHECKERS,
            hdl_toplevel="tb_top",
            build_dir=build,
            build_args=BUILD_ARGS,
        )
    return runner


@pytest.mark.parametrize("name", test_top.TESTS)
def test_top_bound(top_runner, name):
    build = BUILD / "top"
    results = top_runner.test(
        hdl_toplevel="tb_top",
        test_module="top_tests",
        testcase=name,
        build_dir=build,
        test_dir=build / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failures = [case.get("name") for case in tree.iter("testcase")
                if case.find("failure") is not None or case.find("error") is not None]
    assert ran, f"{name} did not run"
    assert not failures, f"{name} failed"
