import os
import sys
import xml.etree.ElementTree as ElementTree

import pytest
from cocotb_tools.runner import Verilator

from env.flist import ROOT, read_file_list, shared_build

BUILD = ROOT / "build" / "top"

# the runner hands sys.path to the simulator as its PYTHONPATH
for folder in (ROOT / "dv", ROOT / "dv" / "top"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
TESTS = [
    "test_smoke",
    "test_random_jobs",
    "test_rings_interleaved",
    "test_harq_multiblock",
    "test_harq_retx_behind_writeback",
    "test_harq_slot_reuse",
    "test_harq_mismatch",
    "test_harq_newdata_behind_retx",
    "test_abort_stages",
    "test_harq_write_error",
    "test_errors",
    "test_irq_after_head_write",
    "test_header_after_data",
    "test_reset_mid_traffic",
    "test_irq_coalescing",
    "test_core_counters",
    "test_slot_inspection",
    "test_harq_abort_writeback_after_header",
    "test_harq_clear_before_read_stage",
    "test_abort_after_header",
    "test_abort_at_handover",
    "test_requests_meet_registers",
    "test_requests_meet_harq",
    "test_random_mixed",
    "test_bg1_smallest_lifting",
    "test_harq_read_error",
    "test_head_write_error",
    "test_reset_quiet_ports",
    "test_cores_finish_together",
    "test_slot_clears_after_reset",
    "test_slot_clear_read_wait",
    "test_slot_clears_with_jobs",
    "test_ring_reenable_while_decoding",
    "test_ring_halt_recovery",
    "test_ring_reenable_twice",
    "test_jobends_behind_writeback_results",
    "test_abort_after_reenable",
    "test_abort_after_reenable_other_ring",
    "test_abort_earlier_period",
]

# code-block packing, in a module of their own
PACK_TESTS = [
    "test_pack_every_size",
    "test_pack_slot_parameters",
    "test_pack_harq_retransmissions",
    "test_pack_long_slot",
    "test_pack_long_slot_loading",
    "test_pack_small_and_large",
    "test_pack_on_off",
    "test_pack_ctrl",
    "test_pack_abort",
    "test_pack_abort_every_slot",
    "test_pack_read_errors",
    "test_pack_reset",
    "test_pack_small_jobs",
]

# soft-buffer formats, in a module of their own
HARQ_FMT_TESTS = [
    "test_harq_fmt_every_scale",
    "test_harq_fmt_repetition",
    "test_harq_fmt_unaligned_ncb",
    "test_harq_fmt_change",
    "test_harq_fmt_descriptor_errors",
    "test_harq_fmt_read_error",
    "test_harq_fmt_abort",
    "test_harq_fmt_reset",
    "test_harq_fmt_mixed_pack",
    "test_harq_fmt_footprint",
]

# long runs, kept out of `make test` and run by `make perf`
PERF_TESTS = [
    "test_large_blocks",
    "test_throughput",
    "test_pack_small_jobs_target",
    "test_pack_random",
    "test_harq_fmt_throughput_6bit",
    "test_harq_fmt_throughput_4bit",
]

# tests that fail on the design as it stands, with the reason
KNOWN_ISSUES = {}


def module_of(name):
    if name.startswith("test_harq_fmt_"):
        return "harq_fmt_tests"
    return "pack_tests" if name.startswith("test_pack_") else "top_tests"


def cases():
    params = []
    for name in TESTS + PACK_TESTS + HARQ_FMT_TESTS + PERF_TESTS:
        marks = [pytest.mark.perf] if name in PERF_TESTS else []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))
        params.append(pytest.param(name, marks=marks, id=name))
    return params


class PortsOnly(Verilator):
    """Makes only tb_top's own signals public, because the tests touch nothing else.

    The runner's default makes every signal public, which about doubles build and run time.
    """

    def _build_command(self):
        commands = super()._build_command()
        verilate = list(commands[0])
        index = verilate.index("--public-flat-rw")
        verilate[index:index + 1] = ["--public-depth", "1"]
        commands[0] = verilate
        return commands


@pytest.fixture(scope="module")
def runner():
    # Verilator splits the model into one compile group per job, so the top takes every core
    jobs = os.environ.get("BT_BUILD_JOBS") or str(len(os.sched_getaffinity(0)))
    sources = read_file_list("rtl/bt_top.f") + [ROOT / "dv" / "top" / name for name in ("tb_top.sv", "tb_cover.sv")]

    # Verilator joins the generated files into one compile per job, which a one-line change
    # recompiles whole; BT_OUTPUT_GROUPS=0 keeps them apart, so that ccache serves the rest
    groups = os.environ.get("BT_OUTPUT_GROUPS")
    grouping = ["--output-groups", groups] if groups else []

    # -O1 on the fast path compiles the top about twice as fast as Verilator's -Os
    flags = os.environ.get("MAKEFLAGS", "")
    os.environ["MAKEFLAGS"] = f"{flags} OPT_FAST=-O1".strip()
    try:
        return shared_build(PortsOnly(), BUILD, int(jobs), sources=sources, hdl_toplevel="tb_top",
                            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                                        "-j", jobs, *grouping])
    finally:
        os.environ["MAKEFLAGS"] = flags


@pytest.mark.parametrize("name", cases())
def test_top(runner, name):
    # seeds of make regress run side by side, each in a folder of its own
    seed = os.environ.get("BT_SEED")
    results = runner.test(
        hdl_toplevel="tb_top",
        test_module=module_of(name),
        testcase=name,
        build_dir=BUILD,
        test_dir=BUILD / (f"{name}_seed_{seed}" if seed else name),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    tree = ElementTree.parse(results)
    failures = [case.get("name") for case in tree.iter("testcase")
                if case.find("failure") is not None or case.find("error") is not None]
    ran = [case.get("name") for case in tree.iter("testcase")]
    assert ran, f"{name} did not run"
    assert not failures, f"{name} failed"
