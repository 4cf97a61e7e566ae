import copy
import logging

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import btmodel
from env import regs, stimulus
from env.desc import Descriptor
from env.scoreboard import ABORT_FROM_DUT, Scoreboard
from env.tb import Testbench

AMPLITUDE = 12
QM_VALUES = (1, 2, 4, 6, 8)
LOG = logging.getLogger("cocotb.top")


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
        model = btmodel.SystemModel(self.tb.sys, copy.deepcopy(self.sb.harq_model))
        model.slots = copy.deepcopy(self.sb.model.slots)
        return model.run_job(btmodel.Job(desc=desc))


async def bring_up(dut, seed=1, **kwargs):
    tb = Testbench(dut, seed=seed, **kwargs)
    await tb.reset()
    assert await tb.read(regs.ID) == regs.ID_VALUE
    assert await tb.read(regs.VERSION) == regs.VERSION_VALUE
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
    bench = await bring_up(dut, seed=21, watchdog=3_000_000)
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
    bench = await bring_up(dut, seed=91, watchdog=3_000_000)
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
    for address in (0x03C, 0x040, 0x07C, 0x0C0, 0x12C, 0x200, 0x1000, 0xFFFC):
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


async def apb_access_after_reset(tb, address, write=None):
    """Releases reset and starts an APB access in the same cycle, so its setup phase is the first cycle."""
    dut = tb.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write is not None)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = write or 0
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    ready, error, data = str(dut.apb_pready.value), str(dut.apb_pslverr.value), int(dut.apb_prdata.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return ready == "1" and error == "0", data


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
