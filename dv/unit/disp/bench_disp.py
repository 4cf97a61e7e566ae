import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_CORES = 4
ROB_SLOTS = 16
JOB_SLOTS = 16


class Block:
    def __init__(self, job, r):
        self.job = job
        self.r = r
        self.rob = None
        self.core = None
        self.buffer = None
        self.short = False
        self.status = False
        self.pass_ = 0
        self.aborted = 0
        self.iterations = 0


class Job:
    def __init__(self, index, job_id, c, desc_err, harq_en):
        self.index = index
        self.job_id = job_id
        self.c = c
        self.desc_err = desc_err
        self.harq_en = harq_en
        self.blocks = [Block(self, r) for r in range(c)]
        self.freed = False
        self.aborted = False


class Env:
    def __init__(self, dut, seed, jobs=60, ready=0.8, abort_rate=0.02, free_rate=0.7):
        self.dut = dut
        self.free_rate = free_rate
        self.rng = random.Random(seed)
        self.ready = ready
        self.abort_rate = abort_rate
        self.cycle = 0
        self.jobs = []
        for index in range(jobs):
            desc_err = self.rng.random() < 0.08
            c = 1 if desc_err else self.rng.choice([1, 1, 2, 3, 5])
            self.jobs.append(Job(index, index % JOB_SLOTS, c, desc_err, self.rng.random() < 0.5))
        self.tasks = [b for j in self.jobs for b in j.blocks]
        self.next_task = 0
        self.alloc = 0
        self.in_order = []
        self.owner = [[None, None] for _ in range(NUM_CORES)]
        self.core_work = [[] for _ in range(NUM_CORES)]
        self.releases = []
        self.free_ids = []
        self.errors = []
        self.dispatched = 0
        self.aborted_ids = set()

    def job_ready(self, job):
        previous = [j for j in self.jobs[: job.index] if j.job_id == job.job_id]
        return all(j.freed for j in previous)

    def drive(self):
        dut = self.dut
        rng = self.rng
        self.task = None
        dut.task_valid.value = 0
        if self.next_task < len(self.tasks):
            block = self.tasks[self.next_task]
            if block.r > 0 or self.job_ready(block.job):
                self.task = block
                dut.task_valid.value = 1
                dut.task_job.value = block.job.job_id
                dut.task_r.value = block.r
                dut.task_c.value = block.job.c
                dut.task_first.value = int(block.r == 0)
                dut.task_last.value = int(block.r == block.job.c - 1)
                dut.task_desc_err.value = int(block.job.desc_err)
                dut.task_harq_en.value = int(block.job.harq_en)

        self.readies = {name: int(rng.random() < self.ready) for name in ("ingest", "rrec", "harq", "out")}
        self.core_ready = [int(rng.random() < self.ready) for _ in range(NUM_CORES)]
        for name, value in self.readies.items():
            getattr(dut, name + "_blk_ready").value = value
        dut.core_blk_ready.value = sum(v << c for c, v in enumerate(self.core_ready))
        self.status_ready = int(rng.random() < 0.9)
        self.wb_ready = int(rng.random() < 0.8)
        dut.status_ready.value = self.status_ready
        dut.wb_ready.value = self.wb_ready

        # abort a job that is queued or in flight
        dut.abort_valid.value = 0
        self.abort = None
        live = [j for j in self.jobs if not j.freed and not j.aborted and self.job_ready(j)
                and j.index <= (self.task.job.index if self.task else len(self.jobs))]
        if live and rng.random() < self.abort_rate:
            job = rng.choice(live)
            self.abort = job
            dut.abort_valid.value = 1
            dut.abort_job.value = job.job_id

        # core completions, in any order within a core
        valid = rob = buffer = job = pass_ = aborted = iterations = 0
        self.done_drive = [None] * NUM_CORES
        for core in range(NUM_CORES):
            ready = [b for b in self.core_work[core] if b.ready_at <= self.cycle]
            if not ready:
                continue
            block = self.core_work[core][0] if self.core_work[core][0].ready_at <= self.cycle else ready[0]
            self.done_drive[core] = block
            valid |= 1 << core
            rob |= block.rob << (4 * core)
            buffer |= block.buffer << core
            job |= block.job.job_id << (4 * core)
            pass_ |= block.pass_ << core
            aborted |= block.aborted << core
            iterations |= block.iterations << (5 * core)
        dut.done_valid.value = valid
        dut.done_rob.value = rob
        dut.done_buffer.value = buffer
        dut.done_job.value = job
        dut.done_pass.value = pass_
        dut.done_aborted.value = aborted
        dut.done_iterations.value = iterations

        # slot return in order, buffer release, identifier return
        dut.rob_free_valid.value = 0
        self.freeing = None
        if self.in_order and self.in_order[0].status and rng.random() < self.free_rate:
            self.freeing = self.in_order[0]
            dut.rob_free_valid.value = 1
        dut.release_valid.value = 0
        self.release = None
        if self.releases and self.releases[0][0] <= self.cycle:
            self.release = self.releases.pop(0)
            dut.release_valid.value = 1
            dut.release_core.value = self.release[1]
            dut.release_buffer.value = self.release[2]
        dut.job_free_valid.value = 0
        self.freeing_id = None
        if self.free_ids:
            self.freeing_id = self.free_ids.pop(0)
            dut.job_free_valid.value = 1
            dut.job_free_id.value = self.freeing_id.job_id

    def sample(self):
        dut = self.dut
        now = self.cycle
        used = len(self.in_order)
        if self.abort is not None:
            self.abort.aborted = True
        if self.release is not None:
            _, core, buffer = self.release
            if self.owner[core][buffer] is None:
                self.errors.append(f"cycle {now}: release of a free buffer")

        # dispatch
        valids = (int(dut.ingest_blk_valid.value), int(dut.rrec_blk_valid.value), int(dut.harq_blk_valid.value),
                  int(dut.core_blk_valid.value), int(dut.out_blk_valid.value))
        accepted = self.task is not None and int(dut.task_ready.value)
        block = self.task
        if block is not None:
            short = block.job.desc_err or block.job.aborted
            if short:
                can = used < ROB_SLOTS and self.readies["out"]
            else:
                free = [c for c in range(NUM_CORES) if self.core_ready[c] and None in self.owner[c]]
                can = used < ROB_SLOTS and all(self.readies.values()) and bool(free)
            if bool(accepted) != bool(can):
                self.errors.append(f"cycle {now}: task {block.job.index}/{block.r} accepted {accepted}, expected {can}")
        if not accepted:
            if any(valids):
                self.errors.append(f"cycle {now}: block valid without a task")
        else:
            block.rob = self.alloc
            block.short = short
            if int(dut.blk_rob.value) != self.alloc or int(dut.blk_job.value) != block.job.job_id \
                    or int(dut.blk_r.value) != block.r:
                self.errors.append(f"cycle {now}: blk identity wrong")
            if short:
                if valids != (0, 0, 0, 0, 1) or not int(dut.out_blk_skip.value):
                    self.errors.append(f"cycle {now}: short block valids {valids}")
                block.status = True
            else:
                core = int(dut.blk_core.value)
                buffer = int(dut.blk_buffer.value)
                if valids != (1, 1, 1, 1 << core, 1) or int(dut.out_blk_skip.value):
                    self.errors.append(f"cycle {now}: block valids {valids} for core {core}")
                if not self.core_ready[core] or self.owner[core][buffer] is not None:
                    self.errors.append(f"cycle {now}: core {core} buffer {buffer} not free or not ready")
                idle = [c for c in range(NUM_CORES) if self.core_ready[c] and self.owner[c] == [None, None]]
                if idle and core not in idle:
                    self.errors.append(f"cycle {now}: core {core} chosen while core {idle} is idle")
                self.owner[core][buffer] = block
                block.core = core
                block.buffer = buffer
                block.ready_at = now + self.rng.randrange(2, 30)
                block.pass_ = int(self.rng.random() < 0.6)
                block.aborted = int(block.job.aborted and self.rng.random() < 0.5)
                block.iterations = self.rng.randrange(32)
                self.core_work[core].append(block)
            self.alloc = (self.alloc + 1) % ROB_SLOTS
            self.in_order.append(block)
            self.next_task += 1
            self.dispatched += 1

        # completion
        ready = int(dut.done_ready.value)
        accepted_done = [c for c in range(NUM_CORES) if ready >> c & 1]
        if len(accepted_done) > 1:
            self.errors.append(f"cycle {now}: several dones accepted")
        status_valid = int(dut.status_valid.value)
        wb_valid = int(dut.wb_valid.value)
        if not accepted_done:
            if status_valid or wb_valid:
                self.errors.append(f"cycle {now}: status or write-back without a done")
        for core in accepted_done:
            block = self.done_drive[core]
            if block is None:
                self.errors.append(f"cycle {now}: done accepted from idle core {core}")
                continue
            harq = block.job.harq_en
            if not self.status_ready or (harq and not self.wb_ready):
                self.errors.append(f"cycle {now}: done accepted while a receiver was not ready")
            if not status_valid or int(dut.status_rob.value) != block.rob \
                    or int(dut.status_pass.value) != block.pass_ or int(dut.status_aborted.value) != block.aborted \
                    or int(dut.status_iterations.value) != block.iterations:
                self.errors.append(f"cycle {now}: status for slot {block.rob} wrong")
            if wb_valid != int(harq):
                self.errors.append(f"cycle {now}: write-back valid {wb_valid} for harq_en {harq}")
            if harq:
                aborted = int(block.aborted or block.job.aborted)
                cancel = int(block.job.c == 1 and block.pass_ and not aborted)
                fields = (int(dut.wb_rob.value), int(dut.wb_core.value), int(dut.wb_buffer.value),
                          int(dut.wb_cancel.value), int(dut.wb_aborted.value))
                if fields != (block.rob, block.core, block.buffer, cancel, aborted):
                    self.errors.append(f"cycle {now}: write-back {fields}, expected "
                                       f"{(block.rob, block.core, block.buffer, cancel, aborted)}")
                self.releases.append((now + self.rng.randrange(1, 40), block.core, block.buffer))
                self.releases.sort()
            else:
                self.owner[block.core][block.buffer] = None
            self.core_work[core].remove(block)
            block.status = True
        if self.release is not None:
            _, core, buffer = self.release
            self.owner[core][buffer] = None

        self.max_used = max(getattr(self, "max_used", 0), len(self.in_order))
        if self.freeing is not None:
            block = self.in_order.pop(0)
            if block.r == block.job.c - 1:
                self.free_ids.append(block.job)
        if self.freeing_id is not None:
            self.freeing_id.freed = True

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1


async def run(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    env = Env(dut, seed, **kwargs)
    for name in ("task_valid", "abort_valid", "job_free_valid", "rob_free_valid", "release_valid", "done_valid"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    while not all(j.freed for j in env.jobs):
        await env.step()
        if env.cycle > 40_000:
            raise AssertionError(f"watchdog: {env.dispatched} of {len(env.tasks)} blocks dispatched")
    for line in env.errors[:30]:
        dut._log.error(line)
    assert not env.errors, f"{len(env.errors)} mismatches"
    return env


@cocotb.test()
async def test_dispatch_random(dut):
    await run(dut, 3)


@cocotb.test()
async def test_dispatch_full_readiness(dut):
    await run(dut, 5, ready=1.0, abort_rate=0.0)


@cocotb.test()
async def test_dispatch_aborts(dut):
    await run(dut, 7, jobs=80, ready=0.7, abort_rate=0.08)


@cocotb.test()
async def test_dispatch_slots_full(dut):
    env = await run(dut, 9, jobs=50, ready=0.9, abort_rate=0.03, free_rate=0.03)
    assert env.max_used == ROB_SLOTS, f"at most {env.max_used} slots in use"
