import sys
from pathlib import Path

import pytest

from env.flist import read_file_list
from env.unit_bench import ROOT, build_unit_model, run_unit_test

HERE = Path(__file__).resolve().parent
# the runner hands this process's sys.path to the simulator
for folder in (ROOT / "dv", HERE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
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
    "test_ring_periods",
    "test_head_write_at_enable",
]


@pytest.fixture(scope="module")
def runner():
    sources = [ROOT / path for path in PACKAGES] + read_file_list("rtl/common/common.f")
    sources += read_file_list("rtl/enc/bt_enc_csr.f") + [HERE / "tb_enc_csr.sv"]
    return build_unit_model("tb_enc_csr", sources, BUILD)


@pytest.mark.parametrize("name", TESTS)
def test_enc_csr(runner, name):
    run_unit_test(runner, "tb_enc_csr", "bench_enc_csr", name, BUILD, seed=1)
