import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import numpy as np
import pytest
from cocotb_tools.runner import get_runner

from env.flist import read_file_list, shared_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# the runner hands this process's sys.path to the simulator
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))
BUILD = ROOT / "build" / "enc_rm"
TESTS = [
    "test_every_qm_and_rv",
    "test_limited_buffer_and_repetition",
    "test_backpressure_and_drops",
    "test_both_buffers_full",
    "test_reset_mid_block",
    "test_abort_mid_block",
    "test_rates",
    "test_long_rows_on_large_buffers",
    "test_start_in_filler_that_ends_buffer",
]
SHARED = [
    "rtl/pkg/bt_pkg.sv",
    "rtl/pkg/bt_bg_pkg.sv",
    "rtl/pkg/bt_order_pkg.sv",
    "rtl/jobq/bt_jobq_pkg.sv",
    "rtl/enc/bt_enc_pkg.sv",
    "rtl/common/bt_reg_slice.sv",
    "rtl/common/bt_rr_arb.sv",
    "rtl/common/bt_divider.sv",
    "rtl/enc/bt_enc_hand.sv",
]


@pytest.fixture(scope="module")
def runner():
    runner = get_runner("verilator")
    sources = [ROOT / name for name in SHARED] + read_file_list("rtl/common/ram.f")
    sources += read_file_list("rtl/enc/bt_enc_rm.f") + [HERE / "tb_enc_rm.sv"]
    return shared_build(runner, BUILD, sources=sources, hdl_toplevel="tb_enc_rm",
                        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"])


@pytest.mark.parametrize("name", TESTS)
def test_enc_rm(runner, name):
    results = runner.test(
        hdl_toplevel="tb_enc_rm",
        test_module="enc_rm_tests",
        testcase=name,
        build_dir=BUILD,
        test_dir=BUILD / name,
        seed=7,
        extra_env={"ENC_RM_RESULTS": str(BUILD / "rates.json")},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    tree = ElementTree.parse(results)
    ran = [case.get("name") for case in tree.iter("testcase")]
    failed = [case.get("name") for case in tree.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    assert ran == [name], f"{name} did not run"
    assert not failed, f"{name} failed"


def test_model_against_py3gpp():
    """The bench's model against py3gpp's rate matching on full buffers, every Qm and RV."""
    from enc_rm_model import BUFFER_COLS, BlockParams, py3gpp_rate_match, random_buffer, rate_match

    rng = np.random.default_rng(3)
    for qm in (1, 2, 4, 6, 8):
        for rv in range(4):
            for bg2, zc, kp in ((False, 5, 90), (True, 13, 100), (False, 96, 2000)):
                span = BUFFER_COLS[bg2] * zc - ((22 if not bg2 else 10) * zc - kp)
                for e in (qm * 7, span // qm * qm + 3 * qm):
                    params = BlockParams(bg2, zc, kp, BUFFER_COLS[bg2] * zc, rv, qm, e)
                    params.check()
                    d = random_buffer(params, rng)
                    assert np.array_equal(rate_match(d, params), py3gpp_rate_match(d, params)), params
