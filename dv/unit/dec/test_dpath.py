"""Benches of the datapath alone: the segmented shifter and bt_dpath with a pack of slots."""

import json
import os
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

from env.flist import shared_build

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "dpath"
BUILD_JOBS = 2
PACKAGES = ["rtl/pkg/bt_pkg.sv", "rtl/pkg/bt_bg_pkg.sv", "rtl/pkg/bt_order_pkg.sv", "rtl/dec/bt_dec_pkg.sv"]


def dpath_sources():
    listed = (REPO / "rtl" / "dec" / "dec.f").read_text().split()
    skip = ("bt_dsched", "bt_dec.sv", "bt_bg_rom", "bt_rr_arb")
    keep = [path for path in listed if not any(name in path for name in skip)]
    return [REPO / path for path in keep] + [HERE / "tb_dpath.sv"]


def run(name, toplevel, sources, module, lanes, settings=None, expect_tests=None):
    build_dir = BUILD / f"{toplevel}_lanes{lanes}"
    sim = shared_build(cocotb_runner.get_runner("verilator"), build_dir, BUILD_JOBS, sources=sources,
                       hdl_toplevel=toplevel, parameters={"LANES": lanes},
                       build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3"],
                       timescale=("1ns", "1ps"))
    results = sim.test(
        test_module=module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=build_dir / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={
            "BT_SETTINGS": json.dumps({"lanes": lanes, **(settings or {})}),
            "PYTHONPATH": os.pathsep.join([str(HERE), str(REPO / "dv"), os.environ.get("PYTHONPATH", "")]),
        },
    )
    tests, failed = get_results(Path(results))
    if expect_tests is not None:
        assert tests == expect_tests, f"{name}: {tests} cocotb tests ran, {expect_tests} expected"
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed"


@pytest.mark.parametrize("lanes", [16, 384])
def test_seg_shift(lanes):
    """Every slot count and every lifting size from 2 to W, against the lane model."""
    sources = [REPO / path for path in PACKAGES] + [REPO / "rtl" / "common" / "bt_dpath_seg_shift.sv"]
    run(f"seg_shift_{lanes}", "bt_dpath_seg_shift", sources, "seg_shift_tests", lanes, expect_tests=1)


@pytest.mark.parametrize("lanes", [16, 384])
def test_dpath(lanes):
    """bt_dpath with packs at every slot count against a per-slot layered min-sum model."""
    run(f"dpath_{lanes}", "tb_dpath", dpath_sources(), "dpath_tests", lanes, expect_tests=3)
