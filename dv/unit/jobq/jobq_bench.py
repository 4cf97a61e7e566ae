import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiReadBus

from env.desc import Descriptor
from env.desc_reads import DescReads, JobPeriods
from jobq_model import SchedulerModel, expected_job, format_error, py3gpp_check
from latency_ram import LatencyRamRead

RINGS = 4
MEM_SIZE = 1 << 22
RING_AREA = 0x10000
JOB_FIELDS = ("tag", "ring", "ring_index", "desc_err", "bg2", "crc16", "a", "c", "kp", "zc",
              "ils", "kb", "f", "ncb", "k0", "qm", "e_lo", "r_split", "harq_beats",
              "harq_groups", "harq_fmt", "harq_scale", "soft_addr", "out_addr", "status_addr",
              "harq_addr", "slot", "new_data", "harq_en", "et_en", "adapt_en", "iter_limit",
              "norm")
# reserved bits of the word at 0x0C beside the soft-buffer format and scale
FORMAT_RESERVED = (1 << 26) | (1 << 27) | (1 << 31)


@dataclass
class FormatDescriptor(Descriptor):
    """A descriptor with the soft-buffer format and scale, and junk in the reserved bits beside them."""

    harq_fmt: int = 0
    harq_scale: int = 0
    reserved_junk: bool = False

    def pack(self):
        raw = bytearray(super().pack())
        word = int.from_bytes(raw[12:16], "little")
        word |= (self.harq_fmt & 3) << 24 | (self.harq_scale & 7) << 28
        if self.reserved_junk:
            word |= FORMAT_RESERVED
        raw[12:16] = word.to_bytes(4, "little")
        return bytes(raw)


class Ring:
    def __init__(self, number, base, size):
        self.number = number
        self.base = base
        self.size = size
        self.enable = False
        self.tail = 0
        self.head = 0
        self.halted = False
        self.restart = False
        self.posted = deque()
        self.live = 0
        # enables, and the jobs posted before the last one, some of which may still be emitted
        self.period = 0
        self.retired = []

    def space(self):
        return self.size - 1 - self.live


class JobqBench:
    """Software, register file and back end around bt_jobq with bt_ingest."""

    def __init__(self, dut, seed, latency=300, ar_stall=0.1, r_stall=0.1, ready_rate=0.7,
                 free_delay=(5, 120), age_limit=1 << 31, sizes=(64, 64, 64, 64)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        self.ready_plan = None
        self.entered = {}
        self.free_delay = free_delay
        self.age_limit = age_limit
        self.cycle = 0
        self.in_reset = True
        self.released = 0
        self.rings = [Ring(n, RING_AREA * (n + 1), sizes[n]) for n in range(RINGS)]
        self.sched = SchedulerModel(RINGS)
        self.by_id = {}
        self.frees = deque()
        self.headers = deque()
        self.issued = set()
        self.header_lead = None
        self.timed_aborts = {}
        self.timed_enables = {}
        self.current = None
        self.emitted = []
        self.completed = []
        self.first_task_cycles = {}
        self.rd_errors = []
        self.aborts = deque()
        self.abort_answers = []
        self.pending_answer = None
        self.abort_before_free = None
        self.enabled = False
        self.py3gpp_checked = 0
        self.error_reasons = {}
        self.max_reads = 0
        self._ar_seen = self._beat_seen = self._desc_issued = self._desc_done = 0
        dut.rst_n.setimmediatevalue(0)
        dut.clk.setimmediatevalue(0)
        self.memory = LatencyRamRead(AxiReadBus.from_prefix(dut, "sys"), dut.clk, dut.rst_n,
                                     size=MEM_SIZE, latency=latency, seed=seed)
        self.memory.set_stall(ar_stall, r_stall)
        self.desc_reads = DescReads(dut, [ring.base for ring in self.rings], lambda number: self.rings[number].size)
        self.periods = JobPeriods()
        for name in ("enable", "ring_enable", "ring_base", "ring_size", "ring_tail",
                     "ring_halted", "ring_restart", "job_free_valid", "job_free_id",
                     "hdr_issue_valid", "hdr_issue_job", "abort_req_valid", "abort_req_ring", "abort_req_index", "task_ready"):
            getattr(dut, name).value = 0
        dut.age_limit.value = age_limit
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
        cocotb.start_soon(self._run())

    async def reset(self, cycles=8):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        for ring in self.rings:
            ring.enable = False
            ring.tail = ring.head = ring.live = 0
            ring.halted = ring.restart = False
            ring.posted.clear()
            ring.retired.clear()
            ring.period = 0
        self.sched.clear()
        self.by_id.clear()
        self.frees.clear()
        self.headers.clear()
        self.issued.clear()
        self.timed_aborts.clear()
        self.timed_enables.clear()
        self.periods.reset()
        self.current = None
        self.aborts.clear()
        self.pending_answer = None
        self.memory.ar_log.clear()
        self.memory.beat_log.clear()
        self._ar_seen = self._beat_seen = self._desc_issued = self._desc_done = 0
        self.dut.rst_n.value = 1
        self.released = self.cycle
        self.in_reset = False

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # software side

    def enable_ring(self, number):
        ring = self.rings[number]
        ring.enable = True
        ring.restart = True
        ring.tail = ring.head = ring.live = 0
        ring.halted = False
        ring.period += 1
        ring.retired.extend(ring.posted)
        ring.posted.clear()
        self.enabled = True

    def disable_ring(self, number):
        self.rings[number].enable = False

    def post(self, number, desc, overrun=False):
        """Write a descriptor at the ring's tail and ring the doorbell.

        With `overrun` the tail may pass jobs still in flight, against the ring rules.
        """
        ring = self.rings[number]
        assert overrun or ring.space() > 0, "ring full"
        index = ring.tail
        self.memory.write(ring.base + 64 * index, desc.pack())
        job, tasks, seg = expected_job(desc, number, index)
        ring.posted.append((index, desc, job, tasks, seg))
        ring.live += 1
        ring.tail = (index + 1) % ring.size
        if job["desc_err"]:
            if seg.errors:
                reason = seg.errors[0]
            else:
                reason = "format" if format_error(desc) else "alignment"
            self.error_reasons[reason] = self.error_reasons.get(reason, 0) + 1
        return index

    def outstanding(self):
        return sum(ring.live for ring in self.rings)

    def abort(self, number, index):
        self.aborts.append((number, index))

    # cycle loop

    def _drive_rings(self):
        dut = self.dut
        enable = base = size = tail = halted = restart = 0
        for ring in self.rings:
            shift = ring.number
            enable |= int(ring.enable) << shift
            halted |= int(ring.halted) << shift
            restart |= int(ring.restart) << shift
            base |= ring.base << (40 * shift)
            size |= ring.size << (16 * shift)
            tail |= ring.tail << (16 * shift)
            ring.restart = False
        dut.enable.value = int(self.enabled)
        dut.ring_enable.value = enable
        dut.ring_base.value = base
        dut.ring_size.value = size
        dut.ring_tail.value = tail
        dut.ring_halted.value = halted
        dut.ring_restart.value = restart

    def _read_job(self):
        dut = self.dut
        return {name: int(getattr(dut, f"job_{name}").value) for name in JOB_FIELDS}

    def _check_task(self):
        dut = self.dut
        task = (int(dut.task_r.value), int(dut.task_first.value), int(dut.task_last.value),
                int(dut.task_e.value), int(dut.task_soft_addr.value),
                int(dut.task_harq_addr.value))
        job = self._read_job()
        job_id = int(dut.job_job.value)
        if self.current is None:
            number = job["ring"]
            ring = self.rings[number]
            entry = self._earlier_job(ring, job)
            if entry is None:
                assert ring.posted, f"task of ring {number}, which has no job posted"
                entry = ring.posted.popleft()
            index, desc, want, tasks, seg = entry
            assert job["ring_index"] == index, \
                f"ring {number} emitted index {job['ring_index']}, expected {index}"
            assert self.by_id.get(job_id) == (number, index), \
                f"job identifier {job_id} was not fetched for ring {number} index {index}"
            for name, value in want.items():
                assert job[name] == value, \
                    f"ring {number} index {index} field {name}: {job[name]} expected {value} " \
                    f"(A={desc.tbs} bg2={desc.bg2} G={desc.g} Qm={desc.qm} NL={desc.layers} " \
                    f"rv={desc.rv} lbrm={desc.tbs_lbrm} errors={seg.errors})"
            problems = py3gpp_check(desc, job, tasks)
            assert not problems, f"ring {number} index {index} disagrees with py3gpp: {problems}"
            if not job["desc_err"]:
                self.py3gpp_checked += 1
            self.current = (number, index, job_id, deque(tasks), job)
        number, index, current_id, tasks, first_job = self.current
        assert job_id == current_id and job == first_job, "job fields changed inside a job"
        expected = tasks.popleft()
        assert task == expected, f"ring {number} index {index} task {task} expected {expected}"
        if not tasks:
            assert task[2] == 1
            self.emitted.append((self.cycle, number, index, current_id))
            self.completed.append((self.cycle, number, index, current_id, first_job))
            due = self.cycle + self.rng.randint(*self.free_delay)
            if self.frees:
                due = max(due, self.frees[-1][0] + 1)
            if self.header_lead is not None:
                # the header goes out a few cycles before the identifier returns, or with it
                issue = max(due - self.rng.randint(*self.header_lead), self.cycle + 1)
                if self.headers:
                    issue = max(issue, self.headers[-1][0] + 1)
                due = max(due, issue)
                self.headers.append((issue, current_id))
            self.frees.append((due, current_id, number))
            self.current = None

    def _earlier_job(self, ring, job):
        """The posted entry of a job fetched before the ring's last enable, which the read reports show."""
        if ring.posted and ring.posted[0][0] == job["ring_index"] and ring.posted[0][1].tag == job["tag"]:
            return None
        for entry in ring.retired:
            if entry[0] == job["ring_index"] and entry[1].tag == job["tag"] \
                    and self.desc_reads.earlier_job(ring.number, entry[0], ring.period):
                ring.retired.remove(entry)
                return entry
        return None

    def _decide(self, now):
        """First task of a job seen in cycle `now`: check the scheduler's choice."""
        dut = self.dut
        ring = int(dut.job_ring.value)
        job_id = int(dut.job_job.value)
        choice = self.sched.choose(now - 5, self.age_limit)
        assert choice == ring, \
            f"cycle {now}: scheduler took ring {ring}, model expected {choice} " \
            f"(queues {[[entry[0] for entry in queue] for queue in self.sched.queues]})"
        _, head = self.sched.pop(ring)
        assert head == job_id, f"ring {ring} head is job {head}, emitted job {job_id}"
        self.first_task_cycles[job_id] = now

    async def _run(self):
        dut = self.dut
        showing = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                showing = None
                dut.job_free_valid.value = 0
                dut.hdr_issue_valid.value = 0
                dut.abort_req_valid.value = 0
                dut.task_ready.value = 0
                self._drive_rings()
                continue

            # abort answers: a request driven after edge q is answered in the cycle after
            # it reaches the design, so it is checked two edges later, before this edge's
            # fetch reports are taken in
            answer = int(dut.abort_rsp_valid.value)
            if self.pending_answer is not None and self.pending_answer[2] + 2 == self.cycle:
                number, index, asked = self.pending_answer
                assert answer, "abort not answered in the cycle after the request"
                found = int(dut.abort_rsp_found.value)
                # jobs of that ring and index fetched since the ring's last enable whose
                # header is not issued, the lowest named
                live = sorted(job_id for job_id, key in self.by_id.items()
                              if key == (number, index) and job_id not in self.issued
                              and self.periods.current(job_id, number))
                named = int(dut.abort_job.value)
                self.abort_answers.append((asked, number, index, found, named if found else None))
                if live:
                    assert found and int(dut.abort_valid.value), \
                        f"abort of ring {number} index {index} not found"
                    assert named == live[0], \
                        f"abort names job {named}, expected {live[0]} of {live}"
                else:
                    assert not found and not int(dut.abort_valid.value), \
                        f"abort of ring {number} index {index} found a job not in flight"
                self.pending_answer = None
            else:
                assert not answer, "abort answer without a request"
            dut.abort_req_valid.value = 0
            if self.abort_before_free is not None and self.pending_answer is None and self.frees:
                # aim the answer at the cycle of the return, or the cycle before it
                due, job_id, _ = self.frees[0]
                if due == self.cycle + 1 + self.abort_before_free[0]:
                    self.aborts.appendleft(self.by_id[job_id])
                    self.abort_before_free.rotate()
            if self.cycle in self.timed_aborts and self.pending_answer is None:
                self.aborts.appendleft(self.timed_aborts.pop(self.cycle))
            if self.aborts and self.pending_answer is None:
                number, index = self.aborts.popleft()
                dut.abort_req_valid.value = 1
                dut.abort_req_ring.value = number
                dut.abort_req_index.value = index
                self.pending_answer = (number, index, self.cycle)

            if int(dut.desc_rd_err_valid.value):
                number = int(dut.desc_rd_err_ring.value)
                self.rd_errors.append((self.cycle, number))
                self.rings[number].halted = True
            if int(dut.fetch_valid.value):
                job_id = int(dut.fetch_job.value)
                self.by_id[job_id] = (int(dut.fetch_ring.value), int(dut.fetch_index.value))
            self.periods.step(int(dut.read_start.value), int(dut.read_drop.value),
                              int(dut.fetch_valid.value), int(dut.fetch_ring.value),
                              int(dut.fetch_job.value), int(dut.ring_restart.value))
            if int(dut.enq_valid.value):
                job_id = int(dut.enq_job.value)
                self.sched.enqueue(self.by_id[job_id][0], job_id, self.cycle)
                self.entered[self.by_id[job_id]] = self.cycle

            # tasks
            valid = int(dut.task_valid.value)
            if valid and showing is None:
                assert int(dut.task_first.value), "job starts without its first task"
                showing = int(dut.job_job.value)
                self._decide(self.cycle)
            if valid and int(dut.task_ready.value):
                last = int(dut.task_last.value)
                self._check_task()
                if last:
                    showing = None
            if self.ready_plan is not None:
                dut.task_ready.value = int(self.ready_plan(self.cycle + 1))
            else:
                dut.task_ready.value = int(self.rng.random() < self.ready_rate)

            # headers issued and identifiers returned by the back end
            dut.hdr_issue_valid.value = 0
            if self.headers and self.headers[0][0] <= self.cycle:
                _, job_id = self.headers.popleft()
                dut.hdr_issue_valid.value = 1
                dut.hdr_issue_job.value = job_id
                self.issued.add(job_id)
            dut.job_free_valid.value = 0
            if self.frees and self.frees[0][0] <= self.cycle:
                _, job_id, number = self.frees.popleft()
                dut.job_free_valid.value = 1
                dut.job_free_id.value = job_id
                del self.by_id[job_id]
                self.issued.discard(job_id)
                ring = self.rings[number]
                ring.head = (ring.head + 1) % ring.size
                ring.live -= 1

            reads = self.reads_in_flight()
            self.max_reads = max(self.max_reads, reads)
            if self.cycle in self.timed_enables:
                self.enable_ring(self.timed_enables.pop(self.cycle))
            self._drive_rings()

    def reads_in_flight(self):
        log = self.memory.ar_log
        while self._ar_seen < len(log):
            self._desc_issued += int(log[self._ar_seen][1] == 0)
            self._ar_seen += 1
        log = self.memory.beat_log
        while self._beat_seen < len(log):
            entry = log[self._beat_seen]
            self._desc_done += int(entry[1] == 0 and entry[3])
            self._beat_seen += 1
        return self._desc_issued - self._desc_done

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, f"watchdog: {what} after {limit} cycles"

    async def drain(self, limit=400_000):
        def done():
            return all(not ring.posted or ring.halted for ring in self.rings) \
                and self.current is None and not self.frees and not self.headers \
                and int(self.dut.idle.value)
        await self.wait_for(done, limit, "jobs not emitted")
        await self.cycles(10)
        problems = self.desc_reads.check()
        assert not problems, "\n".join(problems[:10])


def random_descriptor(rng, tag, formats=None):
    """A descriptor that is valid most of the time and out of range now and then.

    With `formats`, a generator of its own, the descriptor also takes a soft-buffer format and
    scale, reserved ones now and then, and junk in the reserved bits beside them.
    """
    desc = FormatDescriptor(tag=tag & 0xFFFF, harq_slot=rng.randrange(256),
                            bg2=int(rng.random() < 0.4))
    if formats is not None:
        desc.harq_fmt = formats.choice([0, 1, 1, 2, 2, 3])
        desc.harq_scale = formats.choice([0, 1, 2, 3, 4, 0, 1, 2, 3, 4, 5, 6, 7])
        desc.reserved_junk = formats.random() < 0.5
    desc.new_data = rng.randrange(2)
    desc.harq_en = rng.randrange(2)
    desc.et_en = rng.randrange(2)
    desc.adapt_en = rng.randrange(2)
    desc.qm = rng.choice([1, 2, 2, 4, 6, 8])
    desc.layers = rng.randint(1, 4)
    desc.rv = rng.randrange(4)
    desc.iter_limit = rng.randint(1, 31)
    desc.norm = [rng.randint(1, 16) for _ in range(16)]
    kcb = 3840 if desc.bg2 else 8448
    shape = rng.random()
    if shape < 0.45:
        desc.tbs = 8 * rng.randint(3, 478)
    elif shape < 0.9:
        blocks = rng.choice([2, 3, rng.randint(2, 20), rng.randint(2, 152)])
        per_block = rng.randint((kcb - 24) // 2, kcb - 24)
        per_block -= per_block % 8
        desc.tbs = max(3832, blocks * per_block - 24)
        if rng.random() < 0.7:
            desc.tbs -= desc.tbs % 8
    else:
        desc.tbs = rng.randrange(1 << 24)
    b = desc.tbs + (24 if desc.tbs > 3824 else 16)
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    kp = b // max(c, 1) + (24 if c > 1 else 0)
    step = desc.layers * desc.qm
    rate = rng.choice([0.1, 0.3, 0.5, 0.7, 0.9, rng.uniform(0.05, 0.95)])
    e = max(step, int(kp / rate))
    desc.g = step * max(1, (c * e) // step)
    if rng.random() < 0.05:
        desc.g += rng.randint(1, 3)
    if rng.random() < 0.04:
        desc.g = rng.randrange(1 << 32)
    if rng.random() < 0.4:
        desc.tbs_lbrm = 0
    elif rng.random() < 0.8:
        n = 66 * 384 if not desc.bg2 else 50 * 384
        target = rng.randint(kp // 2, n)
        desc.tbs_lbrm = -(-target * 2 * max(c, 1) // 3)
    else:
        desc.tbs_lbrm = rng.randrange(1 << 32)
    desc.soft_addr = rng.randrange(1 << 40)
    desc.out_addr = rng.randrange(1 << 35) * 32
    desc.status_addr = rng.randrange(1 << 35) * 32
    desc.harq_addr = rng.randrange(1 << 34) * 64
    if rng.random() < 0.2:
        desc.soft_addr |= rng.randrange(1 << 24) << 40
        desc.out_addr |= rng.randrange(1 << 24) << 40
    return desc
