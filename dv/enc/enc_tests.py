import json
import os

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import btmodel
from btmodel import encoder
from btmodel.tables import LIFTING_SIZES
from enc_env import (BLOCKS, BUSY_CYCLES, DESC_ARID, ENC_ID_VALUE, JOBS, LOG, RING_STATUS_DESC_RD_ERR,
                     RING_STATUS_HALTED, RING_STATUS_TAIL_ERR, RING_STATUS_WR_ERR, bring_up, run_seed, valid_job)
from env import regs
from env.apb_pins import apb_access_after_reset
from env.axi_mem import high
from env.ring_bench import POISON

QM_VALUES = (1, 2, 4, 6, 8)
LARGE_A = 50520
LARGE_C = 6


def c_of(a, bg2):
    return btmodel.segment(a, bg2, 2, 2, 1, 0, 0).c


def fitting_g(rng, a, bg2, qm, layers, rate=None):
    step = qm * layers
    rate = float(rng.uniform(0.25, 0.9)) if rate is None else rate
    return step * max(c_of(a, bg2), int(round(a / rate / step)))


def sizes_by_lifting(bg2):
    found = {}
    for a in range(24, (8424 if not bg2 else 3824) + 1, 8):
        seg = btmodel.segment(a, bg2, 2, 2, 1, 0, 0)
        if seg.c == 1 and not seg.errors:
            found.setdefault(seg.zc, []).append(a)
    return found


def check_specs(specs):
    for spec in specs:
        seg = btmodel.segment(spec["a"], spec["bg2"], spec["g"], spec.get("qm", 2), spec.get("layers", 1),
                              spec.get("rv", 0), spec.get("tbs_lbrm", 0))
        assert not seg.errors, (spec, seg.errors)


async def run_batch(bench, specs, ring=0, one_doorbell=False):
    jobs = []
    for spec in specs:
        spec = dict(spec)
        desc, data = bench.prepare(spec.pop("a"), spec.pop("bg2"), spec.pop("g"), **spec)
        jobs.append(await bench.submit(ring, desc, data, doorbell=not one_doorbell))
    if one_doorbell:
        await bench.doorbell(ring)
    return jobs


async def run_and_check(bench, specs, ring=0, chunk=24, one_doorbell=False):
    """Jobs in chunks that fit the ring, each chunk waited for and checked."""
    for start in range(0, len(specs), chunk):
        jobs = await run_batch(bench, specs[start : start + chunk], ring, one_doorbell)
        await bench.wait_jobs(jobs)
        await bench.check(jobs)


@cocotb.test()
async def test_smoke(dut):
    """One base graph 2 job, every output bit and the header against the model."""
    bench = await bring_up(dut, watchdog=200_000)
    await bench.start_ring(0)
    job = await bench.run(0, 256, 1, 816, qm=2, tag=0x55)
    await bench.wait_jobs([job])
    await bench.check([job])
    assert job.checked["header"]["tag"] == 0x55 and job.checked["header"]["c"] == 1


async def lifting_sweep(dut, bg2, seed):
    bench = await bring_up(dut, seed=seed, watchdog=3_000_000)
    rng = bench.rng
    await bench.start_ring(0)
    found = sizes_by_lifting(bg2)
    specs = []
    for zc in LIFTING_SIZES:
        if zc not in found:
            continue
        # the smallest transport block that reaches this lifting size
        a = found[zc][0]
        qm = int(rng.choice(QM_VALUES))
        specs.append(dict(a=a, bg2=bg2, g=fitting_g(rng, a, bg2, qm, 1), qm=qm, rv=int(rng.integers(0, 4))))
    LOG.info("%d lifting sizes on base graph %d", len(specs), 2 if bg2 else 1)
    await run_and_check(bench, specs)


@cocotb.test()
async def test_lifting_sizes_bg1(dut):
    """Every lifting size of base graph 1 at its smallest A, down to Zc = 2 at A = 24."""
    await lifting_sweep(dut, False, 31)


@cocotb.test()
async def test_lifting_sizes_bg2(dut):
    """Every lifting size base graph 2 reaches, at its smallest A."""
    await lifting_sweep(dut, True, 32)


@cocotb.test()
async def test_random_jobs(dut):
    """Random jobs over every parameter on four rings, with input offsets and stalls."""
    seed = run_seed(51)
    bench = await bring_up(dut, seed=seed, watchdog=4_000_000)
    rng = bench.rng
    for ring in range(4):
        await bench.start_ring(ring)
    jobs = []
    for _ in range(40):
        spec = valid_job(rng)
        ring = int(rng.integers(0, 4))
        spec["offset"] = int(rng.integers(0, 64))
        jobs += await run_batch(bench, [spec], ring)
        if rng.random() < 0.3:
            await ClockCycles(dut.clk, int(rng.integers(1, 400)))
    await bench.wait_jobs(jobs, limit=3_000_000)
    await bench.check(jobs)
    order = bench.header_order(jobs)
    for ring in range(4):
        sequence = [job.sequence for job in order if job.ring == ring]
        assert sequence == sorted(sequence), f"ring {ring} completed out of order: {sequence}"


@cocotb.test()
async def test_segmented_jobs(dut):
    """C = 1 at the largest block of each graph and C > 1 on both graphs, with the E split."""
    bench = await bring_up(dut, seed=61, watchdog=3_000_000)
    await bench.start_ring(0)
    specs = [
        dict(a=8424, bg2=0, g=8448 * 2 + 6, qm=2),
        dict(a=3824, bg2=1, g=6000, qm=4, rv=1),
        dict(a=8456, bg2=0, g=2 * 3 * 4001, qm=2, layers=3, rv=2),
        dict(a=3832, bg2=1, g=3 * 8 * 401, qm=8, layers=1, rv=3),
        dict(a=20016, bg2=0, g=6 * 2 * 1667, qm=6, layers=2, rv=1),
        dict(a=11496, bg2=1, g=4 * 4 * 1001, qm=4, layers=4, rv=0),
    ]
    check_specs(specs)
    await run_and_check(bench, specs)


@cocotb.test()
async def test_crc_boundary(dut):
    """A = 3824 takes CRC16 and A = 3832 CRC24A, on both graphs."""
    bench = await bring_up(dut, seed=71, watchdog=2_000_000)
    await bench.start_ring(0)
    assert btmodel.segment(3824, 0, 2, 2, 1, 0, 0).crc == "16"
    assert btmodel.segment(3832, 0, 2, 2, 1, 0, 0).crc == "24A"
    specs = []
    for a in (3816, 3824, 3832, 3840):
        for bg2 in (0, 1):
            specs.append(dict(a=a, bg2=bg2, g=fitting_g(bench.rng, a, bg2, 2, 1, 0.6), qm=2))
    check_specs(specs)
    await run_and_check(bench, specs)


@cocotb.test()
async def test_bg2_short_info(dut):
    """Base graph 2 with Kb 6, 8 and 9, each after a job that leaves ones in columns 6 to 9."""
    bench = await bring_up(dut, seed=81, watchdog=2_000_000)
    await bench.start_ring(0)
    ones = dict(a=3000, bg2=1, g=6000, qm=2, data=bytes([0xFF]) * 375)
    specs = []
    for a, kb in ((24, 6), (104, 6), (176, 6), (200, 8), (544, 8), (552, 9), (624, 9)):
        seg = btmodel.segment(a, 1, 2, 2, 1, 0, 0)
        assert seg.kb == kb, (a, seg.kb)
        specs.append(dict(ones))
        specs.append(dict(a=a, bg2=1, g=fitting_g(bench.rng, a, 1, 2, 1, 0.4), qm=2,
                          rv=int(bench.rng.integers(0, 4)), data=bytes([0xFF]) * (a // 8)))
    check_specs(specs)
    await run_and_check(bench, specs, one_doorbell=True)


@cocotb.test()
async def test_rate_matching_edges(dut):
    """RV3 wraps with filler, repetition past Ncb - F, limited buffers, Qm = 6, E and G off bytes."""
    bench = await bring_up(dut, seed=91, watchdog=2_000_000)
    await bench.start_ring(0)
    specs = [
        # three-segment runs and a wrap through the filler at Zc = 7
        dict(a=24, bg2=1, g=88, qm=2, rv=3),
        dict(a=24, bg2=1, g=728, qm=2, rv=3),
        # repetition with E well above Ncb - F
        dict(a=24, bg2=1, g=4000, qm=2, rv=2),
        dict(a=200, bg2=0, g=2 * 16 * 300, qm=2, rv=1),
        # limited buffer at the smallest Zc of base graph 1 at RV3, and larger ones
        dict(a=24, bg2=0, g=200, qm=2, rv=3, tbs_lbrm=64),
        dict(a=4000, bg2=0, g=13000, qm=2, rv=3, tbs_lbrm=3000),
        dict(a=1000, bg2=1, g=3000 * 3, qm=6, layers=3, rv=2, tbs_lbrm=1400),
        # Qm = 6, and E and G not multiples of 8
        dict(a=1000, bg2=1, g=6 * 503, qm=6, rv=1),
        dict(a=8456, bg2=0, g=6 * 2 * 1501, qm=6, rv=3),
        dict(a=512, bg2=1, g=1001, qm=1, rv=0),
        dict(a=2048, bg2=0, g=2 * 4 * 557, qm=4, layers=2, rv=1),
    ]
    check_specs(specs)
    seg = btmodel.segment(24, 1, 4000, 2, 1, 2, 0)
    assert seg.e[0] > 3 * (seg.ncb - seg.f)
    await run_and_check(bench, specs)


@cocotb.test()
async def test_alternating_graphs(dut):
    """Back-to-back jobs of alternating base graphs under one doorbell, single and multi-block."""
    bench = await bring_up(dut, seed=101, watchdog=2_000_000)
    rng = bench.rng
    await bench.start_ring(0)
    specs = [valid_job(rng, bg2=index % 2, multi=index % 5 == 4) for index in range(16)]
    await run_and_check(bench, specs, one_doorbell=True)


@cocotb.test()
async def test_registers(dut):
    """Reset values, read-write registers, strobes and reads of write-only fields."""
    bench = await bring_up(dut, watchdog=200_000)
    assert await bench.read(regs.CTRL) == 0
    assert await bench.read(regs.AGE_LIMIT) == regs.AGE_LIMIT_RESET
    assert await bench.read(regs.IRQ_STATUS) == 0 and await bench.read(regs.IRQ_ENABLE) == 0
    assert (await bench.read(regs.STATUS)) & 0xF1 == 1
    for address in (regs.ABORT, regs.CNT_CTRL, BUSY_CYCLES, JOBS, BLOCKS):
        assert await bench.read(address) == 0, f"{address:#x} does not read 0"

    await bench.write(regs.AGE_LIMIT, 0x12345678)
    assert await bench.read(regs.AGE_LIMIT) == 0x12345678
    await bench.write(regs.AGE_LIMIT, 0xAABBCCDD, strobes=0b0101)
    assert await bench.read(regs.AGE_LIMIT) == 0x12BB56DD
    await bench.write(regs.IRQ_ENABLE, 0xFFFFFFFF)
    assert await bench.read(regs.IRQ_ENABLE) == 0xFF
    await bench.write(regs.IRQ_ENABLE, 0)
    fields = {regs.RING_BASE_LO: 0xFFFFFFC0, regs.RING_BASE_HI: 0xFF, regs.RING_SIZE: 0xFFFF,
              regs.RING_WB_LO: 0xFFFFFFFC, regs.RING_WB_HI: 0xFF, regs.IRQ_COUNT: 0xFF, regs.IRQ_TIMER: 0xFFFFFFFF}
    for ring in range(4):
        for offset, value in fields.items():
            await bench.write(regs.ring(ring, offset), 0xFFFFFFFF)
            seen = await bench.read(regs.ring(ring, offset))
            assert seen == value, f"ring {ring} offset {offset:#x}: {seen:#x}, expected {value:#x}"
        assert await bench.read(regs.ring(ring, regs.RING_HEAD)) == 0
        assert await bench.read(regs.ring(ring, regs.RING_STATUS)) & 0xF == 0
    await bench.write(regs.AGE_LIMIT, regs.AGE_LIMIT_RESET)

    # a ring configured after the sweep still encodes
    await bench.start_ring(2, size=8)
    job = await bench.run(2, 64, 0, 300, qm=2)
    await bench.wait_jobs([job])
    await bench.check([job])


@cocotb.test()
async def test_irq_and_counters(dut):
    """Completion interrupts with coalescing and the timer, and the three counters."""
    bench = await bring_up(dut, seed=111, watchdog=2_000_000)
    await bench.start_ring(0, irq_count=1)
    await bench.start_ring(1, irq_count=3, wb=False)
    await bench.start_ring(3, irq_count=255, irq_timer=3000)
    await bench.write(regs.IRQ_ENABLE, 0xB)

    # one completion, one interrupt, which waits for the head write's response
    job = await bench.run(0, 320, 1, 1000, qm=2)
    await bench.wait_jobs([job])
    assert not high(dut.irq), "interrupt before the head write's response"
    response = await wait_for(bench, lambda: head_response(bench, 0, 1))
    while not high(dut.irq):
        assert bench.sys.cycle - response < 200, \
            f"no interrupt after a completion on ring 0, IRQ_STATUS {await bench.read(regs.IRQ_STATUS):#x}"
        await ClockCycles(dut.clk, 1)
    LOG.info("ring 0 interrupt %d cycles after the head write's response", bench.sys.cycle - response)
    assert await bench.read(regs.IRQ_STATUS) & 0xF == 1
    await bench.write(regs.IRQ_STATUS, 1)
    await ClockCycles(dut.clk, 3)
    assert not high(dut.irq) and await bench.read(regs.IRQ_STATUS) == 0

    # three completions per interrupt on ring 1, without head write-back
    jobs = [await bench.run(1, 320, 1, 1000, qm=2) for _ in range(2)]
    await bench.wait_jobs(jobs)
    await ClockCycles(dut.clk, 400)
    assert await bench.read(regs.IRQ_STATUS) & 2 == 0, "ring 1 interrupt before its third completion"
    jobs.append(await bench.run(1, 320, 1, 1000, qm=2))
    await bench.wait_jobs(jobs)
    start = bench.cycles
    while not await bench.read(regs.IRQ_STATUS) & 2:
        assert bench.cycles - start < 2000, "ring 1 interrupt missing after three completions"
        await ClockCycles(dut.clk, 10)
    await bench.write(regs.IRQ_STATUS, 2)

    # the timer alone on ring 3, from the head write's response
    timed = await bench.run(3, 320, 1, 1000, qm=2)
    await bench.wait_jobs([timed])
    done = await wait_for(bench, lambda: head_response(bench, 3, 1))
    done += bench.cycles - bench.sys.cycle
    while not await bench.read(regs.IRQ_STATUS) & 8:
        assert bench.cycles - done < 8000, "ring 3 timer interrupt missing"
        await ClockCycles(dut.clk, 20)
    assert bench.cycles - done > 2000, f"ring 3 interrupt {bench.cycles - done} cycles after the head write"
    await bench.write(regs.IRQ_STATUS, 8)
    await bench.check([job] + jobs + [timed])

    # counters after five one-block jobs and a three-block job, then a clear
    assert await bench.read(JOBS) == 5
    assert await bench.read(BLOCKS) == 5
    assert await bench.read(BUSY_CYCLES) > 0
    multi = await bench.run(0, 20016, 0, 6 * 3000, qm=6)
    await bench.wait_jobs([multi])
    await bench.check([multi])
    assert await bench.read(JOBS) == 6 and await bench.read(BLOCKS) == 8
    busy = await bench.read(BUSY_CYCLES)
    await ClockCycles(dut.clk, 200)
    assert await bench.read(BUSY_CYCLES) == busy, "BUSY_CYCLES counts while idle"
    await bench.write(regs.CNT_CTRL, 1)
    for address in (BUSY_CYCLES, JOBS, BLOCKS):
        assert await bench.read(address) == 0, f"counter {address:#x} not cleared"
    await bench.write(regs.IRQ_STATUS, 0xFF)


DESC_ERRORS = [
    (dict(a=16, bg2=1, g=300), "A below 24"),
    (dict(a=1004, bg2=1, g=3000), "A not a multiple of 8"),
    (dict(a=1000, bg2=1, g=3000, qm=3), "Qm"),
    (dict(a=1000, bg2=1, g=3000, qm=0), "Qm"),
    (dict(a=1000, bg2=1, g=3000, layers=0), "layers"),
    (dict(a=1000, bg2=1, g=3000, layers=5), "layers"),
    (dict(a=1000, bg2=1, g=3001), "G not a multiple"),
    (dict(a=1000, bg2=1, g=1 << 26), "2^26"),
    (dict(a=20000, bg2=0, g=60000), "B not a multiple of C"),
    (dict(a=50520, bg2=0, g=10), "G' below C"),
    (dict(a=1000, bg2=1, g=3000, tbs_lbrm=100), "Ncb below"),
    (dict(a=1000, bg2=1, g=16 * 5176 + 2), "E above"),
    (dict(a=1000, bg2=1, g=3000, out_addr=0x10), "output address"),
    (dict(a=152 * 8424 + 8, bg2=0, g=10**6), "C above"),
]


@cocotb.test()
async def test_descriptor_errors(dut):
    """Every range rule: header with desc_err, no read, no output, and the next job exact."""
    bench = await bring_up(dut, seed=121, watchdog=2_000_000)
    await bench.start_ring(0)
    jobs = []
    for spec, reason in DESC_ERRORS:
        spec = dict(spec)
        a, bg2, g = spec.pop("a"), spec.pop("bg2"), spec.pop("g")
        desc, data = bench.prepare(a, bg2, g, data=bytes(min(a // 8, 4096)), **spec)
        prediction = encoder.predict_job(desc.pack(), data)
        assert prediction.desc_error and any(reason in text for text in prediction.errors), (spec, prediction.errors)
        jobs.append(await bench.submit(0, desc, data))
        jobs.append(await bench.run(0, 1000, 1, 3000, qm=2))
    await bench.wait_jobs(jobs)
    await bench.check(jobs)


@cocotb.test()
async def test_reserved_fields(dut):
    """Reserved descriptor words and address bits 63:40 set: the job encodes as without them."""
    bench = await bring_up(dut, seed=127, watchdog=1_000_000)
    await bench.start_ring(0)
    jobs = []
    for bg2, a, g in ((1, 1000, 3000), (0, 8456, 2 * 9001)):
        desc, data = bench.prepare(a, bg2, g, qm=2)
        desc.extra = {0x14: (-1, 4), 0x30: (-1, 8), 0x38: (-1, 8), 0x1D: (-1, 3), 0x25: (-1, 3), 0x2D: (-1, 3)}

        # the decoder's fields in the shared words, with every reserved bit set
        desc.extra[0x00] = (desc.tag | desc.bg2 << 24 | 0xFF << 16 | 0x7F << 25, 4)
        desc.extra[0x04] = (desc.tbs | 0xFF << 24, 4)
        desc.extra[0x0C] = (desc.qm | desc.layers << 4 | desc.rv << 8 | 1 << 7 | 0x3F << 10 | 0xFFFF << 16, 4)
        fields = encoder.unpack_enc_descriptor(desc.pack())
        for name in ("in_addr", "out_addr", "status_addr"):
            assert fields[name] == getattr(desc, name) | 0xFFFFFF << 40, name
        jobs.append(await bench.submit(0, desc, data))
    await bench.wait_jobs(jobs)
    await bench.check(jobs)


@cocotb.test()
async def test_output_address_misaligned(dut):
    """An out_addr off 32 bytes is a descriptor error: header only, nothing read, and the next job exact."""
    bench = await bring_up(dut, seed=123, watchdog=1_000_000)
    await bench.start_ring(0)
    desc, data = bench.prepare(1000, 1, 3000, data=bytes(125), out_addr=0x10)
    prediction = encoder.predict_job(desc.pack(), data)
    assert prediction.desc_error and "output address not 32-byte aligned" in prediction.errors
    jobs = [await bench.submit(0, desc, data), await bench.run(0, 1000, 1, 3000, qm=2)]
    await bench.wait_jobs(jobs)
    await bench.check(jobs)


@cocotb.test()
async def test_status_address_misaligned(dut):
    """A status_addr off 32 bytes: header at its 32-byte beat, nothing read, and the next job exact."""
    bench = await bring_up(dut, seed=125, watchdog=1_000_000)
    await bench.start_ring(0)
    desc, data = bench.prepare(1000, 1, 3000, data=bytes(125), status_addr=0x8)
    prediction = encoder.predict_job(desc.pack(), data)
    assert prediction.desc_error and prediction.header_address == desc.status_addr - 8
    jobs = [await bench.submit(0, desc, data), await bench.run(0, 1000, 1, 3000, qm=2)]
    await bench.wait_jobs(jobs)
    await bench.check(jobs)
    if bench.written(desc.status_addr - 8, 0x100)[32:].any():
        bench.fail("bytes written past the header of the misaligned status address")
    assert not bench.failures, bench.failures[0]


@cocotb.test()
async def test_descriptor_read_error(dut):
    """Error response on a descriptor read: ring halted, desc_rd_err, interrupt, re-enable clears it."""
    bench = await bring_up(dut, seed=131, watchdog=2_000_000)
    await bench.start_ring(1, size=16)
    await bench.write(regs.IRQ_ENABLE, 0x20)
    good = [await bench.run(1, 400, 1, 1200, qm=2) for _ in range(2)]
    await bench.wait_jobs(good)
    await bench.check(good)
    bad_index = bench.ring_tail[1]
    address = bench.ring_base(1) + 64 * bad_index
    bench.sys.read_errors.append((address, address + 64))
    desc, data = bench.prepare(400, 1, 1200, qm=2)
    lost = await bench.submit(1, desc, data)
    start = bench.cycles
    while not await bench.read(regs.ring(1, regs.RING_STATUS)) & RING_STATUS_DESC_RD_ERR:
        assert bench.cycles - start < 20_000, "no desc_rd_err"
        await ClockCycles(dut.clk, 20)
    status = await bench.read(regs.ring(1, regs.RING_STATUS))
    assert status & RING_STATUS_HALTED, f"ring not halted: {status:#x}"
    assert (await bench.read(regs.STATUS)) >> 4 & 0xF == 2
    await ClockCycles(dut.clk, 4)
    assert high(dut.irq) and await bench.read(regs.IRQ_STATUS) & 0x20
    assert await bench.read(regs.ring(1, regs.RING_HEAD)) == bad_index
    await bench.quiesce()
    assert bench.sys.read(lost.desc.status_addr, 32) == bytes([0xA5]) * 32, "header written for an unread descriptor"
    bench.sys.read_errors.clear()
    await bench.write(regs.ring(1, regs.RING_STATUS), RING_STATUS_DESC_RD_ERR)
    await bench.write(regs.IRQ_STATUS, 0xFF)

    # enabling the ring again clears the halt and starts it at index 0
    await bench.start_ring(1, size=16)
    assert await bench.read(regs.ring(1, regs.RING_STATUS)) & RING_STATUS_HALTED == 0
    bench.jobs = []
    after = [await bench.run(1, 400, 1, 1200, qm=2) for _ in range(2)]
    await bench.wait_jobs(after)
    await bench.check(after)


@cocotb.test()
async def test_input_read_error(dut):
    """Error response on a transport-block read: bytes as returned, bus_err, next job exact."""
    bench = await bring_up(dut, seed=141, watchdog=2_000_000)
    await bench.start_ring(0)
    jobs = []
    for a, bg2, g, qm in ((2048, 1, 5000, 2), (20016, 0, 6 * 3001, 6)):
        desc, data = bench.prepare(a, bg2, g, qm=qm, offset=5)
        start = desc.in_addr - desc.in_addr % 32 + 64
        bench.sys.read_errors.append((start, start + 64))
        job = await bench.submit(0, desc, data)
        job.read_error = True
        jobs.append(job)
        jobs.append(await bench.run(0, 1000, 1, 3000, qm=2))
    await bench.wait_jobs(jobs)
    await bench.check(jobs)
    for job in jobs:
        assert job.checked["header"]["bus_err"] == int(job.read_error)


@cocotb.test()
async def test_write_errors(dut):
    """Error responses on an output, a header and a head write: bus_err where possible, halt, interrupt."""
    bench = await bring_up(dut, seed=151, watchdog=2_000_000)
    await bench.write(regs.IRQ_ENABLE, 0xF0)
    for ring, target in ((0, "output"), (1, "header"), (2, "head")):
        await bench.start_ring(ring, size=8)
        desc, data = bench.prepare(2048, 1, 6000, qm=2)
        if target == "output":
            region = (desc.out_addr + 32, desc.out_addr + 64)
        elif target == "header":
            region = (desc.status_addr, desc.status_addr + 32)
        else:
            region = (bench.ring_wb_address(ring), bench.ring_wb_address(ring) + 4)
        bench.sys.write_errors.append(region)
        job = await bench.submit(ring, desc, data)
        job.write_error = target != "head"
        start = bench.cycles
        while not await bench.read(regs.ring(ring, regs.RING_STATUS)) & RING_STATUS_WR_ERR:
            assert bench.cycles - start < 40_000, f"no wr_err after the {target} write error"
            await ClockCycles(dut.clk, 20)
        assert await bench.read(regs.ring(ring, regs.RING_STATUS)) & RING_STATUS_HALTED, f"{target}: not halted"
        await ClockCycles(dut.clk, 4)
        assert high(dut.irq) and await bench.read(regs.IRQ_STATUS) >> 4 & (1 << ring), f"{target}: no interrupt"
        await bench.quiesce()
        bench.sys.write_errors.clear()
        header = encoder.unpack_enc_header(bench.sys.read(desc.status_addr, 32))
        prediction = bench.predict(job)
        seen = bench.sys.read(desc.out_addr, job.out_length)
        if target == "output":
            assert header["bus_err"] == 1, f"output error not in the header: {header}"
            assert seen[:32] == prediction.output[:32] and seen[64:] == prediction.output[64:], "output bytes differ"
        elif target == "header":
            assert bench.sys.read(desc.status_addr, 32) == bytes([0xA5]) * 32
            assert seen == prediction.output, "output bytes differ"
        else:
            assert bench.ring_head_in_memory(ring) == 0, "head written despite its error response"
            bench.check_job(job)
        bench.jobs.remove(job)

        # the halted ring fetches nothing more until it is enabled again
        queued = await bench.run(ring, 400, 1, 1200, qm=2)
        await ClockCycles(dut.clk, 3000)
        assert not any(entry[2] == bench.ring_base(ring) + 64 * queued.index for entry in bench.sys.ar_log), \
            "descriptor fetched from a halted ring"
        bench.jobs.remove(queued)
        await bench.write(regs.ring(ring, regs.RING_STATUS), RING_STATUS_WR_ERR)
        await bench.write(regs.IRQ_STATUS, 0xFF)
        await bench.start_ring(ring, size=8)
        clean = await bench.run(ring, 1000, 1, 3000, qm=2)
        await bench.wait_jobs([clean])
        await bench.check([clean])


@cocotb.test()
async def test_doorbell_and_apb_errors(dut):
    """Doorbell tail not below RING_SIZE, and PSLVERR on unmapped and decoder-only offsets."""
    bench = await bring_up(dut, seed=161, watchdog=1_000_000)
    await bench.start_ring(0, size=8)
    await bench.write(regs.IRQ_ENABLE, 0x10)
    await bench.write(regs.ring(0, regs.RING_TAIL), 8)
    await ClockCycles(dut.clk, 4)
    assert await bench.read(regs.ring(0, regs.RING_TAIL)) == 0, "out-of-range tail taken"
    assert await bench.read(regs.ring(0, regs.RING_STATUS)) & RING_STATUS_TAIL_ERR
    assert high(dut.irq) and await bench.read(regs.IRQ_STATUS) & 0x10
    await bench.write(regs.ring(0, regs.RING_STATUS), RING_STATUS_TAIL_ERR)
    await bench.write(regs.IRQ_STATUS, 0x10)
    await ClockCycles(dut.clk, 3)
    ring_status = await bench.read(regs.ring(0, regs.RING_STATUS))
    irq_status = await bench.read(regs.IRQ_STATUS)
    assert not high(dut.irq), f"interrupt still high, IRQ_STATUS {irq_status:#x}, RING_STATUS {ring_status:#x}"

    age = await bench.read(regs.AGE_LIMIT)
    unmapped = [0x01C, 0x028, 0x02C, 0x030, 0x034, 0x03C, 0x040, 0x07C, 0x08C, 0x090, 0x0FC,
                regs.ring(0, 0x2C), regs.ring(3, 0x3C), 0x200, 0x1000, 0xFFFC]
    for address in unmapped:
        await bench.write(address, 0xFFFFFFFF, error=True)
        await bench.read(address, error=True)
    assert await bench.read(regs.AGE_LIMIT) == age
    assert await bench.read(regs.CTRL) == 1

    # the ring still works after the errors
    job = await bench.run(0, 1000, 1, 3000, qm=2)
    await bench.wait_jobs([job])
    await bench.check([job])


def first_read_cycle(bench, job):
    start = job.desc.in_addr - job.desc.in_addr % 32
    for cycle, ident, address, beats in bench.sys.ar_log:
        if start <= address < job.desc.in_addr + job.desc.tbs // 8:
            return cycle
    return None


def first_write_cycle(bench, job):
    for cycle, ident, address, beats in bench.sys.aw_log:
        if job.desc.out_addr <= address < job.desc.out_addr + job.out_length:
            return cycle
    return None


def head_response(bench, ring, count):
    """Cycle of the count-th write response to the ring's head write-back word."""
    address = bench.ring_wb_address(ring)
    cycles = [cycle for cycle, ident, start, error, index in bench.sys.b_log if start <= address < start + 32]
    return cycles[count - 1] if len(cycles) >= count else None


async def wait_for(bench, probe, limit=200_000):
    start = bench.cycles
    while probe() is None:
        assert bench.cycles - start < limit, "event never seen"
        await ClockCycles(bench.dut.clk, 1)
    return probe()


# jobs fetched before the ring's last enable

# The interface gives no time from a header's write response to RING_HEAD, so a read may lag
# the completion by this many cycles, as the interrupt does in test_irq_and_counters.
HEAD_SLACK = 200

# cycles from the last descriptor beat to the disable, for the descriptor to become a job
FETCH_MARGIN = 100


async def count_descriptor_reads(bench, seen):
    """Appends the memory's cycle of the last beat of every descriptor read to seen."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        if high(dut.sys_rvalid) and high(dut.sys_rready) and high(dut.sys_rlast) \
                and int(dut.sys_rid.value) == DESC_ARID:
            seen.append(bench.sys.cycle)


def header_response(bench, job):
    status = job.desc.status_addr & ~31
    for cycle, ident, address, error, index in bench.sys.b_log:
        if status <= address < status + 32:
            return cycle
    return None


def head_writes(bench, ring):
    """(AW cycle, response cycle, value) of every head write-back of the ring, in issue order."""
    address = bench.ring_wb_address(ring)
    responses = {index: cycle for cycle, ident, start, error, index in bench.sys.b_log}
    writes = []
    for index, cycle, start, data in bench.sys.write_log:
        if start == address:
            writes.append((bench.sys.aw_log[index][0], responses.get(index), int.from_bytes(data, "little")))
    return writes


def header_issue(bench, job):
    """Cycle in which the job's header write address was accepted."""
    status = job.desc.status_addr & ~31
    for cycle, ident, address, beats in bench.sys.aw_log:
        if status <= address < status + 32:
            return cycle
    return None


async def read_heads(bench, ring, jobs, limit=300_000):
    """RING_HEAD in every transfer until every job's header is answered, as (cycle before, cycle after, value)."""
    reads = []
    start = bench.cycles
    while any(header_response(bench, job) is None for job in jobs):
        before = bench.sys.cycle
        value = await bench.read(regs.ring(ring, regs.RING_HEAD))
        reads.append((before, bench.sys.cycle, value))
        assert bench.cycles - start < limit, "jobs did not complete"
    return reads


def model_heads(bench, model, tokens, jobs):
    """The ring model's head after each completion that moves it, as (header response cycle, head).

    tokens maps a job's ring sequence to the model's token from its fetch.
    """
    timeline = []
    for job in sorted(jobs, key=lambda job: header_response(bench, job)):
        if model.complete(tokens[job.sequence]):
            timeline.append((header_response(bench, job), model.head))
    return timeline


def head_at(timeline, cycle):
    heads = [head for moved, head in timeline if moved <= cycle]
    return heads[-1] if heads else 0


def check_head_reads(bench, ring, reads, timeline):
    """Each read shows a head the model had reached by its access, and none it had left HEAD_SLACK cycles before."""
    for before, after, value in reads:
        most = head_at(timeline, after)
        least = head_at(timeline, before - HEAD_SLACK - 1)
        if not least <= value <= most:
            bench.fail(f"ring {ring}: RING_HEAD read {value} in cycles {before} to {after}, expected {least} to {most} "
                       f"with the model's heads (header response cycle, head) {timeline}")
            break
    values = [value for _, _, value in reads]
    if values != sorted(values):
        bench.fail(f"ring {ring}: RING_HEAD went back, reads {sorted(set(values))}")
    first_moved = next((after for _, after, value in reads if value >= 1), None)
    LOG.info("first RING_HEAD read above 0 in cycle %s", first_moved)


def check_head_writes(bench, ring, model, timeline):
    """Head write-backs carry a rising run of the model's heads, each after the completion that reached it."""
    writes = head_writes(bench, ring)
    written = [value for _, _, value in writes]
    expected = model.head_writes
    LOG.info("head write-back values %s", written)
    rising = written == sorted(set(written)) and set(written) <= set(expected)
    if not written or written[-1] != expected[-1] or not rising:
        bench.fail(f"ring {ring}: head write-back values {written}, expected a rising run of {expected} "
                   f"ending at {expected[-1]}")
    reached = dict((head, cycle) for cycle, head in reversed(timeline))
    for issued, _, value in writes:
        if value in reached and issued < reached[value]:
            bench.fail(f"ring {ring}: head {value} written in cycle {issued}, before the header response in cycle "
                       f"{reached[value]} that reached it")
    return writes


async def check_interrupt(bench, ring, model, timeline, writes, since):
    """The interrupt rises after the response of the head write that covers the model's first signal."""
    signal = model.signals[0]
    reached = dict((head, cycle) for cycle, head in reversed(timeline))
    covering = next((response for _, response, value in writes if value == signal), None)
    offset = bench.cycles - bench.sys.cycle
    rises = [cycle - offset for cycle, level in bench.irq_log if level and cycle > since]
    if not rises or rises[0] < reached[signal] or covering is None or not covering <= rises[0] <= covering + HEAD_SLACK:
        bench.fail(f"ring {ring}: interrupt rises in cycles {rises}, expected the first after the header response in "
                   f"cycle {reached[signal]} that took the head to {signal} and its head write's response in cycle "
                   f"{covering}")
    irq_status = await bench.read(regs.IRQ_STATUS)
    if irq_status != 1 << ring:
        bench.fail(f"IRQ_STATUS {irq_status:#x}, expected {1 << ring:#x}")
    await bench.write(regs.IRQ_STATUS, 1 << ring)


async def reenable_in_flight(dut, seed, ring, halt):
    bench = await bring_up(dut, seed=seed, watchdog=2_000_000)
    out_of_reset = bench.cycles
    await bench.write(regs.CTRL, 1)
    await bench.start_ring(ring, size=8, irq_count=2, enable=False)
    await bench.write(regs.IRQ_ENABLE, 1 << ring)
    wb_address = bench.ring_wb_address(ring)
    bench.sys.watch.append((wb_address, wb_address + 4))
    fetched = []
    cocotb.start_soon(count_descriptor_reads(bench, fetched))
    model = btmodel.RingModel(8, write_back=True, irq_count=2)
    model.enable()

    # four six-block jobs under one doorbell, the last lost to a descriptor read error when halting
    old = []
    for _ in range(4):
        desc, data = bench.prepare(LARGE_A, 0, LARGE_C * 3000, qm=2)
        old.append(await bench.submit(ring, desc, data, doorbell=False))
    lost = None
    if halt:
        lost = old.pop()
        bench.jobs.remove(lost)
        address = bench.ring_base(ring) + 64 * lost.index
        bench.sys.read_errors.append((address, address + 64))
    tokens = {job.sequence: model.fetch(job.index) for job in old}
    await bench.doorbell(ring)
    await wait_for(bench, lambda: fetched[3] if len(fetched) >= 4 else None, limit=20_000)
    await ClockCycles(dut.clk, FETCH_MARGIN)

    if halt:
        status = await bench.read(regs.ring(ring, regs.RING_STATUS))
        assert status & RING_STATUS_DESC_RD_ERR and status & RING_STATUS_HALTED, f"ring not halted: {status:#x}"
        assert await bench.read(regs.IRQ_STATUS) & 0x10 << ring, "no ring error bit after the descriptor read error"
        assert await bench.read(regs.ring(ring, regs.RING_HEAD)) == 0

    # new period
    await bench.write(regs.ring(ring, regs.RING_CTRL), 0)
    await bench.write(regs.ring(ring, regs.RING_CTRL), 3)
    bench.ring_tail[ring] = 0
    model.enable()
    if halt:
        await bench.write(regs.ring(ring, regs.RING_STATUS), 0xE)
        await bench.write(regs.IRQ_STATUS, 0x10 << ring)
        bench.sys.read_errors.clear()
    enabled = bench.sys.cycle
    finished = [job.index for job in old if header_response(bench, job) is not None]
    assert not finished, f"jobs {finished} of the first period completed before the enable"

    new = []
    for _ in range(2):
        desc, data = bench.prepare(1000, 1, 3000, qm=2)
        new.append(await bench.submit(ring, desc, data, doorbell=False))
    await bench.doorbell(ring)
    assert [job.index for job in new] == [0, 1]
    tokens.update({job.sequence: model.fetch(job.index) for job in new})

    reads = await read_heads(bench, ring, old + new)
    await bench.quiesce()

    old_done = [header_response(bench, job) for job in old]
    done = [header_response(bench, job) for job in new]
    LOG.info("enable in cycle %d, first-period headers answered in cycles %s, new ones in %s, %d head reads",
             enabled, old_done, done, len(reads))
    assert any(min(old_done) < before and after < done[0] for before, after, _ in reads), \
        "no head read between a first-period completion and the first new one"

    # head, write-back and interrupt follow the new jobs only
    timeline = model_heads(bench, model, tokens, old + new)
    check_head_reads(bench, ring, reads, timeline)
    writes = check_head_writes(bench, ring, model, timeline)
    await check_interrupt(bench, ring, model, timeline, writes, out_of_reset)

    # JOBS counts the jobs of both periods
    jobs_count = await bench.read(JOBS)
    blocks = await bench.read(BLOCKS)
    if jobs_count != len(old) + len(new) or blocks != LARGE_C * len(old) + len(new):
        bench.fail(f"JOBS {jobs_count} and BLOCKS {blocks}, expected {len(old) + len(new)} and "
                   f"{LARGE_C * len(old) + len(new)}")
    ring_status = await bench.read(regs.ring(ring, regs.RING_STATUS))
    halted = await bench.read(regs.STATUS) >> 4 & 0xF
    if ring_status & 0xF or halted:
        bench.fail(f"RING_STATUS {ring_status:#x} and STATUS halted {halted:#x} after the enable")
    if lost is not None:
        if bench.sys.read(lost.desc.status_addr, 32) != bytes([POISON]) * 32:
            bench.fail("header written for the descriptor whose read failed")
        bench.check_no_read(lost)
    await bench.check(old + new, quiesce=False)


@cocotb.test()
async def test_reenable_in_flight(dut):
    """Ring disabled and enabled while four large jobs run: head, write-back and interrupt follow the new jobs."""
    await reenable_in_flight(dut, 231, 2, halt=False)


@cocotb.test()
async def test_reenable_after_halt(dut):
    """The same after a descriptor read error halts the ring behind three large jobs."""
    await reenable_in_flight(dut, 241, 1, halt=True)


# cycles from the first transport-block read to the disable, and from the new job's read to the abort
ABORT_SETTLE = 200
ABORT_DELAY = 50


async def abort_after_reenable(dut, seed, ring, named, other_ring=None):
    """Two jobs stalled at the write port, an enable, a new job at index 0, then an ABORT of index named.

    With other_ring, three jobs of that higher ring take job identifiers before the two and have
    their headers issued before the enable, so the new job takes a lower identifier than the
    earlier jobs. Nothing at the ports shows the identifiers, and the outcome must not depend on them.
    """
    bench = await bring_up(dut, seed=seed, watchdog=400_000)
    out_of_reset = bench.cycles
    await bench.write(regs.CTRL, 1)
    await bench.start_ring(ring, size=8, enable=False)
    await bench.write(regs.IRQ_ENABLE, 1 << ring)
    wb_address = bench.ring_wb_address(ring)
    bench.sys.watch.append((wb_address, wb_address + 4))
    fetched = []
    cocotb.start_soon(count_descriptor_reads(bench, fetched))
    model = btmodel.RingModel(8)
    model.enable()
    bench.sys.hold("aw", True)

    # jobs of a higher ring, fetched first
    early = []
    if other_ring is not None:
        await bench.start_ring(other_ring, size=8, wb=False, irq_count=255)
        for _ in range(3):
            desc, data = bench.prepare(1000, 1, 3000, qm=2)
            early.append(await bench.submit(other_ring, desc, data, doorbell=False))
        await bench.doorbell(other_ring)
        await wait_for(bench, lambda: fetched[2] if len(fetched) >= 3 else None, limit=20_000)

    old = []
    for _ in range(2):
        desc, data = bench.prepare(1000, 1, 3000, qm=2)
        old.append(await bench.submit(ring, desc, data, doorbell=False))
    tokens = {job.sequence: model.fetch(job.index) for job in old}
    await bench.doorbell(ring)
    count = len(early) + len(old)
    await wait_for(bench, lambda: fetched[count - 1] if len(fetched) >= count else None, limit=20_000)

    # the higher ring's jobs complete while the earlier jobs' output responses are held
    held = (old[0].desc.out_addr, old[0].desc.out_addr + old[0].out_length)
    if early:
        await ClockCycles(dut.clk, FETCH_MARGIN)
        bench.sys.b_hold.append(held)
        bench.sys.hold("aw", False)
        await wait_for(bench, lambda: None if any(header_issue(bench, job) is None for job in early) else bench.cycles,
                       limit=40_000)
    await wait_for(bench, lambda: first_read_cycle(bench, old[0]), limit=20_000)
    await ClockCycles(dut.clk, ABORT_SETTLE)
    issued = [job.index for job in old if header_issue(bench, job) is not None]
    assert not issued, f"headers of earlier jobs {issued} issued before the enable"

    # new period with one job at index 0
    await bench.write(regs.ring(ring, regs.RING_CTRL), 0)
    await bench.write(regs.ring(ring, regs.RING_CTRL), 3)
    bench.ring_tail[ring] = 0
    model.enable()
    enabled = bench.sys.cycle
    desc, data = bench.prepare(1000, 1, 3000, qm=2)
    new = await bench.submit(ring, desc, data)
    tokens[new.sequence] = model.fetch(new.index)
    assert new.index == 0
    read = await wait_for(bench, lambda: first_read_cycle(bench, new), limit=20_000)
    await ClockCycles(dut.clk, ABORT_DELAY)

    # the abort may find only the new period's job
    target = model.abort(named)
    found = await bench.abort(ring, named)
    new.abort_found = target == tokens[new.sequence]
    if found != (target is not None):
        bench.fail(f"ABORT of ring {ring} index {named}: found {int(found)}, expected {int(target is not None)}")
    if early:
        bench.sys.release(*held)
    else:
        bench.sys.hold("aw", False)

    jobs = early + old + [new]
    reads = await read_heads(bench, ring, jobs)
    await bench.quiesce()
    LOG.info("enable in cycle %d, new job read in cycle %d, abort of index %d found %d; headers answered: earlier %s, "
             "new %d, higher ring %s", enabled, read, named, found, [header_response(bench, job) for job in old],
             header_response(bench, new), [header_response(bench, job) for job in early])

    # head, write-back and interrupt follow the new job only
    timeline = model_heads(bench, model, tokens, old + [new])
    check_head_reads(bench, ring, reads, timeline)
    writes = check_head_writes(bench, ring, model, timeline)
    await check_interrupt(bench, ring, model, timeline, writes, out_of_reset)
    await bench.check(jobs, quiesce=False)

    # every job counts, a dropped block does not
    blocks = sum(job.checked.get("dropped_from", job.checked["prediction"].seg.c) for job in jobs)
    jobs_count = await bench.read(JOBS)
    assert jobs_count == len(jobs) and await bench.read(BLOCKS) == blocks, \
        f"JOBS {jobs_count} and BLOCKS {await bench.read(BLOCKS)}, expected {len(jobs)} and {blocks}"


@cocotb.test()
async def test_abort_after_reenable(dut):
    """ABORT of index 0 after an enable: the new job at index 0 is aborted, the earlier one completes."""
    await abort_after_reenable(dut, 251, 2, 0)


@cocotb.test()
async def test_abort_reenable_other_ring(dut):
    """The same after three jobs of ring 3, fetched before the earlier jobs, have their headers issued."""
    await abort_after_reenable(dut, 253, 1, 0, other_ring=3)


@cocotb.test()
async def test_abort_reenable_old_index(dut):
    """ABORT of index 1 after an enable, which only an earlier job holds: nothing is found."""
    await abort_after_reenable(dut, 257, 0, 1)


@cocotb.test()
async def test_abort_stages(dut):
    """Aborts from queued to output, each followed by a job checked bit for bit."""
    bench = await bring_up(dut, seed=171, watchdog=4_000_000)
    await bench.start_ring(0, size=32)
    outcomes = []

    # already complete, and not fetched: nothing found
    done = await bench.run(0, 400, 1, 1200, qm=2)
    await bench.wait_jobs([done])
    assert not await bench.abort(0, done.index), "abort found a complete job"
    assert not await bench.abort(0, 20), "abort found a job never fetched"

    # queued with its read issued, behind a six-block job
    await bench.run(0, LARGE_A, 0, LARGE_C * 3000, qm=2)
    queued = await bench.run(0, 4000, 0, 9000, qm=2)
    follower = await bench.run(0, 3000, 1, 7000, qm=4)
    await wait_for(bench, lambda: first_read_cycle(bench, queued))
    queued.abort_found = await bench.abort(0, queued.index)
    outcomes.append(("queued with its read issued", queued))
    await bench.wait_jobs([follower])

    # a six-block job aborted at growing delays after its first read, then after its first write
    for anchor, delay in (("read", 60), ("read", 400), ("read", 900), ("read", 1600), ("write", 0),
                          ("write", 300), ("write", 900)):
        job = await bench.run(0, LARGE_A, 0, LARGE_C * 3000, qm=2)
        after = await bench.run(0, 1000, 1, 3000, qm=2)
        if anchor == "read":
            await wait_for(bench, lambda job=job: first_read_cycle(bench, job))
        else:
            await wait_for(bench, lambda job=job: first_write_cycle(bench, job))
        await ClockCycles(dut.clk, delay)
        job.abort_found = await bench.abort(0, job.index)
        outcomes.append((f"{delay} cycles after the first {anchor}", job))
        await bench.wait_jobs([after])

    await bench.check(bench.jobs)
    for label, job in outcomes:
        LOG.info("abort %s: found %s, first dropped block %s", label, job.abort_found, job.checked.get("dropped_from"))
    assert all(job.abort_found for _, job in outcomes), "an abort of a job in flight found nothing"

    # a dropped block does not count in BLOCKS
    expected_blocks = 0
    for job in bench.jobs:
        prediction = job.checked["prediction"]
        expected_blocks += job.checked.get("dropped_from", prediction.seg.c)
    assert await bench.read(JOBS) == len(bench.jobs)
    assert await bench.read(BLOCKS) == expected_blocks, f"BLOCKS {await bench.read(BLOCKS)}, expected {expected_blocks}"
    dropped = [job.checked.get("dropped_from") for _, job in outcomes[1:]]
    assert any(r is not None and 0 < r < LARGE_C for r in dropped), f"no abort cut a job in the middle: {dropped}"


@cocotb.test()
async def test_random_aborts(dut):
    """Random jobs on two rings with aborts at random times and transport-block read errors."""
    seed = run_seed(63)
    bench = await bring_up(dut, seed=seed, watchdog=4_000_000)
    rng = bench.rng
    for ring in range(2):
        await bench.start_ring(ring)
    jobs = []
    for _ in range(24):
        spec = valid_job(rng, multi=bool(rng.random() < 0.4))
        ring = int(rng.integers(0, 2))
        desc, data = bench.prepare(spec.pop("a"), spec.pop("bg2"), spec.pop("g"), **spec)
        if rng.random() < 0.15:
            start = desc.in_addr - desc.in_addr % 32 + 32 * int(rng.integers(0, max(1, desc.tbs // 256)))
            bench.sys.read_errors.append((start, start + 32))
            read_error = True
        else:
            read_error = False
        job = await bench.submit(ring, desc, data)
        job.read_error = read_error
        jobs.append(job)

    # aborts in job order, each after a random pause
    for job in jobs:
        if rng.random() < 0.5:
            await ClockCycles(dut.clk, int(rng.integers(0, 500)))
            job.abort_found = await bench.abort(job.ring, job.index)
    await bench.wait_jobs(jobs, limit=3_000_000)
    await bench.check(jobs)
    aborted = [job for job in jobs if job.abort_found]
    LOG.info("%d aborts found their job, first dropped blocks %s", len(aborted),
             [job.checked.get("dropped_from") for job in aborted])


async def hold_reset(bench, cycles=8):
    bench.dut.rst_n.value = 0
    bench.sys.flush()
    await ClockCycles(bench.dut.clk, cycles)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with jobs in flight, quiet ports, first-cycle APB access and doorbell, then clean jobs."""
    bench = await bring_up(dut, seed=181, watchdog=2_000_000)
    await bench.start_ring(0)
    await bench.start_ring(1)
    await bench.write(regs.IRQ_ENABLE, 0xFF)
    await bench.write(regs.AGE_LIMIT, 77)
    first = await bench.run(0, 1000, 1, 3000, qm=2)
    await bench.wait_jobs([first])
    await bench.check([first])

    flight = [await bench.run(0, LARGE_A, 0, LARGE_C * 3000, qm=2)]
    flight += [await bench.run(index % 2, 3000, index % 2, 9000, qm=2) for index in range(4)]
    await wait_for(bench, lambda: first_write_cycle(bench, flight[0]))
    assert not await bench.read(regs.STATUS) & 1, "no job in flight at reset"

    await hold_reset(bench)
    assert not bench.reset_faults, f"outputs active in reset: {bench.reset_faults}"
    ok, value = await apb_access_after_reset(bench, regs.ID)
    assert ok and value == ENC_ID_VALUE, f"first access after reset: ok {ok}, data {value:#x}"

    assert await bench.read(regs.CTRL) == 0
    assert await bench.read(regs.AGE_LIMIT) == regs.AGE_LIMIT_RESET
    assert await bench.read(regs.IRQ_ENABLE) == 0 and await bench.read(regs.IRQ_STATUS) == 0
    assert (await bench.read(regs.STATUS)) & 0xF1 == 1
    assert not high(dut.irq)
    for ring in range(2):
        for offset in (regs.RING_HEAD, regs.RING_TAIL, regs.RING_CTRL):
            assert await bench.read(regs.ring(ring, offset)) == 0, f"ring {ring} offset {offset:#x} not reset"
    for address in (BUSY_CYCLES, JOBS, BLOCKS):
        assert await bench.read(address) == 0

    # a write in the first cycle after a second reset
    await hold_reset(bench, 4)
    ok, _ = await apb_access_after_reset(bench, regs.AGE_LIMIT, write=1234)
    assert ok and await bench.read(regs.AGE_LIMIT) == 1234

    # a doorbell in the first cycle after reset finds RING_SIZE at 0, as the same write made later does
    results = []
    for delay in (None, 20):
        await hold_reset(bench, 4)
        if delay is None:
            ok, _ = await apb_access_after_reset(bench, regs.ring(0, regs.RING_TAIL), write=1)
        else:
            await RisingEdge(dut.clk)
            dut.rst_n.value = 1
            await ClockCycles(dut.clk, delay)
            await bench.write(regs.ring(0, regs.RING_TAIL), 1)
        await ClockCycles(dut.clk, 4)
        results.append((ok, await bench.read(regs.ring(0, regs.RING_TAIL)),
                        await bench.read(regs.ring(0, regs.RING_STATUS)), await bench.read(regs.IRQ_STATUS)))
    assert results[0] == results[1], f"first-cycle doorbell {results[0]}, later doorbell {results[1]}"
    assert results[0][0] and results[0][2] & RING_STATUS_TAIL_ERR, f"doorbell with RING_SIZE at 0: {results[0]}"

    # a last reset before the clean jobs
    await hold_reset(bench, 4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    assert not bench.reset_faults, f"outputs active in reset: {bench.reset_faults}"

    # clean jobs from fresh rings, with the logs of the abandoned traffic dropped
    bench.sys.write_log.clear()
    bench.sys.ar_log.clear()
    bench.sys.aw_log.clear()
    bench.jobs = []
    bench.ring_sequence = [0] * 4
    await bench.start_ring(0)
    await bench.start_ring(1)
    clean = [await bench.run(0, 1000, 1, 3000, qm=2), await bench.run(1, LARGE_A, 0, 18000, qm=2),
             await bench.run(0, 24, 0, 100, qm=2)]
    await bench.wait_jobs(clean)
    await bench.check(clean)


# performance

async def throughput(dut, specs, budget, label, ring_size=128):
    bench = await bring_up(dut, seed=201, watchdog=4_000_000)
    await bench.start_ring(0, size=ring_size)
    jobs = await run_batch(bench, specs, one_doorbell=True)
    doorbell = bench.sys.cycle
    await bench.wait_jobs(jobs, limit=3_000_000)
    head_writes = [cycle for cycle, ident, address, error, index in bench.sys.b_log
                   if address == bench.ring_wb_address(0)]
    elapsed = max(head_writes) - doorbell
    blocks = sum(c_of(spec["a"], spec["bg2"]) for spec in specs)
    message = f"{label}: {elapsed} cycles from the doorbell to the last head write response for {blocks} blocks " \
              f"in {len(jobs)} jobs, budget {budget}"
    LOG.info(message)
    print(message)
    await bench.check(jobs)
    assert elapsed <= budget, message


@cocotb.test()
async def test_throughput_large(dut):
    """48 blocks of K = 8448 at QPSK and E = 25,344 within 48 x 450 + 4,000 cycles."""
    specs = [dict(a=LARGE_A, bg2=0, g=LARGE_C * 25344, qm=2) for _ in range(8)]
    await throughput(dut, specs, 48 * 450 + 4000, "large-block throughput")


@cocotb.test()
async def test_throughput_high_rate(dut):
    """The same 48 blocks at Qm = 8 and E = 9,392 within 48 x 340 + 4,000 cycles."""
    specs = [dict(a=LARGE_A, bg2=0, g=LARGE_C * 9392, qm=8) for _ in range(8)]
    await throughput(dut, specs, 48 * 340 + 4000, "high-rate throughput")


@cocotb.test()
async def test_throughput_small(dut):
    """64 one-block jobs (BG2, A = 1,000, QPSK, G = 3,000) within 64 x 200 + 4,000 cycles."""
    specs = [dict(a=1000, bg2=1, g=3000, qm=2) for _ in range(64)]
    await throughput(dut, specs, 64 * 200 + 4000, "small-job throughput")


@cocotb.test()
async def test_largest_blocks(dut):
    """Zc = 384 on both graphs: C = 1 and C = 6 on base graph 1, C = 1 and C = 3 on base graph 2."""
    bench = await bring_up(dut, seed=211, watchdog=3_000_000)
    await bench.start_ring(0)
    specs = [
        dict(a=8424, bg2=0, g=25344, qm=2, rv=0),
        dict(a=LARGE_A, bg2=0, g=LARGE_C * 8 * 2000, qm=8, rv=2),
        dict(a=3824, bg2=1, g=19200, qm=4, rv=3),
        dict(a=11400, bg2=1, g=3 * 6 * 2000, qm=6, rv=1, tbs_lbrm=20000),
    ]
    check_specs(specs)
    for spec in specs:
        assert btmodel.segment(spec["a"], spec["bg2"], 2, 2, 1, 0, 0).zc == 384, spec
    await run_and_check(bench, specs)


# round trip into the decoder

ROUND_TRIP_SPECS = [
    dict(a=1000, bg2=1, g=3000, qm=2, rv=0),
    dict(a=3824, bg2=1, g=6400, qm=4, rv=0),
    dict(a=4400, bg2=1, g=2 * 6 * 1500, qm=6, rv=0),
    dict(a=200, bg2=1, g=800, qm=1, rv=2),
    dict(a=2000, bg2=0, g=3000, qm=2, rv=0),
    dict(a=8424, bg2=0, g=12000, qm=8, rv=0),
    dict(a=20016, bg2=0, g=3 * 2 * 12000, qm=2, layers=2, rv=0),
    dict(a=4000, bg2=0, g=16000, qm=4, rv=3),
]


@cocotb.test()
async def test_round_trip_encode(dut):
    """Encodes the round-trip jobs, checks them against the model and leaves them for the decoder."""
    path = os.environ.get("BT_ROUND_TRIP")
    assert path, "BT_ROUND_TRIP names no file"
    bench = await bring_up(dut, seed=221, watchdog=3_000_000)
    await bench.start_ring(0)
    check_specs(ROUND_TRIP_SPECS)
    jobs = await run_batch(bench, ROUND_TRIP_SPECS)
    await bench.wait_jobs(jobs)
    await bench.check(jobs)
    records = []
    for job in jobs:
        output = bench.sys.read(job.desc.out_addr, job.out_length)
        records.append(dict(a=job.desc.tbs, bg2=job.desc.bg2, g=job.desc.g, qm=job.desc.qm, layers=job.desc.layers,
                            rv=job.desc.rv, tbs_lbrm=job.desc.tbs_lbrm, data=job.data.hex(), output=output.hex()))
    with open(path, "w") as handle:
        json.dump(records, handle)
