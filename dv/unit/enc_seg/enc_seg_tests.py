import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode

from btmodel.crc import crc_attach
from btmodel.segment import segment
from btmodel.tables import INFO_COLS

BEAT = 32
JOB_IDS = 16
WATCHDOG_CYCLES = 200_000


# model

def info_columns(a_bytes, seg):
    """Info columns of every block: list over blocks of lists of column words (bit z = lane z)."""
    a_bits = np.unpackbits(np.frombuffer(bytes(a_bytes), dtype=np.uint8)).astype(np.int8)
    b = crc_attach(a_bits, seg.crc)
    per_block = seg.kp - (24 if seg.c > 1 else 0)
    blocks = []
    for r in range(seg.c):
        bits = b[r * per_block:(r + 1) * per_block]
        if seg.c > 1:
            bits = crc_attach(bits, "24B")
        blocks.append(np.concatenate([bits, np.zeros(seg.f, dtype=np.int8)]))
    reference = nrCodeBlockSegmentLDPC(nrCRCEncode(a_bits.astype(int), seg.crc)[:, 0],
                                       2 if seg.bg2 else 1)
    assert reference.shape == (seg.k, seg.c), f"py3gpp block shape {reference.shape}"
    for r, bits in enumerate(blocks):
        assert np.array_equal(np.where(reference[:, r] < 0, 0, reference[:, r]), bits), \
            f"model block {r} differs from py3gpp"
    columns = []
    weights = 1 << np.arange(seg.zc, dtype=object)
    for bits in blocks:
        words = []
        for col in range(INFO_COLS[seg.bg2]):
            lanes = bits[col * seg.zc:(col + 1) * seg.zc].astype(object)
            words.append(int(np.dot(lanes, weights)))
        columns.append(words)
    return columns


def legal_segmentation(a, bg2, rng):
    """A segmentation without a descriptor error, with E_r taking two values where it can."""
    for _ in range(50):
        probe = segment(a, bg2, 1 << 20, 2, 1, 0, 0)
        g = 2 * (probe.c * rng.randint(200, 3000) + rng.randint(0, probe.c - 1))
        seg = segment(a, bg2, g, 2, 1, 0, 0)
        if not seg.errors:
            return seg
    return None


class Job:
    def __init__(self, seg, ident, a_bytes=None, read=True, err=False, abort_at=None):
        self.seg = seg
        self.ident = ident
        self.read = read
        self.err = err
        self.abort_at = abort_at
        self.a_bytes = a_bytes
        self.columns = info_columns(a_bytes, seg) if read else None
        self.e_lo = seg.e[0]
        self.e_hi = seg.e[-1]
        self.r_split = sum(1 for e in seg.e if e == self.e_lo)
        if not read:
            self.e_lo = self.e_hi = self.r_split = 0

    def expected(self):
        """(r, e, first, last, drop, columns) of every record, columns None when dropped."""
        if not self.read:
            return [(0, 0, 1, 1, 1, None)]
        records = []
        for r in range(self.seg.c):
            drop = self.abort_at is not None and r >= self.abort_at
            e = self.e_lo if r < self.r_split else self.e_hi
            records.append((r, e, int(r == 0), int(r == self.seg.c - 1), int(drop),
                            None if drop else self.columns[r]))
        return records


class Bench:
    def __init__(self, dut, seed, tb_rate=0.8, job_rate=0.7, pop_delay=(0, 6)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tb_rate = tb_rate
        self.job_rate = job_rate
        self.pop_delay = pop_delay
        self.cycle = 0
        self.in_reset = True
        self.next_ident = 0
        self.jobs = deque()
        self.beats = deque()
        self.expected = deque()
        self.aborted = 0
        self.abort_after = {}
        # unwritten columns must show up, so the buffers start with random contents
        self.memory = [[self.rng.getrandbits(384) for _ in range(22)] for _ in range(2)]
        self.writes = []
        self.records = []
        self.push_cycles = []
        self.write_cycles = []
        self.hold = None
        self.release_cycle = None
        self.first_take = None
        for name in ("job_valid", "tb_valid", "info_pop", "aborted"):
            getattr(dut, name).value = 0
        dut.rst_n.setimmediatevalue(0)
        dut.clk.setimmediatevalue(0)
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
        cocotb.start_soon(self._run())

    def add(self, seg, a_bytes=None, read=True, err=False, abort_at=None, abort_early=False):
        ident = self.next_ident
        self.next_ident = (self.next_ident + 1) % JOB_IDS
        if read and a_bytes is None:
            a_bytes = bytes(self.rng.getrandbits(8) for _ in range(seg.a // 8))
        job = Job(seg, ident, a_bytes, read, err, 0 if abort_early else abort_at)
        self.jobs.append(job)
        for record in job.expected():
            self.expected.append((job, record))
        if read:
            data = job.a_bytes
            for start in range(0, len(data), BEAT):
                chunk = data[start:start + BEAT]
                last = start + BEAT >= len(data)
                # lanes past the count carry junk, which the unit must not use
                padded = chunk + bytes(self.rng.getrandbits(8) for _ in range(BEAT - len(chunk)))
                self.beats.append((int.from_bytes(padded, "little"), len(chunk), last, last and err))
        if abort_early:
            self.aborted |= 1 << ident
        elif abort_at is not None:
            self.abort_after[ident] = abort_at
        return job

    async def reset(self, cycles=6, then=None):
        """Reset; jobs that `then` adds are offered from the first cycle after it."""
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.then = then
        self.released = Event()
        self.hold = cycles
        await self.released.wait()

    def release(self):
        """Ends reset at a clock edge, from the bench's own loop, so cycle counts are exact."""
        self.jobs.clear()
        self.beats.clear()
        self.expected.clear()
        self.aborted = 0
        self.abort_after.clear()
        self.writes = []
        self.dut.tb_valid.value = 0
        self.dut.info_pop.value = 0
        self.dut.aborted.value = 0
        self.dut.job_valid.value = 0
        if self.then is not None:
            self.then()
        if self.jobs:
            self.drive_job(self.jobs[0])
            self.dut.job_valid.value = 1
        self.first_take = None
        self.release_cycle = self.cycle
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.released.set()

    def drive_job(self, job):
        dut = self.dut
        seg = job.seg
        dut.job_read.value = int(job.read)
        dut.job_desc_err.value = 0
        dut.job_id.value = job.ident
        dut.job_bg2.value = int(seg.bg2)
        dut.job_crc16.value = int(seg.crc == "16")
        dut.job_a.value = seg.a
        dut.job_c.value = seg.c
        dut.job_kp.value = seg.kp
        dut.job_zc.value = seg.zc
        dut.job_kb.value = seg.kb
        dut.job_f.value = seg.f
        dut.job_e_lo.value = job.e_lo
        dut.job_r_split.value = job.r_split
        dut.job_e_hi.value = job.e_hi

    async def _run(self):
        dut = self.dut
        job_active = False
        beat_active = False
        pop_wait = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                job_active = beat_active = False
                pop_wait = None
                if self.hold is not None:
                    self.hold -= 1
                    if self.hold == 0:
                        self.hold = None
                        self.release()
                        job_active = bool(self.jobs)
                continue

            # jobs
            if job_active and int(dut.job_ready.value):
                job_active = False
                self.jobs.popleft()
                if self.first_take is None:
                    self.first_take = self.cycle
            if not job_active and self.jobs and self.rng.random() < self.job_rate:
                self.drive_job(self.jobs[0])
                job_active = True
            dut.job_valid.value = int(job_active)

            # transport-block bytes
            if beat_active and int(dut.tb_ready.value):
                beat_active = False
                self.beats.popleft()
            if not beat_active and self.beats and self.rng.random() < self.tb_rate:
                data, count, last, err = self.beats[0]
                dut.tb_data.value = data
                dut.tb_count.value = count
                dut.tb_last.value = int(last)
                dut.tb_err.value = int(err)
                beat_active = True
            elif not beat_active:
                dut.tb_data.value = self.rng.getrandbits(256)
                dut.tb_last.value = self.rng.getrandbits(1)
            dut.tb_valid.value = int(beat_active)

            # info columns and records
            if int(dut.info_we.value):
                buffer = int(dut.info_wbuf.value)
                col = int(dut.info_col.value)
                self.memory[buffer][col] = int(dut.info_wdata.value)
                self.writes.append(col)
                self.write_cycles.append(self.cycle)
            if int(dut.info_push.value):
                self.check_record(int(dut.info_wbuf.value))

            # the consumer frees each buffer after a random delay
            dut.info_pop.value = 0
            if pop_wait is None and int(dut.info_full.value):
                pop_wait = self.rng.randint(*self.pop_delay)
            if pop_wait is not None:
                if pop_wait == 0:
                    dut.info_pop.value = 1
                    pop_wait = -1
                elif pop_wait > 0:
                    pop_wait -= 1
                else:
                    pop_wait = None
            dut.aborted.value = self.aborted

    def check_record(self, buffer):
        dut = self.dut
        got = (int(dut.rec_r.value), int(dut.rec_e.value), int(dut.rec_first.value),
               int(dut.rec_last.value), int(dut.rec_drop.value))
        assert self.expected, f"record {got} for no block"
        job, (r, e, first, last, drop, columns) = self.expected.popleft()
        where = f"job A={job.seg.a} bg2={int(job.seg.bg2)} C={job.seg.c} block {r}"
        assert int(dut.rec_job.value) == job.ident, f"{where}: record of job {int(dut.rec_job.value)}"
        assert got == (r, e, first, last, drop), \
            f"{where}: record {got}, expected {(r, e, first, last, drop)}"
        bus_err = int(dut.rec_bus_err.value)
        if last:
            assert bus_err == int(job.err), f"{where}: bus_err {bus_err}"
        else:
            assert bus_err in (0, int(job.err)), f"{where}: bus_err without an error"
        writes, self.writes = self.writes, []
        if drop:
            assert not writes, f"{where}: dropped block wrote columns {writes}"
        else:
            cols = INFO_COLS[job.seg.bg2]
            assert sorted(writes) == list(range(cols)), f"{where}: columns written {writes}"
            for col in range(cols):
                assert self.memory[buffer][col] == columns[col], f"{where}: column {col} differs"
        self.records.append((job, r, drop))
        self.push_cycles.append(self.cycle)
        if last:
            self.aborted &= ~(1 << job.ident)
        elif job.ident in self.abort_after and r + 1 == self.abort_after[job.ident]:
            # set in the cycle of the push, so the next block start sees it
            self.aborted |= 1 << job.ident

    async def drain(self, limit=WATCHDOG_CYCLES):
        start = self.cycle
        while self.expected or self.jobs or self.beats:
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, \
                f"watchdog: {len(self.expected)} records, {len(self.beats)} beats outstanding"
        for _ in range(10):
            await RisingEdge(self.dut.clk)
        assert not int(self.dut.busy.value), "busy with nothing to do"


def random_a(rng, bg2, big):
    if big:
        return 8 * rng.randint((3840 if bg2 else 8448) // 8, (5 * 3816 if bg2 else 4 * 8424) // 8)
    return 8 * rng.randint(3, (3800 if bg2 else 8400) // 8)


def random_segmentation(rng, bg2, big):
    while True:
        seg = legal_segmentation(random_a(rng, bg2, big), bg2, rng)
        if seg is not None:
            return seg


def random_jobs(bench, rng, count, big_share=0.4):
    for _ in range(count):
        bench.add(random_segmentation(rng, rng.random() < 0.5, rng.random() < big_share))


@cocotb.test()
async def test_random_jobs(dut):
    """Jobs over both base graphs, C = 1 and C > 1, valid gaps and buffer backpressure."""
    bench = Bench(dut, seed=101)
    await bench.reset()
    random_jobs(bench, random.Random(102), 40)
    await bench.drain()
    multi = sum(1 for job, r, _ in bench.records if r == 1)
    dut._log.info("40 jobs, %d blocks, %d jobs with C > 1", len(bench.records), multi)
    assert multi >= 5, "too few segmented jobs"


@cocotb.test()
async def test_crc_boundary(dut):
    """Transport blocks at the CRC16 and CRC24A boundary and the smallest sizes, both graphs."""
    bench = Bench(dut, seed=201)
    await bench.reset()
    rng = random.Random(202)
    for bg2 in (False, True):
        for a in (24, 32, 256, 3816, 3824, 3832, 3840):
            seg = legal_segmentation(a, bg2, rng)
            assert seg is not None, f"A={a} has no legal segmentation"
            bench.add(seg)
    await bench.drain()


@cocotb.test()
async def test_small_bg2_after_ones(dut):
    """BG2 with Kb 6, 8 and 9 after jobs that leave ones in every info column."""
    bench = Bench(dut, seed=301, pop_delay=(0, 2))
    await bench.reset()
    rng = random.Random(302)
    kbs = []
    for a in (24, 104, 160, 400, 520, 560, 600):
        ones = legal_segmentation(8400, False, rng)
        bench.add(ones, a_bytes=b"\xff" * (ones.a // 8))
        ones2 = legal_segmentation(3000, True, rng)
        bench.add(ones2, a_bytes=b"\xff" * (ones2.a // 8))
        seg = legal_segmentation(a, True, rng)
        kbs.append(seg.kb)
        bench.add(seg, a_bytes=b"\xff" * (a // 8))
    assert {6, 8, 9} <= set(kbs), f"Kb values {kbs}"
    await bench.drain()


@cocotb.test()
async def test_drops_and_aborts(dut):
    """Jobs without a read, aborts before the first block and at every later block start."""
    bench = Bench(dut, seed=401)
    await bench.reset()
    rng = random.Random(402)
    big = legal_segmentation(8 * 3700, False, rng)
    small = legal_segmentation(1000, True, rng)
    assert big.c >= 3
    bench.add(small)
    bench.add(big, read=False)
    bench.add(small)
    bench.add(big, abort_early=True)
    bench.add(small)
    for block in range(1, big.c):
        bench.add(big, abort_at=block)
        bench.add(small)
    bench.add(small, abort_early=True)
    bench.add(big)
    bench.add(small, read=False)
    bench.add(big, abort_at=big.c - 1, err=True)
    bench.add(big)
    await bench.drain()
    dropped = sum(1 for _, _, drop in bench.records if drop)
    dut._log.info("C = %d, %d records, %d dropped", big.c, len(bench.records), dropped)


@cocotb.test()
async def test_bus_errors(dut):
    """An error flag on the last beat reaches the last record of its job and no other job."""
    bench = Bench(dut, seed=501)
    await bench.reset()
    rng = random.Random(502)
    for index in range(12):
        bg2 = index % 2 == 1
        bench.add(random_segmentation(rng, bg2, index % 3 == 0), err=index % 3 != 1)
    await bench.drain()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with a block in progress, then a job and bytes in the first cycle after it."""
    bench = Bench(dut, seed=601)
    await bench.reset()
    rng = random.Random(602)
    random_jobs(bench, rng, 6, big_share=1.0)
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert bench.records, "no block before the reset"
    assert int(dut.busy.value), "reset taken while idle"
    bench.job_rate = bench.tb_rate = 1.0
    await bench.reset(cycles=2, then=lambda: random_jobs(bench, rng, 8))
    await bench.drain()
    assert bench.first_take == bench.release_cycle + 1, \
        f"first job taken {bench.first_take - bench.release_cycle} cycles after reset"


@cocotb.test()
async def test_throughput(dut):
    """Info bits per cycle for large BG1 and BG2 blocks with bytes always available."""
    bench = Bench(dut, seed=701, tb_rate=1.0, job_rate=1.0, pop_delay=(0, 0))
    await bench.reset()
    rng = random.Random(702)
    cases = [legal_segmentation(50496, False, rng), legal_segmentation(7600, True, rng)]
    for seg in cases:
        for _ in range(3):
            bench.add(seg)
    await bench.drain()
    ends = [bench.write_cycles[0] - 1] + bench.push_cycles
    worst = {}
    for index, (job, _, _) in enumerate(bench.records):
        rate = job.seg.k / (ends[index + 1] - ends[index])
        worst[job.seg.bg2] = min(rate, worst.get(job.seg.bg2, rate))
    blocks = len(bench.records)
    total = sum(job.seg.k for job, _, _ in bench.records)
    overall = total / (ends[-1] - ends[0])
    for seg in cases:
        dut._log.info("BG%d A=%d C=%d Zc=%d K=%d: slowest block %.1f info bits per cycle",
                      2 if seg.bg2 else 1, seg.a, seg.c, seg.zc, seg.k, worst[seg.bg2])
    dut._log.info("%d blocks: %.1f info bits per cycle overall", blocks, overall)
    for seg in cases:
        assert worst[seg.bg2] >= 64, f"BG{2 if seg.bg2 else 1} block below 64 bits per cycle"
