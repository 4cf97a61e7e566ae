"""Builds the HARQ write-back gearbox in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "harq_pack"
TESTS = 6

for path in (HERE, ROOT / "dv"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from env.unit_bench import check_counts, cocotb_selection  # noqa: E402


def test_harq_pack():
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sources = [ROOT / "rtl/pkg/bt_pkg.sv", ROOT / "rtl/harq/bt_harq_pkg.sv", ROOT / "rtl/common/bt_reg_slice.sv",
               ROOT / "rtl/harq/bt_harq_pack.sv", HERE / "tb_harq_pack.sv"]
    runner = cocotb_runner.get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_harq_pack", build_dir=BUILD, always=True,
                 build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-UNUSEDSIGNAL",
                             "-Wno-UNUSEDPARAM", "-j", "2"],
                 timescale=("1ns", "1ps"))
    results = runner.test(test_module="harq_pack_tests", hdl_toplevel="tb_harq_pack", build_dir=BUILD,
                          test_dir=HERE, results_xml=str(BUILD / "results.xml"), seed=1,
                          testcase=cocotb_selection(), plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
                          extra_env={"PYTHONPATH": f"{HERE}:{ROOT / 'dv'}"})
    check_counts(*get_results(Path(results)), TESTS)
