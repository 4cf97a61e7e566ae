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
BUILD = ROOT / "build" / "enc_out"
TESTS = [
    "test_random_jobs",
    "test_drops_and_aborts",
    "test_write_errors",
    "test_reset_mid_traffic",
    "test_word_boundaries",
    "test_throughput",
    "test_flush_held",
]
PACKAGES = [
    "rtl/pkg/bt_pkg.sv",
    "rtl/pkg/bt_bg_pkg.sv",
    "rtl/pkg/bt_order_pkg.sv",
    "rtl/jobq/bt_jobq_pkg.sv",
    "rtl/out/bt_out_pkg.sv",
    "rtl/enc/bt_enc_pkg.sv",
]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / path for path in PACKAGES] + read_file_list("rtl/common/common.f")
    sources += read_file_list("rtl/enc/bt_enc_out.f")
    sources += [ROOT / "formal" / "bt_enc_pack_fv.sv", HERE / "tb_enc_out.sv"]
    return shared_build(runner, BUILD, sources=sources, hdl_toplevel="tb_enc_out",
                        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"])


@pytest.mark.parametrize("name", TESTS)
def test_enc_out(runner, name):
    results = runner.test(
        hdl_toplevel="tb_enc_out",
        test_module="enc_out_tests",
        testcase=name,
        build_dir=BUILD,
        test_dir=BUILD / name,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"
