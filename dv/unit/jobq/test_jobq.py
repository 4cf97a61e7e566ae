import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

from env.flist import read_file_list, shared_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# the runner hands this process's sys.path to the simulator
for folder in (ROOT / "dv", HERE, ROOT / "dv" / "unit" / "ingest"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
BUILD = ROOT / "build" / "jobq"
TESTS = [
    "test_segmentation_sweep",
    "test_segmentation_edges",
    "test_range_errors",
    "test_fetch_four_rings",
    "test_descriptor_read_error",
    "test_error_on_first_beat",
    "test_error_behind_waiting_jobs",
    "test_priority",
    "test_aging",
    "test_aging_boundary",
    "test_random_scheduling",
    "test_abort_lookup",
    "test_first_task_latency",
    "test_reset_mid_traffic",
    "test_sixty_four_jobs",
    "test_multi_block_jobs",
    "test_soft_buffer_formats",
    "test_format_errors",
    "test_format_sweep",
    "test_abort_headers",
    "test_abort_duplicates",
    "test_abort_after_enable",
    "test_read_reports",
]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / "rtl" / "pkg" / "bt_pkg.sv"] + read_file_list("rtl/common/common.f")
    sources += read_file_list("rtl/jobq/jobq.f") + read_file_list("rtl/ingest/ingest.f")
    sources += [HERE / "tb_jobq.sv"]
    return shared_build(runner, BUILD, sources=sources, hdl_toplevel="tb_jobq",
                        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"])


@pytest.mark.parametrize("name", TESTS)
def test_jobq(runner, name):
    results = runner.test(
        hdl_toplevel="tb_jobq",
        test_module="jobq_tests",
        testcase=name,
        build_dir=BUILD,
        test_dir=BUILD / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"
