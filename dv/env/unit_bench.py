import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

from env.flist import read_file_list, shared_build

ROOT = Path(__file__).resolve().parents[2]


def cocotb_selection():
    """The cocotb tests named in BT_COCOTB_TESTS (comma-separated), or None for every test."""
    names = [name.strip() for name in os.environ.get("BT_COCOTB_TESTS", "").split(",") if name.strip()]
    return names or None


def check_counts(total, failed, expected):
    """Fails unless exactly the expected tests ran, or exactly the selected ones, and none failed."""
    selection = cocotb_selection()
    if selection:
        assert total == len(selection), f"{total} cocotb tests ran, {len(selection)} selected ({', '.join(selection)})"
    else:
        assert total == expected, f"{total} cocotb tests ran, {expected} expected"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"


def run_unit_bench(unit, here, expected):
    """Builds tb_bt_<unit> from the unit's file list and runs bench_<unit>, expecting that many tests."""
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    for path in (ROOT / "dv", here):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    sources = (
        [ROOT / "rtl" / "pkg" / "bt_pkg.sv"]
        + read_file_list("rtl/common/common.f")
        + read_file_list(f"rtl/{unit}/{unit}.f")
        + [here / f"tb_bt_{unit}.sv"]
    )
    build_dir = Path(os.environ.get("BT_BUILD_DIR", ROOT / "build")).resolve() / unit
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=f"tb_bt_{unit}",
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-UNUSEDSIGNAL",
                    "-Wno-UNUSEDPARAM"],
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        test_module=f"bench_{unit}",
        hdl_toplevel=f"tb_bt_{unit}",
        test_dir=here,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        testcase=cocotb_selection(),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
    )
    check_counts(*get_results(results), expected)


def build_unit_model(toplevel, sources, build_dir):
    """Builds a unit's model in build_dir/model for a bench that runs its cocotb tests one pytest case each."""
    checks = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM"]
    return shared_build(get_runner("verilator"), build_dir / "model", sources=sources, hdl_toplevel=toplevel,
                        build_args=checks + ["-j", "2"], timescale=("1ns", "1ps"))


def run_unit_test(runner, toplevel, module, name, build_dir, seed):
    """Runs one cocotb test in build_dir/name and fails unless that test alone ran and passed."""
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    results = runner.test(hdl_toplevel=toplevel, test_module=module, testcase=name, build_dir=build_dir / "model",
                          test_dir=build_dir / name, seed=seed, plusargs=plusargs)
    cases = list(ElementTree.parse(results).iter("testcase"))
    assert [case.get("name") for case in cases] == [name], f"{name} did not run"
    bad = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    assert not bad, f"{name} failed"
