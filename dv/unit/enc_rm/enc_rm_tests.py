"""cocotb tests of bt_enc_rm."""

import json
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from enc_rm_bench import Bench, make_block
from enc_rm_model import BUFFER_COLS, INFO_COLS, LIFTING_SIZES, BlockParams, py3gpp_rate_match

QM_VALUES = (1, 2, 4, 6, 8)
RATE_TARGET = {1: 64, 2: 64, 4: 64, 6: 60, 8: 64}


def full_params(bg2, zc, kp, rv, qm, e):
    return BlockParams(bg2, zc, kp, BUFFER_COLS[bg2] * zc, rv, qm, e)


def random_params(rng, qm, rv, zc=None, limited=False, bg2=None, max_e=4000, repeat=False):
    """A block with K' over 2 Zc, an optional limited buffer, and E a multiple of Qm within the limit."""
    bg2 = bool(rng.integers(2)) if bg2 is None else bg2
    zc = int(rng.choice([z for z in LIFTING_SIZES if z <= 64])) if zc is None else zc
    k = INFO_COLS[bg2] * zc
    kp = int(rng.integers(2 * zc + 1, k + 1))
    n = BUFFER_COLS[bg2] * zc
    ncb = n
    if limited:
        # a quarter of the limited buffers end where the filler ends
        ncb = k - 2 * zc if rng.random() < 0.25 else int(rng.integers(k - 2 * zc, n))
    span = ncb - (k - kp)
    top = min(16 * span, max_e)
    low = min(span + 1, top) if repeat else qm
    e = int(rng.integers(low, top + 1)) // qm * qm
    return BlockParams(bg2, zc, kp, ncb, rv, qm, max(e, qm))


async def run_blocks(dut, blocks, seed, limit, **stalls):
    bench = Bench(dut, seed, **stalls)
    await bench.reset()
    for block in blocks:
        bench.add(block)
    await bench.run(limit)
    assert len(bench.done) == len(blocks)
    return bench


@cocotb.test()
async def test_every_qm_and_rv(dut):
    """Every Qm with every RV on full buffers, a few checked against py3gpp, blocks back to back."""
    rng = np.random.default_rng(11)
    blocks = []
    for qm in QM_VALUES:
        for rv in range(4):
            params = random_params(rng, qm, rv)
            blocks.append(make_block(f"qm{qm} rv{rv}", params, rng, job=len(blocks) % 16, r=len(blocks)))
    for index, (bg2, zc, kp, rv, qm, e) in enumerate(
        [(False, 384, 8000, 3, 8, 9392), (True, 20, 180, 2, 6, 1200), (False, 2, 30, 3, 1, 333), (True, 7, 40, 1, 4, 352)]
    ):
        params = full_params(bg2, zc, kp, rv, qm, e)
        block = make_block(f"py3gpp {index}", params, rng, r=index)
        rm = block.expected
        block.expected = py3gpp_rate_match(np.array(_buffer_bits(block)), params)
        assert np.array_equal(rm, block.expected), f"{block.name}: model and py3gpp differ"
        blocks.append(block)
    await run_blocks(dut, blocks, 11, 60000)


def _buffer_bits(block):
    bits = []
    for word in block.words:
        bits += [(word >> i) & 1 for i in range(256)]
    return bits[: block.params.n]


@cocotb.test()
async def test_limited_buffer_and_repetition(dut):
    """Ncb below N, filler inside the selection, RV3 wrapping over the filler, repetition, tiny Zc."""
    rng = np.random.default_rng(12)
    blocks = []
    cases = [
        # filler ends exactly at Ncb, so the wrap follows the filler directly
        BlockParams(False, 2, 30, 22 * 2 - 4, 3, 2, 200),
        BlockParams(True, 3, 25, 10 * 3 - 6, 3, 1, 217),
        # the same over several words, with every row wrapping more than once
        BlockParams(False, 64, 900, 22 * 64 - 128, 1, 2, 6000),
        BlockParams(True, 40, 300, 10 * 40 - 80, 2, 8, 8 * 400),
        # tiny lifting sizes with repetition and E not a multiple of 8
        BlockParams(False, 2, 20, 132, 3, 1, 16 * (132 - 24)),
        BlockParams(True, 2, 9, 100, 2, 6, 6 * 151),
        BlockParams(True, 5, 33, 45, 3, 8, 8 * 37),
        # RV3 of a limited buffer that wraps over the filler
        BlockParams(False, 64, 900, 1300, 3, 4, 4 * 601),
        BlockParams(True, 384, 2000, 12000, 3, 6, 6 * 1999),
        # one filler bit, and no filler
        BlockParams(False, 16, 351, 1056, 2, 2, 2 * 777),
        BlockParams(True, 16, 160, 800, 1, 8, 8 * 201),
    ]
    for params in cases:
        blocks.append(make_block(f"case {len(blocks)}", params, rng, r=len(blocks)))
    for index in range(30):
        qm = QM_VALUES[index % 5]
        params = random_params(rng, qm, int(rng.integers(4)), zc=int(rng.choice([2, 3, 4, 5, 6, 7, 9, 11, 13, 15, 30, 60])),
                               limited=True, repeat=bool(index % 2))
        blocks.append(make_block(f"random {index}", params, rng, r=index))
    await run_blocks(dut, blocks, 12, 80000)


@cocotb.test()
async def test_long_rows_on_large_buffers(dut):
    """Long rows on buffers of 2^14 positions or more, full and limited, checked against py3gpp where Ncb = N."""
    rng = np.random.default_rng(18)
    # 32 (Ncb - F) overflows 19 bits on these buffers, and every row is longer than what is left
    cases = [
        BlockParams(False, 256, 5632, 66 * 256, 0, 1, 20000),
        BlockParams(False, 256, 5600, 66 * 256, 2, 2, 2 * 17000),
        BlockParams(False, 256, 5632, 16500, 3, 4, 4 * 5000),
    ]
    blocks = []
    for params in cases:
        block = make_block(f"long rows {len(blocks)}", params, rng, r=len(blocks))
        if params.ncb == params.n:
            reference = py3gpp_rate_match(np.array(_buffer_bits(block)), params)
            assert np.array_equal(block.expected, reference), f"{block.name}: model and py3gpp differ"
        blocks.append(block)
    await run_blocks(dut, blocks, 18, 40000)


@cocotb.test()
async def test_start_in_filler_that_ends_buffer(dut):
    """k0 at the first filler position of a buffer that ends with its filler, so selection starts at 0."""
    rng = np.random.default_rng(19)
    # base graph 2 jobs with Kb = 6 and 8, K' = Kb Zc and Ncb = K - 2 Zc, as a TBS_LBRM can give
    cases = [
        BlockParams(True, 20, 120, 160, 2, 2, 2 * 300),
        BlockParams(True, 32, 192, 256, 2, 6, 6 * 100),
        BlockParams(True, 40, 320, 320, 3, 4, 4 * 500),
        BlockParams(True, 40, 320, 320, 3, 1, 1500),
    ]
    blocks = []
    for params in cases:
        assert params.k0 == params.kp - 2 * params.zc and params.ncb == params.k - 2 * params.zc
        blocks.append(make_block(f"k0 on filler {len(blocks)}", params, rng, r=len(blocks)))
    await run_blocks(dut, blocks, 19, 20000)


@cocotb.test()
async def test_backpressure_and_drops(dut):
    """Random stalls on both outputs and on the writer, with dropped and aborted records between blocks."""
    rng = np.random.default_rng(13)
    blocks = []
    for index in range(40):
        qm = QM_VALUES[int(rng.integers(5))]
        params = random_params(rng, qm, int(rng.integers(4)), limited=bool(index % 3 == 0), max_e=2500)
        kind = int(rng.integers(6))
        job = 15 if kind == 0 else index % 8
        blocks.append(make_block(f"block {index}", params, rng, job=job, r=index, drop=kind == 1, aborted=kind == 0))
    bench = await run_blocks(dut, blocks, 13, 120000, write_gap=0.2, blk_stall=0.3, bits_stall=0.3)
    assert any(b.drop for b in bench.done) and any(b.aborted for b in bench.done)


@cocotb.test()
async def test_both_buffers_full(dut):
    """Fast writer, so both buffers are full and the next setup runs while a block is read."""
    rng = np.random.default_rng(14)
    blocks = []
    for index in range(16):
        qm = QM_VALUES[index % 5]
        params = random_params(rng, qm, index % 4, max_e=1200)
        blocks.append(make_block(f"block {index}", params, rng, r=index))
    await run_blocks(dut, blocks, 14, 60000, bits_stall=0.5)


@cocotb.test()
async def test_reset_mid_block(dut):
    """Reset while a block is read and another is written, then blocks from the first cycle after reset."""
    rng = np.random.default_rng(15)
    bench = Bench(dut, 15, bits_stall=0.2)
    await bench.reset()
    for index in range(4):
        bench.add(make_block(f"before {index}", random_params(rng, 4, 2, zc=64, max_e=6000), rng, r=index))
    await bench.run(100000, stop_after=300)
    assert bench.bits_expect or bench.blk_expect, "reset did not fall inside a block"
    for cycles in (1, 3):
        dut.i_rst_n.value = 0
        bench.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
        assert not int(dut.o_blk_valid.value) and not int(dut.o_bits_valid.value) and not int(dut.o_busy.value)
        dut.i_rst_n.value = 1
        bench.clear()
        bench.add(make_block("dropped first", random_params(rng, 2, 0), rng, drop=True))
        bench.add(make_block(f"after reset {cycles}", random_params(rng, 6, 3), rng, r=1))
        bench.add(make_block(f"after reset {cycles} b", random_params(rng, 8, 1), rng, r=2))
        # the first push lands in the first cycle after reset
        bench.step_outputs()
        assert bench.step_writer() == "push"
        await bench.run(50000, stop_after=None if cycles == 3 else 40)
    assert len(bench.done) == 3


@cocotb.test()
async def test_abort_mid_block(dut):
    """An abort during a block's bits lets that block finish and drops the job's later blocks."""
    rng = np.random.default_rng(17)
    bench = Bench(dut, 17, bits_stall=0.3)
    await bench.reset()
    blocks = [make_block(f"job 3 block {r}", random_params(rng, 2, 1, zc=32, max_e=3000), rng, job=3, r=r)
              for r in range(3)]
    blocks.append(make_block("job 4 block 0", random_params(rng, 4, 0), rng, job=4))
    for block in blocks:
        bench.add(block)
    while not bench.beat_log:
        await bench.run(20000, stop_after=1)
    bench.aborted_jobs |= 1 << 3
    for block in blocks[1:3]:
        block.aborted = True
    await bench.run(20000)
    assert len(bench.done) == 4 and bench.done[0].expected is not None


@cocotb.test()
async def test_rates(dut):
    """Bits per cycle while a block is read, no stalls, Zc = 384, for every Qm."""
    rng = np.random.default_rng(16)
    results = {}
    # K' = 8000 puts the filler and Ncb on 64-position boundaries, K' = 8008 and RV2 do not
    for name, kp, rv in (("aligned", 8000, 0), ("unaligned", 8008, 2)):
        for qm in QM_VALUES:
            params = full_params(False, 384, kp, rv, qm, 25344 // qm * qm)
            bench = await run_blocks(dut, [make_block(f"rate qm{qm}", params, rng)], 16, 20000)
            cycles = bench.beat_log[-1][0] - bench.beat_log[0][0] + 1
            rate = params.e / cycles
            results[f"{name} qm{qm}"] = {"bits": params.e, "beats": len(bench.beat_log), "cycles": cycles,
                                         "bits_per_cycle": round(rate, 3)}
            dut._log.info("%s Qm %d: %d bits in %d cycles, %.3f bits per cycle", name, qm, params.e, cycles, rate)
    # idle cycles between the last beat of a block and the first of the next, blocks of E = 9,392 back to back
    for qm in QM_VALUES:
        params = full_params(False, 384, 8000, 0, qm, 9392 // qm * qm)
        blocks = [make_block(f"gap qm{qm} {index}", params, rng, r=index) for index in range(3)]
        bench = await run_blocks(dut, blocks, 16, 20000)
        ends = {name: cycle for cycle, name, _, last in bench.beat_log if last}
        starts = {}
        for cycle, name, _, _ in bench.beat_log:
            starts.setdefault(name, cycle)
        gaps = [starts[blocks[i + 1].name] - ends[blocks[i].name] - 1 for i in range(2)]
        results[f"gap qm{qm}"] = {"idle_cycles": gaps}
        dut._log.info("Qm %d: %s idle cycles between blocks", qm, gaps)
    out = Path(os.environ.get("ENC_RM_RESULTS", "rates.json"))
    out.write_text(json.dumps(results, indent=1))
