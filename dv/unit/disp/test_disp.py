import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
for path in (ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def file_list(name):
    return [ROOT / line.strip() for line in (ROOT / name).read_text().splitlines() if line.strip()]


def sources():
    return (
        [ROOT / "rtl" / "pkg" / "bt_pkg.sv"]
        + file_list("rtl/common/common.f")
        + file_list("rtl/disp/disp.f")
        + [HERE / "tb_bt_disp.sv"]
    )


def test_disp():
    build_dir = Path(os.environ.get("BT_BUILD_DIR", ROOT / "build")).resolve() / "disp"
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="tb_bt_disp",
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-UNUSEDSIGNAL",
                    "-Wno-UNUSEDPARAM"],
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        test_module="bench_disp",
        hdl_toplevel="tb_bt_disp",
        test_dir=HERE,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
    )
    total, failed = get_results(results)
    assert total == 4, f"{total} cocotb tests ran, 4 expected"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"

