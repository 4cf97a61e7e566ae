import json
import os
import sys
import xml.etree.ElementTree as ElementTree

import pytest
from cocotb_tools.runner import Verilator

from env.flist import ROOT, read_file_list, shared_build

BUILD = ROOT / "build" / "enc_top"
# the round trip shares the decoder's own top-level build, so it costs no second model
DECODER_BUILD = ROOT / "build" / "top"
ROUND_TRIP = BUILD / "round_trip"

# the runner hands sys.path to the simulator as its PYTHONPATH
for folder in (ROOT / "dv", ROOT / "dv" / "enc", ROOT / "dv" / "top"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

TESTS = [
    "test_smoke",
    "test_lifting_sizes_bg1",
    "test_lifting_sizes_bg2",
    "test_random_jobs",
    "test_segmented_jobs",
    "test_crc_boundary",
    "test_bg2_short_info",
    "test_rate_matching_edges",
    "test_alternating_graphs",
    "test_registers",
    "test_irq_and_counters",
    "test_descriptor_errors",
    "test_reserved_fields",
    "test_output_address_misaligned",
    "test_status_address_misaligned",
    "test_descriptor_read_error",
    "test_input_read_error",
    "test_write_errors",
    "test_reenable_in_flight",
    "test_reenable_after_halt",
    "test_abort_after_reenable",
    "test_abort_reenable_other_ring",
    "test_abort_reenable_old_index",
    "test_doorbell_and_apb_errors",
    "test_abort_stages",
    "test_random_aborts",
    "test_reset_mid_traffic",
    "test_largest_blocks",
    "test_throughput_large",
    "test_throughput_high_rate",
    "test_throughput_small",
]

# tests that fail on the design as it stands, with the reason
KNOWN_ISSUES = {}


def cases(names):
    params = []
    for name in names:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))
        params.append(pytest.param(name, marks=marks, id=name))
    return params


class PortsOnly(Verilator):
    """Makes only the wrapper's own signals public, because the tests touch nothing else."""

    def _build_command(self):
        commands = super()._build_command()
        verilate = list(commands[0])
        index = verilate.index("--public-flat-rw")
        verilate[index:index + 1] = ["--public-depth", "1"]
        commands[0] = verilate
        return commands


def build_model(build_dir, file_list, bench_sources, toplevel, jobs=None):
    jobs = jobs or os.environ.get("BT_BUILD_JOBS", "2")
    sources = read_file_list(file_list) + bench_sources
    flags = os.environ.get("MAKEFLAGS", "")
    os.environ["MAKEFLAGS"] = f"{flags} OPT_FAST=-O1".strip()
    try:
        return shared_build(PortsOnly(), build_dir, int(jobs), sources=sources, hdl_toplevel=toplevel,
                            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                                        "-j", jobs])
    finally:
        os.environ["MAKEFLAGS"] = flags


def encoder_runner():
    return build_model(BUILD, "rtl/bt_enc_top.f", [ROOT / "dv" / "enc" / "tb_enc_top.sv"], "tb_enc_top")


def decoder_runner():
    sources = [ROOT / "dv" / "top" / name for name in ("tb_top.sv", "tb_cover.sv")]
    jobs = os.environ.get("BT_BUILD_JOBS") or str(len(os.sched_getaffinity(0)))
    return build_model(DECODER_BUILD, "rtl/bt_top.f", sources, "tb_top", jobs)


def run_case(runner, toplevel, module, name, build_dir, extra_env=None):
    seed = os.environ.get("BT_SEED")
    test_dir = BUILD / (f"{name}_seed_{seed}" if seed else name)
    test_dir.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=module,
        testcase=name,
        build_dir=build_dir,
        test_dir=test_dir,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env=extra_env or {},
        log_file=test_dir / "sim.log",
    )
    tree = ElementTree.parse(results)
    failures = [case.get("name") for case in tree.iter("testcase")
                if case.find("failure") is not None or case.find("error") is not None]
    ran = [case.get("name") for case in tree.iter("testcase")]
    assert ran, f"{name} did not run"
    assert not failures, f"{name} failed"


@pytest.fixture(scope="module")
def runner():
    return encoder_runner()


@pytest.mark.parametrize("name", cases(TESTS))
def test_enc_top(runner, name):
    run_case(runner, "tb_enc_top", "enc_tests", name, BUILD)


# the decoder's top takes a build of its own, about ten minutes at two compile jobs
@pytest.mark.parametrize("name", cases(["test_round_trip"]))
def test_enc_round_trip(runner, name):
    # encode on the encoder's top, then decode the same bits on the decoder's top
    ROUND_TRIP.mkdir(parents=True, exist_ok=True)
    jobs_file = ROUND_TRIP / "jobs.json"
    if jobs_file.exists():
        jobs_file.unlink()
    run_case(runner, "tb_enc_top", "enc_tests", "test_round_trip_encode", BUILD,
             {"BT_ROUND_TRIP": str(jobs_file)})
    assert json.loads(jobs_file.read_text()), "the encoder run left no jobs"
    run_case(decoder_runner(), "tb_top", "round_trip_tests", "test_round_trip_decode", DECODER_BUILD,
             {"BT_ROUND_TRIP": str(jobs_file)})
