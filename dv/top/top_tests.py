import copy
import logging
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import btmodel
from env import regs, stimulus
from env.apb_pins import apb_access_after_reset, transfer
from env.axi_mem import high
from env.desc import Descriptor
from env.scoreboard import ABORT_FROM_DUT, Scoreboard
from env.tb import RESET_QUIET, Testbench

AMPLITUDE = 12
QM_VALUES = (1, 2, 4, 6, 8)
LOG = logging.getLogger("cocotb.top")


def run_seed(default):
    """The seed of a random test, from BT_SEED when a regression sets it."""
    seed = int(os.environ.get("BT_SEED", default))
    LOG.info("random seed %d", seed)
    return seed


def rate_matched_bits(a, bg2, qm, layers, rate):
    seg = btmodel.segment(a, bg2, 0, qm, layers, 0, 0)
    step = qm * layers
    return step * max(seg.c, int(round(a / rate / step)))


def segment_of(desc):
    return btmodel.segment(desc.tbs, desc.bg2, desc.g, desc.qm, desc.layers, desc.rv, desc.tbs_lbrm,
                           iter_limit=desc.iter_limit)


class Bench:
    def __init__(self, tb, seed):
        self.tb = tb
        self.sb = Scoreboard(tb)
        self.rng = np.random.default_rng(seed)
        self.tag = 0

    def prepare(self, a, bg2, rate=0.5, g=None, qm=2, layers=1, rv=0, snr_db=None, amplitude=AMPLITUDE, bits=None,
                offset=0, harq_addr=None, corrupt=None, **fields):
        """A job's descriptor and transport block, with its soft bits in memory."""
        tbs_lbrm = fields.get("tbs_lbrm", 0)
        if g is None:
            g = rate_matched_bits(a, bg2, qm, layers, rate)
        transport = stimulus.build(a, bg2, g, qm, layers, rv, tbs_lbrm, self.rng, snr_db=snr_db,
                                   amplitude=amplitude, bits=bits)
        if corrupt is not None:
            corrupt(transport)
        self.tag += 1
        desc = Descriptor(tag=fields.pop("tag", self.tag), bg2=bg2, tbs=a, g=g, qm=qm, layers=layers, rv=rv, **fields)
        seg = transport.seg
        harq_bytes = seg.c * seg.harq_bytes if desc.harq_en and harq_addr is None else 0
        self.tb.allocate(desc, transport.soft_bytes, offset=offset, harq_bytes=harq_bytes)
        if harq_addr is not None:
            desc.harq_addr = harq_addr
        return desc, transport

    async def submit(self, ring, desc, transport=None, doorbell=True, **faults):
        job = await self.tb.submit(ring, desc, doorbell=doorbell, **faults)
        job.transport = transport
        return job

    async def run(self, ring, *args, **kwargs):
        desc, transport = self.prepare(*args, **kwargs)
        return await self.submit(ring, desc, transport)

    def predict_alone(self, desc):
        """Model outcome of one job on a scratch copy of the model, to check a test's premise."""
        return self.predict_in_order([desc])[0]

    def predict_in_order(self, descs):
        """Model outcomes of jobs run one after another on a scratch copy of the model."""
        model = btmodel.SystemModel(self.tb.sys, copy.deepcopy(self.sb.harq_model))
        model.slots = copy.deepcopy(self.sb.model.slots)
        return [model.run_job(btmodel.Job(desc=desc)) for desc in descs]


async def bring_up(dut, seed=1, packing=True, **kwargs):
    """Reset and identity check; packing=False keeps one block per core for tests that count on it."""
    tb = Testbench(dut, seed=seed, **kwargs)
    await tb.reset()
    assert await tb.read(regs.ID) == regs.ID_VALUE
    assert await tb.read(regs.VERSION) == regs.VERSION_VALUE
    if not packing:
        await tb.write(regs.PACK_CTRL, regs.pack_ctrl(False))
    return Bench(tb, seed)


def noisy_blocks(rng, blocks, sigma):
    """Corrupts the soft bits of the given blocks with extra Gaussian noise."""
    def corrupt(transport):
        for r in blocks:
            values = transport.soft[r].astype(float) + rng.normal(0.0, sigma, transport.soft[r].size)
            transport.soft[r] = np.clip(np.rint(values), -128, 127).astype(np.int8)
    return corrupt


def first_read(memory, start, end, ident=None):
    for cycle, arid, address, beats in memory.ar_log:
        if start <= address < end and (ident is None or arid == ident):
            return cycle
    return None


def soft_range(desc):
    return desc.soft_addr & ~0xFFF, desc.soft_addr + desc.g


async def abort(tb, ring, index, limit=20_000):
    await tb.write(regs.ABORT, 1 << 31 | ring << 16 | index)
    start = tb.cycles
    while True:
        status = await tb.read(regs.ABORT_STATUS)
        if status & 4 and not status & 1:
            return bool(status & 2)
        assert tb.cycles - start < limit, "abort did not finish"
        await ClockCycles(tb.dut.clk, 10)


@cocotb.test()
async def test_smoke(dut):
    """A noise-free single-block job on base graph 2 decodes to its own bits."""
    bench = await bring_up(dut, watchdog=200_000)
    tb = bench.tb
    await tb.start_ring(0)
    job = await bench.run(0, 256, 1, tag=0x55)
    await tb.wait_jobs([job])
    header = tb.header(job)
    assert header["done"] == 1 and header["tag"] == 0x55 and header["c"] == 1
    assert header["tb_pass"] == 1, header
    assert tb.output(job) == btmodel.system.pack_bits(job.transport.a), "decoded bits differ from the transmitted ones"
    await bench.sb.check([job])


def random_job(rng, harq_slots):
    """Parameters of one random job that the block must accept."""
    while True:
        bg2 = int(rng.integers(0, 2))
        multi = rng.random() < 0.15
        if multi:
            a = int(rng.integers(3832, 4400) // 8 * 8) if bg2 else int(rng.integers(8432, 9600) // 8 * 8)
        else:
            a = int(rng.integers(3, 120 if bg2 else 160)) * 8
        qm = int(rng.choice(QM_VALUES))
        layers = int(rng.integers(1, 5))
        rv = 0 if rng.random() < 0.5 else int(rng.integers(1, 4))
        rate = float(rng.uniform(0.25, 0.8))
        seg = btmodel.segment(a, bg2, 0, qm, layers, 0, 0)
        if seg.desc_error and seg.errors != ["G' below C"]:
            continue
        g = rate_matched_bits(a, bg2, qm, layers, rate)
        tbs_lbrm = 0
        if rng.random() < 0.3:
            floor = seg.k - 2 * seg.zc
            ncb = int(rng.integers(floor, seg.n + 1))
            tbs_lbrm = -(-2 * seg.c * ncb // 3)
        fields = dict(
            bg2=bg2, a=a, qm=qm, layers=layers, rv=rv, g=g, tbs_lbrm=tbs_lbrm,
            iter_limit=int(rng.integers(1, 13)) if rng.random() < 0.2 else int(rng.integers(5, 13)), et_en=int(rng.random() < 0.85), adapt_en=int(rng.random() < 0.3),
            snr_db=float(rng.uniform(1.5, 8.0)), offset=int(rng.integers(0, 64)),
        )
        if rng.random() < 0.5:
            fields["norm"] = [int(v) for v in rng.integers(8, 17, 16)]
        if btmodel.segment(a, bg2, g, qm, layers, rv, tbs_lbrm, fields["iter_limit"]).desc_error:
            continue
        if rng.random() < 0.4:
            fields.update(harq_en=1, new_data=1, harq_slot=int(rng.choice(harq_slots)))
        return fields


def retransmission(rng, first):
    """A retransmission of a HARQ job with another redundancy version and modulation."""
    fields = dict(first)
    fields["rv"] = int(rng.choice([v for v in range(4) if v != first["rv"]]))
    fields["qm"] = int(rng.choice(QM_VALUES))
    fields["layers"] = int(rng.integers(1, 5))
    c = btmodel.segment(first["a"], first["bg2"], 0, 2, 1, 0, 0).c
    step = fields["qm"] * fields["layers"]
    fields["g"] = step * max(c, first["g"] // step)
    fields["new_data"] = 0
    fields["snr_db"] = float(rng.uniform(1.0, 5.0))
    fields["offset"] = int(rng.integers(0, 64))
    seg = btmodel.segment(fields["a"], fields["bg2"], fields["g"], fields["qm"], fields["layers"], fields["rv"],
                          fields["tbs_lbrm"], fields["iter_limit"])
    return None if seg.desc_error else fields


@cocotb.test()
async def test_random_jobs(dut):
    """Random jobs on four rings against the model, with HARQ retransmissions in a second wave."""
    bench = await bring_up(dut, seed=run_seed(21), watchdog=3_000_000)
    tb, rng = bench.tb, bench.rng
    for ring in range(4):
        await tb.start_ring(ring)

    async def wave(specs):
        jobs = []
        for ring, fields in specs:
            fields = dict(fields)
            a = fields.pop("a")
            bg2 = fields.pop("bg2")
            bits = fields.pop("bits", None)
            harq_addr = fields.pop("harq_addr", None)
            desc, transport = bench.prepare(a, bg2, bits=bits, harq_addr=harq_addr, **fields)
            jobs.append(await bench.submit(ring, desc, transport, doorbell=False))
        for ring in range(4):
            await tb.doorbell(ring)
        await tb.wait_jobs(jobs, limit=2_000_000)
        await bench.sb.check(jobs)
        return jobs

    first = [(int(rng.integers(0, 4)), random_job(rng, list(range(8, 40)))) for _ in range(28)]
    seen = set()
    for index, (ring, fields) in enumerate(first):
        if fields.get("harq_en"):
            if fields["harq_slot"] in seen:
                fields["harq_slot"] = 40 + index
            seen.add(fields["harq_slot"])
    jobs = await wave(first)

    second = []
    for job, (ring, fields) in zip(jobs, first):
        if fields.get("harq_en") and rng.random() < 0.8:
            again = retransmission(rng, fields)
            if again is not None:
                again.update(bits=job.transport.a, harq_addr=job.desc.harq_addr)
                second.append((int(rng.integers(0, 4)), again))
    second += [(int(rng.integers(0, 4)), random_job(rng, list(range(100, 140)))) for _ in range(20 - len(second))]
    order = rng.permutation(len(second))
    jobs += await wave([second[i] for i in order])

    predictions = [job.expected["prediction"] for job in jobs]
    blocks = [b for p in predictions for b in p.blocks]
    LOG.info("random jobs: %d jobs, %d blocks, %d passed, %d combined, C > 1 in %d jobs", len(jobs), len(blocks),
             sum(b.status.get("pass", 0) for b in blocks), sum(b.status.get("combined", 0) for b in blocks),
             sum(p.seg.c > 1 for p in predictions))
    assert any(not b.status.get("pass") for b in blocks), "no block failed, the noise is too low"
    assert any(b.status.get("combined") for b in blocks), "no block combined"
    assert any(p.seg.c > 1 for p in predictions), "no job with C > 1"


@cocotb.test()
async def test_large_blocks(dut):
    """Blocks at the largest lifting size on both base graphs, one of them combined."""
    bench = await bring_up(dut, seed=5, watchdog=2_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    jobs = [
        await bench.run(0, 8424, 0, rate=0.5, snr_db=4.0),
        await bench.run(0, 3816, 1, rate=0.4, qm=4, snr_db=4.0),
        await bench.run(0, 16000, 0, rate=0.6, qm=6, layers=2, snr_db=5.0),
    ]
    first = await bench.run(0, 8424, 0, rate=0.75, snr_db=1.0, harq_en=1, harq_slot=3)
    jobs.append(first)
    await tb.wait_jobs(jobs)
    await bench.sb.check(jobs)
    retx = await bench.run(0, 8424, 0, rate=0.75, rv=2, snr_db=2.0, bits=first.transport.a, harq_en=1, new_data=0,
                           harq_slot=3, harq_addr=first.desc.harq_addr)
    await tb.wait_jobs([retx])
    await bench.sb.check([retx])
    assert all(p.seg.zc == 384 for p in (j.expected["prediction"] for j in jobs + [retx]))
    assert retx.expected["prediction"].blocks[0].status["combined"] == 1


async def blockers(bench, ring, count):
    """Long single-block jobs that hold both input buffers of every core."""
    jobs = []
    for _ in range(count):
        desc, transport = bench.prepare(400, 1, rate=0.5, snr_db=-3.0, iter_limit=31, et_en=0)
        jobs.append(await bench.submit(ring, desc, transport, doorbell=False))
    await bench.tb.doorbell(ring)
    return jobs


async def wait_dispatched(tb, jobs, limit=100_000):
    start = tb.cycles
    while any(started(tb, job) is None for job in jobs):
        await ClockCycles(tb.dut.clk, 50)
        assert tb.cycles - start < limit, "blocker jobs were not dispatched"


def started(tb, job):
    return first_read(tb.sys, *soft_range(job.desc), ident=1)


async def plug(bench, ring):
    """A twelve-block job of long decodes that keeps the scheduler busy with its own blocks."""
    desc, transport = bench.prepare(44976, 1, rate=0.85, snr_db=-3.0, iter_limit=31, et_en=0)
    job = await bench.submit(ring, desc, transport)
    await wait_dispatched(bench.tb, [job])
    return job


@cocotb.test()
async def test_rings_interleaved(dut):
    """Ring priority while the cores are held, aging of a lower ring, and completion order."""
    bench = await bring_up(dut, seed=31, watchdog=2_000_000)
    tb = bench.tb
    for ring in range(4):
        await tb.start_ring(ring, enable=False)
    await tb.write(regs.CTRL, 1)

    # priority: higher ring first while no head has aged
    await tb.write(regs.AGE_LIMIT, 0xFFFF_FFFF)
    held = await plug(bench, 0)
    queued = []
    for ring in range(4):
        for _ in range(2):
            queued.append(await bench.run(ring, 200, 1, rate=0.5, snr_db=5.0))
    await tb.wait_jobs([held] + queued)
    order = sorted(queued, key=lambda job: started(tb, job))
    rings = [job.ring for job in order]
    assert rings == [3, 3, 2, 2, 1, 1, 0, 0], f"dispatch order by ring {rings}"
    await bench.sb.check([held] + queued)

    # aging: an aged head of ring 0 goes before younger work of ring 3
    await tb.write(regs.AGE_LIMIT, 2000)
    held = await plug(bench, 3)
    aged = await bench.run(0, 200, 1, rate=0.5, snr_db=5.0)
    await ClockCycles(tb.dut.clk, 1500)
    younger = [await bench.run(3, 200, 1, rate=0.5, snr_db=5.0) for _ in range(3)]
    await tb.wait_jobs([held, aged] + younger)
    assert started(tb, aged) < min(started(tb, job) for job in younger), "aged ring 0 head was not served first"
    await bench.sb.check([held, aged] + younger)
    assert await tb.read(regs.AGE_LIMIT) == 2000

    # mixed traffic on every ring, completion order checked by the scoreboard
    mixed = []
    for _ in range(16):
        ring = int(bench.rng.integers(0, 4))
        desc, transport = bench.prepare(int(bench.rng.integers(3, 60)) * 8, int(bench.rng.integers(0, 2)),
                                        rate=0.5, snr_db=float(bench.rng.uniform(1.0, 5.0)))
        mixed.append(await bench.submit(ring, desc, transport, doorbell=False))
    for ring in (2, 0, 3, 1):
        await tb.doorbell(ring)
    await tb.wait_jobs(mixed)
    await bench.sb.check(mixed)


def c2_job_fields():
    return dict(a=3832, bg2=1, qm=2, g=7712)


@cocotb.test()
async def test_harq_multiblock(dut):
    """C = 2 with block 0 passing and block 1 failing at RV0, then RV2 combining both blocks."""
    bench = await bring_up(dut, seed=41, watchdog=1_000_000)
    tb, rng = bench.tb, bench.rng
    await tb.start_ring(0)
    spec = c2_job_fields()
    desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], snr_db=8.0,
                                    corrupt=noisy_blocks(rng, [1], 30.0), harq_en=1, harq_slot=9)
    premise = bench.predict_alone(desc)
    assert [b.status["pass"] for b in premise.blocks] == [1, 0], "RV0 stimulus does not give pass then fail"
    first = await bench.submit(0, desc, transport)
    await tb.wait_jobs([first])
    await bench.sb.check([first])
    assert len(first.expected["prediction"].harq_writes) == 2

    desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], rv=2, snr_db=2.0,
                                    bits=transport.a, harq_en=1, new_data=0, harq_slot=9, harq_addr=desc.harq_addr)
    retx = await bench.submit(0, desc, transport)
    await tb.wait_jobs([retx])
    await bench.sb.check([retx])
    blocks = retx.expected["prediction"].blocks
    assert [b.status["combined"] for b in blocks] == [1, 1]
    assert blocks[0].status["pass"] == 1, "block 0 lost its RV0 soft bits"


def harq_reads(tb, start, end):
    return [cycle for cycle, _, address, _ in tb.harq.ar_log if start <= address < end]


def harq_write_done(tb, start, end):
    cycles = [entry[0] for entry in tb.harq.b_log if start <= entry[2] < end]
    return max(cycles) if cycles else None


def first_write_done(tb, start, end):
    """Cycle of the last write response of the first write-back that covers a whole region."""
    needed, bursts = (end - start) // tb.harq.byte_lanes, 0
    for _, _, address, beats in tb.harq.aw_log:
        if start <= address < end and needed > 0:
            needed -= beats
            bursts += 1
    cycles = sorted(entry[0] for entry in tb.harq.b_log if start <= entry[2] < end)
    return cycles[bursts - 1] if needed <= 0 and len(cycles) >= bursts else None


def region(job, r=0):
    seg = segment_of(job.desc)
    return job.desc.harq_addr + r * seg.harq_bytes, job.desc.harq_addr + (r + 1) * seg.harq_bytes


@cocotb.test()
async def test_harq_retx_behind_writeback(dut):
    """A retransmission waits on its slot's write-back while two combining jobs on other slots queue behind."""
    bench = await bring_up(dut, seed=51, watchdog=2_000_000)
    tb = bench.tb
    await tb.start_ring(0)

    # earlier transmissions on slots 11 and 12 with the largest regions
    others = [await bench.run(0, 8424, 0, rate=0.75, snr_db=0.0, harq_en=1, harq_slot=slot) for slot in (11, 12)]
    await tb.wait_jobs(others)
    await bench.sb.check(others)

    # new data on slot 10 with a slow write-back, its retransmission, then retransmissions on 11 and 12
    first = await bench.run(0, 1200, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=10)
    start, end = region(first)
    tb.harq.extra_b_delay.append((start, end, 3000))
    retx = await bench.run(0, 1200, 1, rate=0.6, rv=2, snr_db=2.0, bits=first.transport.a, harq_en=1, new_data=0,
                           harq_slot=10, harq_addr=first.desc.harq_addr)
    behind = [await bench.run(0, 8424, 0, rate=0.75, rv=2, snr_db=2.0, bits=job.transport.a, harq_en=1, new_data=0,
                              harq_slot=job.desc.harq_slot, harq_addr=job.desc.harq_addr) for job in others]
    jobs = [first, retx] + behind
    await tb.wait_jobs(jobs)
    await bench.sb.check(jobs)

    written = first_write_done(tb, start, end)
    reads = harq_reads(tb, start, end)
    assert written is not None and reads, "the retransmission did not read the slot's soft buffer"
    assert min(reads) > written, f"HARQ read at cycle {min(reads)} before the write-back response at {written}"
    for job in behind:
        assert min(harq_reads(tb, *region(job))) > max(reads), "a younger HARQ read overtook the retransmission"
    assert all(job.expected["prediction"].blocks[0].status["combined"] for job in [retx] + behind)


@cocotb.test()
async def test_harq_slot_reuse(dut):
    """A slot reused with another size while the older write-back is in flight."""
    bench = await bring_up(dut, seed=61, watchdog=1_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    older = await bench.run(0, 800, 1, rate=0.6, snr_db=-1.0, harq_en=1, harq_slot=20)
    start, end = region(older)
    tb.harq.extra_b_delay.append((start, end, 6000))
    younger = await bench.run(0, 640, 1, rate=0.5, snr_db=8.0, harq_en=1, harq_slot=20, harq_addr=older.desc.harq_addr)
    await tb.wait_jobs([older, younger])
    await tb.quiesce()
    header_done = [entry[0] for entry in tb.sys.b_log if entry[2] == younger.desc.status_addr]
    assert harq_write_done(tb, start, end) > header_done[0], "the older write-back retired before the younger job ended"
    retx = await bench.run(0, 640, 1, rate=0.5, rv=2, snr_db=4.0, bits=younger.transport.a, harq_en=1, new_data=0,
                           harq_slot=20, harq_addr=older.desc.harq_addr)
    await tb.wait_jobs([retx])
    await bench.sb.check([older, younger, retx])
    predictions = [job.expected["prediction"] for job in (older, younger, retx)]
    assert predictions[0].blocks[0].status["pass"] == 0 and predictions[1].blocks[0].status["pass"] == 1
    assert predictions[2].blocks[0].status["combined"] == 0, "the stale write-back must not count for the new size"


@cocotb.test()
async def test_harq_mismatch(dut):
    """A retransmission with another size restarts the slot, and a matching one then combines."""
    bench = await bring_up(dut, seed=71, watchdog=1_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    first = await bench.run(0, 1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=30)
    other = await bench.run(0, 1400, 1, rate=0.6, rv=2, snr_db=0.0, harq_en=1, new_data=0, harq_slot=30,
                            harq_addr=first.desc.harq_addr)
    matching = await bench.run(0, 1400, 1, rate=0.6, rv=3, snr_db=1.0, bits=other.transport.a, harq_en=1,
                               new_data=0, harq_slot=30, harq_addr=first.desc.harq_addr)
    original = await bench.run(0, 1000, 1, rate=0.6, rv=2, snr_db=1.0, bits=first.transport.a, harq_en=1,
                               new_data=0, harq_slot=30, harq_addr=first.desc.harq_addr)
    jobs = [first, other, matching, original]
    await tb.wait_jobs(jobs)
    await bench.sb.check(jobs)
    status = [job.expected["prediction"].blocks[0].status for job in jobs]
    assert [s["restarted"] for s in status] == [0, 1, 0, 1]
    assert [s["combined"] for s in status] == [0, 0, 1, 0]
    assert tb.header(other)["restarted"] == 1 and tb.header(original)["restarted"] == 1


@cocotb.test()
async def test_harq_newdata_behind_retx(dut):
    """New data on a slot dispatched behind a retransmission that waits on the slot's write-back."""
    bench = await bring_up(dut, seed=81, watchdog=1_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    first = await bench.run(0, 1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=40)
    start, end = region(first)
    tb.harq.extra_b_delay.append((start, end, 4000))
    retx = await bench.run(0, 1000, 1, rate=0.6, rv=2, snr_db=1.5, bits=first.transport.a, harq_en=1, new_data=0,
                           harq_slot=40, harq_addr=first.desc.harq_addr)
    fresh = await bench.run(0, 1000, 1, rate=0.6, snr_db=6.0, harq_en=1, harq_slot=40, harq_addr=first.desc.harq_addr)
    jobs = [first, retx, fresh]
    await tb.wait_jobs(jobs)
    await bench.sb.check(jobs)
    assert started(tb, fresh) < harq_write_done(tb, start, end), "the new-data job was not dispatched in time"
    status = retx.expected["prediction"].blocks[0].status
    assert status["combined"] == 1 and tb.block_status(retx, 0)["combined"] == 1
    assert tb.header(fresh)["generation"] == tb.header(retx)["generation"] + 1


@cocotb.test()
async def test_abort_stages(dut):
    """Abort before fetch, while queued, in the front end, in a core and after completion."""
    bench = await bring_up(dut, seed=91, watchdog=3_000_000, packing=False)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    await tb.start_ring(1)

    # before fetch: the descriptor is in the ring but the tail is not yet written
    desc, transport = bench.prepare(400, 1, rate=0.5, snr_db=5.0, harq_en=1, harq_slot=50)
    job = await bench.submit(1, desc, transport, doorbell=False)
    assert not await abort(tb, 1, job.index), "abort found a job that was not fetched"
    await tb.doorbell(1)
    await tb.wait_jobs([job])
    await sb.check([job])
    assert tb.header(job)["aborted"] == 0

    # queued behind jobs that hold every core
    settle = await bench.run(1, 400, 1, rate=0.5, snr_db=0.0, harq_en=1, harq_slot=51)
    await tb.wait_jobs([settle])
    await sb.check([settle])
    held = await blockers(bench, 0, 8)
    await wait_dispatched(tb, held)
    queued = await bench.run(1, 400, 1, rate=0.5, snr_db=0.0, harq_en=1, new_data=0, harq_slot=51,
                             harq_addr=settle.desc.harq_addr, bits=settle.transport.a)
    await ClockCycles(tb.dut.clk, 1500)
    assert started(tb, queued) is None
    queued.abort_from = ABORT_FROM_DUT
    queued.expected["abort_found"] = await abort(tb, 1, queued.index)
    assert queued.expected["abort_found"]
    await tb.wait_jobs(held + [queued])
    await sb.check(held + [queued])
    assert all(tb.block_status(queued, r)["aborted"] for r in range(1))
    assert tb.header(queued)["aborted"] == 1

    # in the front end: the first soft-bit read of a multi-block job has been issued
    desc, transport = bench.prepare(8432, 0, rate=0.5, snr_db=3.0, harq_en=1, harq_slot=52)
    front = await bench.submit(1, desc, transport)
    while started(tb, front) is None:
        await ClockCycles(tb.dut.clk, 5)
    front.abort_from = ABORT_FROM_DUT
    front.expected["abort_found"] = await abort(tb, 1, front.index)
    await tb.wait_jobs([front])
    await sb.check([front])
    assert front.expected["abort_found"] and tb.header(front)["aborted"] == 1
    assert tb.block_status(front, 1)["aborted"] == 1

    # in a core: a long decode is stopped
    desc, transport = bench.prepare(400, 0, rate=0.5, snr_db=-3.0, iter_limit=31, et_en=0, harq_en=1, harq_slot=53)
    core = await bench.submit(1, desc, transport)
    while started(tb, core) is None:
        await ClockCycles(tb.dut.clk, 20)
    busy = await tb.busy_cycles()
    while await tb.busy_cycles() == busy:
        await ClockCycles(tb.dut.clk, 20)
    await ClockCycles(tb.dut.clk, 1000)
    core.abort_from = ABORT_FROM_DUT
    core.expected["abort_found"] = await abort(tb, 1, core.index)
    aborted_at = tb.cycles
    await tb.wait_jobs([core])
    await sb.check([core])
    assert tb.block_status(core, 0)["aborted"] == 1
    finished = max(entry[0] for entry in tb.sys.b_log)
    assert finished - aborted_at < 5000, "the core did not stop its decode at the abort"
    assert (await tb.slot_info(53))["state"] == regs.SLOT_INVALID

    # after completion
    assert not await abort(tb, 1, core.index), "abort found a completed job"
    after = await bench.run(1, 400, 1, rate=0.5, snr_db=5.0)
    await tb.wait_jobs([after])
    await sb.check([after])


@cocotb.test()
async def test_harq_write_error(dut):
    """An error response on a HARQ write makes the slot INVALID and raises HARQ_ERR and the interrupt."""
    bench = await bring_up(dut, seed=101, watchdog=1_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    await tb.write(regs.IRQ_ENABLE, 1 << 8)

    desc, transport = bench.prepare(1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=60)
    start, end = desc.harq_addr, desc.harq_addr + segment_of(desc).harq_bytes
    tb.harq.write_errors.append((start + 64, start + 128))
    first = await bench.submit(0, desc, transport, harq_write_errors=(0,))
    await tb.wait_jobs([first])
    await bench.sb.check([first])
    assert (await tb.slot_info(60))["state"] == regs.SLOT_INVALID
    harq_err = await tb.read(regs.HARQ_ERR)
    assert harq_err & 1 and harq_err >> 8 & 0xFF == 60, f"HARQ_ERR {harq_err:#x}"
    assert (await tb.read(regs.IRQ_STATUS)) >> 8 & 1
    assert tb.dut.irq.value == 1
    await tb.write(regs.HARQ_ERR, 1)
    await tb.write(regs.IRQ_STATUS, 1 << 8)
    await ClockCycles(tb.dut.clk, 3)
    assert tb.dut.irq.value == 0 and (await tb.read(regs.HARQ_ERR)) & 1 == 0
    tb.harq.write_errors.clear()

    # the retransmission finds the slot INVALID and starts anew
    retx = await bench.run(0, 1000, 1, rate=0.6, rv=2, snr_db=2.0, bits=first.transport.a, harq_en=1, new_data=0,
                           harq_slot=60, harq_addr=first.desc.harq_addr)
    await tb.wait_jobs([retx])
    await bench.sb.check([retx])
    assert tb.header(retx)["restarted"] == 1 and tb.block_status(retx, 0)["combined"] == 0

    # a multi-block job with an error on block 1's write-back
    spec = c2_job_fields()
    desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], snr_db=1.0, harq_en=1,
                                    harq_slot=61)
    size = segment_of(desc).harq_bytes
    tb.harq.write_errors.append((desc.harq_addr + size, desc.harq_addr + size + 64))
    multi = await bench.submit(0, desc, transport, harq_write_errors=(1,))
    await tb.wait_jobs([multi])
    await bench.sb.check([multi])
    assert (await tb.slot_info(61))["state"] == regs.SLOT_INVALID
    assert (await tb.read(regs.HARQ_ERR)) >> 8 & 0xFF == 61


@cocotb.test()
async def test_errors(dut):
    """Descriptor range errors, soft-bit read, descriptor read and output write errors, doorbell errors, PSLVERR."""
    bench = await bring_up(dut, seed=111, watchdog=2_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)

    # descriptor range errors between good jobs
    slot_before = await tb.slot_info(70)
    bad = [
        dict(a=1004), dict(a=16, g=200), dict(qm=3, g=600), dict(layers=5), dict(layers=0), dict(iter_limit=0),
        dict(g=601), dict(a=3832, g=2), dict(tbs_lbrm=100), dict(g=40000), dict(a=16856, bg2=0, g=40002),
        dict(a=1_301_976, bg2=0, g=2_000_000), dict(out_offset=16), dict(harq_offset=32),
    ]
    jobs = []
    for fields in bad:
        fields = dict(fields)
        a, bg2, g = fields.pop("a", 400), fields.pop("bg2", 1), fields.pop("g", 600)
        offsets = {name: fields.pop(name, 0) for name in ("out_offset", "harq_offset")}
        desc = Descriptor(tag=0x700 + len(jobs), bg2=bg2, tbs=a, g=g, harq_en=1, harq_slot=70, **fields)
        tb.allocate(desc, bytes(64), harq_bytes=0x1000)
        desc.out_addr += offsets["out_offset"]
        desc.harq_addr += offsets["harq_offset"]
        assert btmodel.SystemModel(tb.sys).run_job(btmodel.Job(desc=desc)).desc_error, f"{fields} is no error"
        jobs.append(await bench.submit(0, desc, doorbell=False))
        if len(jobs) % 4 == 0:
            desc, transport = bench.prepare(200, 1, rate=0.5, snr_db=5.0)
            jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    await tb.wait_jobs(jobs)
    await sb.check(jobs, slots=[70])
    assert await tb.slot_info(70) == slot_before

    # soft-bit read error inside block 1 of a HARQ job
    spec = c2_job_fields()
    desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], snr_db=6.0, harq_en=1,
                                    harq_slot=71)
    e0 = segment_of(desc).e[0]
    hole = (desc.soft_addr + e0 + 96) & ~31, ((desc.soft_addr + e0 + 96) & ~31) + 64
    tb.sys.write(hole[0], bytes(64))
    tb.sys.read_errors.append(hole)
    job = await bench.submit(0, desc, transport, soft_errors=(1,))
    await tb.wait_jobs([job])
    await sb.check([job])
    tb.sys.read_errors.clear()
    assert tb.header(job)["bus_err"] == 1 and tb.block_status(job, 1)["bus_err"] == 1
    assert (await tb.slot_info(71))["state"] == regs.SLOT_INVALID

    # output write error halts the ring
    await tb.write(regs.IRQ_ENABLE, 0xF0)
    await tb.start_ring(2)
    desc, transport = bench.prepare(400, 1, rate=0.5, snr_db=6.0)
    tb.sys.write_errors.append((desc.out_addr, desc.out_addr + 32))
    job = await bench.submit(2, desc, transport)
    job.expected["header"] = {"bus_err": 1}
    job.expected["output_skip"] = [(0, 32)]
    await tb.wait_jobs([job])
    tb.sys.write_errors.clear()
    await sb.check([job])
    assert tb.header(job)["bus_err"] == 1
    status = await tb.read(regs.ring(2, regs.RING_STATUS))
    assert status & 1 and status & 8, f"RING_STATUS {status:#x}"
    assert (await tb.read(regs.STATUS)) >> 4 & 0xF == 1 << 2
    assert (await tb.read(regs.IRQ_STATUS)) >> 6 & 1 and tb.dut.irq.value == 1
    stopped = await bench.run(2, 200, 1, rate=0.5, snr_db=5.0)
    await ClockCycles(tb.dut.clk, 3000)
    assert first_read(tb.sys, tb.ring_base(2) + 64 * stopped.index, tb.ring_base(2) + 64 * stopped.index + 64) is None, \
        "a halted ring fetched a descriptor"
    tb.jobs.remove(stopped)
    await tb.write(regs.ring(2, regs.RING_STATUS), 0xE)
    await tb.write(regs.IRQ_STATUS, 0xFF)
    await tb.start_ring(2)
    assert (await tb.read(regs.ring(2, regs.RING_STATUS))) & 1 == 0
    again = await bench.run(2, 200, 1, rate=0.5, snr_db=5.0)
    await tb.wait_jobs([again])
    await sb.check([again])

    # descriptor read error halts the ring
    await tb.start_ring(3)
    tb.sys.read_errors.append((tb.ring_base(3), tb.ring_base(3) + 64))
    desc, transport = bench.prepare(200, 1, rate=0.5, snr_db=5.0)
    lost = await tb.submit(3, desc)
    tb.jobs.remove(lost)
    await ClockCycles(tb.dut.clk, 2000)
    tb.sys.read_errors.clear()
    status = await tb.read(regs.ring(3, regs.RING_STATUS))
    assert status & 1 and status & 4, f"RING_STATUS {status:#x}"
    assert (await tb.read(regs.IRQ_STATUS)) >> 7 & 1
    assert (await tb.read(regs.ring(3, regs.RING_HEAD))) == 0

    # doorbell beyond the ring size
    await tb.start_ring(1, size=8)
    await tb.write(regs.ring(1, regs.RING_TAIL), 8)
    status = await tb.read(regs.ring(1, regs.RING_STATUS))
    assert status & 2, f"RING_STATUS {status:#x}"
    assert await tb.read(regs.ring(1, regs.RING_TAIL)) == 0
    assert (await tb.read(regs.IRQ_STATUS)) >> 5 & 1
    await tb.write(regs.ring(1, regs.RING_STATUS), 2)
    assert (await tb.read(regs.ring(1, regs.RING_STATUS))) & 2 == 0
    fine = await bench.run(1, 200, 1, rate=0.5, snr_db=5.0)
    await tb.wait_jobs([fine])
    await sb.check([fine])

    # unmapped addresses
    control = await tb.read(regs.CTRL)
    for address in (0x040, 0x07C, 0x0C0, 0x12C, 0x200, 0x1000, 0xFFFC):
        await tb.read(address, error=True)
        await tb.write(address, 0xFFFF_FFFF, error=True)
    assert await tb.read(regs.CTRL) == control
    assert await tb.read(regs.AGE_LIMIT) == regs.AGE_LIMIT_RESET
    await tb.write(regs.AGE_LIMIT, 0x1234_5678, strobes=0b0010)
    assert await tb.read(regs.AGE_LIMIT) == (regs.AGE_LIMIT_RESET & ~0xFF00) | 0x5600


@cocotb.test()
async def test_irq_after_head_write(dut):
    """The completion interrupt rises only after the ring head write's response."""
    bench = await bring_up(dut, seed=121, watchdog=1_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    await tb.write(regs.IRQ_ENABLE, 0x1)
    wb = tb.ring_wb_address(0)
    tb.sys.extra_b_delay.append((wb, wb + 4, 3000))
    job = await bench.run(0, 400, 1, rate=0.5, snr_db=5.0)
    await tb.wait_jobs([job])
    while not tb.irq_log:
        await ClockCycles(tb.dut.clk, 20)
    head_b = [entry[0] for entry in tb.sys.b_log if entry[2] == wb]
    header_b = [entry[0] for entry in tb.sys.b_log if entry[2] == job.desc.status_addr]
    rise = tb.irq_log[0][0]
    assert head_b and rise > head_b[0], f"o_irq rose at cycle {rise}, head write response at {head_b}"
    assert rise > header_b[0] + 2000, "the head write was not slowed"
    await bench.sb.check([job])
    assert (await tb.read(regs.IRQ_STATUS)) & 1
    await tb.write(regs.IRQ_STATUS, 1)
    await ClockCycles(tb.dut.clk, 3)
    assert tb.dut.irq.value == 0

    # without head write-back the interrupt follows the header's response
    await tb.start_ring(1, wb=False)
    await tb.write(regs.IRQ_ENABLE, 0x2)
    job = await bench.run(1, 400, 1, rate=0.5, snr_db=5.0)
    tb.sys.extra_b_delay.append((job.desc.status_addr, job.desc.status_addr + 32, 3000))
    await tb.wait_jobs([job])
    while len(tb.irq_log) < 3:
        await ClockCycles(tb.dut.clk, 20)
    header_b = [entry[0] for entry in tb.sys.b_log if entry[2] == job.desc.status_addr]
    assert tb.irq_log[2][0] > header_b[0], "o_irq rose before the header's response"
    await bench.sb.check([job])


@cocotb.test()
async def test_header_after_data(dut):
    """With slow output responses the header is written only after them."""
    bench = await bring_up(dut, seed=131, watchdog=1_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    desc, transport = bench.prepare(3832, 1, g=7712, snr_db=6.0)
    tb.sys.extra_b_delay.append((desc.out_addr, desc.out_addr + desc.tbs // 8, 2500))
    job = await bench.submit(0, desc, transport)
    await tb.wait_jobs([job])
    data_b = [entry[0] for entry in tb.sys.b_log if desc.out_addr <= entry[2] < desc.out_addr + desc.tbs // 8]
    header_aw = [entry[0] for entry in tb.sys.aw_log if entry[2] == desc.status_addr]
    assert data_b and len(header_aw) == 1
    assert header_aw[0] > max(data_b), f"header AW at {header_aw[0]}, last data response at {max(data_b)}"
    await bench.sb.check([job])


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with jobs in flight, an APB access in the first cycle after reset, then a clean job."""
    bench = await bring_up(dut, seed=141, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    await tb.start_ring(1)
    await tb.write(regs.IRQ_ENABLE, 0x1FF)
    await tb.write(regs.AGE_LIMIT, 77)
    first = await bench.run(0, 1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=80)
    await tb.wait_jobs([first])
    await sb.check([first])

    # jobs in every stage when reset arrives
    flight = []
    for index in range(6):
        flight.append(await bench.run(index % 2, 1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=81 + index))
    flight.append(await bench.run(0, 1000, 1, rate=0.6, rv=2, snr_db=1.0, bits=first.transport.a, harq_en=1,
                                  new_data=0, harq_slot=80, harq_addr=first.desc.harq_addr))
    start, end = flight[0].desc.harq_addr, flight[-2].desc.harq_addr + 0x1000
    while not any(start <= entry[2] < end for entry in tb.harq.aw_log):
        await ClockCycles(tb.dut.clk, 10)
    assert not await tb.read(regs.STATUS) & 1, "no job was in flight at reset"
    for job in flight:
        tb.jobs.remove(job)
        seg = segment_of(job.desc)
        sb.forget_harq(job.desc.harq_addr, seg.c * seg.harq_bytes)
    sb.forget_harq(first.desc.harq_addr, segment_of(first.desc).harq_bytes)

    dut.rst_n.value = 0
    tb.sys.flush()
    tb.harq.flush()
    await ClockCycles(dut.clk, 8)
    ok, value = await apb_access_after_reset(tb, regs.ID)
    assert ok and value == regs.ID_VALUE, f"first access after reset: ready/error {ok}, data {value:#x}"
    assert not tb.reset_faults, f"outputs active during reset: {tb.reset_faults}"
    sb.reset()
    tb.ring_tail = [0] * 4
    tb.ring_sequence = [0] * 4

    # reset values
    assert await tb.read(regs.CTRL) == 0
    assert await tb.read(regs.AGE_LIMIT) == regs.AGE_LIMIT_RESET
    assert await tb.read(regs.IRQ_ENABLE) == 0 and await tb.read(regs.IRQ_STATUS) == 0
    assert (await tb.read(regs.STATUS)) & 0xF1 == 1
    assert tb.dut.irq.value == 0
    for ring in range(2):
        assert await tb.read(regs.ring(ring, regs.RING_HEAD)) == 0
        assert await tb.read(regs.ring(ring, regs.RING_TAIL)) == 0
        assert await tb.read(regs.ring(ring, regs.RING_CTRL)) == 0
    for slot in range(80, 87):
        info = await tb.slot_info(slot)
        assert info["state"] == regs.SLOT_INVALID and info["generation"] == 0, f"slot {slot}: {info}"
    for core in range(4):
        assert await tb.read(regs.core_counter(core, "blocks")) == 0

    # a write in the first cycle after a second reset
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    ok, _ = await apb_access_after_reset(tb, regs.AGE_LIMIT, write=1234)
    assert ok and await tb.read(regs.AGE_LIMIT) == 1234
    await tb.write(regs.AGE_LIMIT, regs.AGE_LIMIT_RESET)

    # a clean job from a fresh ring, and a retransmission that must restart
    await tb.start_ring(0)
    clean = await bench.run(0, 1000, 1, rate=0.6, snr_db=6.0)
    retx = await bench.run(0, 1000, 1, rate=0.6, rv=2, snr_db=1.0, bits=first.transport.a, harq_en=1, new_data=0,
                           harq_slot=80, harq_addr=first.desc.harq_addr)
    await tb.wait_jobs([clean, retx])
    await sb.check([clean, retx])
    assert tb.header(retx)["restarted"] == 1 and tb.header(retx)["generation"] == 1


async def sample_busy(tb, samples, stop, interval=64):
    while not stop():
        for core in range(4):
            cycle = tb.cycles
            samples.append((cycle, core, await tb.read(regs.core_counter(core, "busy"))))
        await ClockCycles(tb.dut.clk, interval)


def busy_window(samples, finals):
    """First decode start and last decode end, from counter samples of continuously busy cores."""
    starts, ends = [], []
    for core in range(4):
        points = [(cycle, value) for cycle, index, value in samples if index == core]
        first = next(((cycle, value) for cycle, value in points if value > 0), None)
        if first is None:
            continue
        starts.append(first[0] - first[1])
        below = [(cycle, value) for cycle, value in points if value < finals[core]]
        last = below[-1] if below else first
        ends.append(last[0] + finals[core] - last[1])
    return min(starts), max(ends)


@cocotb.test()
async def test_throughput(dut):
    """48 blocks of K = 8448 at eight iterations, half of them RV2 retransmissions that read HARQ memory."""
    bench = await bring_up(dut, seed=151, watchdog=2_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)

    fields = dict(g=16896, qm=2, iter_limit=8, et_en=0, harq_en=1)
    jobs, firsts = [], []
    for slot in range(24):
        desc, transport = bench.prepare(8424, 0, rv=0, snr_db=-3.0, harq_slot=100 + slot, **fields)
        firsts.append((desc, transport))
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    for slot, (first, transport) in enumerate(firsts):
        desc, transport = bench.prepare(8424, 0, rv=2, snr_db=1.0, bits=transport.a, new_data=0,
                                        harq_slot=100 + slot, harq_addr=first.harq_addr, **fields)
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))

    samples = []
    finished = []
    await tb.doorbell(0)
    doorbell = tb.cycles
    sampler = cocotb.start_soon(sample_busy(tb, samples, lambda: finished))
    await tb.wait_jobs(jobs, limit=1_500_000)
    finished.append(True)
    await sampler
    finals = await tb.busy_cycles()
    wb = tb.ring_wb_address(0)
    last_completion = max(entry[0] for entry in tb.sys.b_log if entry[2] == wb)

    start, end = busy_window(samples, finals)
    busy = sum(finals)
    sustained = busy / (4 * (end - start))
    overall = busy / (4 * (last_completion - doorbell))
    LOG.info("throughput: busy cycles %s, sustained window %d to %d: %.1f%%, doorbell to last completion "
             "%d to %d: %.1f%%", finals, start, end, 100 * sustained, doorbell, last_completion, 100 * overall)
    summary = (f"sustained {100 * sustained:.1f}% over {end - start} cycles, "
               f"doorbell to completion {100 * overall:.1f}% over {last_completion - doorbell} cycles, "
               f"busy cycles {finals}")
    print(f"THROUGHPUT {summary}")
    with open("throughput.txt", "w") as handle:
        handle.write(summary + "\n")

    await bench.sb.check(jobs)
    iterations = sum([await tb.read(regs.core_counter(core, "iterations")) for core in range(4)])
    blocks = sum([await tb.read(regs.core_counter(core, "blocks")) for core in range(4)])
    assert (iterations, blocks) == (48 * 8, 48), f"core counters: {iterations} iterations, {blocks} blocks"
    predictions = [job.expected["prediction"] for job in jobs]
    assert not any(p.blocks[0].status["pass"] for p in predictions[:24]), "an RV0 block passed"
    assert all(p.blocks[0].status["combined"] for p in predictions[24:])
    assert all(p.blocks[0].status["iterations"] == 8 for p in predictions)
    assert sustained >= 0.90, f"cores busy {100 * sustained:.1f}% of the sustained window, target 90%"


def response_cycles(memory, start, end):
    return [entry[0] for entry in memory.b_log if start <= entry[2] < end]


def head_write_responses(tb, ring):
    """(response cycle, head value) of every head write of a ring whose response has arrived."""
    wb = tb.ring_wb_address(ring)
    values = {index: int.from_bytes(data, "little") for index, _, address, data in tb.sys.write_log
              if address == wb and len(data) == 4}
    return [(cycle, values[index]) for cycle, _, address, _, index in tb.sys.b_log if address == wb]


def rises(tb):
    return [cycle for cycle, level in tb.irq_log if level]


async def wait_rises(tb, count, limit=50_000):
    start = tb.cycles
    while len(rises(tb)) < count:
        await ClockCycles(tb.dut.clk, 10)
        assert tb.cycles - start < limit, f"o_irq did not rise {count} times"
    return rises(tb)[count - 1]


async def clear_irq(tb, bits):
    await tb.write(regs.IRQ_STATUS, bits)
    await ClockCycles(tb.dut.clk, 3)
    assert tb.dut.irq.value == 0, "o_irq still high after IRQ_STATUS was cleared"


def small_job(bench, ring, **fields):
    fields.setdefault("snr_db", 6.0)
    return bench.run(ring, 200, 1, rate=0.5, **fields)


@cocotb.test()
async def test_irq_coalescing(dut):
    """IRQ_COUNT above 1 and IRQ_TIMER alone and with a count, with and without head write-back."""
    bench = await bring_up(dut, seed=161, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    assert tb.sys.cycle == tb.cycles, "memory and testbench cycle counts differ"
    for ring in range(4):
        tb.sys.watch.append((tb.ring_wb_address(ring), tb.ring_wb_address(ring) + 4))
    await tb.start_ring(0, irq_count=3)
    await tb.start_ring(1, wb=False, irq_count=2)
    await tb.start_ring(2, irq_count=200, irq_timer=3000)
    await tb.start_ring(3, wb=False, irq_count=3, irq_timer=4000)
    jobs = []

    # count of three, head write-back
    await tb.write(regs.IRQ_ENABLE, 0x1)
    for _ in range(2):
        jobs.append(await small_job(bench, 0))
        await tb.wait_jobs(jobs[-1:])
    await ClockCycles(dut.clk, 300)
    assert not rises(tb) and not (await tb.read(regs.IRQ_STATUS)) & 1, "interrupt before the third completion"
    jobs.append(await small_job(bench, 0))
    rise = await wait_rises(tb, 1)
    covering = [cycle for cycle, head in head_write_responses(tb, 0) if head >= 3]
    assert covering and covering[0] < rise <= covering[0] + 10, \
        f"o_irq rose at {rise}, head write covering the third completion answered at {covering}"
    await clear_irq(tb, 0x1)
    batch = []
    for _ in range(3):
        desc, transport = bench.prepare(200, 1, rate=0.5, snr_db=6.0)
        batch.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    jobs += batch
    rise = await wait_rises(tb, 2)
    covering = [cycle for cycle, head in head_write_responses(tb, 0) if head >= 6]
    assert covering and covering[0] < rise <= covering[0] + 10, \
        f"o_irq rose at {rise}, head write covering the sixth completion answered at {covering}"
    await clear_irq(tb, 0x1)

    # count of two, no head write-back
    await tb.write(regs.IRQ_ENABLE, 0x2)
    first = await small_job(bench, 1)
    await tb.wait_jobs([first])
    await ClockCycles(dut.clk, 300)
    assert len(rises(tb)) == 2 and not (await tb.read(regs.IRQ_STATUS)) & 2, "interrupt after one completion"
    second = await small_job(bench, 1)
    rise = await wait_rises(tb, 3)
    header_b = response_cycles(tb.sys, second.desc.status_addr, second.desc.status_addr + 32)
    assert header_b and header_b[0] < rise <= header_b[0] + 10, f"o_irq rose at {rise}, header response at {header_b}"
    jobs += [first, second]
    await clear_irq(tb, 0x2)

    # timer alone, with head write-back
    await tb.write(regs.IRQ_ENABLE, 0x4)
    timed = await small_job(bench, 2)
    rise = await wait_rises(tb, 4)
    covering = [cycle for cycle, head in head_write_responses(tb, 2) if head >= 1]
    assert covering and covering[0] + 3000 <= rise <= covering[0] + 3010, \
        f"o_irq rose at {rise}, head write answered at {covering}, timer 3000"
    jobs.append(timed)
    await clear_irq(tb, 0x4)

    # count and timer together
    await tb.write(regs.IRQ_ENABLE, 0x8)
    batch = []
    for _ in range(3):
        desc, transport = bench.prepare(200, 1, rate=0.5, snr_db=6.0)
        batch.append(await bench.submit(3, desc, transport, doorbell=False))
    await tb.doorbell(3)
    rise = await wait_rises(tb, 5)
    header_b = sorted(response_cycles(tb.sys, job.desc.status_addr, job.desc.status_addr + 32)[0] for job in batch)
    assert header_b[2] < rise <= header_b[2] + 10, f"o_irq rose at {rise}, header responses at {header_b}"
    assert rise < header_b[0] + 4000
    await clear_irq(tb, 0x8)
    late = await small_job(bench, 3)
    rise = await wait_rises(tb, 6)
    header_b = response_cycles(tb.sys, late.desc.status_addr, late.desc.status_addr + 32)
    assert header_b and header_b[0] + 4000 <= rise <= header_b[0] + 4010, \
        f"o_irq rose at {rise}, header response at {header_b}, timer 4000"
    jobs += batch + [late]
    await clear_irq(tb, 0x8)

    await sb.check(jobs)
    assert len(rises(tb)) == 6, f"o_irq rose at {rises(tb)}"
    assert await tb.read(regs.IRQ_STATUS) == 0


LAYERS = {0: 46, 1: 42}


async def counters(tb):
    values = {}
    for name in ("busy", "iterations", "blocks"):
        values[name] = [await tb.read(regs.core_counter(core, name)) for core in range(4)]
    return values


def block_iterations(tb, job):
    return [tb.block_status(job, r)["iterations"] for r in range(segment_of(job.desc).c)]


def last_output_aw(tb, job):
    desc = job.desc
    cycles = [cycle for cycle, _, address, _ in tb.sys.aw_log if desc.out_addr <= address < desc.out_addr + desc.tbs // 8]
    return max(cycles) if cycles else None


async def wait_cores_busy(tb, count=4, limit=50_000):
    """Waits until at least count cores are decoding."""
    start = tb.cycles
    before = await tb.busy_cycles()
    while True:
        await ClockCycles(tb.dut.clk, 100)
        now = await tb.busy_cycles()
        if sum(now[core] > before[core] for core in range(4)) >= count:
            return
        assert tb.cycles - start < limit, f"fewer than {count} cores busy: {before} then {now}"
        before = now


@cocotb.test()
async def test_core_counters(dut):
    """BUSY_CYCLES, ITERATIONS and BLOCKS per core and summed over cores, and CNT_CTRL in mid-traffic."""
    bench = await bring_up(dut, seed=171, watchdog=1_500_000, packing=False)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)
    assert await counters(tb) == {name: [0] * 4 for name in ("busy", "iterations", "blocks")}

    # one block at a time
    jobs = []
    for bg2, fields in ((1, dict(snr_db=8.0)), (1, dict(snr_db=-2.0, iter_limit=6, et_en=0)),
                        (0, dict(snr_db=3.0, iter_limit=12)), (1, dict(snr_db=-2.0, iter_limit=3))):
        before = await counters(tb)
        job = await bench.run(0, 400, bg2, rate=0.5, **fields)
        await tb.wait_jobs([job])
        after = await counters(tb)
        moved = [core for core in range(4) if after["blocks"][core] != before["blocks"][core]]
        assert len(moved) == 1, f"BLOCKS moved on cores {moved}: {before['blocks']} to {after['blocks']}"
        core = moved[0]
        iterations = block_iterations(tb, job)[0]
        busy = after["busy"][core] - before["busy"][core]
        window = last_output_aw(tb, job) - started(tb, job)
        assert after["blocks"][core] - before["blocks"][core] == 1
        assert after["iterations"][core] - before["iterations"][core] == iterations, \
            f"core {core}: ITERATIONS moved by {after['iterations'][core] - before['iterations'][core]}, " \
            f"the status word says {iterations}"
        assert iterations * LAYERS[bg2] <= busy < window, \
            f"core {core}: BUSY_CYCLES moved by {busy} for {iterations} iterations in a {window}-cycle window"
        for name in ("busy", "iterations", "blocks"):
            for other in set(range(4)) - {core}:
                assert after[name][other] == before[name][other], f"{name} of idle core {other} moved"
        jobs.append(job)
    await sb.check(jobs)

    # sums under parallel traffic
    await tb.write(regs.CNT_CTRL, 1)
    cleared = tb.cycles
    batch = []
    for index in range(8):
        a, bg2 = (3832, 1) if index == 3 else (int(bench.rng.integers(3, 60)) * 8, int(bench.rng.integers(0, 2)))
        desc, transport = bench.prepare(a, bg2, rate=0.5, snr_db=float(bench.rng.uniform(-1.0, 5.0)))
        batch.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    await tb.wait_jobs(batch)
    values = await counters(tb)
    elapsed = tb.cycles - cleared
    iterations = [count for job in batch for count in block_iterations(tb, job)]
    assert sum(values["blocks"]) == len(iterations), f"BLOCKS {values['blocks']}, {len(iterations)} blocks decoded"
    assert sum(values["iterations"]) == sum(iterations), f"ITERATIONS {values['iterations']}, status words {iterations}"
    for core in range(4):
        idle = [values[name][core] == 0 for name in ("busy", "iterations", "blocks")]
        assert all(idle) or not any(idle), f"core {core} counters disagree: {values}"
        assert values["busy"][core] <= elapsed
    assert sum(values["busy"]) >= sum(iterations) * min(LAYERS.values())
    await sb.check(batch)

    # clear while every core decodes
    await tb.write(regs.CNT_CTRL, 1)
    long = []
    for _ in range(4):
        desc, transport = bench.prepare(400, 0, rate=0.5, snr_db=-3.0, iter_limit=31, et_en=0)
        long.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    await wait_cores_busy(tb)
    before = [await tb.read(regs.core_counter(core, "iterations")) for core in range(4)]
    await tb.write(regs.CNT_CTRL, 1)
    cleared = tb.cycles
    values = await counters(tb)
    read_at = tb.cycles
    assert values["blocks"] == [0] * 4 and all(count <= 1 for count in values["iterations"]), values
    # a read samples in its setup phase, so the first read may follow the clear by one cycle
    assert all(0 <= busy <= read_at - cleared for busy in values["busy"]) and any(values["busy"]), \
        f"BUSY_CYCLES {values['busy']} read {read_at - cleared} cycles after the clear"
    await tb.wait_jobs(long)
    assert all(last_output_aw(tb, job) > cleared for job in long)
    values = await counters(tb)
    total = sum(count for job in long for count in block_iterations(tb, job))
    assert values["blocks"] == [1] * 4, f"BLOCKS {values['blocks']}"
    assert total - 4 <= sum(before) + sum(values["iterations"]) <= total, \
        f"ITERATIONS {before} before and {values['iterations']} after the clear, status words sum to {total}"
    assert all(busy <= tb.cycles - cleared for busy in values["busy"])
    await sb.check(long)


# the interface chapter gives no time from a SLOT_CMD write to SLOT_INFO showing the clear
CLEAR_SETTLE = 10


def harq_writes_to(tb, start, end):
    return [entry for entry in tb.harq.aw_log if start <= entry[2] < end]


@cocotb.test()
async def test_slot_inspection(dut):
    """SLOT_SEL, SLOT_INFO and SLOT_RECORD, and SLOT_CMD clears, one of them while a job of the slot decodes."""
    bench = await bring_up(dut, seed=181, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)

    # selection and reset view
    await tb.write(regs.SLOT_SEL, 0x1A5)
    assert await tb.read(regs.SLOT_SEL) & 0xFF == 0xA5
    for slot in (0, 90, 255):
        await sb.check_slot(slot)
    sb.report()

    # record, clear and restart
    spec = c2_job_fields()
    first = await bench.run(0, spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], snr_db=0.0, harq_en=1,
                            harq_slot=90, tbs_lbrm=6000)
    await tb.wait_jobs([first])
    await sb.check([first])
    seg = segment_of(first.desc)
    await tb.write(regs.SLOT_SEL, 90)
    record = await tb.read(regs.SLOT_RECORD)
    assert record == seg.c | seg.ncb << 16, f"SLOT_RECORD {record:#x}, C {seg.c} and Ncb {seg.ncb}"
    await tb.write(regs.SLOT_SEL, 91)
    await tb.write(regs.SLOT_CMD, 1)
    await tb.write(regs.SLOT_SEL, 90)
    await tb.write(regs.SLOT_CMD, 0)
    await ClockCycles(tb.dut.clk, CLEAR_SETTLE)
    await sb.check_slot(90)
    sb.clear_slot(91)
    await sb.check_slot(91)
    await tb.write(regs.SLOT_SEL, 90)
    await tb.write(regs.SLOT_CMD, 1)
    await ClockCycles(tb.dut.clk, CLEAR_SETTLE)
    sb.clear_slot(90)
    await sb.check_slot(90)
    sb.report()
    info = await tb.slot_info(90)
    assert info["state"] == regs.SLOT_EMPTY and not info["record_valid"] and info["generation"] == 2, info
    retx = await bench.run(0, spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], rv=2, snr_db=2.0,
                           bits=first.transport.a, harq_en=1, new_data=0, harq_slot=90, harq_addr=first.desc.harq_addr,
                           tbs_lbrm=6000)
    await tb.wait_jobs([retx])
    await sb.check([retx])
    assert tb.header(retx)["restarted"] == 1 and tb.header(retx)["generation"] == 3

    # clear while the slot's job decodes
    desc, transport = bench.prepare(400, 0, rate=0.5, snr_db=-3.0, iter_limit=31, et_en=0, harq_en=1, harq_slot=92)
    busy = await bench.submit(0, desc, transport)
    await wait_cores_busy(tb, count=1)
    await tb.write(regs.SLOT_SEL, 92)
    await tb.write(regs.SLOT_CMD, 1)
    sb.clear_slot(92, after=busy)
    await tb.wait_jobs([busy])
    await sb.check([busy])
    assert harq_writes_to(tb, *region(busy)), "the decoding job issued no write-back"
    info = await tb.slot_info(92)
    assert info["state"] == regs.SLOT_EMPTY and info["generation"] == 2 and tb.header(busy)["generation"] == 1, info
    again = await bench.run(0, 400, 0, rate=0.5, rv=2, snr_db=1.0, bits=busy.transport.a, harq_en=1, new_data=0,
                            harq_slot=92, harq_addr=busy.desc.harq_addr)
    await tb.wait_jobs([again])
    await sb.check([again])
    assert tb.header(again)["restarted"] == 1


async def wait_until(tb, condition, text, limit=100_000, step=5):
    start = tb.cycles
    while not condition():
        await ClockCycles(tb.dut.clk, step)
        assert tb.cycles - start < limit, f"timed out waiting for {text}"


async def abort_job(tb, job):
    """Aborts a job and leaves the outcome to the scoreboard, with the cycle of the ABORT write."""
    job.expected["abort_cycle"] = tb.cycles
    job.abort_from = ABORT_FROM_DUT
    job.expected["abort_found"] = await abort(tb, job.ring, job.index)
    return job.expected["abort_found"]


def harq_span(desc):
    seg = segment_of(desc)
    return desc.harq_addr, desc.harq_addr + seg.c * seg.harq_bytes


def output_span(desc):
    return desc.out_addr, desc.out_addr + desc.tbs // 8


def failing_harq_job(bench, slot, a=400, bg2=1, **fields):
    desc, transport = bench.prepare(a, bg2, rate=0.5, snr_db=-3.0, iter_limit=3, et_en=0, harq_en=1, harq_slot=slot,
                                    **fields)
    assert not bench.predict_alone(desc).blocks[0].status["pass"], "the block was meant to fail"
    return desc, transport


@cocotb.test()
async def test_harq_abort_writeback_after_header(dut):
    """An abort found while the write-back is in flight, which stays in flight after the job's header."""
    bench = await bring_up(dut, seed=191, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    desc, transport = failing_harq_job(bench, 93)
    out, span = output_span(desc), harq_span(desc)
    tb.sys.b_hold.append(out)
    tb.harq.b_hold.append(span)
    job = await bench.submit(0, desc, transport)
    await wait_until(tb, lambda: tb.sys.held(*out) and tb.harq.held(*span), "the data write and the write-back")
    assert await abort_job(tb, job), "abort before the header found nothing"
    tb.sys.release(*out)
    await tb.wait_jobs([job])
    assert tb.harq.held(*span), "the write-back was answered before the header"
    info = await tb.slot_info(93)
    assert info["state"] == regs.SLOT_INVALID and info["generation"] == 1, f"slot at job end: {info}"
    tb.harq.release(*span)
    await sb.check([job])
    assert tb.header(job)["aborted"] == 1 and tb.block_status(job, 0)["aborted"] == 0, \
        "a block whose output was accepted before the abort must not report aborted"

    retx = await bench.run(0, 400, 1, rate=0.5, rv=2, snr_db=1.0, bits=job.transport.a, harq_en=1, new_data=0,
                           harq_slot=93, harq_addr=desc.harq_addr)
    await tb.wait_jobs([retx])
    await sb.check([retx])
    assert tb.header(retx)["restarted"] == 1 and tb.header(retx)["generation"] == 2


@cocotb.test()
async def test_harq_clear_before_read_stage(dut):
    """A slot clear while a retransmission and a new-data job of the slot wait ahead of the read stage."""
    bench = await bring_up(dut, seed=201, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    desc, transport = bench.prepare(1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=94)
    span = harq_span(desc)
    tb.harq.b_hold.append(span)
    first = await bench.submit(0, desc, transport)
    later = []
    for fields in (dict(rv=2, snr_db=1.5, bits=transport.a, new_data=0), dict(snr_db=6.0)):
        more, more_transport = bench.prepare(1000, 1, rate=0.6, harq_en=1, harq_slot=94, harq_addr=desc.harq_addr,
                                             **fields)
        later.append(await bench.submit(0, more, more_transport, doorbell=False))
    await tb.doorbell(0)
    retx, fresh = later
    fetched = tb.ring_base(0) + 64 * fresh.index
    await wait_until(tb, lambda: tb.harq.held(*span) and first_read(tb.sys, fetched, fetched + 64) is not None,
                     "the held write-back and the new-data job's fetch")
    await ClockCycles(tb.dut.clk, 1500)
    assert not harq_reads(tb, *span), "the retransmission passed the read stage before the write-back's response"
    assert started(tb, fresh) is not None, "the new-data job was not dispatched before the clear"
    await tb.write(regs.SLOT_SEL, 94)
    await tb.write(regs.SLOT_CMD, 1)
    sb.clear_slot(94, after=first)
    tb.harq.release(*span)
    await tb.wait_jobs([first, retx, fresh])
    await sb.check([first, retx, fresh])
    headers = [tb.header(job) for job in (first, retx, fresh)]
    assert [header["generation"] for header in headers] == [1, 3, 4], headers
    assert headers[1]["restarted"] == 1 and tb.block_status(retx, 0)["combined"] == 0
    assert not harq_reads(tb, *span)


async def sweep(measure, low, high, margin=4):
    """Finds where a timed outcome changes, by bisection, then measures every offset near the change.

    measure(offset) gives a truth value that must hold at low, fail at high and change once.
    """
    outcomes = {}

    async def at(offset):
        if offset not in outcomes:
            outcomes[offset] = bool(await measure(offset))
        return outcomes[offset]

    first = low
    assert await at(low) and not await at(high), f"the outcome does not change between {low} and {high}: {outcomes}"
    while high - low > 1:
        middle = (low + high) // 2
        if await at(middle):
            low = middle
        else:
            high = middle
    for offset in range(max(first, low - margin), high + margin + 1):
        await at(offset)
    outcomes = sorted(outcomes.items())
    flags = [flag for _, flag in outcomes]
    assert flags == sorted(flags, reverse=True), f"the outcome changes more than once: {outcomes}"
    return outcomes


@cocotb.test()
async def test_abort_after_header(dut):
    """Aborts swept across the header write: found exactly while the header is not yet issued."""
    bench = await bring_up(dut, seed=211, watchdog=1_500_000, latency=40, stall=0.0)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    slots = iter(range(100, 256))
    probes = {}

    async def measure(offset):
        desc, transport = failing_harq_job(bench, next(slots), a=200)
        out, span = output_span(desc), harq_span(desc)
        tb.sys.b_hold.append(out)
        tb.harq.b_hold.append(span)
        job = await bench.submit(0, desc, transport)
        await wait_until(tb, lambda: tb.sys.held(*out) and tb.harq.held(*span), "the data write and the write-back")
        tb.sys.release(*out, delay=20)
        released = tb.cycles + 20
        await ClockCycles(tb.dut.clk, offset)
        found = await abort_job(tb, job)
        await tb.wait_jobs([job])
        tb.harq.release(*span)
        await tb.quiesce(settle=50)
        header_aw = [cycle for cycle, _, address, _ in tb.sys.aw_log if address == desc.status_addr]
        probes[offset] = job
        LOG.info("abort written at cycle %d, %d cycles after the data response: found %d, header aborted %d, "
                 "header AW %d cycles after the response", job.expected["abort_cycle"],
                 job.expected["abort_cycle"] - released, found, tb.header(job)["aborted"], header_aw[0] - released)
        return found

    outcomes = await sweep(measure, 0, 150)
    jobs = [probes[offset] for offset, _ in outcomes]
    await sb.check(jobs)
    mismatched = [offset for offset, found in outcomes if found != tb.header(probes[offset])["aborted"]]
    assert not mismatched, f"found and the header's aborted bit differ at offsets {mismatched}"

    # retransmission of every probe
    retx = []
    for job in jobs:
        desc, transport = bench.prepare(200, 1, rate=0.5, rv=2, snr_db=1.0, bits=job.transport.a, harq_en=1,
                                        new_data=0, harq_slot=job.desc.harq_slot, harq_addr=job.desc.harq_addr)
        retx.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    await tb.wait_jobs(retx)
    await sb.check(retx)
    combined = [tb.block_status(job, 0)["combined"] for job in retx]
    assert combined == [1 - found for _, found in outcomes], f"combined {combined} against {outcomes}"


@cocotb.test()
async def test_requests_meet_registers(dut):
    """Doorbells against fetches, two ABORT writes back to back, overlapping output areas, and IRQ_STATUS clears."""
    bench = await bring_up(dut, seed=221, watchdog=1_500_000, packing=False)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(1)

    # doorbells against fetches
    jobs = []
    for _ in range(20):
        desc, transport = bench.prepare(int(bench.rng.integers(3, 40)) * 8, 1, rate=0.5, snr_db=6.0)
        before = tb.cycles
        job = await bench.submit(1, desc, transport)
        job.expected["doorbell_start"] = before
        jobs.append(job)
    await tb.wait_jobs(jobs)
    for job in jobs:
        address = tb.ring_base(1) + 64 * job.index
        read = first_read(tb.sys, address, address + 64)
        assert read is not None and read > job.expected["doorbell_start"], \
            f"descriptor {job.index} read at cycle {read}, its doorbell started at {job.expected['doorbell_start']}"
    await sb.check(jobs)

    # two ABORT writes while busy
    await tb.start_ring(0)
    held = await blockers(bench, 0, 8)
    await wait_dispatched(tb, held)
    targets = [await small_job(bench, 1) for _ in range(2)]
    await ClockCycles(tb.dut.clk, 500)
    assert all(started(tb, job) is None for job in targets)
    targets[0].abort_from = ABORT_FROM_DUT
    targets[0].expected["abort_cycle"] = tb.cycles
    await tb.write_burst([(regs.ABORT, 1 << 31 | 1 << 16 | job.index) for job in targets])
    status = await tb.read(regs.ABORT_STATUS)
    assert status & 6 == 6 and not status & 1, f"ABORT_STATUS {status:#x}"
    targets[0].expected["abort_found"] = True
    await tb.wait_jobs(held + targets)
    await sb.check(held + targets)
    assert tb.header(targets[0])["aborted"] == 1 and tb.header(targets[1])["aborted"] == 0

    # shared output and status areas
    pair = []
    for tag in (0x801, 0x802):
        desc, transport = bench.prepare(320, 1, rate=0.5, snr_db=6.0, tag=tag)
        if pair:
            desc.out_addr, desc.status_addr = pair[0].desc.out_addr, pair[0].desc.status_addr
        pair.append(await bench.submit(1, desc, transport, doorbell=False))
    await tb.doorbell(1)
    await tb.wait_jobs(pair)
    for job in pair:
        tb.jobs.remove(job)
    predictions = [btmodel.SystemModel(tb.sys).run_job(btmodel.Job(desc=job.desc, ring=1, ring_index=job.index))
                   for job in pair]
    output = tb.output(pair[0])
    for offset, value in enumerate(output):
        assert value in {p.output[offset] for p in predictions}, f"shared output byte {offset} is {value:#04x}"
    header = tb.sys.read(pair[0].desc.status_addr, 32)
    assert header in {p.header_bytes for p in predictions}, f"shared header {header.hex()}"
    word = tb.sys.read(pair[0].desc.status_addr + 32, 4)
    assert word in {p.blocks[0].word.to_bytes(4, "little") for p in predictions}
    assert await tb.read(regs.ring(1, regs.RING_HEAD)) == (pair[1].index + 1) % tb.ring_size[1]

    # IRQ_STATUS clear against a completion
    await tb.start_ring(2, irq_count=1)
    await tb.write(regs.IRQ_ENABLE, 0x4)
    wb = tb.ring_wb_address(2)
    tb.sys.watch.append((wb, wb + 4))
    async def measure(offset):
        tb.sys.b_hold.append((wb, wb + 4))
        job = await small_job(bench, 2)
        await wait_until(tb, lambda: tb.sys.held(wb, wb + 4), "the head write")
        rises_before = len(rises(tb))
        tb.sys.release(wb, wb + 4, delay=10)
        await ClockCycles(tb.dut.clk, offset)
        await tb.write(regs.IRQ_STATUS, 0x4)
        await ClockCycles(tb.dut.clk, 20)
        bit = (await tb.read(regs.IRQ_STATUS)) >> 2 & 1
        rose = len(rises(tb)) > rises_before
        assert bit or rose, f"completion lost: IRQ_STATUS cleared {offset} cycles after the head write's release"
        assert bit == high(tb.dut.irq)
        await tb.write(regs.IRQ_STATUS, 0x4)
        await tb.wait_jobs([job])
        return bit

    outcomes = await sweep(measure, 0, 40)
    LOG.info("IRQ_STATUS clear against a completion (offset, bit still set): %s", outcomes)
    await sb.check([job for job in tb.jobs if job.ring == 2])


@cocotb.test()
async def test_requests_meet_harq(dut):
    """Slot clears swept across a write-back retire and a read-stage decision, and a job end across a write error."""
    bench = await bring_up(dut, seed=231, watchdog=1_500_000, latency=40, stall=0.0)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    slots = iter(range(1, 256))

    # clear against a retire
    firsts = []
    for offset in range(0, 12):
        slot = next(slots)
        desc, transport = failing_harq_job(bench, slot, a=200)
        span = harq_span(desc)
        tb.harq.b_hold.append(span)
        job = await bench.submit(0, desc, transport)
        await tb.wait_jobs([job])
        await wait_until(tb, lambda: tb.harq.held(*span), "the write-back")
        await tb.write(regs.SLOT_SEL, slot)
        tb.harq.release(*span)
        await ClockCycles(tb.dut.clk, offset)
        await tb.write(regs.SLOT_CMD, 1)
        sb.clear_slot(slot, after=job)
        firsts.append(job)
    await sb.check(firsts)
    retx = []
    for job in firsts:
        desc, transport = bench.prepare(200, 1, rate=0.5, rv=2, snr_db=1.0, bits=job.transport.a, harq_en=1,
                                        new_data=0, harq_slot=job.desc.harq_slot, harq_addr=job.desc.harq_addr)
        retx.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    await tb.wait_jobs(retx)
    await sb.check(retx)
    assert all(tb.header(job)["restarted"] for job in retx)

    # clear against a decision
    async def measure(offset):
        slot = next(slots)
        desc, transport = failing_harq_job(bench, slot, a=200)
        span = harq_span(desc)
        tb.harq.b_hold.append(span)
        first = await bench.submit(0, desc, transport)
        await wait_until(tb, lambda: tb.harq.held(*span), "the write-back")
        more, more_transport = bench.prepare(200, 1, rate=0.5, rv=2, snr_db=1.0, bits=transport.a, harq_en=1,
                                             new_data=0, harq_slot=slot, harq_addr=desc.harq_addr)
        waiting = await bench.submit(0, more, more_transport)
        await ClockCycles(tb.dut.clk, 600)
        assert not harq_reads(tb, *span), "the retransmission read before the write-back's response"
        await tb.write(regs.SLOT_SEL, slot)
        tb.harq.release(*span, delay=10)
        await ClockCycles(tb.dut.clk, offset)
        await tb.write(regs.SLOT_CMD, 1)
        await tb.wait_jobs([first, waiting])
        restarted = tb.header(waiting)["restarted"]
        sb.clear_slot(slot, after=first if restarted else waiting)
        await sb.check([first, waiting])
        return restarted

    outcomes = await sweep(measure, 0, 60)
    LOG.info("slot clear against a decision (offset, restarted): %s", outcomes)

    # job end against a write error
    jobs = []
    for offset in range(-6, 7):
        slot = next(slots)
        desc, transport = failing_harq_job(bench, slot, a=200)
        out, span = output_span(desc), harq_span(desc)
        tb.harq.write_errors.append((span[0], span[0] + 64))
        tb.sys.b_hold.append(out)
        tb.harq.b_hold.append(span)
        job = await bench.submit(0, desc, transport, harq_write_errors=(0,))
        await wait_until(tb, lambda: tb.sys.held(*out) and tb.harq.held(*span), "the data write and the write-back")
        first_release, second_release = (tb.harq, span), (tb.sys, out)
        if offset < 0:
            first_release, second_release = second_release, first_release
        first_release[0].release(*first_release[1])
        await ClockCycles(tb.dut.clk, abs(offset))
        second_release[0].release(*second_release[1])
        await tb.wait_jobs([job])
        await tb.quiesce(settle=50)
        tb.harq.write_errors.clear()
        info = await tb.slot_info(slot)
        assert info["state"] == regs.SLOT_INVALID, f"data response {offset} cycles after the write error: {info}"
        jobs.append(job)
    await sb.check(jobs)
    assert (await tb.read(regs.HARQ_ERR)) & 1


BAD_FIELDS = (dict(a=1004), dict(qm=3, g=600), dict(layers=5), dict(iter_limit=0), dict(g=601), dict(tbs_lbrm=100),
              dict(out_offset=16), dict(harq_offset=32))


def soft_hole(desc, r=0):
    """A 32-byte beat inside block r's soft bits for a read error, or None where none fits."""
    seg = segment_of(desc)
    start = desc.soft_addr + sum(seg.e[:r])
    hole = (start + seg.e[r] // 2) & ~31
    if hole < start or hole + 32 > start + seg.e[r]:
        return None
    return hole, hole + 32


class MixedTraffic:
    """Random jobs with faults on four rings, one wave at a time."""

    def __init__(self, bench):
        self.bench = bench
        self.tb = bench.tb
        self.rng = bench.rng
        self.slots = iter(range(1, 256))
        self.harq_jobs = []
        self.aborted = []
        self.cleared = []

    def fresh(self, ring):
        fields = random_job(self.rng, [0])
        while fields["a"] > 1200 and self.rng.random() < 0.7:
            fields = random_job(self.rng, [0])
        if fields.get("harq_en"):
            fields["harq_slot"] = next(self.slots)
        return ring, fields

    async def descriptor_error(self, ring):
        fields = dict(BAD_FIELDS[int(self.rng.integers(0, len(BAD_FIELDS)))])
        a, g = fields.pop("a", 400), fields.pop("g", 600)
        offsets = {name: fields.pop(name, 0) for name in ("out_offset", "harq_offset")}
        desc = Descriptor(tag=0x700, bg2=1, tbs=a, g=g, harq_en=1, harq_slot=next(self.slots), **fields)
        self.tb.allocate(desc, bytes(64), harq_bytes=0x1000)
        desc.out_addr += offsets["out_offset"]
        desc.harq_addr += offsets["harq_offset"]
        return await self.bench.submit(ring, desc, doorbell=False)

    async def wave(self, specs, aborts=0, clears=0):
        """Submits a wave, adds its faults, aborts and clears while it runs, and checks it."""
        tb, rng = self.tb, self.rng
        jobs = []
        for ring, fields, fault in specs:
            if fault == "desc_err":
                jobs.append(await self.descriptor_error(ring))
                continue
            fields = dict(fields)
            a, bg2 = fields.pop("a"), fields.pop("bg2")
            bits, harq_addr = fields.pop("bits", None), fields.pop("harq_addr", None)
            desc, transport = self.bench.prepare(a, bg2, bits=bits, harq_addr=harq_addr, **fields)
            extra = {}
            if fault == "soft_err" and soft_hole(desc) is not None:
                tb.sys.write(soft_hole(desc)[0], bytes(32))
                tb.sys.read_errors.append(soft_hole(desc))
                extra["soft_errors"] = (0,)
            elif fault == "harq_rd_err":
                start = desc.harq_addr
                tb.harq.read_errors.append((start + 64, start + 128))
                extra["harq_read_errors"] = {0: (1,)}
            elif fault == "harq_wr_err":
                tb.harq.write_errors.append((desc.harq_addr, desc.harq_addr + 64))
                extra["harq_write_errors"] = (0,)
            job = await self.bench.submit(ring, desc, transport, doorbell=False, **extra)
            if fault == "out_err":
                tb.sys.write_errors.append((desc.out_addr, desc.out_addr + 32))
                job.expected["header"] = {"bus_err": 1}
                job.expected["output_skip"] = [(0, 32)]
            if desc.harq_en:
                self.harq_jobs.append(job)
            LOG.info("ring %d index %d tag %#x: %s, fault %s", ring, job.index, desc.tag,
                     {name: getattr(desc, name) for name in ("tbs", "bg2", "g", "qm", "layers", "rv", "tbs_lbrm",
                                                             "iter_limit", "et_en", "adapt_en", "harq_en", "new_data",
                                                             "harq_slot", "soft_addr")}, fault)
            jobs.append(job)
        for ring in range(4):
            await tb.doorbell(ring)

        # aborts and clears in flight
        quiet = [job for job, (_, _, fault) in zip(jobs, specs) if fault is None]
        events = [("abort", job) for job in rng.permutation(len(quiet))[:aborts]]
        harq = [index for index in range(len(quiet)) if quiet[index].desc.harq_en and index not in
                [job for _, job in events]]
        events += [("clear", index) for index in rng.permutation(harq)[:clears]]
        for kind, index in sorted(events, key=lambda event: rng.random()):
            await ClockCycles(tb.dut.clk, int(rng.integers(50, 3000)))
            job = quiet[int(index)]
            LOG.info("%s of ring %d index %d at cycle %d", kind, job.ring, job.index, tb.cycles)
            if kind == "abort":
                await abort_job(tb, job)
                self.aborted.append(job)
            else:
                await tb.write(regs.SLOT_SEL, job.desc.harq_slot)
                await tb.write(regs.SLOT_CMD, 1)
                self.bench.sb.clear_slot(job.desc.harq_slot, around=job)
                self.cleared.append(job)
        return jobs

    async def finish(self, jobs, limit=2_000_000):
        tb = self.tb
        await tb.wait_jobs(jobs, limit=limit)
        await self.bench.sb.check(jobs)
        tb.sys.read_errors.clear()
        tb.sys.write_errors.clear()
        tb.harq.read_errors.clear()
        tb.harq.write_errors.clear()

        # clear an output error's halt
        for ring in range(4):
            if (await tb.read(regs.ring(ring, regs.RING_STATUS))) & 1:
                await tb.write(regs.ring(ring, regs.RING_STATUS), 0xE)
                await tb.start_ring(ring)
        await tb.write(regs.IRQ_STATUS, 0x1FF)
        await tb.write(regs.HARQ_ERR, 1)

    def retransmissions(self, jobs, count, faults=()):
        specs = []
        candidates = [job for job in jobs if job.desc.harq_en and job not in self.aborted and job.transport is not None
                      and job not in self.cleared]

        # one retransmission per slot and wave
        latest = {job.desc.harq_slot: job for job in candidates}
        for job in list(latest.values())[:count]:
            desc = job.desc
            first = dict(a=desc.tbs, bg2=desc.bg2, g=desc.g, qm=desc.qm, layers=desc.layers, rv=desc.rv,
                         tbs_lbrm=desc.tbs_lbrm, iter_limit=desc.iter_limit, et_en=desc.et_en, adapt_en=desc.adapt_en,
                         norm=list(desc.norm), harq_en=1, harq_slot=desc.harq_slot)
            again = retransmission(self.rng, first)
            if again is None:
                continue
            again.update(bits=job.transport.a, harq_addr=desc.harq_addr)
            fault = None
            if faults and self.rng.random() < 0.4:
                fault = faults[int(self.rng.integers(0, len(faults)))]
            specs.append((int(self.rng.integers(0, 4)), again, fault))
        return specs


@cocotb.test()
async def test_random_mixed(dut):
    """Random jobs mixed with aborts, descriptor, soft-bit, HARQ and output errors, slot clears and a reset."""
    seed = run_seed(241)
    LOG.info("seed %d", seed)
    bench = await bring_up(dut, seed=seed, watchdog=4_000_000)
    tb, sb, rng = bench.tb, bench.sb, bench.rng
    for ring in range(4):
        await tb.start_ring(ring)
    traffic = MixedTraffic(bench)

    # new jobs with errors
    specs = []
    for _ in range(12):
        ring, fields = traffic.fresh(int(rng.integers(0, 3)))
        fault = rng.choice([None, None, None, None, "desc_err", "soft_err"])
        specs.append((ring, fields, None if fault is None else str(fault)))
    specs.append((3, traffic.fresh(3)[1], "out_err" if rng.random() < 0.5 else None))
    first = await traffic.wave(specs, aborts=2, clears=1)
    await traffic.finish(first)

    # retransmissions with HARQ errors
    specs = traffic.retransmissions(first, 6, faults=("harq_rd_err", "harq_wr_err"))
    specs += [traffic.fresh(int(rng.integers(0, 4))) + (None,) for _ in range(10 - len(specs))]
    second = await traffic.wave(specs, aborts=1, clears=1)
    await traffic.finish(second)

    # reset in mid-wave
    specs = [traffic.fresh(int(rng.integers(0, 4))) + (None,) for _ in range(6)]
    specs += traffic.retransmissions(first + second, 2)
    lost = await traffic.wave(specs)
    await ClockCycles(dut.clk, int(rng.integers(200, 6000)))
    for job in lost:
        tb.jobs.remove(job)
        if job.desc.harq_en:
            sb.forget_harq(*harq_span(job.desc))
    await tb.reset(8)
    sb.reset()
    tb.ring_sequence = [0] * 4
    for ring in range(4):
        await tb.start_ring(ring)

    # retransmissions after the reset
    specs = traffic.retransmissions(first + second, 4)
    specs += [traffic.fresh(int(rng.integers(0, 4))) + (None,) for _ in range(8 - len(specs))]
    after = await traffic.wave(specs)
    await traffic.finish(after)
    restarted = [tb.header(job)["restarted"] for job in after if job.desc.harq_en and not job.desc.new_data]
    assert all(restarted), f"a retransmission after the reset combined: {restarted}"
    LOG.info("seed %d: %d jobs checked, %d aborted, %d slot clears", seed, len(first + second + after),
             len(traffic.aborted), len(traffic.cleared))


@cocotb.test()
async def test_abort_at_handover(dut):
    """Aborts swept one cycle at a time across the end of a block's decode and its handover to the output."""
    bench = await bring_up(dut, seed=251, watchdog=1_500_000, latency=40, stall=0.0)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)

    # every probe has the same sizes, offsets and iteration count, so its timing repeats
    async def probe(slot, delay):
        desc, transport = failing_harq_job(bench, slot, a=200)
        job = await bench.submit(0, desc, transport)
        rung = tb.cycles
        if delay is not None:
            await ClockCycles(tb.dut.clk, delay)
            assert await abort_job(tb, job), "the abort did not find the job"
        await tb.wait_jobs([job])
        await tb.quiesce(settle=100)
        return job, rung

    # calibrate on the second job, because the first waits for the slot table's sweep after reset
    warm, _ = await probe(1, None)
    calibration, rung = await probe(2, None)
    handover = last_output_aw(tb, calibration) - rung
    jobs = [warm, calibration]
    slots = iter(range(3, 256))

    async def outcome(delay):
        job, _ = await probe(next(slots), delay)
        aborted = tb.block_status(job, 0)["aborted"]
        bursts = len(harq_writes_to(tb, *harq_span(job.desc)))
        assert aborted == (not bursts), f"abort {delay} cycles in: aborted {aborted} with {bursts} write bursts"
        jobs.append(job)
        return aborted

    # sweep across the handover
    outcomes = await sweep(outcome, max(handover - 300, 80), handover, margin=6)
    LOG.info("abort across the handover, data AW at %d (delay, aborted): %s", handover, outcomes)
    await sb.check(jobs)
    for job in jobs[2:]:
        info = await tb.slot_info(job.desc.harq_slot)
        assert info["state"] == regs.SLOT_INVALID, f"slot {job.desc.harq_slot} after an abort: {info}"



@cocotb.test()
async def test_bg1_smallest_lifting(dut):
    """Base graph 1 jobs of A = 24, which segment to Zc = 2, plain, combined and with a limited buffer."""
    bench = await bring_up(dut, seed=261, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)

    # premise: K' = 40 fits 22 Zc at Zc = 2, by the model and by py3gpp
    from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC

    seg = btmodel.segment(24, 0, 0, 2, 1, 0, 0)
    assert (seg.c, seg.kp, seg.zc, seg.k) == (1, 40, 2, 44), f"A = 24 on base graph 1 segments to Zc = {seg.zc}"
    assert nrCodeBlockSegmentLDPC(np.zeros(seg.kp - 16, dtype=np.int8), 1).shape == (44, 1)

    # noise-free, then a failing new-data job and its retransmission
    clean = await bench.run(0, 24, 0, rate=0.5, tag=0x61)
    desc, transport = failing_harq_job(bench, 110, a=24, bg2=0)
    first = await bench.submit(0, desc, transport)
    retx = await bench.run(0, 24, 0, g=96, qm=4, layers=2, rv=2, snr_db=4.0, bits=first.transport.a, harq_en=1,
                           new_data=0, harq_slot=110, harq_addr=first.desc.harq_addr)

    # limited buffer of Ncb = 96 at RV 3
    limited = await bench.run(0, 24, 0, g=72, rv=3, tbs_lbrm=64, snr_db=6.0)
    jobs = [clean, first, retx, limited]
    await tb.wait_jobs(jobs)
    await sb.check(jobs)

    assert all(job.expected["prediction"].seg.zc == 2 for job in jobs)
    assert limited.expected["prediction"].seg.ncb == 96
    assert tb.header(clean)["tb_pass"] == 1 and tb.output(clean) == btmodel.system.pack_bits(clean.transport.a)
    assert tb.block_status(first, 0)["pass"] == 0
    assert tb.block_status(retx, 0)["combined"] == 1


@cocotb.test()
async def test_harq_read_error(dut):
    """An error response on a HARQ read sets harq_rd_err and makes the slot INVALID, for C = 1 and C = 2."""
    bench = await bring_up(dut, seed=271, watchdog=1_500_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    await tb.write(regs.IRQ_ENABLE, 1 << 8)

    first = await bench.run(0, 1000, 1, rate=0.6, snr_db=0.0, harq_en=1, harq_slot=120)
    await tb.wait_jobs([first])
    await sb.check([first])
    assert tb.block_status(first, 0)["pass"] == 0, "the first transmission passed, so nothing is stored"

    # Second beat of the stored soft bits answers SLVERR. The retransmission is noisy enough to fail, so its
    # write-back carries the zeroed beat into the HARQ memory compare.
    start, _ = region(first)
    tb.harq.read_errors.append((start + 64, start + 128))
    desc, transport = bench.prepare(1000, 1, rate=0.6, rv=2, snr_db=-2.0, bits=first.transport.a, harq_en=1,
                                    new_data=0, harq_slot=120, harq_addr=first.desc.harq_addr)
    model = btmodel.SystemModel(tb.sys, copy.deepcopy(sb.harq_model))
    model.slots = copy.deepcopy(sb.model.slots)
    premise = model.run_job(btmodel.Job(desc=desc, harq_read_errors={0: (1,)}))
    assert not premise.blocks[0].status["pass"], "the retransmission was meant to fail"
    retx = await bench.submit(0, desc, transport, harq_read_errors={0: (1,)})
    await tb.wait_jobs([retx])
    await sb.check([retx])
    tb.harq.read_errors.clear()
    header, status = tb.header(retx), tb.block_status(retx, 0)
    assert header["harq_rd_err"] == 1 and header["bus_err"] == 0, header
    assert status["harq_rd_err"] == 1 and status["combined"] == 1 and status["bus_err"] == 0, status
    assert any(entry[0] > retx.doorbell_cycle for entry in harq_writes_to(tb, *region(retx))), \
        "no write-back after the read error"
    info = await tb.slot_info(120)
    assert info["state"] == regs.SLOT_INVALID and info["record_valid"] == 0, f"slot 120: {info}"

    # a read error is no HARQ write error
    assert (await tb.read(regs.HARQ_ERR)) & 1 == 0
    assert (await tb.read(regs.IRQ_STATUS)) >> 8 & 1 == 0 and not rises(tb)

    # the next retransmission finds the slot INVALID and starts anew
    again = await bench.run(0, 1000, 1, rate=0.6, rv=3, snr_db=2.0, bits=first.transport.a, harq_en=1, new_data=0,
                            harq_slot=120, harq_addr=first.desc.harq_addr)
    await tb.wait_jobs([again])
    await sb.check([again])
    assert tb.header(again)["restarted"] == 1 and tb.block_status(again, 0)["combined"] == 0

    # C = 2 with the error on block 1's read, block 0 combining cleanly
    spec = c2_job_fields()
    multi = await bench.run(0, spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], snr_db=1.0, harq_en=1,
                            harq_slot=121)
    await tb.wait_jobs([multi])
    await sb.check([multi])
    start, _ = region(multi, 1)
    tb.harq.read_errors.append((start + 64, start + 128))
    desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], rv=2, snr_db=2.0,
                                    bits=multi.transport.a, harq_en=1, new_data=0, harq_slot=121,
                                    harq_addr=multi.desc.harq_addr)
    retx = await bench.submit(0, desc, transport, harq_read_errors={1: (1,)})
    await tb.wait_jobs([retx])
    await sb.check([retx])
    tb.harq.read_errors.clear()
    blocks = [tb.block_status(retx, r) for r in range(2)]
    assert [b["harq_rd_err"] for b in blocks] == [0, 1] and [b["combined"] for b in blocks] == [1, 1], blocks
    assert tb.header(retx)["harq_rd_err"] == 1
    assert (await tb.slot_info(121))["state"] == regs.SLOT_INVALID


@cocotb.test()
async def test_head_write_error(dut):
    """An error response on a ring head write halts the ring with wr_err and the interrupt, header unchanged."""
    bench = await bring_up(dut, seed=281, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(1)
    await tb.write(regs.IRQ_ENABLE, 0xF0)
    before = await small_job(bench, 1)
    await tb.wait_jobs([before])
    await sb.check([before])
    assert tb.ring_head_in_memory(1) == 1

    # The failed head write leaves memory alone, so the head is followed through RING_HEAD. The second
    # job is fetched before the first completes, so it must complete although the ring halts.
    wb = tb.ring_wb_address(1)
    tb.sys.write_errors.append((wb, wb + 4))
    tb.ring_wb[1] = False
    jobs = []
    for tag in (0x62, 0x63):
        desc, transport = bench.prepare(200, 1, rate=0.5, snr_db=6.0, tag=tag)
        jobs.append(await bench.submit(1, desc, transport, doorbell=False))
    await tb.doorbell(1)
    await tb.wait_jobs(jobs)
    start = tb.cycles
    while not (await tb.read(regs.ring(1, regs.RING_STATUS))) & 1:
        await ClockCycles(tb.dut.clk, 20)
        assert tb.cycles - start < 20_000, "the ring did not halt after the head write error"
    await sb.check(jobs)
    errors = [entry[0] for entry in tb.sys.b_log if entry[2] == wb and entry[3]]
    assert errors, "no head write was answered with an error"
    second = tb.ring_base(1) + 64 * jobs[1].index
    fetched = first_read(tb.sys, second, second + 64)
    assert fetched is not None and fetched < errors[0], "the second job was fetched only after the head write error"
    assert [tb.header(job)["bus_err"] for job in jobs] == [0, 0]
    status = await tb.read(regs.ring(1, regs.RING_STATUS))
    assert status == 0x9, f"RING_STATUS {status:#x}"
    assert (await tb.read(regs.STATUS)) >> 4 & 0xF == 1 << 1
    assert (await tb.read(regs.IRQ_STATUS)) >> 5 & 1 and tb.dut.irq.value == 1

    # a halted ring fetches nothing more
    stopped = await small_job(bench, 1)
    await ClockCycles(tb.dut.clk, 3000)
    descriptor = tb.ring_base(1) + 64 * stopped.index
    assert first_read(tb.sys, descriptor, descriptor + 64) is None, "a halted ring fetched a descriptor"
    tb.jobs.remove(stopped)

    # clearing the error and re-enabling the ring resumes with head write-back
    tb.sys.write_errors.clear()
    await tb.write(regs.ring(1, regs.RING_STATUS), 0xE)
    await clear_irq(tb, 0xFF)
    await tb.start_ring(1)
    assert (await tb.read(regs.ring(1, regs.RING_STATUS))) == 0
    after = await small_job(bench, 1)
    await tb.wait_jobs([after])
    await sb.check([after])
    assert tb.ring_head_in_memory(1) == 1


def active_ports(dut):
    return [(name, str(getattr(dut, name).value)) for name in RESET_QUIET if str(getattr(dut, name).value) != "0"]


async def reset_during_offer(bench, memory, channel, offer, apb_write=None, cycles=6):
    """Asserts reset while the block offers on a held AXI channel and an APB transfer is in its access phase."""
    tb = bench.tb
    dut = tb.dut
    memory.hold(channel, True)
    await wait_until(tb, lambda: high(getattr(dut, offer)), f"an offer on {offer}")
    await tb.apb.wait()

    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(apb_write is not None)
    dut.apb_paddr.value = apb_write[0] if apb_write else regs.ID
    dut.apb_pwdata.value = apb_write[1] if apb_write else 0
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    assert high(getattr(dut, offer)) and high(dut.apb_pready), "the offer or the APB access phase is not open"

    # reset is asserted half a cycle after the edge, so the check does not depend on the order in
    # which a simulator applies a write made at a clock edge
    dut.rst_n.value = 0
    memory.flush()
    await ReadOnly()
    faults = []
    for _ in range(cycles):
        active = active_ports(dut)
        if active:
            faults.append((tb.cycles, active))
        await FallingEdge(dut.clk)

    # the master leaves the interrupted transfer before reset is released, and starts a new one with it
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    await FallingEdge(dut.clk)
    active = active_ports(dut)
    if active:
        faults.append((tb.cycles, active))
    assert not faults, f"ports active while reset is held: {faults}"
    ok, value = await apb_access_after_reset(tb, regs.ID)
    assert ok and value == regs.ID_VALUE, f"first access after reset: ready/error {ok}, data {value:#x}"
    assert not tb.reset_faults, f"outputs active during reset: {tb.reset_faults}"
    memory.hold(channel, False)

    # jobs in flight at reset are abandoned
    for job in list(tb.jobs):
        tb.jobs.remove(job)
        if job.desc.harq_en:
            seg = segment_of(job.desc)
            bench.sb.forget_harq(job.desc.harq_addr, seg.c * seg.harq_bytes)
    bench.sb.reset()
    tb.ring_tail = [0] * 4
    tb.ring_sequence = [0] * 4


@cocotb.test()
async def test_reset_quiet_ports(dut):
    """Reset during a held HARQ write address and a held output write beat, each with an APB transfer open."""
    bench = await bring_up(dut, seed=251, watchdog=400_000, latency=40)
    tb, sb = bench.tb, bench.sb

    # HARQ write-back address offered
    await tb.start_ring(0)
    for slot in (20, 21):
        desc, transport = failing_harq_job(bench, slot, a=256)
        await bench.submit(0, desc, transport)
    await reset_during_offer(bench, tb.harq, "aw", "harq_awvalid", apb_write=(regs.IRQ_ENABLE, 0x1FF))

    # output write beat offered
    await tb.start_ring(0)
    for _ in range(2):
        await bench.run(0, 256, 1, snr_db=6.0)
    await reset_during_offer(bench, tb.sys, "w", "sys_wvalid")
    for slot in (20, 21):
        info = await tb.slot_info(slot)
        assert info["state"] == regs.SLOT_INVALID and info["generation"] == 0, f"slot {slot}: {info}"

    # the block works again
    await tb.start_ring(0)
    jobs = [await bench.run(0, 256, 1, snr_db=2.0, harq_en=1, harq_slot=20), await bench.run(0, 320, 1, snr_db=6.0)]
    await tb.wait_jobs(jobs)
    await sb.check(jobs)


# cycles from the long job's doorbell to its abort, well inside its decode
ABORT_AT = 1200


async def watch_done_offers(tb, offers, waits):
    """Logs each new done offer of a core as (cycle, core), and each cycle in which an offer waits."""
    dut = tb.dut
    open_offers = 0
    while True:
        await FallingEdge(dut.clk)
        valid = int(dut.core_done_valid.value)
        ready = int(dut.core_done_ready.value)
        for core in range(4):
            if valid >> core & 1 and not open_offers >> core & 1:
                offers.append((tb.cycles, core))
        if valid & ~ready:
            waits.append(tb.cycles)
        open_offers = valid & ~ready


@cocotb.test()
async def test_cores_finish_together(dut):
    """An aborted block and a decoded one offer their done in one cycle, and BLOCKS counts one block on each core."""
    bench = await bring_up(dut, seed=261, watchdog=300_000, latency=40, stall=0.0, packing=False)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    offers, waits = [], []
    cocotb.start_soon(watch_done_offers(tb, offers, waits))
    bits = bench.rng.integers(0, 2, 256)
    jobs = []

    async def pair(delay):
        """Gap from the aborted block's done offer to the decoded one's, with the second doorbell delay cycles later."""
        before = await counters(tb)
        first_offer = len(offers)
        first_wait = len(waits)
        long = await bench.run(0, 256, 1, iter_limit=12, et_en=0, bits=bits)
        start = tb.cycles
        await ClockCycles(dut.clk, delay)
        short = await bench.run(0, 256, 1, iter_limit=1, et_en=0, bits=bits)
        assert tb.cycles - start < ABORT_AT, f"the second doorbell ends {tb.cycles - start} cycles after the first"
        await ClockCycles(dut.clk, ABORT_AT - (tb.cycles - start))
        assert await abort_job(tb, long), "the abort found no job"
        await tb.wait_jobs([long, short])
        jobs.extend([long, short])
        after = await counters(tb)
        seen = offers[first_offer:]
        cores = [core for _, core in seen]
        assert len(seen) == 2 and cores[0] != cores[1], f"the two blocks did not end on two cores: {seen}"
        moved = [after["blocks"][core] - before["blocks"][core] for core in range(4)]
        assert moved == [cores.count(core) for core in range(4)], f"BLOCKS moved by {moved}, done offers {seen}"

        # the decoded block ran one iteration, and the aborted one more
        short_core, long_core = sorted(cores, key=lambda core: after["iterations"][core] - before["iterations"][core])
        offer_of = {core: cycle for cycle, core in seen}
        return offer_of[short_core] - offer_of[long_core], len(waits) > first_wait

    # an aborted block skips the packing, whose shared port keeps two decoded blocks' dones apart
    delay = 0
    history = []
    for _ in range(5):
        gap, met = await pair(delay)
        history.append((delay, gap, met))
        if gap == 0:
            break
        delay -= gap
    assert history[-1][1] == 0 and history[-1][2], f"the two done offers did not meet (delay, gap, offer waited): {history}"
    LOG.info("done offers met (delay, gap, offer waited): %s", history)
    await sb.check(jobs)


# cycles after reset in which the HARQ unit sets its slot table and applies no clear
SLOT_TABLE_SETUP = 256
CLEAR_QUEUE = 4
CLEAR_READ_WAIT = 6


def slot_view(info):
    return {"state": info & 3, "generation": info >> 8 & 0x7F, "record_valid": info >> 16 & 1}


def expected_view(model, slot):
    return {key: value for key, value in model.slot_info(slot).items() if key in ("state", "generation", "record_valid")}


async def reset_for(tb, cycles):
    """Holds i_rst_n low over exactly `cycles` clock edges and returns in the first cycle after its release."""
    await RisingEdge(tb.dut.clk)
    await tb.reset(cycles)


async def select_slot(dut, slot):
    waits, error, _ = await transfer(dut, True, regs.SLOT_SEL, slot)
    assert not waits and not error, f"SLOT_SEL write: {waits} wait states, PSLVERR {error}"


async def clear_burst(dut, clears):
    """Back-to-back SLOT_CMD writes, each as (wait states, cycle of its last access phase from the first setup phase)."""
    elapsed = 0
    writes = []
    for _ in range(clears):
        waits, error, _ = await transfer(dut, True, regs.SLOT_CMD, 1)
        assert not error, "SLOT_CMD write answered with PSLVERR"
        elapsed += 2 + waits
        writes.append((waits, elapsed - 1))
    return writes


async def read_view(dut, address=regs.SLOT_INFO):
    waits, error, value = await transfer(dut, False, address)
    assert not error, f"read of {address:#x} answered with PSLVERR"
    return waits, value


@cocotb.test()
async def test_slot_clears_after_reset(dut):
    """Bursts of five to eight slot clears soon after resets of 1 to 20 cycles, then reads right after clears."""
    tb = Testbench(dut, seed=311, watchdog=400_000)
    model = btmodel.SystemModel(tb.sys)
    rng = np.random.default_rng(311)
    cases = [(1, 0, 0, 5), (20, 100, 255, 8), (1, 100, 17, 8), (20, 0, 128, 5)]
    cases += [(int(rng.integers(1, 21)), int(rng.integers(0, 101)), int(rng.integers(0, 256)), int(rng.integers(5, 9)))
              for _ in range(8)]
    for reset_cycles, delay, slot, clears in cases:
        case = f"reset {reset_cycles}, delay {delay}, slot {slot}, {clears} clears"
        await reset_for(tb, reset_cycles)
        model.reset()
        await ClockCycles(dut.clk, delay)

        # SLOT_SEL takes cycles delay and delay + 1 after the release, and the clears follow
        await select_slot(dut, slot)
        writes = await clear_burst(dut, clears)
        for _ in range(clears):
            model.clear_slot(slot)
        ends = [delay + 2 + end for _, end in writes]
        LOG.info("%s: SLOT_CMD wait states %s, last access cycles %s", case, [waits for waits, _ in writes], ends)
        assert all(waits == 0 for waits, _ in writes[:CLEAR_QUEUE]), f"{case}: a clear waited with room queued: {writes}"
        early = [end for end in ends[CLEAR_QUEUE:] if end < SLOT_TABLE_SETUP]
        assert not early, f"{case}: clears past the fourth ended in cycles {early}, before the slot table was set"

        await ClockCycles(dut.clk, 1000)
        waits, info = await read_view(dut)
        assert slot_view(info) == expected_view(model, slot), \
            f"{case}: SLOT_INFO {slot_view(info)} ({waits} wait states), expected {expected_view(model, slot)}"

        for _ in range(3):
            await clear_burst(dut, 1)
            model.clear_slot(slot)
            waits, info = await read_view(dut)
            assert slot_view(info) == expected_view(model, slot), \
                f"{case}: SLOT_INFO {slot_view(info)} right after a clear, expected {expected_view(model, slot)}"

    # a read right after a clear inside the set-up waits for it
    for register in (regs.SLOT_INFO, regs.SLOT_RECORD):
        await reset_for(tb, 4)
        model.reset()
        await select_slot(dut, 9)
        writes = await clear_burst(dut, 1)
        model.clear_slot(9)
        waits, value = await read_view(dut, register)
        end = 2 + writes[-1][1] + 2 + waits
        assert end >= SLOT_TABLE_SETUP, f"read of {register:#x} right after a clear ended in cycle {end}"
        LOG.info("read of %#x right after a clear in cycles 2 and 3 ended in cycle %d", register, end)
        waits, info = await read_view(dut)
        assert slot_view(info) == expected_view(model, 9), f"SLOT_INFO {slot_view(info)} after a clear in the set-up"


@cocotb.test()
async def test_slot_clear_read_wait(dut):
    """Wait states of SLOT_INFO and SLOT_RECORD reads right after slot clears, with no job in flight."""
    bench = await bring_up(dut, seed=321, watchdog=200_000)
    tb, model = bench.tb, bench.sb.model
    await ClockCycles(dut.clk, 2 * SLOT_TABLE_SETUP)
    figures = {regs.SLOT_INFO: [], regs.SLOT_RECORD: []}
    behind_four = []
    for slot in (0, 77, 255):
        await select_slot(dut, slot)
        for register in figures:
            writes = await clear_burst(dut, 1)
            assert writes[0][0] == 0, f"slot {slot}: a lone clear waited {writes[0][0]} cycles"
            model.clear_slot(slot)
            waits, value = await read_view(dut, register)
            figures[register].append(waits)
            if register == regs.SLOT_INFO:
                assert slot_view(value) == expected_view(model, slot), f"slot {slot}: SLOT_INFO {slot_view(value)}"
            await ClockCycles(dut.clk, 20)

        # four clears queued, then a read
        writes = await clear_burst(dut, CLEAR_QUEUE)
        for _ in range(CLEAR_QUEUE):
            model.clear_slot(slot)
        waits, value = await read_view(dut)
        behind_four.append(([waits for waits, _ in writes], waits))
        assert slot_view(value) == expected_view(model, slot), f"slot {slot}: SLOT_INFO {slot_view(value)} after four"
        await ClockCycles(dut.clk, 20)
    LOG.info("wait states of a read right after one clear: SLOT_INFO %s, SLOT_RECORD %s; after four clears "
             "(writes, read) %s", figures[regs.SLOT_INFO], figures[regs.SLOT_RECORD], behind_four)
    for register, waits in figures.items():
        assert set(waits) == {CLEAR_READ_WAIT}, \
            f"read of {register:#x} right after a clear waited {waits} cycles, expected {CLEAR_READ_WAIT}"


def header_response(tb, job):
    """Cycle of the write response of a job's header, None while it has not arrived."""
    cycles = response_cycles(tb.sys, job.desc.status_addr, job.desc.status_addr + 32)
    return cycles[0] if cycles else None


async def watch_descriptor_data(tb, log):
    """Logs the cycle of every last read beat on ARID 0, which only descriptor reads use."""
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        if high(dut.sys_rvalid) and high(dut.sys_rready) and high(dut.sys_rlast) and int(dut.sys_rid.value) == 0:
            log.append(tb.sys.cycle)


async def wait_descriptors_read(tb, ring, count, data_log, since, limit=20_000):
    """Waits until the descriptors at indices 0 to count - 1 have been read, with every burst's data returned."""
    base = tb.ring_base(ring)
    start = tb.cycles
    while True:
        bursts = [entry for entry in tb.sys.ar_log
                  if entry[0] >= since and entry[1] == 0 and base <= entry[2] < base + 64 * tb.ring_size[ring]]
        covered = {(address - base + 32 * beat) // 64 for _, _, address, beats in bursts for beat in range(beats)}
        returned = [cycle for cycle in data_log if cycle >= since]
        if covered >= set(range(count)) and len(returned) >= len(bursts):
            return
        assert tb.cycles - start < limit, f"ring {ring}: descriptors read {sorted(covered)}"
        await ClockCycles(tb.dut.clk, 5)


# cycles a RING_HEAD read may trail the completion that moves the head
HEAD_LAG = 100


async def poll_head(tb, ring, jobs, limit=300_000):
    """Reads RING_HEAD in back-to-back transfers until HEAD_LAG cycles after every job's header response.

    Each read is given as (cycle before its setup phase, cycle of its access phase, value).
    """
    reads = []
    start = tb.sys.cycle
    last = None
    while last is None or tb.sys.cycle < last + HEAD_LAG:
        before = tb.sys.cycle
        value = await tb.read(regs.ring(ring, regs.RING_HEAD)) & 0xFFFF
        reads.append((before, tb.sys.cycle, value))
        if last is None and all(header_response(tb, job) is not None for job in jobs):
            last = max(header_response(tb, job) for job in jobs)
        assert tb.sys.cycle - start < limit, f"ring {ring}: jobs not complete after {limit} cycles"
    return reads


def head_timeline(tb, model, tokens, jobs, enabled):
    """The ring model's head after each completion since the last enable, as (header response cycle, head).

    tokens maps a job's ring sequence to the model's token from its fetch.
    """
    timeline = [(enabled, model.head)]
    for job in sorted(jobs, key=lambda job: header_response(tb, job)):
        if model.complete(tokens[job.sequence]):
            timeline.append((header_response(tb, job), model.head))
    return timeline


def check_head_reads(reads, timeline):
    """Each read shows a head the model had reached by the read's access phase, and none it had left HEAD_LAG cycles before."""
    wrong = []
    for before, end, value in reads:
        reached = [head for cycle, head in timeline if cycle <= end]
        settled = [head for cycle, head in timeline if cycle <= before - HEAD_LAG]
        allowed = reached[max(0, len(settled) - 1):]
        if value not in allowed:
            wrong.append((before, value, allowed))
    assert not wrong, f"RING_HEAD reads (cycle, value, allowed) {wrong[:8]}, model heads {timeline}"
    assert reads[-1][2] == timeline[-1][1], f"RING_HEAD ends at {reads[-1][2]}, model heads {timeline}"
    turns = [(before, value) for position, (before, _, value) in enumerate(reads)
             if position == 0 or reads[position - 1][2] != value]
    LOG.info("RING_HEAD (cycle, value) as it changed: %s, model heads %s", turns, timeline)


def head_writes_since(tb, ring, cycle):
    wb = tb.ring_wb_address(ring)
    return [int.from_bytes(data, "little") for _, written, address, data in tb.sys.write_log
            if address == wb and len(data) == 4 and written >= cycle]


def check_head_writes_since(tb, ring, model, cycle):
    """Head write-backs after an enable carry heads of the model's, each once and in order, ending at its last."""
    written = head_writes_since(tb, ring, cycle)
    assert written and all(a < b for a, b in zip(written, written[1:])) and set(written) <= set(model.head_writes) \
        and written[-1] == model.head_writes[-1], \
        f"ring {ring}: heads written back since cycle {cycle}: {written}, model {model.head_writes}"
    return written


def check_irq_after_head_writes(tb, ring, model):
    """o_irq rises once, after the response of the first head write that covers the model's one signal."""
    responses = head_write_responses(tb, ring)
    covering = [cycle for cycle, head in responses if model.signals and head >= model.signals[0]]
    seen = rises(tb)
    assert len(model.signals) == 1 and len(seen) == 1 and covering and seen[0] > covering[0], \
        f"o_irq rose at {seen}, the model sets the bit at heads {model.signals}, head writes answered {responses}"


async def reenable(tb, ring, control):
    """RING_CTRL 0 then `control`, returning the cycle of the second write; the bench's tail starts again at 0."""
    await tb.write(regs.ring(ring, regs.RING_CTRL), 0)
    await tb.write(regs.ring(ring, regs.RING_CTRL), control)
    tb.ring_tail[ring] = 0
    return tb.sys.cycle


async def jobs_behind_doorbell(bench, ring, count, a, bg2, **fields):
    """count jobs of the same fields at rate 1/2, behind one doorbell."""
    jobs = []
    for _ in range(count):
        desc, transport = bench.prepare(a, bg2, rate=0.5, **fields)
        jobs.append(await bench.submit(ring, desc, transport, doorbell=False))
    await bench.tb.doorbell(ring)
    return jobs


async def long_jobs(bench, ring, count, iter_limit):
    """Base graph 1 jobs of A = 400 at QPSK with early termination off."""
    return await jobs_behind_doorbell(bench, ring, count, 400, 0, qm=2, iter_limit=iter_limit, et_en=0)


async def short_jobs(bench, ring, count):
    """Base graph 2 jobs of A = 24 with an iteration limit of 1."""
    return await jobs_behind_doorbell(bench, ring, count, 24, 1, iter_limit=1)


@cocotb.test()
async def test_ring_reenable_while_decoding(dut):
    """RING_CTRL cleared and set again while four fetched jobs decode, then two jobs of the new period."""
    bench = await bring_up(dut, seed=331, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    ring = 2
    data_log = []
    cocotb.start_soon(watch_descriptor_data(tb, data_log))
    tb.sys.watch.append((tb.ring_wb_address(ring), tb.ring_wb_address(ring) + 4))
    model = btmodel.RingModel(8, write_back=True, irq_count=2)
    await tb.write(regs.CTRL, 1)
    await tb.start_ring(ring, size=8, wb=True, irq_count=2, enable=False)
    await tb.write(regs.IRQ_ENABLE, 1 << ring)
    model.enable()
    tokens = {}

    since = tb.sys.cycle
    old = await long_jobs(bench, ring, 4, 6)
    tokens.update({job.sequence: model.fetch(job.index) for job in old})
    await wait_descriptors_read(tb, ring, 4, data_log, since)
    await ClockCycles(dut.clk, 300)
    assert all(header_response(tb, job) is None for job in old), "a job completed before the ring was enabled again"
    assert not head_writes_since(tb, ring, 0) and not rises(tb), "a head write-back or interrupt before the enable"

    enabled = await reenable(tb, ring, 3)
    model.enable()
    new = await short_jobs(bench, ring, 2)
    tokens.update({job.sequence: model.fetch(job.index) for job in new})
    reads = await poll_head(tb, ring, old + new)
    assert max(header_response(tb, job) for job in old) < min(header_response(tb, job) for job in new), \
        "the new period's jobs completed before the old ones"

    timeline = head_timeline(tb, model, tokens, old + new, enabled)
    check_head_reads(reads, timeline)
    await sb.check(old + new)
    written = check_head_writes_since(tb, ring, model, enabled)
    LOG.info("heads written back since the enable: %s", written)

    check_irq_after_head_writes(tb, ring, model)
    assert await tb.read(regs.IRQ_STATUS) == 1 << ring


@cocotb.test()
async def test_ring_halt_recovery(dut):
    """A descriptor read error halts a ring whose other jobs decode on while it is enabled again with new jobs."""
    bench = await bring_up(dut, seed=341, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    ring = 1
    model = btmodel.RingModel(8, write_back=False)
    await tb.start_ring(ring, size=8, wb=False)
    model.enable()
    base = tb.ring_base(ring)
    tb.sys.read_errors.append((base + 3 * 64, base + 4 * 64))
    old = await long_jobs(bench, ring, 4, 8)
    lost = old.pop()
    tb.jobs.remove(lost)
    tokens = {job.sequence: model.fetch(job.index) for job in old}

    await wait_until(tb, lambda: first_read(tb.sys, base + 3 * 64, base + 4 * 64) is not None, "the failing read")
    start = tb.cycles
    while not (status := await tb.read(regs.ring(ring, regs.RING_STATUS))) & 1:
        await ClockCycles(dut.clk, 10)
        assert tb.cycles - start < 20_000, "the ring did not halt on the descriptor read error"
    assert status & 4, f"RING_STATUS {status:#x} without desc_rd_err"
    assert all(header_response(tb, job) is None for job in old), "a job completed before the halt was seen"

    tb.sys.read_errors.clear()
    enabled = await reenable(tb, ring, 1)
    model.enable()
    await tb.write(regs.ring(ring, regs.RING_STATUS), 0xE)
    new = await short_jobs(bench, ring, 2)
    tokens.update({job.sequence: model.fetch(job.index) for job in new})
    reads = await poll_head(tb, ring, old + new)

    timeline = head_timeline(tb, model, tokens, old + new, enabled)
    check_head_reads(reads, timeline)
    await sb.check(old + new)
    assert header_response(tb, lost) is None and not response_cycles(tb.sys, lost.desc.status_addr,
                                                                      lost.desc.status_addr + 0x400), \
        "the descriptor that failed to read was run"
    assert await tb.read(regs.ring(ring, regs.RING_STATUS)) == 0


@cocotb.test()
async def test_ring_reenable_twice(dut):
    """A second enable while jobs of the first two periods still run, with head write-back and a count of two."""
    bench = await bring_up(dut, seed=351, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    ring = 3
    data_log = []
    cocotb.start_soon(watch_descriptor_data(tb, data_log))
    tb.sys.watch.append((tb.ring_wb_address(ring), tb.ring_wb_address(ring) + 4))
    model = btmodel.RingModel(8, write_back=True, irq_count=2)
    await tb.start_ring(ring, size=8, wb=True, irq_count=2)
    await tb.write(regs.IRQ_ENABLE, 1 << ring)
    model.enable()
    tokens = {}

    # three long jobs, then one more long job in a second period
    since = tb.sys.cycle
    first = await long_jobs(bench, ring, 3, 8)
    tokens.update({job.sequence: model.fetch(job.index) for job in first})
    await wait_descriptors_read(tb, ring, 3, data_log, since)
    await reenable(tb, ring, 3)
    model.enable()
    since = tb.sys.cycle
    second = await long_jobs(bench, ring, 1, 8)
    tokens.update({job.sequence: model.fetch(job.index) for job in second})
    await wait_descriptors_read(tb, ring, 1, data_log, since)
    await ClockCycles(dut.clk, 100)
    assert all(header_response(tb, job) is None for job in first + second), "a job completed before the second enable"

    enabled = await reenable(tb, ring, 3)
    model.enable()
    third = await short_jobs(bench, ring, 3)
    tokens.update({job.sequence: model.fetch(job.index) for job in third})
    jobs = first + second + third
    reads = await poll_head(tb, ring, jobs)

    timeline = head_timeline(tb, model, tokens, jobs, enabled)
    check_head_reads(reads, timeline)
    await sb.check(jobs)
    written = check_head_writes_since(tb, ring, model, enabled)
    LOG.info("heads written back since the last enable: %s", written)
    check_irq_after_head_writes(tb, ring, model)


@cocotb.test()
async def test_slot_clears_with_jobs(dut):
    """Bursts of eight slot clears while HARQ jobs of other slots pass the read stage, combine and write back."""
    bench = await bring_up(dut, seed=361, watchdog=1_000_000)
    tb, sb = bench.tb, bench.sb
    rng = np.random.default_rng(361)
    await tb.start_ring(0)
    spec = c2_job_fields()
    slots = (40, 41, 42, 43)
    cleared = 50
    jobs = []
    for slot in slots:
        desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], snr_db=0.0, harq_en=1,
                                        harq_slot=slot)
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    for first in list(jobs):
        desc, transport = bench.prepare(spec["a"], spec["bg2"], g=spec["g"], qm=spec["qm"], rv=2, snr_db=2.0,
                                        bits=first.transport.a, harq_en=1, new_data=0, harq_slot=first.desc.harq_slot,
                                        harq_addr=first.desc.harq_addr)
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    await tb.doorbell(0)
    await tb.apb.wait()
    await RisingEdge(dut.clk)

    bursts = 0
    write_waits = []
    read_waits = []
    while any(header_response(tb, job) is None for job in jobs):
        await select_slot(dut, cleared)
        write_waits.append(max(waits for waits, _ in await clear_burst(dut, 8)))
        for _ in range(8):
            sb.clear_slot(cleared)
        waits, info = await read_view(dut)
        read_waits.append(waits)
        bursts += 1
        assert slot_view(info) == expected_view(sb.model, cleared), \
            f"burst {bursts}: SLOT_INFO {slot_view(info)}, expected {expected_view(sb.model, cleared)}"
        await ClockCycles(dut.clk, int(rng.integers(0, 200)))
    LOG.info("%d bursts while the jobs ran, most wait states of a SLOT_CMD write in each: %s, wait states of the "
             "read after each: %s", bursts, write_waits, read_waits)
    assert bursts >= 10, f"only {bursts} bursts while the jobs ran"

    await tb.wait_jobs(jobs)
    await sb.check(jobs, slots=list(slots) + [cleared])
    assert all(block.status["combined"] for job in jobs[4:] for block in job.expected["prediction"].blocks), \
        "a retransmission did not combine"


JOBEND_JOBS = 40
# cycles from a header's write response to SLOT_INFO showing the job's end state
SLOT_END_LAG = 7


def writeback_or_pass_job(bench, index):
    """A one-block base graph 2 HARQ job on slot `index`, failing and written back if even, passing if odd."""
    a = 8 * int(bench.rng.integers(3, 7))
    if index % 2:
        fields = dict(iter_limit=4, et_en=1, amplitude=20, corrupt=noisy_blocks(bench.rng, [0], 2.0))
    else:
        fields = dict(iter_limit=1, et_en=0, amplitude=1, corrupt=noisy_blocks(bench.rng, [0], 40.0))
    return bench.prepare(a, 1, qm=2, layers=1, rv=0, harq_en=1, new_data=1, harq_slot=index, harq_fmt=0, **fields)


def slot_end_view(prediction):
    slot = prediction.slot
    return {"state": slot.state, "generation": slot.generation, "record_valid": int(slot.record_valid)}


async def release_harq_after_header(tb, headers):
    """Lets the HARQ port answer from the cycle after the first header's write response, and returns its cycle.

    The port is released while the header's response is still offered, so that its first BVALID
    follows the header's handshake by exactly one cycle.
    """
    while True:
        await RisingEdge(tb.dut.clk)
        await ReadOnly()
        if tb.sys.offered() in headers:
            tb.harq.hold("b", False)
            return tb.sys.cycle + 1


async def sample_end_states(tb, jobs, wanted, samples):
    """Reads SLOT_INFO SLOT_END_LAG cycles after a passing job's header response, whenever the APB is free.

    Each sample is (ring index, response cycle, wait states, view). It runs until every header is answered.
    """
    dut = tb.dut
    headers = {job.desc.status_addr: job for job in jobs if wanted[job.index]["state"] == regs.SLOT_DONE}
    await tb.apb.wait()
    while any(header_response(tb, job) is None for job in jobs):
        await RisingEdge(dut.clk)
        await ReadOnly()
        response = tb.sys.cycle
        answered = [headers[entry[2]] for entry in tb.sys.b_log[-2:] if entry[0] == response and entry[2] in headers]
        if not answered:
            continue
        job = answered[0]

        # SLOT_SEL in cycles n + 2 and n + 3, SLOT_INFO's access phase in cycle n + SLOT_END_LAG
        await RisingEdge(dut.clk)
        await select_slot(dut, job.desc.harq_slot)
        await ClockCycles(dut.clk, SLOT_END_LAG - 5)
        waits, info = await read_view(dut)
        await ReadOnly()
        assert tb.sys.cycle == response + SLOT_END_LAG + waits, \
            f"SLOT_INFO sampled in cycle {tb.sys.cycle}, the header was answered in cycle {response}"
        samples.append((job.index, response, waits, slot_view(info)))
        if slot_view(info) != wanted[job.index]:
            LOG.error("slot %d: SLOT_INFO %s %d cycles after the header's response, expected %s", job.desc.harq_slot,
                      slot_view(info), SLOT_END_LAG + waits, wanted[job.index])


async def jobends_behind_writeback_results(bench):
    """One run of forty jobs from reset, the system port answering first and the HARQ port after the first header."""
    tb, sb = bench.tb, bench.sb
    dut = tb.dut
    await tb.start_ring(0, size=64, wb=False, irq_count=1)
    for memory in tb.memories:
        memory.hold("b", True)
    logged = len(tb.sys.aw_log), len(tb.harq.aw_log), len(tb.harq.b_log)
    jobs = []
    for index in range(JOBEND_JOBS):
        desc, transport = writeback_or_pass_job(bench, index)
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    predictions = bench.predict_in_order([job.desc for job in jobs])
    passed = [prediction.header["tb_pass"] for prediction in predictions]
    assert passed == [index % 2 for index in range(JOBEND_JOBS)], f"transport blocks passed in the model: {passed}"
    wanted = {job.index: slot_end_view(prediction) for job, prediction in zip(jobs, predictions)}
    await tb.doorbell(0)

    # system port answers first, the HARQ port from the cycle after the first header's response
    await ClockCycles(dut.clk, int(bench.rng.integers(2500, 3001)))
    LOG.info("system port released with %d writes and the HARQ port holding %d", len(tb.sys.aw_log) - logged[0],
             len(tb.harq.aw_log) - logged[1])
    headers = {job.desc.status_addr for job in jobs}
    harq_release = cocotb.start_soon(release_harq_after_header(tb, headers))
    samples = []
    sampler = cocotb.start_soon(sample_end_states(tb, jobs, wanted, samples))
    tb.sys.hold("b", False)
    first = await harq_release
    await sampler
    results = [entry[0] for entry in tb.harq.b_log[logged[2]:]]
    assert results and results[0] == first + 1, \
        f"first HARQ write response in cycle {results[0] if results else None}, header in {first}"

    responses = sorted(header_response(tb, job) for job in jobs)
    meeting = [cycle for cycle in responses if results[0] <= cycle <= results[-1]]
    LOG.info("%d write-back results in cycles %d to %d, %d header responses among them; SLOT_INFO samples "
             "(index, response cycle, wait states, view): %s", len(results), results[0], results[-1], len(meeting),
             samples)
    await sb.check(jobs)
    wrong = [sample + (wanted[sample[0]],) for sample in samples if sample[3] != wanted[sample[0]]]
    assert not wrong, f"SLOT_INFO {SLOT_END_LAG} cycles after the header's response (index, response cycle, " \
                      f"wait states, view, expected): {wrong}"
    assert len(samples) >= 3, f"only {len(samples)} end states sampled"


@cocotb.test()
async def test_jobends_behind_writeback_results(dut):
    """Header responses of forty small HARQ jobs arrive while write-back results take the slot table, three seeds."""
    seed = run_seed(401)
    bench = await bring_up(dut, seed=seed, watchdog=200_000, latency=1, stall=0.0)
    tb = bench.tb
    for run in range(3):
        if run:
            await tb.reset()
            bench.sb.reset()
            tb.ring_sequence = [0] * 4
            bench.rng = np.random.default_rng(seed + run)
        await jobends_behind_writeback_results(bench)


async def earlier_period(bench, ring, before_enable=None):
    """Two jobs at indices 0 and 1 of a ring of 8 with head write-back, the ring enabled again while the first decodes.

    Index 0 is base graph 1 with A = 8000 (one block, Zc = 384) and index 1 A = 400, both with 20
    iterations and no early termination. The enable follows 200 cycles after the first soft-bit
    read of index 0, and after before_enable() when given. Returns the ring model, the tokens of the
    jobs by sequence, and the two jobs.
    """
    tb = bench.tb
    model = btmodel.RingModel(8, write_back=True)
    await tb.start_ring(ring, size=8, wb=True)
    model.enable()
    earlier = []
    for a in (8000, 400):
        desc, transport = bench.prepare(a, 0, rate=0.5, qm=2, layers=1, iter_limit=20, et_en=0)
        earlier.append(await bench.submit(ring, desc, transport, doorbell=False))
    await tb.doorbell(ring)
    tokens = {job.sequence: model.fetch(job.index) for job in earlier}

    await wait_until(tb, lambda: first_read(tb.sys, *soft_range(earlier[0].desc), ident=1) is not None,
                     "the soft-bit read of index 0")
    await ClockCycles(tb.dut.clk, 200)
    if before_enable is not None:
        await before_enable()
    assert all(header_response(tb, job) is None for job in earlier), "an earlier job completed before the enable"
    await reenable(tb, ring, 3)
    model.enable()
    return model, tokens, earlier


async def abort_by_model(tb, ring, index, model, tokens, jobs):
    """An ABORT whose found bit must match the ring model, returning the job the model names, left to the scoreboard."""
    target = model.abort(index)
    named = next((job for job in jobs if tokens[job.sequence] == target), None)
    if named is None:
        found = await abort(tb, ring, index)
    else:
        found = await abort_job(tb, named)
    assert found == (named is not None), \
        f"ABORT of ring {ring} index {index}: found {int(found)}, the model names {target} as (period, index)"
    return named


async def new_job_aborted(bench, ring, model, tokens, earlier):
    """A new job at index 0 after the enable, aborted while its soft bits are read and the earlier index 0 decodes."""
    tb = bench.tb
    desc, transport = bench.prepare(400, 0, rate=0.5, qm=2, layers=1, iter_limit=6, et_en=0)
    new = await bench.submit(ring, desc, transport)
    tokens[new.sequence] = model.fetch(new.index)
    await wait_until(tb, lambda: first_read(tb.sys, *soft_range(new.desc), ident=1) is not None,
                     "the new job's soft-bit read")
    assert header_response(tb, earlier[0]) is None, "the earlier job at index 0 completed before the ABORT"

    named = await abort_by_model(tb, ring, 0, model, tokens, earlier + [new])
    assert named is new, f"the ring model names the job of sequence {named.sequence if named else None}"
    jobs = earlier + [new]
    await wait_until(tb, lambda: all(header_response(tb, job) is not None for job in jobs), "every header",
                     limit=200_000, step=50)
    aborted = [tb.header(job)["aborted"] for job in jobs]
    assert aborted == [0, 0, 1], \
        f"header aborted bits of the earlier jobs at indices 0 and 1 and the new job at index 0: {aborted}"
    assert tb.block_status(new, 0)["aborted"] == 1, "the new job's block is not reported aborted"
    return jobs


@cocotb.test()
async def test_abort_after_reenable(dut):
    """An ABORT of index 0 after an enable takes the new job at index 0, not the earlier one that still decodes."""
    bench = await bring_up(dut, seed=411, watchdog=400_000)
    ring = 1
    model, tokens, earlier = await earlier_period(bench, ring)
    jobs = await new_job_aborted(bench, ring, model, tokens, earlier)
    await bench.sb.check(jobs)


@cocotb.test()
async def test_abort_after_reenable_other_ring(dut):
    """As test_abort_after_reenable, with three jobs of another ring fetched first and complete before the enable."""
    bench = await bring_up(dut, seed=421, watchdog=400_000)
    tb, sb = bench.tb, bench.sb
    ring, other = 1, 2
    data_log = []
    cocotb.start_soon(watch_descriptor_data(tb, data_log))
    await tb.start_ring(other)
    since = tb.sys.cycle
    first = await jobs_behind_doorbell(bench, other, 3, 400, 0, qm=2, iter_limit=4)
    await wait_descriptors_read(tb, other, 3, data_log, since)

    async def other_ring_done():
        await wait_until(tb, lambda: all(header_response(tb, job) is not None for job in first),
                         "the other ring's jobs", step=10)

    model, tokens, earlier = await earlier_period(bench, ring, before_enable=other_ring_done)
    jobs = await new_job_aborted(bench, ring, model, tokens, earlier)
    await sb.check(first + jobs)


@cocotb.test()
async def test_abort_earlier_period(dut):
    """ABORTs after an enable that name only jobs of the earlier period find nothing, before and after a new fetch."""
    bench = await bring_up(dut, seed=431, watchdog=400_000)
    tb, sb = bench.tb, bench.sb
    ring = 3
    model, tokens, earlier = await earlier_period(bench, ring)
    for index in (0, 1):
        assert await abort_by_model(tb, ring, index, model, tokens, earlier) is None

    # a new job at index 0 leaves index 1 to the earlier period alone
    desc, transport = bench.prepare(400, 0, rate=0.5, qm=2, layers=1, iter_limit=6, et_en=0)
    new = await bench.submit(ring, desc, transport)
    tokens[new.sequence] = model.fetch(new.index)
    await wait_until(tb, lambda: first_read(tb.sys, *soft_range(new.desc), ident=1) is not None,
                     "the new job's soft-bit read")
    jobs = earlier + [new]
    assert all(header_response(tb, job) is None for job in earlier), "an earlier job completed before the ABORT"
    assert await abort_by_model(tb, ring, 1, model, tokens, jobs) is None
    await wait_until(tb, lambda: all(header_response(tb, job) is not None for job in jobs), "every header",
                     limit=200_000, step=50)
    aborted = [tb.header(job)["aborted"] for job in jobs]
    assert aborted == [0, 0, 0], f"header aborted bits of the earlier jobs and the new job: {aborted}"
    await sb.check(jobs)
