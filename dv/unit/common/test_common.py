"""Benches of the common modules; each function builds one configuration in Verilator."""

import pytest

from common_tb import HERE, common_sources, ram_sources, run

STREAM_TESTS = 3


@pytest.mark.parametrize("depth", [1, 4, 5])
def test_fifo(depth):
    run(
        f"fifo_d{depth}",
        "bt_fifo",
        common_sources("bt_fifo"),
        "common_stream",
        parameters={"WIDTH": 16, "DEPTH": depth},
        settings={"kind": "fifo", "capacity": depth, "width": 16},
        expect_tests=STREAM_TESTS,
    )


@pytest.mark.parametrize("depth", [1, 2, 7, 16])
def test_fifo_ram(depth):
    run(
        f"fifo_ram_d{depth}",
        "bt_fifo_ram",
        common_sources("bt_fifo_ram", "bt_fifo") + ram_sources(),
        "common_stream",
        parameters={"WIDTH": 16, "DEPTH": depth},
        settings={"kind": "fifo_ram", "capacity": depth, "width": 16},
        expect_tests=STREAM_TESTS,
    )


def test_reg_slice():
    run(
        "reg_slice",
        "bt_reg_slice",
        common_sources("bt_reg_slice"),
        "common_stream",
        parameters={"WIDTH": 16},
        settings={"kind": "slice", "capacity": 2, "width": 16},
        expect_tests=STREAM_TESTS,
    )


@pytest.mark.parametrize("size", [1, 5])
def test_rr_arb(size):
    run(
        f"rr_arb_n{size}",
        "bt_rr_arb",
        common_sources("bt_rr_arb"),
        "common_arb",
        parameters={"N": size},
        settings={"n": size},
        expect_tests=3,
    )


@pytest.mark.parametrize("dividend_w, divisor_w", [(32, 16), (8, 12)])
def test_divider(dividend_w, divisor_w):
    run(
        f"divider_{dividend_w}_{divisor_w}",
        "bt_divider",
        common_sources("bt_divider"),
        "common_divider",
        parameters={"DIVIDEND_W": dividend_w, "DIVISOR_W": divisor_w},
        settings={"dividend_w": dividend_w, "divisor_w": divisor_w},
        expect_tests=2,
    )


def test_crc():
    run("crc", "tb_crc", common_sources("bt_crc") + [HERE / "tb_crc.sv"], "common_crc", expect_tests=2)


@pytest.mark.parametrize("module, ports", [("bt_ram_1rw", 1), ("bt_ram_1r1w", 2)])
def test_ram(module, ports):
    run(
        module,
        module,
        ram_sources(),
        "common_ram",
        parameters={"WIDTH": 12, "DEPTH": 10},
        settings={"width": 12, "depth": 10, "ports": ports},
        expect_tests=1,
    )


# ports, depth and width of each instance of tb_ram, in its order: the design's arrays above
# 4,096 bits, then arrays that pick other macros, with several rows, a padded last column or a
# depth that is not a multiple of the macro's
RAM_TILINGS = [
    (1, 66, 3072),
    (2, 68, 3072),
    (2, 46, 5760),
    (2, 316, 384),
    (2, 38, 3456),
    (2, 80, 72),
    (2, 44, 384),
    (2, 396, 384),
    (2, 512, 256),
    (2, 528, 256),
    (2, 64, 289),
    (2, 16, 464),
    (2, 256, 183),
    (2, 256, 31),
    (2, 512, 513),
    (1, 600, 300),
    (1, 300, 40),
    (1, 1000, 20),
    (2, 32, 138),
    (1, 200, 100),
]


# Every word is written and read back before the random traffic, so the short count of make test
# still crosses every tile boundary; make perf runs the long count.
RANDOM_CYCLES = 500
RANDOM_CYCLES_PERF = 3000
TILED_CASES = [
    pytest.param(select, *tiling, cycles, id=f"{tiling[0]}p_{tiling[1]}x{tiling[2]}{suffix}", marks=marks)
    for cycles, suffix, marks in ((RANDOM_CYCLES, "", ()), (RANDOM_CYCLES_PERF, "_long", pytest.mark.perf))
    for select, tiling in enumerate(RAM_TILINGS)
]


@pytest.mark.parametrize("select, ports, depth, width, cycles", TILED_CASES)
def test_ram_tiled(select, ports, depth, width, cycles):
    run(
        "ram_tiled",
        "tb_ram",
        ram_sources() + [HERE / "tb_ram.sv"],
        "common_ram",
        settings={"width": width, "depth": depth, "ports": ports, "select": select, "random_cycles": cycles},
        expect_tests=1,
        case=f"select{select}_cycles{cycles}",
    )
