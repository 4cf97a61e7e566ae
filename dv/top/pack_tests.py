import copy
import logging

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import btmodel
from env import regs
from env.apb_pins import apb_access_after_reset
from top_tests import (abort_job, bring_up, first_write_done, harq_reads, harq_span, harq_writes_to, region, run_seed,
                       segment_of, soft_hole, started)

LOG = logging.getLogger("cocotb.pack")

# lifting sizes by the largest pack they open: S = 8 up to Zc 48, 4 up to 96, 2 up to 192
SIZES = {
    1: {8: (24, 40, 64, 88, 112, 160, 200, 256, 320), 4: (400, 480, 640, 720, 800), 2: (960, 1200, 1400, 1600),
        1: (2000, 2400)},
    0: {8: (24, 40, 64, 120, 200, 400, 640, 960), 4: (1200, 1400, 1600, 2000), 2: (2400, 3000, 3840, 4000)},
}
ITER_CYCLES = {0: 348, 1: 232}
PRIMER_A = 2000


async def set_packing(tb, enable=True, max_slots=8):
    value = regs.pack_ctrl(enable, max_slots)
    await tb.write(regs.PACK_CTRL, value)
    seen = await tb.read(regs.PACK_CTRL) & (regs.PACK_ENABLE | regs.PACK_MAX_LOG_MASK)
    assert seen == value, f"PACK_CTRL reads {seen:#x} after a write of {value:#x}"


async def counters(tb):
    names = ("busy", "iterations", "blocks", "packs")
    return {name: [await tb.read(regs.core_counter(core, name)) for core in range(4)] for name in names}


def moved(before, after, name):
    return sum(after[name]) - sum(before[name])


def decoded_iterations(jobs):
    """Iterations of every decoded block of the jobs, from the model's prediction."""
    return [block.status.get("iterations", 0) for job in jobs for block in job.expected["prediction"].blocks
            if not block.status.get("aborted")]


def check_counters(before, after, jobs, packs=None, exact_iterations=False):
    """BLOCKS counts every decoded block, PACKS the packs and ITERATIONS the passes of packs.

    packs, where the test fixes them, lists the jobs of every pack, and the model's pack
    counters give PACKS and ITERATIONS exactly. Otherwise a pack's iterations lie between those
    of its longest block and the sum over its blocks, and equal the sum when every pack holds
    one block.
    """
    iterations = decoded_iterations(jobs)
    LOG.info("per core: %s", {name: [after[name][core] - before[name][core] for core in range(4)]
                              for name in ("blocks", "packs", "iterations", "busy")})
    blocks = moved(before, after, "blocks")
    started_packs = moved(before, after, "packs")
    passes = moved(before, after, "iterations")
    assert blocks == len(iterations), f"BLOCKS moved by {blocks}, {len(iterations)} blocks decoded"
    assert 0 < started_packs <= blocks, f"PACKS moved by {started_packs} for {blocks} blocks"
    if packs is not None:
        expected = btmodel.pack_counters(decoded_iterations(pack) for pack in packs)
        assert expected["blocks"] == blocks
        assert started_packs == expected["packs"], f"PACKS moved by {started_packs}, expected {expected['packs']}"
        assert passes == expected["iterations"], \
            f"ITERATIONS moved by {passes}, expected {expected['iterations']} for packs of {len(packs)}"
    elif exact_iterations:
        assert passes == sum(iterations), f"ITERATIONS moved by {passes}, blocks ran {sum(iterations)}"
    else:
        assert max(iterations) <= passes <= sum(iterations), \
            f"ITERATIONS moved by {passes} for blocks of {max(iterations)} to {sum(iterations)} iterations in all"
    for core in range(4):
        counts = [after[name][core] - before[name][core] for name in ("blocks", "packs")]
        assert counts[1] <= counts[0], f"core {core}: {counts[1]} packs for {counts[0]} blocks"
    return started_packs


def singles(jobs):
    return [[job] for job in jobs]


async def primers(bench, ring, iterations, count=4):
    """Single-block jobs too wide to share a core, which hold every core for a fixed decode.

    While they decode, no core is free, so the packs behind them close only when they are full
    or the next task cannot join. Returns once all of them decode.
    """
    tb = bench.tb
    jobs = []
    started_before = sum([await tb.read(regs.core_counter(core, "packs")) for core in range(4)])
    for _ in range(count):
        desc, transport = bench.prepare(PRIMER_A, 1, rate=0.5, snr_db=6.0, iter_limit=iterations, et_en=0)
        assert btmodel.pack_slots(segment_of(desc).zc) == 1
        jobs.append(await bench.submit(ring, desc, transport, doorbell=False))
    await tb.doorbell(ring)

    # A pack also closes while its own core has no pack decoding, which holds while the
    # core's next pack still loads, so the jobs behind wait until every primer decodes.
    await cores_decoding(tb, started_before + count)
    return jobs


async def cores_decoding(tb, count, limit=20_000):
    """Waits until PACKS shows count packs started since the last clear."""
    start = tb.cycles
    while sum([await tb.read(regs.core_counter(core, "packs")) for core in range(4)]) < count:
        await ClockCycles(tb.dut.clk, 20)
        assert tb.cycles - start < limit, f"fewer than {count} packs started"


async def submit_all(bench, ring, specs):
    """Prepares and posts jobs, then rings the doorbell once."""
    jobs = []
    for spec in specs:
        spec = dict(spec)
        if "prepared" in spec:
            desc, transport = spec.pop("prepared")
        else:
            a, bg2 = spec.pop("a"), spec.pop("bg2", 1)
            desc, transport = bench.prepare(a, bg2, **spec)
        jobs.append(await bench.submit(ring, desc, transport, doorbell=False))
    await bench.tb.doorbell(ring)
    return jobs


async def wait_started(tb, job, limit=50_000):
    start = tb.cycles
    while started(tb, job) is None:
        await ClockCycles(tb.dut.clk, 5)
        assert tb.cycles - start < limit, "the job's soft-bit reads did not start"


def small_spec(rng, sizes, **fields):
    spec = dict(a=int(rng.choice(sizes)), bg2=1, rate=float(rng.uniform(0.3, 0.7)), snr_db=float(rng.uniform(1.0, 6.0)))
    spec.update(fields)
    return spec


def output_record(tb, job):
    """What a job left in memory, without the fields that name its ring place."""
    seg = segment_of(job.desc)
    header = tb.header(job)
    for name in ("ring_index", "ring", "tag", "harq_slot", "generation"):
        header.pop(name)
    words = [tb.block_status(job, r) for r in range(seg.c)]
    harq = b""
    if job.desc.harq_en:
        harq = tb.harq_region(job.desc.harq_addr, seg.c * seg.harq_bytes)
    return tb.output(job), words, header, harq


@cocotb.test()
async def test_pack_every_size(dut):
    """Bursts of small jobs of mixed lifting sizes that fill packs of eight, four, two and one block."""
    bench = await bring_up(dut, seed=301, watchdog=400_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    before = await counters(tb)
    held = await primers(bench, 0, 12)

    # Each group opens with its widest block, so that the narrower ones behind it join. That block
    # runs twelve iterations, so its core stays busy until the next group's pack is full.
    specs, counts = [], []
    for bg2, size, count in ((1, 8, 8), (1, 4, 4), (1, 2, 2), (1, 1, 1), (0, 8, 8), (0, 4, 4), (0, 2, 2)):
        sizes = SIZES[bg2][size]
        group = [small_spec(rng, sizes, a=max(sizes), bg2=bg2, iter_limit=12, et_en=0)]
        group += [small_spec(rng, sizes + SIZES[bg2].get(size * 2, ()), bg2=bg2) for _ in range(count - 1)]
        for spec in group:
            spec["bg2"] = bg2
            if rng.random() < 0.3:
                spec.update(harq_en=1, harq_slot=len(specs))
        assert btmodel.pack_slots(btmodel.segment(group[0]["a"], bg2, 0, 2, 1, 0, 0).zc) == size
        specs += group
        counts.append(count)
    jobs = await submit_all(bench, 0, specs)
    await tb.wait_jobs(held + jobs, limit=300_000)
    await bench.sb.check(held + jobs)
    after = await counters(tb)
    zcs = [segment_of(job.desc).zc for job in jobs]
    LOG.info("lifting sizes %s", zcs)
    starts = np.cumsum([0] + counts)
    groups = [jobs[start:end] for start, end in zip(starts[:-1], starts[1:])]
    check_counters(before, after, held + jobs, packs=singles(held) + groups)


@cocotb.test()
async def test_pack_slot_parameters(dut):
    """Slots of one pack with their own factor tables, adaptive and fixed factors, limits, early
    termination on and off, and CRC16 and CRC24A, with every slot clean in one iteration and a
    hard decision that flips in the next."""
    bench = await bring_up(dut, seed=311, watchdog=400_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    before = await counters(tb)
    held = await primers(bench, 0, 12)

    # pack of eight on base graph 2, every slot different
    tables = [[16] * 16, [12] * 16, [int(v) for v in rng.integers(8, 17, 16)], [int(v) for v in range(16, 0, -1)],
              [10] * 16, [int(v) for v in rng.integers(1, 17, 16)], [14, 13, 12, 11] * 4, [9] * 16]
    options = [dict(iter_limit=8, et_en=1, adapt_en=0), dict(iter_limit=1, et_en=1, adapt_en=0),
               dict(iter_limit=12, et_en=0, adapt_en=1), dict(iter_limit=5, et_en=0, adapt_en=0),
               dict(iter_limit=31, et_en=1, adapt_en=1), dict(iter_limit=3, et_en=1, adapt_en=0),
               dict(iter_limit=10, et_en=1, adapt_en=1), dict(iter_limit=2, et_en=0, adapt_en=0)]
    specs = []
    for index, (table, option) in enumerate(zip(tables, options)):
        spec = dict(a=int(rng.choice(SIZES[1][8])) if index else 320, bg2=1, rate=0.5,
                    snr_db=float(rng.uniform(-1.0, 5.0)), norm=table, **option)
        specs.append(spec)

    # pack of two on base graph 1 with a CRC24A block and a CRC16 block
    specs += [dict(a=3840, bg2=0, rate=0.5, snr_db=2.0, iter_limit=6, et_en=1),
              dict(a=2400, bg2=0, rate=0.6, snr_db=1.0, iter_limit=9, et_en=1, adapt_en=1)]
    jobs = await submit_all(bench, 0, specs)

    # packs of eight, four and two whose slots are all clean after one iteration count, with
    # the factor dropping to 1 in the next, so that hard decisions flip if the decode went on
    clean = [await submit_all(bench, 0, clean_then_flip_specs(bench, count, a=a, g=3 * a))
             for count, a in ((8, 200), (4, 480), (2, 1200))]
    assert [btmodel.pack_slots(segment_of(group[0].desc).zc) for group in clean] == [8, 4, 2]
    await tb.wait_jobs(held + jobs + clean[-1], limit=300_000)
    clean_jobs = [job for group in clean for job in group]
    await bench.sb.check(held + jobs + clean_jobs)
    after = await counters(tb)
    crcs = [segment_of(job.desc).crc for job in jobs]
    assert "24A" in crcs and "16" in crcs, f"CRC kinds {crcs}"
    check_counters(before, after, held + jobs + clean_jobs, packs=singles(held) + [jobs[:8], jobs[8:]] + clean)


def clean_then_flip_specs(bench, count, a=200, g=600, snr_db=1.5, low=3, high=7):
    """Jobs whose block is clean with a matching CRC after the same iteration count k, and whose
    hard decisions change in iteration k + 1 when the factor there drops to 1.

    The candidates are found with the model, on the bench's own random stream.
    """
    by_count = {}
    for _ in range(60):
        desc, transport = bench.prepare(a, 1, g=g, snr_db=snr_db, norm=[16] * 16, iter_limit=12, et_en=1)
        seg = segment_of(desc)
        h = btmodel.combine(None, btmodel.rate_recover(transport.soft[0], seg, 0), seg)
        values = btmodel.decoder_input(h, seg)
        result = btmodel.decode_block(values, 1, seg.zc, seg.ils, 12, True, False, [16] * 16, seg.cb_crc, seg.kp)
        k = result.iterations
        if not result.passed or not low <= k <= high:
            continue
        table = [16] * k + [1] * (16 - k)
        stopped = btmodel.decode_block(values, 1, seg.zc, seg.ils, 12, True, False, table, seg.cb_crc, seg.kp)
        further = btmodel.decode_block(values, 1, seg.zc, seg.ils, k + 1, False, False, table, seg.cb_crc, seg.kp)
        if stopped.iterations != k or np.array_equal(stopped.hard, further.hard):
            continue
        desc.norm = table
        by_count.setdefault(k, []).append((desc, transport))
        if len(by_count[k]) == count:
            LOG.info("clean after %d iterations with a flip in the next: %d blocks", k, count)
            return [dict(prepared=entry) for entry in by_count[k]]
    raise AssertionError(f"no {count} blocks clean after one iteration count: {sorted(by_count.items())}")


def failing_spec(slot, a=200, bg2=1, **fields):
    """A new-data HARQ job that fails at a low signal-to-noise ratio, so that it writes back."""
    spec = dict(a=a, bg2=bg2, rate=0.5, snr_db=-3.0, iter_limit=3, et_en=0, harq_en=1, harq_slot=slot)
    spec.update(fields)
    return spec


def retx_spec(job, **fields):
    desc = job.desc
    spec = dict(a=desc.tbs, bg2=desc.bg2, g=desc.g, qm=desc.qm, rv=2, snr_db=1.0, bits=job.transport.a,
                iter_limit=8, et_en=1, harq_en=1, new_data=0, harq_slot=desc.harq_slot, harq_addr=desc.harq_addr)
    spec.update(fields)
    return spec


@cocotb.test()
async def test_pack_harq_retransmissions(dut):
    """Small retransmissions that combine in packs, and a retransmission whose process's write-back
    belongs to the open pack, which closes the pack before it."""
    bench = await bring_up(dut, seed=321, watchdog=400_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)

    # first transmissions, packed behind the primers, all failing
    held = await primers(bench, 0, 8)
    sizes = SIZES[1][8] + SIZES[1][4]
    firsts = await submit_all(bench, 0, [failing_spec(10 + index, a=int(rng.choice(sizes))) for index in range(6)])
    await tb.wait_jobs(held + firsts)
    await bench.sb.check(held + firsts)
    assert not any(job.expected["prediction"].blocks[0].status["pass"] for job in firsts)

    # retransmissions of five of them, then new data on a sixth slot and its own retransmission
    held = await primers(bench, 0, 10)
    retx = await submit_all(bench, 0, [retx_spec(job) for job in firsts[:5]])
    fresh = await submit_all(bench, 0, [failing_spec(20, a=160)])
    behind = await submit_all(bench, 0, [retx_spec(fresh[0], snr_db=2.0)])
    jobs = held + retx + fresh + behind
    await tb.wait_jobs(jobs, limit=300_000)
    await bench.sb.check(jobs)

    status = [job.expected["prediction"].blocks[0].status for job in retx + behind]
    assert all(entry["combined"] for entry in status), f"combined flags {[entry['combined'] for entry in status]}"
    start, end = region(fresh[0])
    written = first_write_done(tb, start, end)
    reads = harq_reads(tb, start, end)
    assert written is not None and reads and min(reads) > written, \
        f"the retransmission read its process at {reads}, the write-back's last response came at {written}"


@cocotb.test()
async def test_pack_long_slot(dut):
    """A slot that never converges, with the longest limit, on one core while small packs run on
    the others; the younger blocks, dispatched once all four decode, must not wait behind it.

    Budget: a block placed behind the long slot starts only when the long pack ends and then
    decodes for at least its own eight iterations (8 x 232 = 1,856 cycles on base graph 2), so its
    job would complete at least that long after the long job. Every younger job must therefore
    complete within 1,856 cycles of the long job's completion, which leaves the in-order drain of
    eight small jobs, about 150 cycles each at a 300-cycle memory latency, well inside it.
    """
    bench = await bring_up(dut, seed=331, watchdog=400_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    before = await counters(tb)
    budget = 8 * ITER_CYCLES[1]

    # three small jobs and the long one take the four cores, then two packs of younger jobs follow
    lead = [small_spec(rng, SIZES[1][8], iter_limit=8, et_en=0) for _ in range(3)]
    long_spec = dict(a=200, bg2=1, rate=0.5, snr_db=-4.0, iter_limit=31, et_en=1, adapt_en=1)
    younger = [small_spec(rng, SIZES[1][8], iter_limit=8, et_en=0) for _ in range(8)]
    jobs = await submit_all(bench, 0, lead + [long_spec])
    await cores_decoding(tb, 4)
    jobs += await submit_all(bench, 0, younger)
    await tb.wait_jobs(jobs, limit=300_000)
    await bench.sb.check(jobs)
    after = await counters(tb)
    check_counters(before, after, jobs)

    long_job = jobs[3]
    assert long_job.expected["prediction"].blocks[0].status["iterations"] == 31, "the long block converged"
    done = {job.index: [entry[0] for entry in tb.sys.b_log if entry[2] == job.desc.status_addr][0] for job in jobs}
    late = {job.index: done[job.index] - done[long_job.index] for job in jobs[4:]}
    LOG.info("younger jobs complete this many cycles after the long one: %s, budget %d", late, budget)
    assert max(late.values()) <= budget, f"younger jobs completed {late} cycles after the long one, budget {budget}"


@cocotb.test()
async def test_pack_long_slot_loading(dut):
    """The case of test_pack_long_slot with the younger jobs sent together with the long one, so
    that they are dispatched while the long pack still loads and its core decodes nothing yet.

    A closed pack counts as work from its close, loaded or loading, so no younger block may be
    placed behind the long one. The budget is that of test_pack_long_slot, 1,856 cycles after the
    long job's completion.
    """
    bench = await bring_up(dut, seed=333, watchdog=400_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    before = await counters(tb)
    budget = 8 * ITER_CYCLES[1]

    # three small jobs take three cores, then the long job and the younger ones follow at once
    lead = [small_spec(rng, SIZES[1][8], iter_limit=8, et_en=0) for _ in range(3)]
    long_spec = dict(a=200, bg2=1, rate=0.5, snr_db=-4.0, iter_limit=31, et_en=1, adapt_en=1)
    younger = [small_spec(rng, SIZES[1][8], iter_limit=8, et_en=0) for _ in range(8)]
    jobs = await submit_all(bench, 0, lead)
    await cores_decoding(tb, 3)
    jobs += await submit_all(bench, 0, [long_spec] + younger)

    # the younger jobs must start their reads before the long pack starts to decode
    start = tb.cycles
    while sum([await tb.read(regs.core_counter(core, "packs")) for core in range(4)]) < 4:
        await ClockCycles(tb.dut.clk, 10)
        assert tb.cycles - start < 20_000, "the long pack did not start"
    reads = started(tb, jobs[4])
    assert reads is not None and reads < tb.cycles, "the younger jobs arrived after the long pack started"

    await tb.wait_jobs(jobs, limit=300_000)
    await bench.sb.check(jobs)
    after = await counters(tb)
    check_counters(before, after, jobs)

    long_job = jobs[3]
    assert long_job.expected["prediction"].blocks[0].status["iterations"] == 31, "the long block converged"
    done = {job.index: [entry[0] for entry in tb.sys.b_log if entry[2] == job.desc.status_addr][0] for job in jobs}
    late = {job.index: done[job.index] - done[long_job.index] for job in jobs[4:]}
    LOG.info("younger jobs complete this many cycles after the long one: %s, budget %d", late, budget)
    assert max(late.values()) <= budget, f"younger jobs completed {late} cycles after the long one, budget {budget}"


@cocotb.test()
async def test_pack_small_and_large(dut):
    """Small blocks interleaved with blocks too wide to share a core, and with a two-block job."""
    bench = await bring_up(dut, seed=341, watchdog=400_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    await tb.start_ring(2)
    specs = []
    for index in range(10):
        if index % 3 == 2:
            specs.append(dict(a=int(rng.choice(SIZES[1][1])), bg2=1, rate=0.5, snr_db=float(rng.uniform(1.0, 5.0))))
        else:
            specs.append(small_spec(rng, SIZES[1][8] + SIZES[1][4]))
    specs.insert(5, dict(a=3840, bg2=1, g=7712, snr_db=4.0))
    jobs = await submit_all(bench, 0, specs[:6])
    jobs += await submit_all(bench, 2, specs[6:])
    await tb.wait_jobs(jobs, limit=300_000)
    await bench.sb.check(jobs)
    assert any(segment_of(job.desc).c == 2 for job in jobs)


def random_small(rng, slots):
    """A random one-block job small enough to share a core, which the block must accept."""
    while True:
        fields = dict(a=int(rng.choice(SIZES[1][8] + SIZES[1][4] + SIZES[1][2])), bg2=1,
                      qm=int(rng.choice((1, 2, 4, 6, 8))), snr_db=float(rng.uniform(0.0, 6.0)),
                      iter_limit=int(rng.integers(1, 13)), et_en=int(rng.random() < 0.8),
                      adapt_en=int(rng.random() < 0.3))
        if rng.random() < 0.2:
            fields.update(a=int(rng.choice(SIZES[0][8] + SIZES[0][4])), bg2=0)
        if rng.random() < 0.5:
            fields["norm"] = [int(v) for v in rng.integers(6, 17, 16)]
        seg = btmodel.segment(fields["a"], fields["bg2"], 0, fields["qm"], 1, 0, 0)
        step = fields["qm"]
        fields["g"] = step * max(seg.c, int(round(fields["a"] / rng.uniform(0.3, 0.8) / step)))
        if btmodel.segment(fields["a"], fields["bg2"], fields["g"], fields["qm"], 1, 0, 0,
                           fields["iter_limit"]).desc_error:
            continue
        if rng.random() < 0.4:
            fields.update(harq_en=1, harq_slot=next(slots))
        return fields


@cocotb.test()
async def test_pack_on_off(dut):
    """The same random jobs with packing enabled and disabled leave the same bytes in memory."""
    bench = await bring_up(dut, seed=run_seed(351), watchdog=600_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    slots = iter(range(1, 256))
    specs = [random_small(rng, slots) for _ in range(12)]

    waves = []
    for enable in (True, False):
        await set_packing(tb, enable)
        await tb.write(regs.CNT_CTRL, 1)
        before = await counters(tb)
        jobs = []
        for index, fields in enumerate(specs):
            fields = dict(fields)
            if waves:
                desc = copy.deepcopy(waves[0][index].desc)
                transport = waves[0][index].transport
                seg = segment_of(desc)
                tb.allocate(desc, transport.soft_bytes, harq_bytes=seg.c * seg.harq_bytes if desc.harq_en else 0)
                if desc.harq_en:
                    desc.harq_slot += 100
            else:
                a, bg2 = fields.pop("a"), fields.pop("bg2")
                desc, transport = bench.prepare(a, bg2, **fields)
            jobs.append(await bench.submit(0, desc, transport, doorbell=False))
        await tb.doorbell(0)
        await tb.wait_jobs(jobs, limit=300_000)
        await bench.sb.check(jobs)
        after = await counters(tb)
        check_counters(before, after, jobs, packs=None if enable else singles(jobs))
        waves.append(jobs)

    for packed, alone in zip(*waves):
        first, second = output_record(tb, packed), output_record(tb, alone)
        for name, one, other in zip(("output", "block words", "header", "HARQ buffer"), first, second):
            assert one == other, f"tag {packed.desc.tag:#x}: {name} differs between packing on and off"


@cocotb.test()
async def test_pack_ctrl(dut):
    """PACK_CTRL's reset value and fields, MAX_SLOTS at 1, 2, 4 and 8, and writes in mid-traffic."""
    bench = await bring_up(dut, seed=361, watchdog=600_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    fields = regs.PACK_ENABLE | regs.PACK_MAX_LOG_MASK
    assert await tb.read(regs.PACK_CTRL) & fields == regs.PACK_CTRL_RESET
    for value in (0x00, 0x01, 0x10, 0x21, 0x30, regs.PACK_CTRL_RESET):
        await tb.write(regs.PACK_CTRL, value)
        assert await tb.read(regs.PACK_CTRL) & fields == value, f"PACK_CTRL after a write of {value:#x}"

    # eight small jobs behind the primers make one pack of MAX_SLOTS blocks after another
    for max_slots in (1, 2, 4, 8):
        await set_packing(tb, True, max_slots)
        await tb.write(regs.CNT_CTRL, 1)
        before = await counters(tb)
        held = await primers(bench, 0, 8 + max_slots)
        jobs = await submit_all(bench, 0, [small_spec(rng, SIZES[1][8], iter_limit=6, et_en=int(rng.random() < 0.5))
                                           for _ in range(8)])
        await tb.wait_jobs(held + jobs, limit=300_000)
        await bench.sb.check(held + jobs)
        after = await counters(tb)
        packs = [jobs[start:start + max_slots] for start in range(0, 8, max_slots)]
        check_counters(before, after, held + jobs, packs=singles(held) + packs)

    # writes while packs form and decode; every block still decodes as alone
    await set_packing(tb, True, 8)
    jobs = []
    for wave in range(3):
        jobs += await submit_all(bench, 0, [small_spec(rng, SIZES[1][8] + SIZES[1][4]) for _ in range(6)])
        await ClockCycles(tb.dut.clk, int(rng.integers(100, 800)))
        await tb.write(regs.PACK_CTRL, regs.pack_ctrl(wave != 1, (2, 8, 4)[wave]))
    await tb.wait_jobs(jobs, limit=300_000)
    await bench.sb.check(jobs)


@cocotb.test()
async def test_pack_abort(dut):
    """Aborts of jobs whose block sits in the open pack, in a closed pack still loading, and in a
    decoding pack, where only that slot stops, writes nothing back, and the others run on."""
    bench = await bring_up(dut, seed=371, watchdog=600_000)
    tb, sb, rng = bench.tb, bench.sb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    held = await primers(bench, 0, 20)

    # open pack: three of eight slots filled while every core decodes
    specs = [small_spec(rng, SIZES[1][8], harq_en=1, harq_slot=30 + index, snr_db=-1.0, iter_limit=4, et_en=0)
             for index in range(3)]
    opened = await submit_all(bench, 0, specs)
    await wait_started(tb, opened[2])
    await ClockCycles(tb.dut.clk, 200)
    assert await abort_job(tb, opened[1]), "the abort of a block in the open pack found nothing"

    # closed pack: the fifth block fills the pack, and its job is aborted while it loads
    specs = [small_spec(rng, SIZES[1][8], harq_en=1, harq_slot=33 + index, snr_db=-1.0, iter_limit=4, et_en=0)
             for index in range(5)]
    closing = await submit_all(bench, 0, specs)
    await wait_started(tb, closing[4])
    assert await abort_job(tb, closing[4]), "the abort of a block in a loading pack found nothing"

    # decoding pack: a long slot among short ones, aborted once its pack runs
    specs = [dict(a=200, bg2=1, rate=0.5, snr_db=-4.0, iter_limit=31, et_en=0, harq_en=1, harq_slot=40)]
    specs += [small_spec(rng, SIZES[1][8], harq_en=int(index % 2), harq_slot=41 + index) for index in range(7)]
    decoding = await submit_all(bench, 0, specs)

    # A core may take its next pack before the running one ends, so PACKS alone does not show
    # that the pack decodes. Every primer has completed once both packs run.
    await tb.wait_jobs(held)
    await cores_decoding(tb, 6)
    await ClockCycles(tb.dut.clk, 3 * ITER_CYCLES[1])
    assert await abort_job(tb, decoding[0]), "the abort of a decoding slot found nothing"

    jobs = held + opened + closing + decoding
    await tb.wait_jobs(jobs, limit=300_000)
    await sb.check(jobs)
    for job in (opened[1], closing[4], decoding[0]):
        assert tb.block_status(job, 0)["aborted"] == 1 and tb.header(job)["aborted"] == 1
        assert not harq_writes_to(tb, *harq_span(job.desc)), f"tag {job.desc.tag:#x}: an aborted slot wrote back"
        assert (await tb.slot_info(job.desc.harq_slot))["state"] == regs.SLOT_INVALID
    assert not any(tb.block_status(job, 0)["aborted"] for job in jobs if job not in (opened[1], closing[4], decoding[0]))


@cocotb.test()
async def test_pack_abort_every_slot(dut):
    """A full pack of eight long blocks whose jobs are aborted one after another while it
    decodes, so that every lane slot stops aborted in turn while the others run on."""
    bench = await bring_up(dut, seed=373, watchdog=600_000)
    tb, sb, rng = bench.tb, bench.sb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    held = await primers(bench, 0, 20)
    specs = [small_spec(rng, SIZES[1][8], snr_db=-4.0, iter_limit=31, et_en=0, harq_en=1, harq_slot=60 + index)
             for index in range(8)]
    packed = await submit_all(bench, 0, specs)
    await tb.wait_jobs(held)
    await cores_decoding(tb, 5)
    for job in packed:
        await ClockCycles(tb.dut.clk, ITER_CYCLES[1] + ITER_CYCLES[1] // 2)
        assert await abort_job(tb, job), f"tag {job.desc.tag:#x}: the abort of a decoding slot found nothing"

    jobs = held + packed
    await tb.wait_jobs(jobs, limit=300_000)
    await sb.check(jobs)
    for job in packed:
        assert tb.block_status(job, 0)["aborted"] == 1 and tb.header(job)["aborted"] == 1
        assert not harq_writes_to(tb, *harq_span(job.desc)), f"tag {job.desc.tag:#x}: an aborted slot wrote back"
        assert (await tb.slot_info(job.desc.harq_slot))["state"] == regs.SLOT_INVALID


@cocotb.test()
async def test_pack_read_errors(dut):
    """A HARQ read error and a soft-bit read error each on one block of a pack."""
    bench = await bring_up(dut, seed=381, watchdog=600_000)
    tb, sb, rng = bench.tb, bench.sb, bench.rng
    await tb.start_ring(0)
    held = await primers(bench, 0, 6)
    firsts = await submit_all(bench, 0, [failing_spec(60 + index, a=int(rng.choice(SIZES[1][8])))
                                         for index in range(6)])
    await tb.wait_jobs(held + firsts)
    await sb.check(held + firsts)

    # retransmissions in one pack, the second with a HARQ read error, plus new data with a soft-bit error
    held = await primers(bench, 0, 10)
    jobs = []
    for index, first in enumerate(firsts):
        spec = retx_spec(first)
        a, bg2 = spec.pop("a"), spec.pop("bg2")
        desc, transport = bench.prepare(a, bg2, **spec)
        faults = {}
        if index == 1:
            start, _ = region(first)
            tb.harq.read_errors.append((start + 64, start + 128))
            faults["harq_read_errors"] = {0: (1,)}
        jobs.append(await bench.submit(0, desc, transport, doorbell=False, **faults))
    desc, transport = bench.prepare(320, 1, rate=0.4, snr_db=6.0, harq_en=1, harq_slot=70)
    hole = soft_hole(desc)
    assert hole is not None
    tb.sys.write(hole[0], bytes(32))
    tb.sys.read_errors.append(hole)
    jobs.append(await bench.submit(0, desc, transport, doorbell=False, soft_errors=(0,)))
    await tb.doorbell(0)
    await tb.wait_jobs(held + jobs, limit=300_000)
    await sb.check(held + jobs)
    tb.harq.read_errors.clear()
    tb.sys.read_errors.clear()

    flags = [tb.block_status(job, 0) for job in jobs]
    assert [entry["harq_rd_err"] for entry in flags] == [0, 1, 0, 0, 0, 0, 0]
    assert [entry["bus_err"] for entry in flags] == [0] * 6 + [1]
    for job in (jobs[1], jobs[6]):
        assert (await tb.slot_info(job.desc.harq_slot))["state"] == regs.SLOT_INVALID


@cocotb.test()
async def test_pack_reset(dut):
    """Reset while packs decode and form, with an APB read and a doorbell each in the first cycle
    after a reset, then packed traffic that decodes as the model does."""
    bench = await bring_up(dut, seed=391, watchdog=600_000)
    tb, sb, rng = bench.tb, bench.sb, bench.rng
    await tb.start_ring(0)
    await tb.write(regs.PACK_CTRL, regs.pack_ctrl(True, 4))

    # one pack decoding on every core and an open pack forming behind them
    lost = await submit_all(bench, 0, [small_spec(rng, SIZES[1][8], iter_limit=10, et_en=0, harq_en=1,
                                                  harq_slot=80 + index) for index in range(14)])
    await cores_decoding(tb, 4)
    await ClockCycles(tb.dut.clk, 400)
    assert not await tb.read(regs.STATUS) & 1, "no job was in flight at reset"
    for job in lost:
        tb.jobs.remove(job)
        sb.forget_harq(*harq_span(job.desc))

    tb.dut.rst_n.value = 0
    tb.sys.flush()
    tb.harq.flush()
    await ClockCycles(tb.dut.clk, 8)
    ok, value = await apb_access_after_reset(tb, regs.PACK_CTRL)
    assert ok, "the first access after reset did not complete"
    assert value & (regs.PACK_ENABLE | regs.PACK_MAX_LOG_MASK) == regs.PACK_CTRL_RESET, f"PACK_CTRL {value:#x}"
    assert not tb.reset_faults, f"outputs active during reset: {tb.reset_faults}"
    sb.reset()
    tb.ring_tail = [0] * 4
    tb.ring_sequence = [0] * 4
    for core in range(4):
        for name in ("busy", "iterations", "blocks", "packs"):
            assert await tb.read(regs.core_counter(core, name)) == 0, f"core {core} {name} not cleared by reset"
    for slot in range(80, 94):
        info = await tb.slot_info(slot)
        assert info["state"] == regs.SLOT_INVALID and info["generation"] == 0, f"slot {slot}: {info}"

    # a doorbell in the first cycle after a second reset, to a ring that reset disabled
    await tb.start_ring(0)
    more = await submit_all(bench, 0, [small_spec(rng, SIZES[1][8], iter_limit=10, et_en=0) for _ in range(10)])
    await cores_decoding(tb, 2)
    for job in more:
        tb.jobs.remove(job)
    tb.dut.rst_n.value = 0
    tb.sys.flush()
    tb.harq.flush()
    await ClockCycles(tb.dut.clk, 4)
    fetched = len(tb.sys.ar_log)
    ok, _ = await apb_access_after_reset(tb, regs.ring(0, regs.RING_TAIL), write=1)
    assert ok, "the doorbell in the first cycle after reset did not complete"
    sb.reset()
    tb.ring_tail = [0] * 4
    tb.ring_sequence = [0] * 4
    await ClockCycles(tb.dut.clk, 2000)
    assert len(tb.sys.ar_log) == fetched, "a disabled ring fetched a descriptor after reset"
    await tb.write(regs.ring(0, regs.RING_STATUS), 0xE)
    await tb.write(regs.IRQ_STATUS, 0x1FF)

    # packed traffic after the resets, with retransmissions that must restart
    await tb.start_ring(0)
    jobs = await submit_all(bench, 0, [small_spec(rng, SIZES[1][8] + SIZES[1][4]) for _ in range(10)])
    jobs += await submit_all(bench, 0, [retx_spec(job, harq_slot=job.desc.harq_slot) for job in lost[:3]])
    await tb.wait_jobs(jobs, limit=300_000)
    await sb.check(jobs)
    assert all(tb.header(job)["restarted"] for job in jobs[-3:])


async def small_jobs_run(bench, count):
    """The small-jobs targets: count one-block jobs submitted together, their completion time
    against count x 150 + 4,000 cycles from the doorbell, and the cores' busy cycles against a
    third of count times those of one such block decoded alone.
    """
    tb = bench.tb
    await tb.start_ring(0, size=128)
    fields = dict(g=1200, qm=2, iter_limit=8, et_en=0, harq_en=1, new_data=1, snr_db=3.0)

    # one block alone
    await tb.write(regs.CNT_CTRL, 1)
    alone = await submit_all(bench, 0, [dict(a=200, bg2=1, harq_slot=200, **fields)])
    await tb.wait_jobs(alone)
    await tb.quiesce()
    single = sum(await tb.busy_cycles())
    await bench.sb.check(alone)

    # the burst
    await tb.write(regs.CNT_CTRL, 1)
    before = await counters(tb)
    jobs = []
    for index in range(count):
        desc, transport = bench.prepare(200, 1, harq_slot=index, **fields)
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    doorbell = tb.cycles
    await tb.wait_jobs(jobs, limit=200_000)
    wb = tb.ring_wb_address(0)
    last = max(entry[0] for entry in tb.sys.b_log if entry[2] == wb)
    after = await counters(tb)
    busy = sum(after["busy"])
    elapsed = last - doorbell
    time_limit = count * 150 + 4000
    busy_limit = count * single / 3
    summary = (f"{count} small jobs: complete {elapsed} cycles after the doorbell (limit {time_limit}), "
               f"busy cycles {after['busy']} summed {busy} (limit {busy_limit:.0f}, one block alone {single}), "
               f"packs {after['packs']}, blocks {after['blocks']}")
    LOG.info("%s", summary)
    print(f"SMALL JOBS {summary}")
    with open("small_jobs.txt", "w") as handle:
        handle.write(summary + "\n")
    await bench.sb.check(jobs)
    check_counters(before, after, jobs)
    assert elapsed <= time_limit, f"small jobs completed in {elapsed} cycles, target {time_limit}"
    assert busy <= busy_limit, f"busy cycles {busy}, target {busy_limit:.0f}"


@cocotb.test()
async def test_pack_small_jobs(dut):
    """The small-jobs targets scaled to 32 jobs."""
    bench = await bring_up(dut, seed=401, watchdog=400_000)
    await small_jobs_run(bench, 32)


@cocotb.test()
async def test_pack_small_jobs_target(dut):
    """The small-jobs targets at 64 jobs, as the requirement states them."""
    bench = await bring_up(dut, seed=401, watchdog=600_000)
    await small_jobs_run(bench, 64)


@cocotb.test()
async def test_pack_random(dut):
    """Waves of random small jobs on four rings under random PACK_CTRL settings, with
    retransmissions of the HARQ jobs, every job against the model."""
    bench = await bring_up(dut, seed=run_seed(411), watchdog=3_000_000)
    tb, rng = bench.tb, bench.rng
    for ring in range(4):
        await tb.start_ring(ring)
    slots = iter(range(1, 256))
    previous = []
    for wave in range(4):
        enable, max_slots = bool(rng.random() < 0.8), int(rng.choice((1, 2, 4, 8)))
        await set_packing(tb, enable, max_slots)
        LOG.info("wave %d: packing %s, at most %d slots", wave, enable, max_slots)
        specs = [retx_spec(job, snr_db=float(rng.uniform(0.0, 4.0))) for job in previous
                 if job.desc.harq_en and rng.random() < 0.7]
        while len(specs) < 24:
            fields = random_small(rng, slots)
            if fields.get("harq_en"):
                fields.update(snr_db=float(rng.uniform(-2.0, 2.0)))
            specs.append(fields)
        order = rng.permutation(len(specs))
        jobs = []
        for index in order:
            spec = dict(specs[index])
            a, bg2 = spec.pop("a"), spec.pop("bg2")
            desc, transport = bench.prepare(a, bg2, **spec)
            jobs.append(await bench.submit(int(rng.integers(0, 4)), desc, transport, doorbell=False))
        for ring in range(4):
            await tb.doorbell(ring)
        await tb.wait_jobs(jobs, limit=1_000_000)
        await bench.sb.check(jobs)
        previous = [job for job in jobs if job.desc.new_data]
