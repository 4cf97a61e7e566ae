"""Builds the bt_rrec bench in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

from env.unit_bench import check_counts, cocotb_selection

REPO = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
BUILD = REPO / "build" / "rrec"
TESTS = (
    "full_buffer_py3gpp",
    "limited_buffer_model",
    "review_cases",
    "heavy_stall",
    "reset_mid_traffic",
    "rates_zc384",
)

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

# the simulator inherits sys.path, so the cocotb test module is found beside this file
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))


def sources():
    shared = ["rtl/pkg/bt_pkg.sv", "rtl/common/bt_fifo.sv"] + (REPO / "rtl/common/ram.f").read_text().split()
    listed = (REPO / "rtl" / "rrec" / "rrec.f").read_text().split()
    return [REPO / name for name in shared + listed] + [HERE / "tb_rrec.sv"]


def test_rrec():
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=sources(),
        hdl_toplevel="tb_rrec",
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="rrec_tests",
        hdl_toplevel="tb_rrec",
        build_dir=BUILD,
        test_dir=BUILD,
        testcase=cocotb_selection(),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
    )
    check_counts(*get_results(Path(results)), len(TESTS))
