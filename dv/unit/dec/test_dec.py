"""Bench of the decoder core: bt_dec with the shared base-graph rom, against the reference model."""

import json
import os
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

from env.flist import shared_build

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "dec"

# the tests of a lane count wait on its build, so it compiles on several jobs
BUILD_JOBS = int(os.environ.get("BT_BUILD_JOBS", "4"))


def sources():
    listed = (REPO / "rtl" / "dec" / "dec.f").read_text().split()
    return [REPO / path for path in listed] + [HERE / "tb_dec.sv"]


def run(name, lanes, testcase=None, expect_tests=None, seed=1, settings=None):
    build_dir = BUILD / f"lanes{lanes}"
    sim = shared_build(cocotb_runner.get_runner("verilator"), build_dir, BUILD_JOBS, sources=sources(),
                       hdl_toplevel="tb_dec", parameters={"LANES": lanes},
                       build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O3"],
                       timescale=("1ns", "1ps"))
    results = sim.test(
        test_module="dec_tests",
        hdl_toplevel="tb_dec",
        build_dir=build_dir,
        test_dir=build_dir / name,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={
            "BT_SETTINGS": json.dumps({"lanes": lanes, **(settings or {})}),
            "PYTHONPATH": os.pathsep.join([str(HERE), str(REPO / "dv"), os.environ.get("PYTHONPATH", "")]),
        },
    )
    tests, failed = get_results(Path(results))
    if expect_tests is not None:
        assert tests == expect_tests, f"{name}: {tests} cocotb tests ran, {expect_tests} expected"
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed"


SMALL_TESTS = [
    "random_llr",
    "codewords",
    "iteration_limits",
    "crc_mismatch",
    "abort",
    "abort_while_waiting",
    "abort_at_pass_end",
    "reset_in_block",
    "rom_contention",
    "lanes_above_zc",
    "packs_every_slot_count",
    "packs_small_sizes",
    "packs_aborted_slot",
    "packs_clean_then_flip",
    "packs_random",
]

PACK_TESTS = [
    "packs_every_slot_count",
    "packs_small_sizes",
    "packs_clean_then_flip",
    "packs_random",
]


@pytest.mark.parametrize("testcase", SMALL_TESTS)
def test_small(testcase):
    run(testcase, 16, testcase=[testcase], expect_tests=1)


# The two timing blocks (both base graphs at Zc = 384) take the full-size path and give the
# iteration figures. The early-stop block at Zc = 384 and the random block at Zc = 352 follow in
# make perf, because the 16-lane cases and the top-level tests on 384-lane cores cover that logic.
def test_full_size():
    """Zc = 384 on both base graphs; prints the cycles per layered iteration."""
    run("full_size", 384, testcase=["full_size"], expect_tests=1, settings={"full_size_all": False})


# a core of 64 lanes gives slots of 8 to 64 lanes, so more lifting sizes share a pack than on 16
@pytest.mark.parametrize("testcase", PACK_TESTS)
def test_packs_64(testcase):
    run(f"{testcase}_64", 64, testcase=[testcase], expect_tests=1)


@pytest.mark.perf
@pytest.mark.parametrize("seed", range(1, 9))
def test_packs_random_seeds(seed):
    """packs_random on 64 lanes over eight more seeds."""
    run(f"packs_random_seed{seed}", 64, testcase=["packs_random"], expect_tests=1, settings={"seed": seed})


def test_packs_full_width():
    """Packs of every S on a full-size core, with lifting sizes up to each slot's width."""
    run("packs_full_width", 384, testcase=["packs_full_width"], expect_tests=1)


@pytest.mark.perf
def test_full_size_all():
    """test_full_size with its early-stop and Zc = 352 blocks."""
    run("full_size_all", 384, testcase=["full_size"], expect_tests=1)
