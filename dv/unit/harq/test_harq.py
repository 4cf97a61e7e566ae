"""Builds the bt_harq bench in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

from env.unit_bench import check_counts, cocotb_selection

HERE = Path(__file__).resolve().parent
UNIT_ROOT = HERE.parents[2]


def project_root():
    for folder in HERE.parents:
        if (folder / "rtl" / "pkg" / "bt_pkg.sv").exists():
            return folder
    raise FileNotFoundError("rtl/pkg/bt_pkg.sv not found above the bench")


REPO = project_root()
BUILD = UNIT_ROOT / "build" if UNIT_ROOT != REPO else REPO / "build" / "harq"
TESTS = (
    "reset_state",
    "combine_and_cancel",
    "r8_two_blocks",
    "r1_retransmission_behind_writeback",
    "r2_r3_reuse_and_mismatch",
    "errors",
    "read_error_last_beat",
    "r4_abort_vs_jobend",
    "j0_j1_j2_same_slot",
    "slot_clear",
    "unrelated_region_passes",
    "reader_after_adjacent_writeback",
    "younger_abort_behind_reader",
    "younger_soft_error_behind_reader",
    "mismatched_job_behind_reader",
    "clear_while_reader_waits",
    "abort_while_done_waits",
    "two_block_jobs_behind_restart",
    "pack_table_full_waits",
    "hazard_room_last_entry",
    "pack_lane_slots_two",
    "pack_lane_slots_four",
    "pack_lane_slots_eight",
    "pack_random_one",
    "pack_random_two",
    "pack_random_four",
    "pack_random_eight",
    "stream_rate",
    "gearbox_restart",
    "read_error_straddle",
    "restart_on_format_change",
    "format0_scale_field",
    "compressed_every_scale",
    "backpressure_formats",
    "slot_clear_answer",
    "clears_in_reset_sweep",
    "jobends_during_retires",
)

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

for path in (HERE, REPO / "dv"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def sources():
    shared = ["rtl/pkg/bt_pkg.sv"] + (REPO / "rtl" / "common" / "common.f").read_text().split()
    unit = (UNIT_ROOT / "rtl" / "harq" / "harq.f").read_text().split()
    return [REPO / name for name in shared] + [UNIT_ROOT / name for name in unit] + [HERE / "tb_harq.sv"]


def test_harq():
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=sources(),
        hdl_toplevel="tb_harq",
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-j", "2"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="harq_tests",
        hdl_toplevel="tb_harq",
        build_dir=BUILD,
        test_dir=BUILD,
        testcase=cocotb_selection(),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={"PYTHONPATH": f"{HERE}:{REPO / 'dv'}"},
    )
    check_counts(*get_results(Path(results)), len(TESTS))
