import fcntl
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# the runner hands this process's sys.path to the simulator
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))
BUILD = ROOT / "build" / "ingest"
TESTS = [
    "test_random_blocks",
    "test_short_blocks",
    "test_errors",
    "test_descriptor_reads",
    "test_reset_mid_traffic",
    "test_throughput",
    "test_throughput_aligned",
]


def file_list(path):
    return [ROOT / line.strip() for line in (ROOT / path).read_text().splitlines() if line.strip()]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / "rtl" / "pkg" / "bt_pkg.sv"] + file_list("rtl/common/common.f")
    sources += file_list("rtl/ingest/ingest.f") + [HERE / "tb_ingest.sv"]
    # parallel workers share one build folder, so they build one after another
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources,
            hdl_toplevel="tb_ingest",
            build_dir=BUILD,
            build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"],
        )
    return runner


@pytest.mark.parametrize("name", TESTS)
def test_ingest(runner, name):
    results = runner.test(
        hdl_toplevel="tb_ingest",
        test_module="ingest_tests",
        testcase=name,
        build_dir=BUILD,
        test_dir=BUILD / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+5"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"
