import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

from env.flist import read_file_list, shared_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# the runner hands this process's sys.path to the simulator
for folder in (ROOT / "dv", HERE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
BUILD = ROOT / "build" / "enc_jobq"
PACKAGES = ["rtl/pkg/bt_pkg.sv", "rtl/jobq/bt_jobq_pkg.sv", "rtl/enc/bt_enc_pkg.sv"]
TESTS = [
    "test_random_jobs",
    "test_range_errors",
    "test_encoder_rules_only",
    "test_priority_order",
    "test_abort_before_emission",
    "test_abort_random",
    "test_descriptor_read_error",
    "test_reset_mid_traffic",
    "test_read_reports",
    "test_abort_after_enable",
]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / path for path in PACKAGES] + read_file_list("rtl/common/common.f")
    sources += read_file_list("rtl/enc/bt_enc_jobq.f") + [HERE / "tb_enc_jobq.sv"]
    return shared_build(runner, BUILD / "model", sources=sources, hdl_toplevel="tb_enc_jobq",
                        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                                    "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM", "-j", "2"],
                        timescale=("1ns", "1ps"))


@pytest.mark.parametrize("name", TESTS)
def test_enc_jobq(runner, name):
    results = runner.test(
        hdl_toplevel="tb_enc_jobq",
        test_module="enc_jobq_tests",
        testcase=name,
        build_dir=BUILD / "model",
        test_dir=BUILD / name,
        seed=3,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"
