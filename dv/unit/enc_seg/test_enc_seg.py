import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

from env.flist import read_file_list, shared_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# the runner hands this process's sys.path to the simulator
for path in (HERE, ROOT / "dv"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
BUILD = ROOT / "build" / "enc_seg"
TESTS = [
    "test_random_jobs",
    "test_crc_boundary",
    "test_small_bg2_after_ones",
    "test_drops_and_aborts",
    "test_bus_errors",
    "test_reset_mid_traffic",
    "test_throughput",
]
SOURCES = [
    "rtl/pkg/bt_pkg.sv",
    "rtl/pkg/bt_bg_pkg.sv",
    "rtl/jobq/bt_jobq_pkg.sv",
    "rtl/ingest/bt_ingest_pkg.sv",
    "rtl/enc/bt_enc_pkg.sv",
    "rtl/common/bt_fifo.sv",
    "rtl/common/bt_crc.sv",
    "rtl/enc/bt_enc_hand.sv",
]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / path for path in SOURCES] + read_file_list("rtl/enc/bt_enc_seg.f")
    sources.append(HERE / "tb_enc_seg.sv")
    return shared_build(runner, BUILD, sources=sources, hdl_toplevel="tb_enc_seg",
                        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                                    "-j", "2"])


@pytest.mark.parametrize("name", TESTS)
def test_enc_seg(runner, name):
    results = runner.test(
        hdl_toplevel="tb_enc_seg",
        test_module="enc_seg_tests",
        testcase=name,
        build_dir=BUILD,
        test_dir=BUILD / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"
