import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus

from env.axi_mem import SlowAxiRam

MEM_SIZE = 1 << 23
FILL = 0xA5
BEAT_BITS = 64
JOB_SLOTS = 16
HWB_BASE = 0x7F0000
WATCHDOG_CYCLES = 200_000


def pack_bits(bits):
    """Bytes of a bit sequence, first bit in the most significant bit of byte 0, zero padded."""
    out = bytearray((len(bits) + 7) // 8)
    for k, bit in enumerate(bits):
        if bit:
            out[k // 8] |= 0x80 >> (k % 8)
    return bytes(out)


def split_counts(total, rng, full=False):
    counts = []
    while total:
        count = min(total, BEAT_BITS if full else rng.randint(1, BEAT_BITS))
        counts.append(count)
        total -= count
    return counts


@dataclass
class Record:
    r: int
    e: int
    bits: list
    drop: bool = False
    bus_err: bool = False
    counts: list = field(default_factory=list)


@dataclass
class Job:
    index: int
    job_id: int
    ring: int
    ring_index: int
    tag: int
    out_addr: int
    status_addr: int
    c: int
    desc_err: bool = False
    records: list = field(default_factory=list)
    abort_at: int = None
    data_error_words: list = field(default_factory=list)
    header_error: bool = False

    @property
    def stop(self):
        """Index of the first record whose data the unit must not write."""
        stop = len(self.records)
        for position, record in enumerate(self.records):
            if record.drop:
                stop = position
                break
        if self.abort_at is not None:
            stop = min(stop, self.abort_at)
        return stop

    def written_bits(self):
        bits = []
        for record in self.records[: self.stop]:
            bits += record.bits
        return bits

    @property
    def complete(self):
        return self.stop == len(self.records)

    @property
    def bus_err(self):
        return any(record.bus_err for record in self.records) or bool(self.data_error_words)

    @property
    def aborted(self):
        return self.abort_at is not None

    @property
    def error(self):
        return self.desc_err or self.aborted or self.bus_err or self.header_error


class Bench:
    def __init__(self, dut, seed, stall=0.1, latency=300, gap=0.2, full_beats=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.gap = gap
        self.full_beats = full_beats
        self.cycle = 0
        self.in_reset = True
        self.release_time = -1
        self.reset_cycles = 0
        self.jobs = []
        dut.rst_n.setimmediatevalue(0)
        dut.clk.setimmediatevalue(0)
        self.memory = SlowAxiRam(AxiBus.from_prefix(dut, "sys"), dut.clk, dut.rst_n, size=MEM_SIZE,
                                 latency=latency, stall=stall, seed=seed)
        self.memory.write(0, bytes([FILL]) * MEM_SIZE)
        self.idle_inputs()
        dut.watch.value = self.rng.randrange(1024)
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
        self.clear()
        cocotb.start_soon(self._run())

    def idle_inputs(self):
        dut = self.dut
        for name in ("blk_valid", "bits_valid", "hwb_valid", "aborted", "blk_job", "blk_out_addr",
                     "blk_status_addr", "blk_tag", "blk_ring", "blk_ring_index", "blk_c", "blk_desc_err",
                     "blk_e", "blk_r", "blk_first", "blk_last", "blk_drop", "blk_bus_err", "bits",
                     "bits_count", "bits_last", "hwb_addr", "hwb_data"):
            getattr(dut, name).value = 0

    def clear(self):
        self.pending = deque()
        self.current = None
        self.record = None
        self.chunk = None
        self.offset = 0
        self.record_index = 0
        self.blk_active = False
        self.bits_active = False
        self.aborted = 0
        self.issued = []
        self.issue_expect = deque()
        self.done = []
        self.block_pulses = 0
        self.job_pulses = 0
        self.wr_err = []
        self.hwb_queue = deque()
        self.hwb_active = None
        self.hwb_sent = deque()
        self.hwb_done = []
        self.quiet_faults = 0
        self.bits_cycles = []

    async def reset(self, cycles=8, on_release=None):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.clear()
        self.idle_inputs()
        if on_release:
            on_release()
        self.dut.rst_n.value = 1
        # the cycle loop may run after this at the same edge, which the unit saw in reset
        self.release_time = get_sim_time()
        self.in_reset = False

    # stimulus

    def add_job(self, blocks=None, e_range=(1, 2000), desc_err=False, drop_from=None, abort_at=None,
                bus_err_blocks=(), near_4k=True, sizes=None):
        index = len(self.jobs)
        base = 0x10000 * (index + 1)
        assert base + 0x10000 <= HWB_BASE, "too many jobs for the memory map"
        out_addr = base + 0x1000 - 32 * self.rng.randrange(1, 24) if near_4k else base + 32 * self.rng.randrange(64)
        job = Job(index=index, job_id=index % JOB_SLOTS, ring=self.rng.randrange(4),
                  ring_index=self.rng.randrange(1 << 16), tag=self.rng.randrange(1 << 16), out_addr=out_addr,
                  status_addr=base + 0xF000 + 32 * self.rng.randrange(64), c=0, desc_err=desc_err,
                  abort_at=abort_at)
        if desc_err:
            job.c = self.rng.randrange(1, 8)
            job.records = [Record(r=0, e=0, bits=[], drop=True)]
        else:
            c = len(sizes) if sizes else blocks if blocks is not None else self.rng.randint(1, 4)
            job.c = c
            for r in range(c):
                if sizes:
                    e = sizes[r]
                else:
                    e = self.rng.randint(*e_range)
                    if self.rng.random() < 0.8 and e % 8 == 0:
                        e += 1
                bits = [self.rng.getrandbits(1) for _ in range(e)]
                drop = drop_from is not None and r >= drop_from
                record = Record(r=r, e=e, bits=[] if drop else bits, drop=drop, bus_err=r in bus_err_blocks)
                if not drop:
                    record.counts = split_counts(e, self.rng, self.full_beats)
                job.records.append(record)
        self.jobs.append(job)
        self.pending.append(job)
        self.issue_expect.append(job)
        return job

    def add_data_error(self, job):
        """Fails one data word of a job that writes at least one full beat."""
        words = len(job.written_bits()) // 256
        if words == 0:
            return False
        word = job.out_addr + 32 * self.rng.randrange(words)
        job.data_error_words.append(word)
        self.memory.write_errors.append((word, word + 32))
        return True

    def add_header_error(self, job):
        job.header_error = True
        self.memory.write_errors.append((job.status_addr, job.status_addr + 32))

    def add_hwb(self, count, error_every=0):
        for number in range(count):
            address = HWB_BASE + 4 * self.rng.randrange(0x4000)
            while any(address == entry[0] for entry in self.hwb_queue):
                address = HWB_BASE + 4 * self.rng.randrange(0x4000)
            error = error_every and number % error_every == error_every - 1
            if error:
                self.memory.write_errors.append((address, address + 4))
            self.hwb_queue.append((address, self.rng.getrandbits(32), bool(error)))

    # the cycle loop

    def _offer_record(self):
        dut = self.dut
        job, record = self.current, self.record
        dut.blk_job.value = job.job_id
        dut.blk_out_addr.value = job.out_addr
        dut.blk_status_addr.value = job.status_addr
        dut.blk_tag.value = job.tag
        dut.blk_ring.value = job.ring
        dut.blk_ring_index.value = job.ring_index
        dut.blk_c.value = job.c
        dut.blk_desc_err.value = int(job.desc_err)
        dut.blk_e.value = record.e
        dut.blk_r.value = record.r
        dut.blk_first.value = int(self.record_index == 0)
        dut.blk_last.value = int(self.record_index == len(job.records) - 1)
        dut.blk_drop.value = int(record.drop)
        dut.blk_bus_err.value = int(record.bus_err)
        dut.blk_valid.value = 1
        self.blk_active = True

    def _offer_bits(self):
        dut = self.dut
        count = self.record.counts[self.chunk]
        value = 0
        for position, bit in enumerate(self.record.bits[self.offset:self.offset + count]):
            value |= bit << position
        # bits past the count carry noise, which the unit must ignore
        value |= self.rng.getrandbits(BEAT_BITS) << count & ((1 << BEAT_BITS) - 1)
        dut.bits.value = value
        dut.bits_count.value = count
        dut.bits_last.value = int(self.chunk == len(self.record.counts) - 1)
        dut.bits_valid.value = 1
        self.bits_active = True

    def _next_record(self):
        job = self.current
        self.record_index += 1
        if self.record_index == len(job.records):
            if job.abort_at == len(job.records):
                self.aborted |= 1 << job.job_id
            self.current = None
            self.record = None
        else:
            self.record = job.records[self.record_index]

    def _start_job(self):
        if not self.pending:
            return
        job = self.pending[0]
        # an identifier is reused only after the header of its previous job was issued
        if job.index >= JOB_SLOTS and self.jobs[job.index - JOB_SLOTS] not in self.issued:
            return
        self.pending.popleft()
        self.current = job
        self.record_index = 0
        self.record = job.records[0]

    def _drive_stream(self):
        dut = self.dut
        if self.blk_active and int(dut.blk_ready.value):
            self.blk_active = False
            dut.blk_valid.value = 0
            if self.record.drop:
                self._next_record()
            else:
                self.chunk = 0
                self.offset = 0
        elif self.bits_active and int(dut.bits_ready.value):
            self.bits_active = False
            dut.bits_valid.value = 0
            self.bits_cycles.append(self.cycle)
            self.offset += self.record.counts[self.chunk]
            self.chunk += 1
            if self.chunk == len(self.record.counts):
                self.chunk = None
                self._next_record()
        if self.current is None:
            self._start_job()
        if self.current is None or self.blk_active or self.bits_active:
            return
        if self.rng.random() < self.gap:
            return
        if self.chunk is None:
            if self.current.abort_at == self.record_index:
                self.aborted |= 1 << self.current.job_id
            self._offer_record()
        else:
            self._offer_bits()

    def _drive_hwb(self):
        dut = self.dut
        if self.hwb_active is not None and int(dut.hwb_ready.value):
            self.hwb_sent.append(self.hwb_active)
            self.hwb_active = None
            dut.hwb_valid.value = 0
        if self.hwb_active is None and self.hwb_queue and self.rng.random() < 0.05:
            self.hwb_active = self.hwb_queue.popleft()
            dut.hwb_addr.value = self.hwb_active[0]
            dut.hwb_data.value = self.hwb_active[1]
            dut.hwb_valid.value = 1

    def _watch_outputs(self):
        dut = self.dut
        if int(dut.hdr_issue_valid.value):
            assert self.issue_expect, "header issued for no job"
            job = self.issue_expect.popleft()
            assert int(dut.hdr_issue_job.value) == job.job_id, \
                f"header of job {int(dut.hdr_issue_job.value)} issued, job {job.job_id} expected"
            self.issued.append(job)
            self.aborted &= ~(1 << job.job_id)
        if int(dut.job_done_valid.value):
            assert int(dut.job_pulse.value), "completion without the job pulse"
            self.done.append((int(dut.job_done_ring.value), int(dut.job_done_ring_index.value),
                              int(dut.job_done_tb_pass.value), int(dut.job_done_error.value)))
        else:
            assert not int(dut.job_pulse.value), "job pulse without a completion"
        if int(dut.block_pulse.value):
            self.block_pulses += 1
        if int(dut.wr_err_valid.value):
            self.wr_err.append(int(dut.wr_err_ring.value))
        if int(dut.hwb_done_valid.value):
            assert self.hwb_sent, "head write response for no head write"
            entry = self.hwb_sent.popleft()
            self.hwb_done.append((entry, int(dut.hwb_done_err.value)))

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset or get_sim_time() == self.release_time:
                self.reset_cycles += 1
                # the unit's handshakes are registered, so they are low from the second reset cycle
                if self.reset_cycles > 1 and (int(dut.sys_awvalid.value) or int(dut.sys_wvalid.value)
                                              or int(dut.sys_bready.value)):
                    self.quiet_faults += 1
                continue
            self.reset_cycles = 0
            self._watch_outputs()
            self._drive_stream()
            self._drive_hwb()
            dut.aborted.value = self.aborted

    # checks

    def finished(self, jobs, hwbs):
        return len(self.done) >= jobs and len(self.hwb_done) >= hwbs and not self.pending \
            and self.current is None and not self.hwb_queue and self.hwb_active is None

    async def drain(self, jobs=None, limit=WATCHDOG_CYCLES):
        jobs = len(self.jobs) if jobs is None else jobs
        hwbs = len(self.hwb_sent) + len(self.hwb_done) + len(self.hwb_queue) + (self.hwb_active is not None)
        start = self.cycle
        while not self.finished(jobs, hwbs):
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, \
                f"watchdog (state {self.debug()}): {len(self.done)} of {jobs} jobs and {len(self.hwb_done)} of {hwbs} head writes done"
        for _ in range(50):
            await RisingEdge(self.dut.clk)
        assert not int(self.dut.busy.value), "unit busy after every job completed"

    def debug(self):
        dut = self.dut
        return (f"current {self.current and self.current.index} record {self.record_index} chunk {self.chunk} "
                f"blk {self.blk_active} bits {self.bits_active} pending {len(self.pending)} "
                f"unit {int(dut.dut.state_r.value)} busy {int(dut.busy.value)} issued {len(self.issued)})")

    def check(self, jobs=None):
        jobs = self.jobs if jobs is None else jobs
        assert self.quiet_faults == 0, "write channel active in reset"
        assert len(self.done) == len(jobs), f"{len(self.done)} completions for {len(jobs)} jobs"
        for job, done in zip(jobs, self.done):
            expected = (job.ring, job.ring_index, int(not job.error), int(job.error))
            assert done == expected, f"job {job.index}: completion {done}, expected {expected}"
            self.check_data(job)
            self.check_header(job)
        blocks = sum(job.stop for job in jobs if not job.desc_err)
        assert self.block_pulses == blocks, f"{self.block_pulses} block pulses, {blocks} expected"
        rings = {job.ring for job in jobs if job.data_error_words or job.header_error}
        assert set(self.wr_err) == rings, f"write errors on rings {set(self.wr_err)}, expected {rings}"
        for (address, data, error), got_error in self.hwb_done:
            assert got_error == int(error), f"head write {address:#x}: error {got_error}"
            got = int.from_bytes(self.memory.read(address, 4), "little")
            assert got == (int.from_bytes(bytes([FILL]) * 4, "little") if error else data), \
                f"head write {address:#x}: {got:#x} in memory"

    def check_data(self, job):
        bits = job.written_bits()
        expected = pack_bits(bits)
        exact = len(expected)
        if not job.complete and len(bits) % 8:
            # the byte holding the stop boundary may hold anything
            exact -= 1
        margin = 96
        got = self.memory.read(job.out_addr, len(expected) + margin)
        for offset in range(len(expected) + margin):
            address = job.out_addr + offset
            if any(word <= address < word + 32 for word in job.data_error_words):
                continue
            if offset < exact:
                want = expected[offset]
            elif offset < len(expected):
                continue
            else:
                want = FILL
            assert got[offset] == want, \
                f"job {job.index}: byte {offset} of {len(expected)} is {got[offset]:#04x}, expected {want:#04x}"

    def check_header(self, job):
        got = self.memory.read(job.status_addr, 32)
        if job.header_error:
            assert got == bytes([FILL]) * 32, f"job {job.index}: failed header written"
            return
        word0 = int.from_bytes(got[0:4], "little")
        fields = {
            "tag": word0 & 0xFFFF,
            "done": word0 >> 16 & 1,
            "desc_err": word0 >> 19 & 1,
            "aborted": word0 >> 20 & 1,
            "bus_err": word0 >> 21 & 1,
            "c": got[4],
            "ring_index": int.from_bytes(got[8:10], "little"),
            "ring": got[10] & 3,
        }
        expected = {
            "tag": job.tag, "done": 1, "desc_err": int(job.desc_err), "aborted": int(job.aborted),
            "bus_err": int(job.bus_err), "c": 0 if job.desc_err else job.c, "ring_index": job.ring_index,
            "ring": job.ring,
        }
        assert fields == expected, f"job {job.index}: header {fields}, expected {expected}"
        others = bytearray(got)
        others[0:5] = bytes(5)
        others[8:11] = bytes(3)
        assert word0 & ~0x39FFFF == 0 and not any(others), f"job {job.index}: reserved header bits set"


async def start(dut, seed, **options):
    bench = Bench(dut, seed, **options)
    await bench.reset()
    return bench


@cocotb.test()
async def test_random_jobs(dut):
    """Jobs of several blocks with odd E_r, random beat counts, 4 KB crossings and head writes."""
    bench = await start(dut, 11)
    for _ in range(24):
        bench.add_job()
    bench.add_job(blocks=3, e_range=(2500, 4100))
    bench.add_hwb(12)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_drops_and_aborts(dut):
    """Dropped records mid-job, descriptor errors, aborts before, during and after a job."""
    bench = await start(dut, 23)
    bench.add_job(blocks=3)
    bench.add_job(desc_err=True)
    bench.add_job(blocks=4, drop_from=2)
    bench.add_job(blocks=3, drop_from=0)
    bench.add_job(desc_err=True)
    bench.add_job(desc_err=True)
    bench.add_job(blocks=4, abort_at=1)
    bench.add_job(blocks=2, abort_at=0)
    bench.add_job(blocks=2, abort_at=2)
    bench.add_job(blocks=3, drop_from=1, abort_at=2)
    bench.add_job(blocks=2, bus_err_blocks=(1,))
    for _ in range(8):
        kind = bench.rng.randrange(4)
        blocks = bench.rng.randint(1, 4)
        if kind == 0:
            bench.add_job(desc_err=True)
        elif kind == 1:
            bench.add_job(blocks=blocks, drop_from=bench.rng.randrange(blocks))
        elif kind == 2:
            bench.add_job(blocks=blocks, abort_at=bench.rng.randrange(blocks + 1))
        else:
            bench.add_job(blocks=blocks)
    bench.add_hwb(6)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_write_errors(dut):
    """Error responses on data, header and head writes."""
    bench = await start(dut, 37)
    jobs = [bench.add_job(blocks=2, e_range=(600, 2000)) for _ in range(10)]
    failed = 0
    for job in jobs[1::3]:
        failed += bench.add_data_error(job)
    assert failed, "no job to fail a data write in"
    bench.add_header_error(jobs[2])
    bench.add_header_error(jobs[7])
    bench.add_hwb(9, error_every=3)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while bursts and headers are in flight, then a record offered in the first cycle after it."""
    bench = await start(dut, 41)
    for _ in range(8):
        bench.add_job(e_range=(500, 3000))
    bench.add_hwb(6)
    for _ in range(bench.rng.randint(1500, 2500)):
        await RisingEdge(dut.clk)
    assert bench.done or bench.issued or bench.bits_cycles, "reset came before any traffic"
    first = len(bench.jobs)

    def restart():
        jobs = [bench.add_job(e_range=(200, 2500)) for _ in range(6)]
        bench.add_hwb(3)
        # the first record is on the port in the first cycle out of reset
        bench._start_job()
        bench._offer_record()
        return jobs

    await bench.reset(cycles=10, on_release=restart)
    await RisingEdge(dut.clk)
    assert int(dut.blk_ready.value), "record not taken in the first cycle after reset"
    await bench.drain(jobs=len(bench.jobs) - first)
    bench.check(bench.jobs[first:])


@cocotb.test()
async def test_word_boundaries(dut):
    """Jobs and stops that end exactly on a 256-bit word, the last one at the end of traffic."""
    bench = await start(dut, 61)
    bench.add_job(sizes=[255, 257])
    bench.add_job(sizes=[100, 156, 300, 1, 211])
    bench.add_job(sizes=[301, 211, 77], drop_from=2)
    bench.add_job(sizes=[256, 40], abort_at=1)
    bench.add_job(sizes=[7, 9])
    bench.add_job(sizes=[64, 64, 64, 64])
    bench.add_job(sizes=[2303, 1, 769])
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_throughput(dut):
    """Full beats without stalls: the unit takes a bit beat in nearly every cycle."""
    bench = await start(dut, 53, stall=0.0, gap=0.0, full_beats=True)
    for _ in range(4):
        bench.add_job(blocks=4, e_range=(6000, 6000))
    await bench.drain()
    bench.check()
    span = bench.bits_cycles[-1] - bench.bits_cycles[0] + 1
    rate = len(bench.bits_cycles) / span
    dut._log.info(f"{len(bench.bits_cycles)} bit beats in {span} cycles, {rate:.3f} per cycle")
    assert rate >= 0.95, f"bit beats taken in {rate:.3f} of cycles"


@cocotb.test()
async def test_flush_held(dut):
    """Jobs behind a write channel that stalls in 90% of cycles, so the burst former fills and a
    job's last word waits in the packer before its flush."""
    bench = await start(dut, 71, stall=0.9, gap=0.0)
    for _ in range(48):
        bench.add_job(blocks=bench.rng.randint(1, 2), e_range=(2000, 6000))
    await bench.drain()
    bench.check()
