"""Bench of the layer scheduler: bt_dsched and the shared base-graph rom with a stand-in datapath."""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

from env.flist import shared_build

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "dsched"

SOURCES = [
    "rtl/pkg/bt_pkg.sv",
    "rtl/pkg/bt_bg_pkg.sv",
    "rtl/pkg/bt_order_pkg.sv",
    "rtl/dec/bt_dec_pkg.sv",
    "rtl/dec/bt_dsched_pkg.sv",
    "rtl/common/bt_ram_1r1w.sv",
    "rtl/common/bt_ram_macro_1r1w.sv",
    "rtl/macros/bt_fakeregfile_model.sv",
    "rtl/macros/fakeregfile_128x64.sv",
    "rtl/macros/fakeregfile_64x64.sv",
    "rtl/macros/fakeregfile_32x46.sv",
    "rtl/common/bt_rr_arb.sv",
    "rtl/common/bt_shift_mod.sv",
    "rtl/dec/bt_bg_rom.sv",
    "rtl/dec/bt_dsched_fill.sv",
    "rtl/dec/bt_dsched_front.sv",
    "rtl/dec/bt_dsched_issue.sv",
    "rtl/dec/bt_dsched_slot.sv",
    "rtl/dec/bt_dsched_ctrl.sv",
    "rtl/dec/bt_dsched.sv",
]

TESTS = [
    "single_blocks",
    "packs_every_size",
    "partial_packs",
    "all_clean_together",
    "abort_slot",
    "abort_waiting",
    "iteration_time",
    "fill_follow",
    "rom_contention",
    "random_mix",
    "slow_crc",
    "abort_at_end_load",
    "long_limits",
    "uneven_limits",
]


def run(testcase, name, environment=None):
    sim = shared_build(cocotb_runner.get_runner("verilator"), BUILD, 2,
                       sources=[REPO / path for path in SOURCES] + [HERE / "tb_dsched.sv"],
                       hdl_toplevel="tb_dsched",
                       build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3"],
                       timescale=("1ns", "1ps"))
    results = sim.test(
        test_module="dsched_tests",
        hdl_toplevel="tb_dsched",
        build_dir=BUILD,
        test_dir=BUILD / name,
        testcase=[testcase],
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(REPO / "dv"), os.environ.get("PYTHONPATH", "")]),
                   **(environment or {})},
    )
    tests, failed = get_results(Path(results))
    assert tests == 1, f"{name}: {tests} cocotb tests ran"
    assert failed == 0, f"{name}: failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_dsched(testcase):
    run(testcase, testcase)


@pytest.mark.perf
@pytest.mark.parametrize("seed", range(1, 13))
def test_random_seeds(seed):
    """random_mix over further seeds."""
    run("random_mix", f"random_mix_{seed}", {"BT_DSCHED_SEED": str(seed)})
