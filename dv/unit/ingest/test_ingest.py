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
BUILD = ROOT / "build" / "ingest"
BUILD_ENC = BUILD / "encoder"
TESTS = [
    "test_random_blocks",
    "test_short_blocks",
    "test_errors",
    "test_descriptor_reads",
    "test_reset_mid_traffic",
    "test_throughput",
    "test_throughput_aligned",
]
ENCODER_TESTS = [
    "test_encoder_bytes",
    "test_encoder_rate",
    "test_short_blocks",
    "test_reset_mid_traffic",
]
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"]


def sources():
    files = [ROOT / "rtl" / "pkg" / "bt_pkg.sv"] + read_file_list("rtl/common/common.f")
    return files + read_file_list("rtl/ingest/ingest.f") + [HERE / "tb_ingest.sv"]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    return shared_build(runner, BUILD, sources=sources(), hdl_toplevel="tb_ingest",
                        build_args=BUILD_ARGS)


@pytest.fixture(scope="module")
def encoder_runner():
    runner = get_runner("verilator")
    return shared_build(runner, BUILD_ENC, sources=sources(), hdl_toplevel="tb_ingest",
                        parameters={"MAP_LLR": 0, "BUF_BEATS": 128}, build_args=BUILD_ARGS)


def run(runner, build, name, plusargs=()):
    results = runner.test(
        hdl_toplevel="tb_ingest",
        test_module="ingest_tests",
        testcase=name,
        build_dir=build,
        test_dir=build / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+5", *plusargs],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"


@pytest.mark.parametrize("name", TESTS)
def test_ingest(runner, name):
    run(runner, BUILD, name)


@pytest.mark.parametrize("name", ENCODER_TESTS)
def test_ingest_encoder(encoder_runner, name):
    run(encoder_runner, BUILD_ENC, name, ["+map_llr=0"])
