import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_CORES = 4
ROB_SLOTS = 16
JOB_SLOTS = 64
JOB_W = (JOB_SLOTS - 1).bit_length()
LANES = 384
PACK_SLOTS = 8
WORK_MAX = 2**14 - 1
HARQ_UNIT = 64
ITER_CYCLES = {0: 348, 1: 232}

# cycles a close reason or a dispatch may stay unserved before the bench calls it a hang
CLOSE_PATIENCE = 20
DISPATCH_PATIENCE = 3

SMALL_ZC = [16, 20, 24, 28, 36, 40, 48]
MEDIUM_ZC = [52, 64, 72, 80, 96]
LARGE_ZC = [104, 120, 144, 176, 192]
FULL_ZC = [208, 240, 256, 320, 384]


def zc_log(zc):
    """log2 of the slots a pack opened by this lifting size may have."""
    if zc <= 48:
        return 3
    if zc <= 96:
        return 2
    if zc <= 192:
        return 1
    return 0


def pack_log(zc, enable, max_log):
    return min(zc_log(zc), max_log) if enable else 0


def harq_bytes(ncb):
    return (ncb + HARQ_UNIT - 1) // HARQ_UNIT * HARQ_UNIT


def overlap(a, b):
    return a[0] < b[1] and b[0] < a[1]


class Block:
    def __init__(self, job, r):
        self.job = job
        self.r = r
        start = job.harq_base + r * harq_bytes(job.ncb)
        self.region = (start, start + harq_bytes(job.ncb))
        self.rob = None
        self.lane = None
        self.pack = None
        self.core = None
        self.buffer = None
        self.short = False
        self.status = False
        self.pass_ = 0
        self.aborted = 0
        self.iterations = 0
        self.load_at = None
        self.done_at = None

    @property
    def reads(self):
        return self.job.harq_en and not self.job.new_data


class Job:
    def __init__(self, index, job_id, c, desc_err, harq_en, new_data, bg2, zc, ncb, harq_base, iter_limit):
        self.index = index
        self.iter_limit = iter_limit
        self.job_id = job_id
        self.c = c
        self.desc_err = desc_err
        self.harq_en = harq_en
        self.new_data = new_data
        self.bg2 = bg2
        self.zc = zc
        self.ncb = ncb
        self.harq_base = harq_base
        self.blocks = [Block(self, r) for r in range(c)]
        self.freed = False
        self.aborted = False


class Pack:
    def __init__(self, rob, core, buffer, bg2, log, skip, cycle):
        self.rob = rob
        self.core = core
        self.buffer = buffer
        self.bg2 = bg2
        self.log = log
        self.skip = skip
        self.blocks = []
        self.closed = False
        self.fired = False
        self.started = None
        self.idle_from = None
        self.counted_at = None
        self.released = 0
        self.last_dispatch = cycle
        self.reasons = set()
        self.strict_since = None

    @property
    def slots(self):
        return 1 << self.log

    @property
    def width(self):
        return LANES >> self.log

    @property
    def work(self):
        """What the pack counts for while it waits: its largest limit times the iteration time."""
        return max(b.job.iter_limit for b in self.blocks) * ITER_CYCLES[self.bg2]

    def counted(self, cycle):
        """Whether the core's work figure holds the pack in that cycle, as the unit sees it."""
        return self.counted_at is not None and self.counted_at <= cycle


class Env:
    def __init__(self, dut, seed, jobs=60, ready=0.8, abort_rate=0.02, free_rate=0.7, pack=False,
                 ctrl_rate=0.0, close_ready=0.9, harq_slots=64, multi=True, decode=(30, 200),
                 zc_mix=(4, 2, 1, 1), bg2_rate=0.8, run=1, gap=0, harq_rate=0.5, new_rate=0.4, load=(2, 20),
                 early=0.5, lag=(0, 5)):
        self.dut = dut
        self.free_rate = free_rate
        self.rng = random.Random(seed)
        self.ready = ready
        self.abort_rate = abort_rate
        self.ctrl_rate = ctrl_rate
        self.close_ready = close_ready
        self.decode = decode
        self.load = load
        self.early = early
        self.lag = lag
        self.gap = gap
        self.task_at = 0
        self.pack_enable = int(pack)
        self.pack_max_log = 3
        self.cycle = 0
        self.jobs = []
        rng = self.rng
        group = SMALL_ZC
        for index in range(jobs):
            if index % run == 0:
                group = rng.choices([SMALL_ZC, MEDIUM_ZC, LARGE_ZC, FULL_ZC], weights=zc_mix)[0]
            desc_err = rng.random() < 0.08
            if desc_err:
                c = 1
            elif multi:
                c = rng.choice([1, 1, 2, 3, 5])
            else:
                c = 1 if rng.random() < 0.95 else rng.choice([2, 3])
            if c > 1:
                zc = rng.choice(FULL_ZC)
            else:
                zc = rng.choice(group)
            ncb = rng.randrange(zc * 10, zc * 66 + 1)
            harq_base = rng.choice([0x100000, 2**40 - 0x20000 * harq_slots]) + rng.randrange(harq_slots) * 0x20000
            self.jobs.append(Job(index, index % JOB_SLOTS, c, desc_err, rng.random() < harq_rate,
                                 rng.random() < new_rate, int(rng.random() < bg2_rate), zc, ncb, harq_base,
                                 rng.randrange(1, 32)))
        self.tasks = [b for j in self.jobs for b in j.blocks]
        self.next_task = 0
        self.alloc = 0
        self.used = 0
        self.max_used = 0
        self.out_order = []
        self.owner = [[None, None] for _ in range(NUM_CORES)]
        self.freed_at = [[-10, -10] for _ in range(NUM_CORES)]
        self.open = None
        self.unfired = []
        self.running = [None] * NUM_CORES
        self.accepted = [None] * NUM_CORES
        self.run_end = [0] * NUM_CORES
        self.work_from = [0] * NUM_CORES
        self.idle_until = [0] * NUM_CORES
        self.busy = [0] * NUM_CORES
        self.work = [0] * NUM_CORES
        self.last_work = [0] * NUM_CORES
        self.finished = [[] for _ in range(NUM_CORES)]
        self.presenting = [None] * NUM_CORES
        self.releases = []
        self.free_ids = []
        self.errors = []
        self.dispatched = 0
        self.stall = 0
        self.packs = []
        self.close_reasons = {}
        self.sizes = {}
        self.full_sizes = {}
        self.least_checks = 0
        self.waiting_choices = 0
        self.own_waiting = set()
        self.ctrl_mid_pack = 0
        self.idle_closes = 0

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def job_ready(self, job):
        previous = [j for j in self.jobs[: job.index] if j.job_id == job.job_id]
        return all(j.freed for j in previous)

    # buffer state as the model sees it, and as the dispatch unit is sure to see it
    def buffer_free(self, core, buffer, strict):
        if self.owner[core][buffer] is not None:
            return False
        return self.freed_at[core][buffer] <= self.cycle - (2 if strict else 1)

    def waiting(self, core, strict):
        """A closed pack on the core that its work figure does not hold yet; strict also counts one
        that the figure took only in this cycle."""
        for pack in self.packs_on(core):
            if pack is self.open:
                continue
            if not pack.counted(self.cycle - (1 if strict else 0)):
                return True
        return False

    def load_of(self, core):
        """The work of a core as the placement sees it: the figure of the previous cycle and every
        closed pack that the figure does not hold."""
        waiting = sum(p.work for p in self.packs_on(core) if p is not self.open and not p.counted(self.cycle))
        return self.last_work[core] + waiting

    def packs_on(self, core):
        return [p for p in self.owner[core] if p is not None]

    def drive(self):
        dut = self.dut
        rng = self.rng
        now = self.cycle

        self.task = None
        dut.task_valid.value = 0
        if self.next_task < len(self.tasks) and now >= self.task_at:
            block = self.tasks[self.next_task]
            if block.r > 0 or self.job_ready(block.job):
                job = block.job
                self.task = block
                dut.task_valid.value = 1
                dut.task_job.value = job.job_id
                dut.task_r.value = block.r
                dut.task_c.value = job.c
                dut.task_first.value = int(block.r == 0)
                dut.task_last.value = int(block.r == job.c - 1)
                dut.task_desc_err.value = int(job.desc_err)
                dut.task_harq_en.value = int(job.harq_en)
                dut.task_new_data.value = int(job.new_data)
                dut.task_bg2.value = job.bg2
                dut.task_zc.value = job.zc
                dut.task_ncb.value = job.ncb
                dut.task_harq_addr.value = block.region[0]
                dut.task_iter_limit.value = job.iter_limit

        # packing control
        if self.ctrl_rate and rng.random() < self.ctrl_rate:
            self.pack_enable = int(rng.random() < 0.8)
            self.pack_max_log = rng.randrange(4)
            if self.open is not None:
                self.ctrl_mid_pack += 1
        dut.pack_enable.value = self.pack_enable
        dut.pack_max_log.value = self.pack_max_log

        self.readies = {name: int(rng.random() < self.ready) for name in ("ingest", "rrec", "harq", "out")}
        self.core_ready = [int(rng.random() < self.ready) for _ in range(NUM_CORES)]
        for name, value in self.readies.items():
            getattr(dut, name + "_blk_ready").value = value
        dut.core_blk_ready.value = sum(v << c for c, v in enumerate(self.core_ready))
        self.status_ready = int(rng.random() < 0.9)
        self.wb_ready = int(rng.random() < 0.8)
        dut.status_ready.value = self.status_ready
        dut.wb_ready.value = self.wb_ready
        self.core_close_ready = [int(rng.random() < self.close_ready) for _ in range(NUM_CORES)]
        self.out_close_ready = int(rng.random() < self.close_ready)
        dut.core_close_ready.value = sum(v << c for c, v in enumerate(self.core_close_ready))
        dut.out_close_ready.value = self.out_close_ready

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

        # Cores: a decode ends, and a closed and loaded pack is taken, while another decodes or
        # once the core is idle. It decodes after at least one idle cycle, and its work is
        # reported a few cycles after the busy level rises, as in the core.
        self.last_work = list(self.work)
        start = 0
        start_buffer = 0
        for core in range(NUM_CORES):
            pack = self.running[core]
            if pack is not None and self.run_end[core] <= now:
                self.running[core] = None
                self.idle_until[core] = now + rng.randrange(1, 4)
                for block in pack.blocks:
                    block.done_at = now + rng.randrange(0, 8)
                    self.finished[core].append(block)
                rng.shuffle(self.finished[core])
            if self.accepted[core] is None and (self.running[core] is None or rng.random() < self.early):
                ready = [p for p in self.packs_on(core) if p.fired and p.started is None
                         and all(b.load_at <= now for b in p.blocks)]
                if ready:
                    pack = min(ready, key=lambda p: p.blocks[0].seq)
                    pack.started = now
                    self.accepted[core] = pack
                    start |= 1 << core
                    start_buffer |= pack.buffer << core
            pack = self.accepted[core]
            if (self.running[core] is None and pack is not None and pack.started < now
                    and self.idle_until[core] <= now):
                self.accepted[core] = None
                self.running[core] = pack
                pack.run_start = now
                self.run_end[core] = now + 1 + rng.randrange(*self.decode)
                self.work_from[core] = now + 1 + rng.randrange(*self.lag)
        self.busy = [int(self.running[c] is not None and self.running[c].run_start < now) for c in range(NUM_CORES)]
        self.work = [min(WORK_MAX, self.run_end[c] - now) if self.busy[c] and now >= self.work_from[c] else 0
                     for c in range(NUM_CORES)]

        # the unit's view of each pack: the core seen idle since its start, then work reported
        for core in range(NUM_CORES):
            for pack in self.packs_on(core):
                if pack.started is None or pack.counted_at is not None:
                    continue
                idle_seen = pack.idle_from is not None and pack.idle_from <= now
                if idle_seen and self.busy[core] and self.work[core]:
                    pack.counted_at = now + 1
                if pack.idle_from is None and not self.busy[core]:
                    pack.idle_from = now + 1
        dut.core_busy.value = sum(v << c for c, v in enumerate(self.busy))
        dut.core_work_left.value = sum(w << (14 * c) for c, w in enumerate(self.work))
        dut.core_pack_start.value = start
        dut.core_pack_start_buffer.value = start_buffer

        # block completions, one held per core until taken
        valid = rob = buffer = lane = job = pass_ = aborted = iterations = 0
        for core in range(NUM_CORES):
            block = self.presenting[core]
            if block is None:
                ready = [b for b in self.finished[core] if b.done_at <= now]
                if not ready:
                    continue
                block = ready[0]
                block.aborted = int(block.job.aborted and rng.random() < 0.5)
                self.presenting[core] = block
            valid |= 1 << core
            rob |= block.rob << (4 * core)
            buffer |= block.buffer << core
            lane |= block.lane << (3 * core)
            job |= block.job.job_id << (JOB_W * core)
            pass_ |= block.pass_ << core
            aborted |= block.aborted << core
            iterations |= block.iterations << (5 * core)
        dut.done_valid.value = valid
        dut.done_rob.value = rob
        dut.done_buffer.value = buffer
        dut.done_lane_slot.value = lane
        dut.done_job.value = job
        dut.done_pass.value = pass_
        dut.done_aborted.value = aborted
        dut.done_iterations.value = iterations

        # output unit drains blocks in order, and returns a slot after a pack's last block
        dut.rob_free_valid.value = 0
        self.freeing = None
        if self.out_order and rng.random() < self.free_rate:
            block = self.out_order[0]
            pack = block.pack
            if block.status and pack.fired:
                self.freeing = block
                if block.lane == len(pack.blocks) - 1:
                    dut.rob_free_valid.value = 1
        dut.release_valid.value = 0
        self.release = None
        if self.releases and self.releases[0][0] <= now:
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

    # close reasons of the open pack in this cycle, loosely and as the unit is sure to see them
    def reasons(self, pack):
        loose = set()
        strict = set()
        block = self.task
        if block is not None:
            job = block.job
            if job.desc_err or job.aborted:
                loose.add("short")
            elif job.bg2 != pack.bg2 or job.zc > pack.width:
                loose.add("no_join")
            elif block.reads and any(b.job.harq_en and overlap(block.region, b.region) for b in pack.blocks):
                loose.add("region")
            strict |= loose
        if not self.busy[pack.core]:
            if not self.waiting(pack.core, False):
                loose.add("own_core")
            if not self.waiting(pack.core, True):
                strict.add("own_core")
            else:
                self.own_waiting.add(pack)
        for core in range(NUM_CORES):
            if core == pack.core or self.busy[core]:
                continue
            if any(self.buffer_free(core, b, False) for b in range(2)) and not self.waiting(core, False):
                loose.add("other_core")
            if any(self.buffer_free(core, b, True) for b in range(2)) and not self.waiting(core, True):
                strict.add("other_core")
        return loose, strict

    def reveal(self, pack, what):
        if not pack.reasons:
            self.error(f"pack in slot {pack.rob} closed by {what} without a reason")
        for reason in pack.reasons:
            self.close_reasons[reason] = self.close_reasons.get(reason, 0) + 1
        if len(pack.blocks) > 1 and pack.reasons <= {"own_core", "other_core"}:
            self.idle_closes += 1
        pack.closed = True
        self.unfired.append(pack)
        self.open = None

    def sample(self):
        dut = self.dut
        now = self.cycle
        if self.abort is not None:
            self.abort.aborted = True
        if self.release is not None:
            _, core, buffer = self.release
            if self.owner[core][buffer] is None:
                self.error("release of a free buffer")

        # close reasons before anything of this cycle takes effect
        pack = self.open
        strict = set()
        if pack is not None:
            loose, strict = self.reasons(pack)
            pack.reasons |= loose
            if strict:
                pack.strict_since = now if pack.strict_since is None else pack.strict_since
                if now - pack.strict_since > CLOSE_PATIENCE:
                    self.error(f"pack in slot {pack.rob} open {now - pack.strict_since} cycles "
                               f"with {sorted(strict)}")
                    pack.strict_since = now
            else:
                pack.strict_since = None

        valids = (int(dut.ingest_blk_valid.value), int(dut.rrec_blk_valid.value), int(dut.harq_blk_valid.value),
                  int(dut.core_blk_valid.value), int(dut.out_blk_valid.value))
        accepted = self.task is not None and int(dut.task_ready.value)
        block = self.task
        if not accepted:
            if any(valids):
                self.error("block valid without a task")
            self.check_stall(block, strict)
        else:
            self.stall = 0
            self.dispatch(block, valids)

        self.check_close()
        self.check_done()
        if self.release is not None:
            _, core, buffer = self.release
            self.release_block(core, buffer)

        if self.freeing is not None:
            block = self.out_order.pop(0)
            if block.lane == len(block.pack.blocks) - 1:
                self.used -= 1
            if block.r == block.job.c - 1:
                self.free_ids.append(block.job)
        if self.freeing_id is not None:
            self.freeing_id.freed = True

    def check_stall(self, block, strict):
        """A task that could go, given every ready of this cycle, goes within a few cycles."""
        if block is None:
            self.stall = 0
            return
        job = block.job
        short = job.desc_err or job.aborted
        can = False
        if self.open is None and not self.unfired and self.used < ROB_SLOTS:
            if short:
                can = self.readies["out"]
            else:
                can = all(self.readies.values()) and any(
                    self.core_ready[c] and any(self.buffer_free(c, b, True) for b in range(2))
                    for c in range(NUM_CORES))
        elif self.open is not None and not self.open.reasons and not strict and not short:
            pack = self.open
            full = len(pack.blocks) + 1 == pack.slots
            can = all(self.readies.values()) and self.core_ready[pack.core] and not (full and self.unfired)
        self.stall = self.stall + 1 if can else 0
        if self.stall > DISPATCH_PATIENCE:
            self.error(f"task {job.index}/{block.r} held {self.stall} cycles")
            self.stall = 0

    def dispatch(self, block, valids):
        dut = self.dut
        now = self.cycle
        job = block.job
        short = job.desc_err or job.aborted
        block.short = short
        block.seq = self.dispatched
        first = int(dut.blk_first.value)
        lane = int(dut.blk_lane_slot.value)
        log = int(dut.blk_slots_log.value)
        rob = int(dut.blk_rob.value)
        if int(dut.blk_job.value) != job.job_id or int(dut.blk_r.value) != block.r:
            self.error("blk identity wrong")
        if int(dut.blk_harq_read.value) != int(block.reads):
            self.error("harq_read wrong")

        if short:
            if valids != (0, 0, 0, 0, 1) or not int(dut.out_blk_skip.value):
                self.error(f"short block valids {valids}")
            if self.open is not None:
                self.reveal(self.open, "a short task")
            if not first or lane != 0 or log != 0 or rob != self.alloc:
                self.error(f"short block place {first} {lane} {log} {rob}")
            if self.used >= ROB_SLOTS or not self.readies["out"]:
                self.error("short block without slot or ready")
            pack = Pack(self.alloc, None, None, job.bg2, 0, True, now)
            pack.blocks.append(block)
            pack.closed = True
            self.unfired.append(pack)
            self.open_slot()
            block.status = True
        else:
            core = int(dut.blk_core.value)
            buffer = int(dut.blk_buffer.value)
            if valids != (1, 1, 1, 1 << core, 1) or int(dut.out_blk_skip.value):
                self.error(f"block valids {valids} for core {core}")
            if not all(self.readies.values()) or not self.core_ready[core]:
                self.error(f"block pushed to core {core} while a receiver was not ready")
            if first:
                if self.open is not None:
                    self.reveal(self.open, "a new pack")
                pack = self.open_pack(block, core, buffer, rob, log)
            else:
                pack = self.join_pack(block, core, buffer, rob, lane)
            if pack is None:
                return
            block.core = core
            block.buffer = buffer
            block.lane = len(pack.blocks)
            pack.blocks.append(block)
            pack.last_dispatch = now
            pack.reasons = set()
            pack.strict_since = None
            block.load_at = now + self.rng.randrange(*self.load)
            block.pass_ = int(self.rng.random() < 0.6)
            block.iterations = self.rng.randrange(32)
            if len(pack.blocks) == pack.slots:
                self.full_sizes[pack.log] = self.full_sizes.get(pack.log, 0) + 1
                self.close_reasons["full"] = self.close_reasons.get("full", 0) + 1
                pack.closed = True
                self.unfired.append(pack)
                self.open = None
        block.pack = pack
        block.rob = pack.rob
        block.lane = 0 if block.lane is None else block.lane
        self.out_order.append(block)
        self.next_task += 1
        self.dispatched += 1
        self.task_at = now + 1 + self.rng.randrange(self.gap + 1)

    def open_slot(self):
        self.alloc = (self.alloc + 1) % ROB_SLOTS
        self.used += 1
        self.max_used = max(self.max_used, self.used)

    def open_pack(self, block, core, buffer, rob, log):
        job = block.job
        now = self.cycle
        if rob != self.alloc or self.used >= ROB_SLOTS:
            self.error(f"pack opened in slot {rob}, expected {self.alloc} with {self.used} in use")
        expected = pack_log(job.zc, self.pack_enable, self.pack_max_log)
        if log != expected:
            self.error(f"pack of zc {job.zc} opened with log {log}, expected {expected}")
        if int(self.dut.blk_lane_slot.value) != 0:
            self.error("first block not in lane slot 0")
        if not self.buffer_free(core, buffer, False):
            self.error(f"core {core} buffer {buffer} not free")
        if buffer == 1 and self.buffer_free(core, 0, True):
            self.error(f"core {core} buffer 1 chosen while buffer 0 is free")

        # an idle core first, otherwise the least work, waiting packs included
        ready = [c for c in range(NUM_CORES) if self.core_ready[c]]
        idle_strict = [c for c in ready if all(self.buffer_free(c, b, True) for b in range(2))]
        idle_loose = [c for c in ready if all(self.buffer_free(c, b, False) for b in range(2))]
        if idle_strict and core not in idle_loose:
            self.error(f"core {core} chosen while core {idle_strict} is idle")
        if core not in idle_loose:
            others = [c for c in ready if any(self.buffer_free(c, b, True) for b in range(2))]
            loads = {c: self.load_of(c) for c in others + [core]}
            if any(loads[c] < loads[core] for c in others):
                self.error(f"core {core} with work {loads[core]} chosen over {others} "
                           f"with {[loads[c] for c in others]}")
            if len({loads[c] for c in others}) > 1:
                self.least_checks += 1
            if any(self.last_work[c] < self.last_work[core] for c in others):
                self.waiting_choices += 1

        pack = Pack(rob, core, buffer, job.bg2, log, False, now)
        self.sizes[log] = self.sizes.get(log, 0) + 1
        self.owner[core][buffer] = pack
        self.packs.append(pack)
        self.open = pack
        self.open_slot()
        return pack

    def join_pack(self, block, core, buffer, rob, lane):
        job = block.job
        pack = self.open
        if pack is None:
            self.error("block joined while no pack is open")
            return None
        if (rob, core, buffer, lane) != (pack.rob, pack.core, pack.buffer, len(pack.blocks)):
            self.error(f"join at {(rob, core, buffer, lane)}, expected "
                       f"{(pack.rob, pack.core, pack.buffer, len(pack.blocks))}")
        if job.bg2 != pack.bg2 or job.zc > pack.width or len(pack.blocks) >= pack.slots:
            self.error(f"zc {job.zc} bg2 {job.bg2} joined a pack of {pack.slots} bg2 {pack.bg2}")
        if block.reads and any(b.job.harq_en and overlap(block.region, b.region) for b in pack.blocks):
            self.error("block joined a pack that writes its harq read region")
        _, strict = self.reasons(pack)
        if strict:
            self.error(f"block joined a pack with close reasons {sorted(strict)}")
        return pack

    def check_close(self):
        dut = self.dut
        out_valid = int(dut.out_close_valid.value)
        core_valid = int(dut.core_close_valid.value)
        if not out_valid:
            if core_valid:
                self.error(f"core close valid {core_valid} without bt_out")
            return
        if not self.out_close_ready:
            self.error("close while bt_out is not ready")
        if not self.unfired:
            if self.open is None:
                self.error("close without a pack")
                return
            self.reveal(self.open, "its close")
        pack = self.unfired.pop(0)
        fields = (int(dut.close_rob.value), int(dut.close_count.value))
        if fields != (pack.rob, len(pack.blocks)):
            self.error(f"close {fields}, expected {(pack.rob, len(pack.blocks))}")
        if pack.skip:
            if core_valid:
                self.error(f"close of a short block sent to cores {core_valid}")
        else:
            if core_valid != 1 << pack.core or not self.core_close_ready[pack.core]:
                self.error(f"close valids {core_valid} for core {pack.core}")
            if (int(dut.close_core.value), int(dut.close_buffer.value)) != (pack.core, pack.buffer):
                self.error("close core or buffer wrong")
        pack.fired = True

    def release_block(self, core, buffer):
        pack = self.owner[core][buffer]
        if pack is None:
            return
        pack.released += 1
        if pack.fired and pack.released == len(pack.blocks):
            self.owner[core][buffer] = None
            self.freed_at[core][buffer] = self.cycle

    def check_done(self):
        dut = self.dut
        now = self.cycle
        ready = int(dut.done_ready.value)
        accepted_done = [c for c in range(NUM_CORES) if ready >> c & 1]
        if len(accepted_done) > 1:
            self.error("several dones accepted")
        status_valid = int(dut.status_valid.value)
        wb_valid = int(dut.wb_valid.value)
        if not accepted_done:
            if status_valid or wb_valid:
                self.error("status or write-back without a done")
        for core in accepted_done:
            block = self.presenting[core]
            if block is None:
                self.error(f"done accepted from idle core {core}")
                continue
            harq = block.job.harq_en
            if not self.status_ready or (harq and not self.wb_ready):
                self.error("done accepted while a receiver was not ready")
            fields = (int(dut.status_rob.value), int(dut.status_lane_slot.value), int(dut.status_pass.value),
                      int(dut.status_aborted.value), int(dut.status_iterations.value))
            if not status_valid or fields != (block.rob, block.lane, block.pass_, block.aborted, block.iterations):
                self.error(f"status {fields} for block {(block.rob, block.lane)} wrong")
            if wb_valid != int(harq):
                self.error(f"write-back valid {wb_valid} for harq_en {harq}")
            if harq:
                aborted = int(block.aborted or block.job.aborted)
                cancel = int(block.job.c == 1 and block.pass_ and not aborted)
                fields = (int(dut.wb_rob.value), int(dut.wb_lane_slot.value), int(dut.wb_core.value),
                          int(dut.wb_buffer.value), int(dut.wb_cancel.value), int(dut.wb_aborted.value))
                expected = (block.rob, block.lane, block.core, block.buffer, cancel, aborted)
                if fields != expected:
                    self.error(f"write-back {fields}, expected {expected}")
                self.releases.append((now + self.rng.randrange(1, 40), block.core, block.buffer))
                self.releases.sort()
            else:
                self.release_block(block.core, block.buffer)
            self.finished[core].remove(block)
            self.presenting[core] = None
            block.status = True

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1


async def run(dut, seed, clock=True, **kwargs):
    if clock:
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    env = Env(dut, seed, **kwargs)
    for name in ("task_valid", "abort_valid", "job_free_valid", "rob_free_valid", "release_valid", "done_valid",
                 "core_busy", "core_pack_start"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    while not all(j.freed for j in env.jobs):
        await env.step()
        if env.cycle > 60_000:
            raise AssertionError(f"watchdog: {env.dispatched} of {len(env.tasks)} blocks dispatched")
    for line in env.errors[:30]:
        dut._log.error(line)
    dut._log.info(f"{env.cycle} cycles, packs by log2 size {sorted(env.sizes.items())}, full "
                  f"{sorted(env.full_sizes.items())}, closes {sorted(env.close_reasons.items())}, "
                  f"least-work choices {env.least_checks}, of them decided by waiting packs {env.waiting_choices}, "
                  f"packs held open by a waiting pack {len(env.own_waiting)}, "
                  f"control changes in a pack {env.ctrl_mid_pack}")
    assert not env.errors, f"{len(env.errors)} mismatches"
    return env


def assert_each(counts, names, what):
    missing = [name for name in names if not counts.get(name)]
    assert not missing, f"no {what} {missing} in {sorted(counts.items())}"


@cocotb.test()
async def test_dispatch_random(dut):
    await run(dut, 3)


@cocotb.test()
async def test_dispatch_full_readiness(dut):
    await run(dut, 5, ready=1.0, abort_rate=0.0, close_ready=1.0)


@cocotb.test()
async def test_dispatch_aborts(dut):
    await run(dut, 7, jobs=80, ready=0.7, abort_rate=0.08)


@cocotb.test()
async def test_dispatch_slots_full(dut):
    env = await run(dut, 9, jobs=50, ready=0.9, abort_rate=0.03, free_rate=0.03)
    assert env.max_used == ROB_SLOTS, f"at most {env.max_used} slots in use"


@cocotb.test()
async def test_pack_random(dut):
    env = await run(dut, 11, jobs=160, pack=True, multi=False, ctrl_rate=0.01)
    assert env.sizes.get(3, 0) and max(len(p.blocks) for p in env.packs) > 1, "no pack held two blocks"


@cocotb.test()
async def test_pack_each_size(dut):
    env = await run(dut, 13, jobs=240, pack=True, multi=False, ready=0.95, abort_rate=0.0, decode=(150, 400),
                    zc_mix=(3, 3, 3, 1), bg2_rate=1.0, harq_slots=4096, run=24)
    assert_each(env.sizes, range(4), "packs opened with log2 size")
    assert_each(env.full_sizes, range(4), "full packs with log2 size")


@cocotb.test()
async def test_pack_close_reasons(dut):
    env = await run(dut, 17, jobs=240, pack=True, multi=False, abort_rate=0.01, decode=(60, 300), harq_slots=3)
    assert_each(env.close_reasons, ("full", "no_join", "short", "region", "own_core", "other_core"), "closes for")


@cocotb.test()
async def test_pack_least_work(dut):
    env = await run(dut, 19, jobs=200, pack=True, multi=False, ready=1.0, abort_rate=0.0, close_ready=1.0,
                    decode=(200, 900), zc_mix=(1, 1, 1, 3), bg2_rate=0.5, gap=150)
    assert env.least_checks >= 10, f"only {env.least_checks} choices by least work"


@cocotb.test()
async def test_pack_waiting_work(dut):
    """Slow loads, so that closed packs wait on their cores: they count as work in the placement
    and keep an idle own core from closing the open pack."""
    env = await run(dut, 47, jobs=300, pack=True, multi=False, ready=1.0, abort_rate=0.0, close_ready=1.0,
                    decode=(200, 900), load=(200, 800), zc_mix=(1, 1, 1, 3), bg2_rate=0.5, gap=150)
    assert env.waiting_choices >= 10, f"only {env.waiting_choices} choices decided by waiting packs"
    assert len(env.own_waiting) >= 5, f"only {len(env.own_waiting)} packs held open by a waiting pack"


@cocotb.test()
async def test_pack_ctrl_changes(dut):
    env = await run(dut, 23, jobs=200, pack=True, multi=False, ctrl_rate=0.05, decode=(100, 400), gap=20)
    assert env.ctrl_mid_pack >= 10, f"only {env.ctrl_mid_pack} control changes while a pack was open"
    assert len(env.sizes) == 4, f"pack sizes {sorted(env.sizes.items())}"


@cocotb.test()
async def test_pack_aborts(dut):
    env = await run(dut, 29, jobs=200, pack=True, multi=False, abort_rate=0.06, decode=(100, 400))
    aborted = [b for p in env.packs if len(p.blocks) > 1 for b in p.blocks if b.aborted]
    assert aborted, "no aborted block in a pack of several"


@cocotb.test()
async def test_pack_close_on_free(dut):
    env = await run(dut, 31, jobs=200, pack=True, multi=False, abort_rate=0.0, decode=(300, 900), gap=150,
                    zc_mix=(1, 0, 0, 0), bg2_rate=1.0, harq_slots=4096)
    assert env.idle_closes >= 5, f"only {env.idle_closes} packs of several closed by a free core alone"


@cocotb.test()
async def test_pack_harq_overlap(dut):
    env = await run(dut, 41, jobs=200, pack=True, multi=False, abort_rate=0.0, decode=(200, 600),
                    zc_mix=(1, 0, 0, 0), bg2_rate=1.0, harq_slots=2, harq_rate=0.9, new_rate=0.2)
    assert env.close_reasons.get("region", 0) >= 10, f"closes {sorted(env.close_reasons.items())}"


@cocotb.test()
async def test_pack_seeds(dut):
    rng = random.Random(37)
    for index in range(6):
        options = dict(jobs=80, pack=True, multi=rng.random() < 0.3, ctrl_rate=rng.choice([0.0, 0.02]),
                       ready=rng.choice([0.6, 0.9, 1.0]), abort_rate=rng.choice([0.0, 0.02, 0.05]),
                       close_ready=rng.choice([0.5, 0.9, 1.0]), harq_slots=rng.choice([2, 8, 64]),
                       decode=rng.choice([(20, 100), (100, 600)]), gap=rng.choice([0, 20, 100]),
                       zc_mix=rng.choice([(4, 2, 1, 1), (1, 1, 1, 1), (1, 0, 0, 0)]), run=rng.choice([1, 8]))
        dut._log.info(f"run {index}: {options}")
        await run(dut, 100 + index, clock=index == 0, **options)
