"""cocotb tests of bt_rrec."""

import numpy as np

import cocotb

from rrec_bench import LLRS_PER_BEAT, POS_PER_BEAT, Bench, make_block, make_seg, py3gpp_supports

QM_VALUES = (1, 2, 4, 6, 8)
A_BG1 = (24, 120, 352, 800, 1800, 3200)
A_BG2 = (24, 64, 200, 480, 904, 2000)


def watchdog_for(blocks, slack=4.0):
    """Cycle budget: every beat in and out, stretched for stalls, plus per-block latency."""
    beats = sum(block.beats + block.out_beats + 2 * len(block.runs) for block in blocks)
    return int(slack * beats) + 200 * len(blocks) + 1000


def pick_e(rng, seg, low, high):
    """A multiple of Qm between low and high times the non-filler span."""
    span = seg.ncb - seg.f
    while True:
        symbols = int(rng.integers(max(1, int(low * span / seg.qm)), max(2, int(high * span / seg.qm)) + 1))
        e = symbols * seg.qm
        if e <= 16 * span and py3gpp_supports(seg, e):
            return e


def limited_lbrm(rng, a, bg2, qm, rv):
    """TBS_LBRM that limits Ncb to a random value between K - 2 Zc and N - 1."""
    full = make_seg(a, bg2, qm, qm, rv)
    low = full.k - 2 * full.zc
    target = int(rng.integers(low, full.n - 1))
    lbrm = -(-2 * target // 3)
    while (3 * lbrm) // 2 < low:
        lbrm += 1
    return lbrm


async def finish(bench, blocks, watchdog=None):
    await bench.run(watchdog or watchdog_for(blocks))
    return bench.check_runs(blocks)


@cocotb.test()
async def full_buffer_py3gpp(dut):
    """Every Qm and RV on both base graphs, E below and above Ncb, against py3gpp."""
    bench = Bench(dut, seed=11, in_gap=0.2, out_drop=0.2, blk_gap=0.3)
    rng = bench.rng
    await bench.reset()
    blocks = []
    index = 0
    for bg2 in (False, True):
        sizes = A_BG2 if bg2 else A_BG1
        for qm in QM_VALUES:
            for rv in range(4):
                for low, high in ((0.1, 0.95), (1.05, 4.0)):
                    a = sizes[index % len(sizes)]
                    index += 1
                    seg = make_seg(a, bg2, qm, qm, rv)
                    e = pick_e(rng, seg, low, high)
                    seg = make_seg(a, bg2, e, qm, rv)
                    err = bool(rng.random() < 0.15)
                    blocks.append(make_block(f"bg{2 if bg2 else 1} a{a} qm{qm} rv{rv} e{e}", seg, rng, "py3gpp", err=err))
    for a, bg2, e, qm, rv in ((8000, False, 30720, 6, 3), (3816, True, 21504, 8, 1)):
        seg = make_seg(a, bg2, e, qm, rv)
        blocks.append(make_block(f"full size bg{2 if bg2 else 1} qm{qm} rv{rv}", seg, rng, "py3gpp"))
    for block in blocks:
        bench.add(block)
    counts = await finish(bench, blocks)
    dut._log.info(f"{len(blocks)} blocks, segments per run: {counts}")


@cocotb.test()
async def limited_buffer_model(dut):
    """Limited circular buffers against the reference model, including RV3 wrapping the buffer."""
    bench = Bench(dut, seed=23, in_gap=0.25, out_drop=0.25, blk_gap=0.2)
    rng = bench.rng
    await bench.reset()
    blocks = []
    index = 0
    wraps = 0
    for bg2 in (False, True):
        sizes = A_BG2 if bg2 else A_BG1
        for qm in QM_VALUES:
            for rv in range(4):
                a = sizes[index % len(sizes)]
                index += 1
                lbrm = limited_lbrm(rng, a, bg2, qm, rv)
                seg = make_seg(a, bg2, qm, qm, rv, lbrm)
                e = pick_e(rng, seg, 0.3, 3.0)
                seg = make_seg(a, bg2, e, qm, rv, lbrm)
                assert seg.ncb < seg.n
                first = seg.k0 if seg.k0 < seg.kp - 2 * seg.zc else max(seg.k0, seg.k - 2 * seg.zc)
                wraps += rv == 3 and e > seg.ncb - first
                blocks.append(make_block(f"lbrm bg{2 if bg2 else 1} a{a} qm{qm} rv{rv} ncb{seg.ncb} e{e}", seg, rng, "model"))
    # k0 inside the filler, and Ncb ending at the filler
    seg = make_seg(24, True, 120, 2, 1, 134)
    assert seg.kp - 2 * seg.zc <= seg.k0 < seg.k - 2 * seg.zc
    blocks.append(make_block("k0 in filler", seg, rng, "model"))
    seg = make_seg(24, False, 96, 4, 3, 27)
    assert seg.ncb == seg.k - 2 * seg.zc
    blocks.append(make_block("ncb at filler end", seg, rng, "model"))
    for a, bg2, rv, lbrm in ((32, False, 3, 40), (32, True, 2, 43)):
        seg = make_seg(a, bg2, 16 * 8, 8, rv, lbrm)
        assert seg.kp - 2 * seg.zc <= seg.k0 < seg.ncb == seg.k - 2 * seg.zc
        blocks.append(make_block(f"k0 in filler at the end bg{2 if bg2 else 1}", seg, rng, "model"))
    seg = make_seg(8000, False, 40000, 8, 3, 13000)
    blocks.append(make_block("limited full size rv3", seg, rng, "model"))
    for block in blocks:
        bench.add(block)
    assert wraps >= 8, f"only {wraps} RV3 blocks wrap their buffer"
    counts = await finish(bench, blocks)
    dut._log.info(f"{len(blocks)} blocks, {wraps} RV3 wraps, segments per run: {counts}")


@cocotb.test()
async def review_cases(dut):
    """Three-segment runs, unaligned row starts at every Qm, and close repetition."""
    bench = Bench(dut, seed=37, in_gap=0.1, out_drop=0.1)
    rng = bench.rng
    await bench.reset()
    blocks = []

    seg = make_seg(24, True, 88, 2, 3)
    assert (seg.zc, seg.ncb, seg.k0, seg.f) == (7, 350, 301, 30)
    three = make_block("A24 RV3 QPSK E88", seg, rng, "py3gpp")
    assert three.runs == [1, 3, 1, 1]
    blocks.append(three)
    seg = make_seg(24, True, 728, 2, 3)
    blocks.append(make_block("A24 RV3 QPSK E728", seg, rng, "py3gpp"))

    # two runs of one row meet in a staging word
    seg = make_seg(8424, False, 16500, 2, 0)
    blocks.append(make_block("QPSK E16500", seg, rng, "py3gpp"))

    # symbols per row not a multiple of 32 and k0 off a word boundary
    for qm in QM_VALUES:
        for bg2, a, rv in ((False, 352, 1), (True, 200, 2)):
            seg = make_seg(a, bg2, qm, qm, rv)
            symbols = LLRS_PER_BEAT * int(rng.integers(1, 6)) + int(rng.integers(1, LLRS_PER_BEAT))
            seg = make_seg(a, bg2, qm * symbols, qm, rv)
            assert seg.k0 % LLRS_PER_BEAT
            blocks.append(make_block(f"unaligned qm{qm} bg{2 if bg2 else 1} e{qm * symbols}", seg, rng, "py3gpp"))

    # a span below 32 brings a position back within one run and the next
    for qm in QM_VALUES:
        seg = make_seg(24, True, 24 * qm if qm != 6 else 432, qm, 3, 38)
        assert seg.ncb - seg.f < LLRS_PER_BEAT
        blocks.append(make_block(f"small span qm{qm}", seg, rng, "model"))
        seg = make_seg(24, True, 432, qm if qm != 6 else 8, 0, 38)
        blocks.append(make_block(f"small span e432 qm{seg.qm}", seg, rng, "model"))

    # the largest sums, sixteen hits of +-127
    for fill, qm in ((127, 2), (-127, 8)):
        seg = make_seg(24, False, 16 * 128, qm, 2)
        block = make_block(f"sixteen hits {fill}", seg, rng, "model", fill=fill)
        assert np.abs(block.expected).max() == 16 * 127
        blocks.append(block)

    for block in blocks:
        bench.add(block)
    counts = await finish(bench, blocks)
    dut._log.info(f"segments per run: {counts}")
    assert counts.get(3, 0) > 0, "no three-segment run seen"
    dut._log.info(f"cover: {counts.get(3, 0)} three-segment runs, {sum(v for k, v in counts.items() if k > 3)} longer")


@cocotb.test()
async def heavy_stall(dut):
    """Back-to-back short blocks with long input gaps and output stalls."""
    bench = Bench(dut, seed=41, in_gap=0.6, out_drop=0.7, blk_gap=0.5)
    rng = bench.rng
    await bench.reset()
    blocks = []
    for index in range(30):
        bg2 = bool(index % 2)
        qm = QM_VALUES[index % len(QM_VALUES)]
        rv = int(rng.integers(0, 4))
        a = (A_BG2 if bg2 else A_BG1)[int(rng.integers(0, 4))]
        seg = make_seg(a, bg2, qm, qm, rv)
        seg = make_seg(a, bg2, pick_e(rng, seg, 0.05, 1.5), qm, rv)
        blocks.append(make_block(f"stall {index}", seg, rng, "model", err=bool(index % 3 == 0)))
    for block in blocks:
        bench.add(block)
    await finish(bench, blocks, watchdog_for(blocks, slack=12.0))


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in the middle of a block, then a block offered in the first cycle after reset."""
    bench = Bench(dut, seed=53, in_gap=0.2, out_drop=0.2)
    rng = bench.rng
    await bench.reset()
    for qm, stop in ((4, 90), (2, 400)):
        seg = make_seg(800, False, 6000, qm, 1)
        for _ in range(2):
            bench.add(make_block("abandoned", seg, rng, "model"))
        await bench.run(10_000, stop_after=stop)
        assert bench.check_queue, "traffic finished before the reset"
        await bench.reset(cycles=3)
        bench.clear()
        blocks = []
        for rv in (0, 3):
            seg = make_seg(200, True, 1200, 6, rv)
            blocks.append(make_block(f"after reset rv{rv}", seg, rng, "model"))
        for block in blocks:
            bench.add(block)
        bench.in_gap = bench.blk_gap = 0.0
        await finish(bench, blocks)
        bench.in_gap = 0.2


@cocotb.test()
async def rates_zc384(dut):
    """Sustained rates at Zc = 384, no stalls: 32 LLRs per cycle in, 64 positions per cycle out."""
    bench = Bench(dut, seed=67)
    rng = bench.rng
    await bench.reset()
    per_qm = {}
    for qm in QM_VALUES:
        bench.clear()
        blocks = []
        for rv in range(4):
            seg = make_seg(8000, False, 16896, qm, rv)
            blocks.append(make_block(f"rate qm{qm} rv{rv}", seg, rng, "model"))
        seg = make_seg(8000, False, 62400, qm, 3)
        blocks.append(make_block(f"rate qm{qm} rv3 repeated", seg, rng, "model"))
        for block in blocks:
            bench.add(block)
        await finish(bench, blocks)
        per_qm[qm] = blocks, list(bench.timeline)

    # short blocks are paced by the per-block parameter setup
    bench.clear()
    short = [make_block(f"short {index}", make_seg(24, True, 88, 2, 3), rng, "model") for index in range(8)]
    for block in short:
        bench.add(block)
    await finish(bench, short)
    starts = [next(cycle for kind, cycle, owner in bench.timeline if kind == "llr" and owner is block) for block in short]

    lines = [f"A = 24, E = 88 blocks: one every {(starts[-1] - starts[0]) / (len(starts) - 1):.1f} cycles"]
    for qm, (blocks, timeline) in per_qm.items():
        llr_cycles = [cycle for kind, cycle, _ in timeline if kind == "llr"]
        train_cycles = llr_cycles[-1] - llr_cycles[0] + 1
        train = sum(block.e for block in blocks) / train_cycles
        ideal = sum(block.beats + sum(block.runs) - len(block.runs) for block in blocks)
        assert train_cycles <= ideal, f"qm {qm}: {train_cycles} cycles for {len(blocks)} blocks, {ideal} ideal"
        for block in blocks:
            ins = [cycle for kind, cycle, owner in timeline if kind == "llr" and owner is block]
            outs = [cycle for kind, cycle, owner in timeline if kind == "sum" and owner is block]
            in_cycles = ins[-1] - ins[0] + 1
            out_cycles = outs[-1] - outs[0] + 1
            extra = sum(block.runs) - len(block.runs)
            lines.append(
                f"qm {qm} {block.name}: {block.e} LLRs in {in_cycles} cycles "
                f"({block.e / in_cycles:.2f} per cycle, {extra} extra segments), "
                f"{block.out_beats * POS_PER_BEAT} positions out in {out_cycles} cycles "
                f"({block.out_beats * POS_PER_BEAT / out_cycles:.2f} per cycle)"
            )
            assert in_cycles <= block.beats + extra, f"{block.name}: {in_cycles} input cycles"
            assert out_cycles == block.out_beats, f"{block.name}: {out_cycles} output cycles"
        lines.append(f"qm {qm}: {train:.2f} LLRs per cycle over {len(blocks)} back-to-back blocks")
    for line in lines:
        dut._log.info(line)
