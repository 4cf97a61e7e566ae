"""Cocotb tests of bt_dec against the reference model."""

import dataclasses

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge

import btmodel

from dec_bench import LIFTING_SIZES, SLOTS, Bench, codeword_block, random_block, settings

TARGET = {False: 379, True: 236}


def small_sizes(lanes):
    return [z for z in LIFTING_SIZES if z <= lanes]


def summary(dut, bench):
    passed = sum(1 for _, r in bench.results if r["pass"])
    aborted = sum(1 for _, r in bench.results if r["aborted"])
    checks = sum(1 for _, r in bench.results if r["check_pass"])
    dut._log.info(
        f"{len(bench.results)} blocks ended: {passed} passed, {aborted} aborted, "
        f"{checks} with a check pass, {bench.cycle} cycles"
    )


@cocotb.test()
async def random_llr(dut):
    """Random APP values on both base graphs and every lifting size of the build."""
    rng = np.random.default_rng(11)
    bench = Bench(dut, seed=11, end_stall=0.3, crc_stall=0.3)
    await bench.start()
    for bg2 in (False, True):
        for zc in small_sizes(settings()["lanes"]):
            bench.submit(
                random_block(
                    rng, bg2, zc,
                    iter_limit=int(rng.integers(1, 5)),
                    et_en=bool(rng.integers(0, 2)),
                    adapt_en=bool(rng.integers(0, 2)),
                    scale=float(rng.choice([6, 20, 60])),
                )
            )
    await bench.run_until_done()
    summary(dut, bench)


@cocotb.test()
async def codewords(dut):
    """py3gpp codewords with noise: early termination, adaptive and per-iteration factors."""
    rng = np.random.default_rng(12)
    bench = Bench(dut, seed=12, end_stall=0.2, crc_stall=0.2)
    await bench.start()
    for bg2 in (False, True):
        for zc in small_sizes(settings()["lanes"]):
            bench.submit(
                codeword_block(
                    rng, bg2, zc,
                    iter_limit=int(rng.integers(3, 9)),
                    et_en=bool(rng.integers(0, 4) > 0),
                    adapt_en=bool(rng.integers(0, 2)),
                    snr_db=float(rng.choice([1.0, 2.0, 4.0])),
                )
            )
    await bench.run_until_done()
    summary(dut, bench)
    if sum(1 for _, r in bench.results if r["pass"]) == 0:
        raise AssertionError("no codeword block passed; the test does not reach early termination")


@cocotb.test()
async def iteration_limits(dut):
    """Limit 1, limits reached without a clean iteration, and long runs past the table end."""
    rng = np.random.default_rng(13)
    bench = Bench(dut, seed=13, end_stall=0.5, crc_stall=0.5, crc_delay=(1, 200))
    await bench.start()
    sizes = small_sizes(settings()["lanes"])
    for bg2 in (False, True):
        zc = int(rng.choice(sizes))
        bench.submit(codeword_block(rng, bg2, zc, 1, True, False, snr_db=30.0, name="limit 1 clean"))
        bench.submit(random_block(rng, bg2, zc, 1, False, False, name="limit 1 noise"))
        bench.submit(random_block(rng, bg2, zc, 3, True, True, scale=30, name="no clean iteration"))
        bench.submit(codeword_block(rng, bg2, zc, 20, False, False, snr_db=0.5, name="twenty, no et"))
        bench.submit(codeword_block(rng, bg2, zc, 20, False, True, snr_db=0.5, name="twenty, adaptive"))
    await bench.run_until_done()
    summary(dut, bench)
    if not any(r["check_pass"] for _, r in bench.results):
        raise AssertionError("no block ran the check pass")


@cocotb.test()
async def crc_mismatch(dut):
    """Clean iterations whose CRC fails: decoding goes on, and slow CRC answers hold it back."""
    rng = np.random.default_rng(19)
    bench = Bench(dut, seed=19, crc_stall=0.3, crc_delay=(100, 900))
    await bench.start()
    sizes = small_sizes(settings()["lanes"])
    for bg2 in (False, True):
        for et_en in (True, False):
            zc = int(rng.choice(sizes))
            bench.submit(
                codeword_block(rng, bg2, zc, 5, et_en, bool(rng.integers(0, 2)), snr_db=30.0,
                               name="crc mismatch", break_crc=True)
            )
    await bench.run_until_done()
    summary(dut, bench)
    if any(r["pass"] or r["crc_ok"] or not r["syndrome_ok"] for _, r in bench.results):
        raise AssertionError("a block with a broken CRC did not end clean with a CRC failure")


@cocotb.test()
async def abort(dut):
    """Aborts in mid-block, while queued, and blocks that follow them."""
    rng = np.random.default_rng(14)
    bench = Bench(dut, seed=14, end_stall=0.2)
    await bench.start()
    sizes = small_sizes(settings()["lanes"])
    for trial in range(6):
        bg2 = bool(trial % 2)
        zc = int(rng.choice(sizes))
        victim = codeword_block(rng, bg2, zc, 8, False, False, snr_db=1.0, name=f"abort {trial}")
        victim.abort_after = int(rng.integers(1, 900))
        bench.submit(victim)
        if trial == 3:
            queued = random_block(rng, bg2, zc, 2, False, False, name="aborted while queued")
            queued.abort_after = 2
            bench.submit(queued)
        bench.submit(random_block(rng, not bg2, zc, 2, True, False, name=f"after abort {trial}"))
    await bench.run_until_done()
    summary(dut, bench)
    if sum(1 for _, r in bench.results if r["aborted"]) != 7:
        raise AssertionError("not every abort was reported")


@cocotb.test()
async def abort_while_waiting(dut):
    """A waiting block aborted behind one that stops in mid-pass, on the other base graph."""
    rng = np.random.default_rng(16)
    bench = Bench(dut, seed=16, end_stall=0.2)
    await bench.start()
    sizes = small_sizes(settings()["lanes"])
    for trial in range(8):
        bg2 = bool(trial % 2)
        zc = int(rng.choice(sizes))

        # the running block stops at a layer boundary, by early termination or by its own abort
        if trial < 4:
            running = codeword_block(rng, bg2, zc, 8, True, False, snr_db=6.0, name=f"early stop {trial}")
        else:
            running = codeword_block(rng, bg2, zc, 8, False, False, snr_db=1.0, name=f"stopped {trial}")
            running.abort_after = int(rng.integers(150, 700))
        bench.submit(running)
        waiting = random_block(rng, not bg2, zc, 2, False, False, name=f"aborted while waiting {trial}")
        waiting.abort_after = 2
        bench.submit(waiting)
        bench.submit(codeword_block(rng, bool(rng.integers(0, 2)), zc, 8, True, False, snr_db=4.0,
                                    name=f"after the waiting abort {trial}"))
    await bench.run_until_done()
    summary(dut, bench)
    if sum(1 for _, r in bench.results if r["aborted"]) != 12:
        raise AssertionError("not every abort was reported")


@cocotb.test()
async def reset_in_block(dut):
    """Reset in mid-decode, then blocks decode as after power-up."""
    rng = np.random.default_rng(15)
    bench = Bench(dut, seed=15)
    await bench.start()
    zc = small_sizes(settings()["lanes"])[-1]
    bench.submit(codeword_block(rng, False, zc, 6, False, False))
    for _ in range(700):
        await bench.step()
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    bench = Bench(dut, seed=16)
    await bench._quiet_inputs()
    for bg2 in (True, False):
        bench.submit(codeword_block(rng, bg2, zc, 4, True, False, snr_db=2.0))
    await bench.run_until_done()
    summary(dut, bench)


@cocotb.test()
async def rom_contention(dut):
    """Back-to-back blocks while another core keeps the shared rom busy."""
    rng = np.random.default_rng(17)
    bench = Bench(dut, seed=17, rom_load=0.9, end_stall=0.1)
    await bench.start()
    sizes = small_sizes(settings()["lanes"])
    for index in range(6):
        bench.submit(random_block(rng, bool(index % 2), int(rng.choice(sizes)), 1, True, False))
    await bench.run_until_done()
    summary(dut, bench)



@cocotb.test()
async def abort_at_pass_end(dut):
    """Aborts swept across the end of a pass, each followed by a block checked against the model."""
    rng = np.random.default_rng(21)
    bench = Bench(dut, seed=21)
    await bench.start()
    zc = small_sizes(settings()["lanes"])[-1]
    victim = codeword_block(rng, False, zc, 8, False, False, snr_db=0.5, name="calibration")
    follower = codeword_block(rng, True, zc, 8, True, False, snr_db=4.0)

    # without early termination the victim's passes take the same cycles in every trial
    bench.submit(victim)
    await bench.run_until_done()
    start = bench.started[id(victim)]
    pulse = [cycle for cycle in bench.iter_pulses if cycle > start][1] - start

    for lead in range(1, 61):
        trial = dataclasses.replace(victim, job=None, expect=None, name=f"abort {lead} before the pulse")
        trial.abort_after = pulse - lead
        bench.submit(trial)
        bench.submit(dataclasses.replace(follower, job=None, name=f"after the abort {lead} before the pulse"))
        await bench.run_until_done()
    summary(dut, bench)


class PaddedBench(Bench):
    """Fills each slot's input-buffer lanes at and above its Zc with random values, which the load must clear."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.pad_rng = np.random.default_rng(seed)

    def pack_columns(self, pack_):
        columns = super().pack_columns(pack_)
        width = self.lanes >> pack_.slots_log
        for g, block in enumerate(pack_.blocks):
            if block is None or block.zc == width:
                continue
            high = width - block.zc
            for index, word in enumerate(columns):
                pad = self.pad_rng.integers(-127, 128, high).astype(np.int16)
                pad[pad == 0] = -1
                junk = int.from_bytes((pad & 0xFF).astype(np.uint8).tobytes(), "little")
                columns[index] = word | (junk << (8 * (g * width + block.zc)))
        return columns


@cocotb.test()
async def lanes_above_zc(dut):
    """Input lanes at and above Zc hold junk; decoding and hard decisions ignore them."""
    rng = np.random.default_rng(20)
    bench = PaddedBench(dut, seed=20, end_stall=0.2)
    await bench.start()
    sizes = [z for z in small_sizes(settings()["lanes"]) if z < settings()["lanes"]]
    for bg2 in (False, True):
        for zc in (sizes[0], sizes[len(sizes) // 2], sizes[-1]):
            bench.submit(codeword_block(rng, bg2, zc, 4, True, False, snr_db=2.0))
            bench.submit(random_block(rng, bg2, zc, 2, False, bool(rng.integers(0, 2))))
    await bench.run_until_done()
    summary(dut, bench)


@cocotb.test()
async def full_size(dut):
    """Blocks at Zc = 384 on both base graphs; measures the cycles of one layered iteration."""
    rng = np.random.default_rng(18)
    bench = Bench(dut, seed=18)
    await bench.start()
    iterations = 4
    for bg2 in (False, True):
        bench.submit(codeword_block(rng, bg2, 384, iterations, False, False, snr_db=1.0, name="timing"))
    if settings().get("full_size_all", True):
        bench.submit(codeword_block(rng, False, 384, 6, True, True, snr_db=2.0, name="early stop"))
        bench.submit(random_block(rng, True, 352, 2, False, False, name="random"))
    await bench.run_until_done()
    summary(dut, bench)

    # one pulse per iteration: the gaps after the first iteration are whole iterations
    misses = []
    lines = []
    for bg2 in (False, True):
        block, record = [(b, r) for b, r in bench.results if b.name == "timing" and b.bg2 == bg2][0]
        first = max(record["start"], record["previous_end"])
        pulses = [c for c in bench.iter_pulses if first < c <= record["cycle"]]
        gaps = [b - a for a, b in zip(pulses, pulses[1:])]
        worst = max(gaps)
        dut._log.info(
            f"BG{2 if bg2 else 1} Zc 384: {worst} cycles per iteration "
            f"(gaps {gaps}, target {TARGET[bg2]})"
        )
        lines.append(f"bg{2 if bg2 else 1} zc 384: {worst} cycles per iteration, target {TARGET[bg2]}")
        if worst > TARGET[bg2]:
            misses.append(f"BG{2 if bg2 else 1}: {worst} > {TARGET[bg2]}")
    with open("iteration_cycles.txt", "w") as report:
        report.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if misses:
        raise AssertionError("iteration time above target: " + ", ".join(misses))


def pack_sizes(lanes, slots_log):
    return [z for z in LIFTING_SIZES if z <= lanes >> slots_log]


def mixed_block(rng, bg2, zc, name):
    """A random or noisy codeword block with its own limit, options and factor table."""
    limit = int(rng.integers(1, 9))
    et_en = bool(rng.integers(0, 4) > 0)
    adapt_en = bool(rng.integers(0, 2))
    if rng.integers(0, 3) == 0:
        return random_block(rng, bg2, zc, limit, et_en, adapt_en, scale=float(rng.choice([6, 20, 60])),
                            name=name)
    return codeword_block(rng, bg2, zc, max(2, limit), et_en, adapt_en,
                          snr_db=float(rng.choice([1.0, 2.0, 4.0, 8.0])), name=name)


async def run_packs(dut, seed, packs, **bench_options):
    rng = np.random.default_rng(seed)
    bench = PaddedBench(dut, seed=seed, **bench_options)
    await bench.start()
    lanes = settings()["lanes"]
    for index, (slots_log, fill, sizes) in enumerate(packs(rng, lanes)):
        bg2 = bool(rng.integers(0, 2))
        blocks = []
        for g in range(1 << slots_log):
            if g > 0 and rng.random() > fill:
                blocks.append(None)
                continue
            zc = int(rng.choice(sizes))
            blocks.append(mixed_block(rng, bg2, zc, f"pack {index} slot {g}"))
        bench.submit_pack(blocks, slots_log)
    await bench.run_until_done()
    summary(dut, bench)
    return bench


@cocotb.test()
async def packs_every_slot_count(dut):
    """Packs at S = 1, 2, 4 and 8 with mixed lifting sizes, limits, factor tables and options."""
    def packs(rng, lanes):
        for repeat in range(2):
            for slots_log in range(4):
                sizes = pack_sizes(lanes, slots_log)
                if sizes:
                    yield slots_log, 0.85, sizes
    await run_packs(dut, 31, packs, end_stall=0.2, crc_stall=0.3)


@cocotb.test()
async def packs_small_sizes(dut):
    """Lifting sizes 2 to 6 packed side by side, with slow CRC answers."""
    def packs(rng, lanes):
        for slots_log in range(4):
            sizes = [z for z in pack_sizes(lanes, slots_log) if z <= 6]
            if sizes:
                yield slots_log, 1.0, sizes
                yield slots_log, 1.0, sizes
    await run_packs(dut, 32, packs, crc_stall=0.5, crc_delay=(1, 300))


@cocotb.test()
async def packs_aborted_slot(dut):
    """One slot of a pack aborted in mid-decode while the others finish against the model."""
    rng = np.random.default_rng(33)
    bench = PaddedBench(dut, seed=33, end_stall=0.2)
    await bench.start()
    lanes = settings()["lanes"]
    for trial in range(4):
        slots_log = 1 + trial % 3
        sizes = pack_sizes(lanes, slots_log)
        bg2 = bool(trial % 2)
        blocks = [mixed_block(rng, bg2, int(rng.choice(sizes)), f"aborted pack {trial} slot {g}")
                  for g in range(1 << slots_log)]
        victim = int(rng.integers(0, 1 << slots_log))
        blocks[victim] = codeword_block(rng, bg2, blocks[victim].zc, 8, False, False, snr_db=0.5,
                                        name=f"aborted pack {trial} victim")
        blocks[victim].abort_after = int(rng.integers(20, 700))
        bench.submit_pack(blocks, slots_log)
    await bench.run_until_done()
    summary(dut, bench)
    if sum(1 for _, r in bench.results if r["aborted"]) != 4:
        raise AssertionError("not every aborted slot was reported")


def clean_then_flip_block(rng, bg2, zc, clean, name, attempts=40, batch=64):
    """A noisy codeword that the model finds clean with a matching CRC in iteration `clean`, and
    whose hard decisions of an information column change in the iteration after it.

    The factor table drops from 16 to 1 after iteration `clean`, which makes such a change
    likely; the search runs on the model only.
    """
    norm = [16] * clean + [1] * (16 - clean)
    limit = clean + 1 + int(rng.integers(0, 3))
    for _ in range(attempts):
        base = codeword_block(rng, bg2, zc, limit, True, False, snr_db=40.0, name=name)
        sign = np.where(base.app < 0, -1, 1)
        sigma = 10 ** (-float(rng.choice([0.0, 1.0])) / 20)
        noisy = sign + rng.normal(0, sigma, (batch,) + base.app.shape)
        apps = np.clip(np.round(noisy * 12), -127, 127).astype(np.int16)
        apps[:, :2] = 0
        filler = base.app == 127
        apps[:, filler] = 127
        stopped = btmodel.decode_batch(apps, bg2, zc, base.ils, limit, True, False, norm, base.crc_kind, base.kp)
        onward = btmodel.decode_batch(apps, bg2, zc, base.ils, clean + 1, False, False, norm)
        for index in range(batch):
            first, after = stopped[index], onward[index]
            if (first.iterations == clean and first.passed
                    and not np.array_equal(first.hard[:base.kb], after.hard[:base.kb])):
                return dataclasses.replace(base, app=apps[index].copy(), norm=norm, iter_limit=limit,
                                           et_en=True, adapt_en=False, expect=None)
    raise AssertionError(f"no clean-then-flip block found for bg{2 if bg2 else 1} zc {zc}")


async def run_clean_then_flip(dut, seed, packs, crc_delay):
    """Every slot of each pack clean in one iteration, a bit changing in the next, slow CRC answers."""
    rng = np.random.default_rng(seed)
    bench = Bench(dut, seed=seed, crc_delay=crc_delay)
    await bench.start()
    for index, (slots_log, sizes, clean) in enumerate(packs):
        bg2 = bool(index % 2 == 0)
        blocks = [clean_then_flip_block(rng, bg2, int(rng.choice(sizes)), clean, f"flip pack {index} slot {g}")
                  for g in range(1 << slots_log)]
        bench.submit_pack(blocks, slots_log)
    await bench.run_until_done()
    summary(dut, bench)
    wrong = [b.name for b, r in bench.results if not r["pass"]]
    if wrong:
        raise AssertionError(f"slots that did not pass: {wrong}")
    # the hazard is only exercised when the next iteration has rewritten the other bank
    differing = sum(1 for _, r in bench.results if r.get("other_bank_differs"))
    dut._log.info(f"{differing} of {len(bench.results)} slots ended with the other bank differing")
    if differing < len(bench.results) // 2:
        raise AssertionError(f"only {differing} slots ended with a differing other bank")


@cocotb.test()
async def packs_clean_then_flip(dut):
    """All slots clean together, a hard decision changing in the next iteration (design review P1)."""
    lanes = settings()["lanes"]
    packs = []
    for slots_log in (3, 2, 1, 0):
        sizes = [z for z in pack_sizes(lanes, slots_log) if z <= 6] or pack_sizes(lanes, slots_log)[:1]
        packs.append((slots_log, sizes, 3))
    await run_clean_then_flip(dut, 34, packs, crc_delay=(60, 400))


@cocotb.test()
async def packs_full_width(dut):
    """Packs on a full-size core: every S with lifting sizes up to W, small and large side by side."""
    def packs(rng, lanes):
        for slots_log in (3, 2, 1):
            sizes = pack_sizes(lanes, slots_log)
            yield slots_log, 1.0, sizes[:5] + sizes[-4:]
    bench = await run_packs(dut, 35, packs, end_stall=0.1, crc_stall=0.2)
    rng = np.random.default_rng(36)
    bench.crc_delay = (60, 400)
    bench.crc_stall = 0.0
    blocks = [clean_then_flip_block(rng, True, int(rng.choice([2, 5, 12, 28])), 3, f"flip slot {g}")
              for g in range(8)]
    bench.submit_pack(blocks, 3)
    await bench.run_until_done()
    summary(dut, bench)


@cocotb.test()
async def packs_random(dut):
    """Random packs: slot counts, fills, sizes, options, aborted slots and CRC and end stalls."""
    seed = settings().get("seed", 37)
    rng = np.random.default_rng(seed)
    bench = PaddedBench(dut, seed=seed, end_stall=0.3, crc_stall=0.3, crc_delay=(1, 200))
    await bench.start()
    lanes = settings()["lanes"]
    victims = 0
    for index in range(24):
        slots_log = int(rng.integers(0, 4))
        sizes = pack_sizes(lanes, slots_log)
        bg2 = bool(rng.integers(0, 2))
        blocks = []
        for g in range(1 << slots_log):
            if g > 0 and rng.random() < 0.2:
                blocks.append(None)
                continue
            zc = int(rng.choice(sizes))
            if rng.random() < 0.1:
                block = codeword_block(rng, bg2, zc, 8, False, False, snr_db=0.5, name=f"random {index} victim {g}")
                block.abort_after = int(rng.integers(10, 1000))
                victims += 1
            else:
                block = mixed_block(rng, bg2, zc, f"random {index} slot {g}")
            blocks.append(block)
        bench.submit_pack(blocks, slots_log)
    await bench.run_until_done()
    summary(dut, bench)
    if sum(1 for _, r in bench.results if r["aborted"]) != victims:
        raise AssertionError("not every aborted slot was reported")
