import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

from env.flist import read_file_list, shared_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# the runner hands this process's sys.path to the simulator
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))
BUILD = ROOT / "build" / "enc_csr"
PACKAGES = ["rtl/pkg/bt_pkg.sv", "rtl/jobq/bt_jobq_pkg.sv", "rtl/csr/bt_csr_pkg.sv",
            "rtl/enc/bt_enc_pkg.sv"]
TESTS = [
    "test_reset_values",
    "test_access_types",
    "test_pslverr",
    "test_doorbell_range",
    "test_coalescing_count",
    "test_coalescing_timer",
    "test_head_write_back",
    "test_ring_enable_and_errors",
    "test_abort_command",
    "test_counters",
    "test_reset_mid_traffic",
    "test_first_cycle_after_reset",
]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / path for path in PACKAGES] + read_file_list("rtl/common/common.f")
    sources += read_file_list("rtl/enc/bt_enc_csr.f") + [HERE / "tb_enc_csr.sv"]
    return shared_build(runner, BUILD / "model", sources=sources, hdl_toplevel="tb_enc_csr",
                        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                                    "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM", "-j", "2"],
                        timescale=("1ns", "1ps"))


@pytest.mark.parametrize("name", TESTS)
def test_enc_csr(runner, name):
    results = runner.test(
        hdl_toplevel="tb_enc_csr",
        test_module="bench_enc_csr",
        testcase=name,
        build_dir=BUILD / "model",
        test_dir=BUILD / name,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"
