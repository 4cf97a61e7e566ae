import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiAWBus, AxiBBus, AxiRamWrite, AxiWBus, AxiWriteBus

from btmodel.crc import crc_attach, crc_remainder
from btmodel.system import pack_header, pack_status

ROB_SLOTS = 16
NUM_CORES = 4
WORD_BITS = 256
ROB_WORDS = 40
PACK_SLOTS = 8
MEM_SIZE = 1 << 22
FILL = 0xA5
B_LATENCY = 300
HEADER_BYTES = 32


def segment(a, bg2):
    """Block count and K' from the arithmetic chapter (job parameters, steps 1 and 2)."""
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    kcb = 3840 if bg2 else 8448
    if b <= kcb:
        return 1, b
    c = -(-b // (kcb - 24))
    assert b % c == 0, "test job must segment evenly"
    return c, b // c + 24


def bits_to_int(bits):
    value = 0
    for i, bit in enumerate(bits):
        value |= int(bit) << i
    return value


@dataclass
class Block:
    job: "Job"
    r: int
    bits: np.ndarray = None
    iterations: int = 0
    passed: int = 0
    crc_ok: int = 0
    syndrome_ok: int = 0
    check_pass: int = 0
    core_aborted: int = 0
    flags: dict = field(default_factory=dict)
    skip: bool = False
    core: int = 0
    rob: int = -1
    dispatch_hold: object = None
    status_hold: object = None
    dispatched_at: int = -1
    words_done: bool = False
    status_sent: bool = False
    pack: "Pack" = None
    lane: int = 0

    @property
    def words(self):
        return -(-len(self.bits) // WORD_BITS)

    @property
    def out_words(self):
        """Words the drain reads: those holding the block's output bits."""
        job = self.job
        return -(-(job.a if job.c == 1 else job.kp - 24) // WORD_BITS)

    @property
    def base(self):
        return self.lane * ROB_WORDS // (1 << self.pack.slots_log)


@dataclass
class Pack:
    rob: int
    slots_log: int
    blocks: list
    core: int
    close_mode: str
    close_at: int = None
    close_sent: bool = False
    dispatched: int = 0
    freed: bool = False


@dataclass
class Job:
    job_id: int
    ring: int
    ring_index: int
    tag: int
    slot: int
    a: int
    bg2: bool
    out_addr: int
    status_addr: int
    harq_en: bool = False
    desc_err: bool = False
    gen: int = 0
    corrupt: bool = False
    order: int = 0
    c: int = 0
    kp: int = 0
    blocks: list = field(default_factory=list)
    aborted_from: int = None
    abort_sent: bool = False
    wr_error: bool = False
    hdr_error: bool = False


class Env:
    def __init__(self, dut, seed, backpressure=0.1, b_latency=B_LATENCY, data_extra=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.b_latency = b_latency
        self.data_extra = data_extra
        self.cycle = 0
        self.clear(seed)

        bus = AxiWriteBus(
            aw=AxiAWBus.from_prefix(dut, "sys"), w=AxiWBus.from_prefix(dut, "sys"), b=AxiBBus.from_prefix(dut, "ram")
        )
        self.ram = AxiRamWrite(bus, dut.clk, dut.rst_n, reset_active_level=False, size=MEM_SIZE)
        self.ram.write(0, bytes([FILL]) * MEM_SIZE)
        if backpressure:
            self.ram.aw_channel.set_pause_generator(self._pause(backpressure))
            self.ram.w_channel.set_pause_generator(self._pause(backpressure))

    def clear(self, seed):
        self.nprng = np.random.default_rng(seed)
        self.jobs = []
        self.queue = []
        self.slots_used = 0
        self.alloc = 0
        self.packs = []
        self.open_pack = None
        self.close_queue = []
        self.max_log = 0
        self.join = 1.0
        self.close_modes = ("after",)
        self.core_queue = [[] for _ in range(NUM_CORES)]
        self.core_word = [0] * NUM_CORES
        self.core_wait = [0] * NUM_CORES
        self.rob_drive = [None] * NUM_CORES
        self.done_pool = []
        self.flag_queue = []
        self.gen_queue = []
        self.aborts = []
        self.hwb_queue = []
        self.hwb_sent = []
        self.hwb_done = []
        self.aw_log = []
        self.aw_start = None
        self.b_count = 0
        self.b_pending = []
        self.b_last = 0
        self.error_addrs = set()
        self.error_index = set()
        self.w_cycles = []
        self.job_done = []
        self.job_free = []
        self.jobend = []
        self.hdr_issue = []
        self.wr_err = []
        self.rob_free = 0
        self.errors = []

    def _pause(self, fraction):
        rng = random.Random(self.rng.random())
        while True:
            yield rng.random() < fraction

    # job construction

    def add_job(self, a, bg2=False, harq_en=False, desc_err=False, corrupt=False, out_addr=None, ring=None,
                fail_blocks=(), flags=True):
        job_id = len(self.jobs) % 16
        base = 0x1000 + len(self.jobs) * 0x10000
        job = Job(
            order=len(self.jobs), job_id=job_id, ring=self.rng.randrange(4) if ring is None else ring,
            ring_index=self.rng.randrange(1 << 16),
            tag=self.rng.randrange(1 << 16), slot=self.rng.randrange(256), a=a, bg2=bg2,
            out_addr=base + 0x400 if out_addr is None else out_addr, status_addr=base + 0xE000, harq_en=harq_en,
            desc_err=desc_err, corrupt=corrupt,
        )
        if harq_en:
            job.gen = self.rng.randrange(32)
        if desc_err:
            job.blocks = [Block(job=job, r=0, skip=True)]
        else:
            job.c, job.kp = segment(a, bg2)
            tb = self.nprng.integers(0, 2, a, dtype=np.int8)
            if job.c == 1:
                parts = [crc_attach(tb, "24A" if a > 3824 else "16")]
            else:
                joined = crc_attach(tb, "24A")
                size = job.kp - 24
                parts = [crc_attach(joined[r * size:(r + 1) * size], "24B") for r in range(job.c)]
            if corrupt:
                target = self.rng.randrange(job.c)
                index = self.rng.randrange(a if job.c == 1 else job.kp - 24)
                parts[target][index] ^= 1
            for r, part in enumerate(parts):
                words = -(-len(part) // WORD_BITS)
                garbage = self.nprng.integers(0, 2, words * WORD_BITS - len(part), dtype=np.int8)
                passed = int(r not in fail_blocks and self.rng.random() < 0.85)
                block = Block(
                    job=job, r=r, bits=np.concatenate([part, garbage]), iterations=self.rng.randrange(1, 32),
                    passed=passed, crc_ok=passed or int(self.rng.random() < 0.3),
                    syndrome_ok=passed or int(self.rng.random() < 0.3), check_pass=int(self.rng.random() < 0.2),
                )
                if flags and self.rng.random() < 0.3:
                    block.flags = {name: int(self.rng.random() < 0.5)
                                   for name in ("bus_err", "harq_rd_err", "combined", "restarted")}
                job.blocks.append(block)
        self.jobs.append(job)
        self.queue.extend(job.blocks)
        return job

    # expected memory image

    def expected_output_bits(self, job):
        if job.c == 1:
            return job.blocks[0].bits[: job.a]
        return np.concatenate([b.bits[: job.kp - 24] for b in job.blocks])

    def expected_block_word(self, block):
        aborted = block.skip or block.core_aborted or (
            block.job.aborted_from is not None and block.r >= block.job.aborted_from)
        fields = {"r": block.r, "aborted": int(aborted)}
        if not block.skip:
            fields.update(iterations=block.iterations, crc_ok=block.crc_ok, syndrome_ok=block.syndrome_ok,
                          check_pass=block.check_pass)
            fields["pass"] = 0 if aborted else block.passed
            fields.update(block.flags)
        return pack_status(fields)

    def expected_header(self, job):
        fields = {"tag": job.tag, "done": 1, "ring_index": job.ring_index, "ring": job.ring, "harq_slot": job.slot}
        if job.desc_err:
            fields["desc_err"] = 1
            fields["bus_err"] = int(job.wr_error)
            fields["aborted"] = int(job.aborted_from is not None)
            return pack_header(fields)
        words = [self.expected_block_word(b) for b in job.blocks]
        aborted = job.aborted_from is not None
        if job.c == 1:
            crc_ok = job.blocks[0].crc_ok and not aborted and not job.blocks[0].skip
        else:
            crc_ok = not aborted and crc_remainder(self.expected_output_bits(job), "24A") == 0
        passed = sum((w >> 8) & 1 for w in words)
        iters = [0 if b.skip else b.iterations for b in job.blocks]
        flag_or = {name: int(any(b.flags.get(name, 0) for b in job.blocks if not b.skip))
                   for name in ("bus_err", "harq_rd_err", "restarted")}
        fields.update(
            tb_pass=int(crc_ok and passed == job.c and not aborted), tb_crc_ok=int(crc_ok), aborted=int(aborted),
            bus_err=int(flag_or["bus_err"] or job.wr_error), harq_rd_err=flag_or["harq_rd_err"],
            restarted=flag_or["restarted"], c=job.c, passed=passed, max_iter=max(iters), iter_sum=sum(iters),
            generation=job.gen if job.harq_en and any(not b.skip for b in job.blocks) else 0,
        )
        return pack_header(fields)

    def data_limit(self, job):
        """Bytes that must hold output data: all of them, or those before the first aborted bit."""
        if job.aborted_from is None:
            return job.a // 8
        per_block = job.a if job.c == 1 else job.kp - 24
        return min(job.a, job.aborted_from * per_block) // 8

    # cycle loop

    def drive(self):
        dut = self.dut
        now = self.cycle

        # dispatch, one pack at a time
        self.blk_drive = None
        dut.blk_valid.value = 0
        if self.queue and (self.open_pack is not None or self.slots_used < ROB_SLOTS):
            block = self.queue[0]
            job = block.job
            if job.aborted_from is not None and block.r >= job.aborted_from and job.abort_sent:
                block.skip = True
            if (block.dispatch_hold is None or block.dispatch_hold(self)) and self.job_id_free(block):
                if self.open_pack is None:
                    self.form_pack(now)
                self.blk_drive = block
                dut.blk_valid.value = 1
                dut.blk_skip.value = int(block.skip)
                dut.blk_rob.value = block.pack.rob
                dut.blk_lane_slot.value = block.lane
                dut.blk_slots_log.value = block.pack.slots_log
                dut.blk_job.value = job.job_id
                dut.blk_r.value = block.r
                dut.blk_c.value = job.c
                dut.blk_first.value = int(block.r == 0)
                dut.blk_last.value = int(block.r == len(job.blocks) - 1)
                dut.blk_desc_err.value = int(job.desc_err)
                dut.blk_harq_en.value = int(job.harq_en)
                dut.blk_a.value = job.a
                dut.blk_kp.value = job.kp
                dut.blk_out_addr.value = job.out_addr
                dut.blk_status_addr.value = job.status_addr
                dut.blk_tag.value = job.tag
                dut.blk_ring.value = job.ring
                dut.blk_ring_index.value = job.ring_index
                dut.blk_slot.value = job.slot

        # pack closes
        dut.close_valid.value = 0
        self.close_drive = None
        due = [pack for pack in self.close_queue if pack.close_at is not None and pack.close_at <= now]
        if due:
            pack = due[0]
            self.close_drive = pack
            dut.close_valid.value = 1
            dut.close_rob.value = pack.rob
            dut.close_count.value = len(pack.blocks)

        # hard bits, one word per core
        valid = slot = word = data = 0
        self.rob_drive = [None] * NUM_CORES
        for core in range(NUM_CORES):
            if not self.core_queue[core]:
                continue
            block = self.core_queue[core][0]
            if now < block.dispatched_at + 6 or now < self.core_wait[core]:
                continue
            index = self.core_word[core]
            chunk = block.bits[index * WORD_BITS:(index + 1) * WORD_BITS]
            valid |= 1 << core
            slot |= block.rob << (4 * core)
            word |= (block.base + index) << (6 * core)
            assert block.base + index < ROB_WORDS, (
                f"lane {block.lane} of S={1 << block.pack.slots_log}, word {index} of {block.words}, a {block.job.a}")
            data |= bits_to_int(chunk) << (WORD_BITS * core)
            self.rob_drive[core] = block
        dut.rob_valid.value = valid
        dut.rob_slot.value = slot
        dut.rob_word.value = word
        dut.rob_data.value = data

        # status, in any order
        dut.status_valid.value = 0
        self.status_drive = None
        ready = [b for b in self.done_pool if b.status_hold is None or b.status_hold(self)]
        if ready and self.rng.random() < 0.7:
            block = self.rng.choice(ready)
            self.status_drive = block
            dut.status_valid.value = 1
            dut.status_rob.value = block.rob
            dut.status_lane_slot.value = block.lane
            dut.status_iterations.value = block.iterations
            dut.status_pass.value = 0 if block.core_aborted else block.passed
            dut.status_crc_ok.value = block.crc_ok
            dut.status_syndrome_ok.value = block.syndrome_ok
            dut.status_check_pass.value = block.check_pass
            dut.status_aborted.value = block.core_aborted

        # flags and generation
        dut.flags_valid.value = 0
        if self.flag_queue and self.flag_queue[0][0] <= now:
            _, block = self.flag_queue.pop(0)
            dut.flags_valid.value = 1
            dut.flags_rob.value = block.rob
            dut.flags_lane_slot.value = block.lane
            for name in ("bus_err", "harq_rd_err", "combined", "restarted"):
                getattr(dut, "flags_" + name).value = block.flags.get(name, 0)
        dut.gen_valid.value = 0
        if self.gen_queue and self.gen_queue[0][0] <= now:
            _, job = self.gen_queue.pop(0)
            dut.gen_valid.value = 1
            dut.gen_job.value = job.job_id
            dut.gen.value = job.gen

        # abort
        dut.abort_valid.value = 0
        for entry in self.aborts:
            condition, job = entry
            if not job.abort_sent and condition(self):
                job.abort_sent = True
                dut.abort_valid.value = 1
                dut.abort_job.value = job.job_id
                break

        # head writes
        dut.hwb_valid.value = 0
        if self.hwb_queue and self.hwb_queue[0][0] <= now:
            _, addr, value = self.hwb_queue[0]
            dut.hwb_valid.value = 1
            dut.hwb_addr.value = addr
            dut.hwb_data.value = value

        # delayed write responses
        dut.sys_bvalid.value = 0
        if self.b_pending and self.b_pending[0][0] <= now:
            _, resp = self.b_pending[0]
            dut.sys_bvalid.value = 1
            dut.sys_bid.value = 0
            dut.sys_bresp.value = resp

    def sample(self):
        dut = self.dut
        now = self.cycle

        if self.blk_drive is not None:
            block = self.blk_drive
            if not int(dut.blk_ready.value):
                self.errors.append(f"cycle {now}: blk_ready low with a free slot")
            else:
                self.queue.pop(0)
                block.rob = block.pack.rob
                block.dispatched_at = now
                pack = block.pack
                pack.dispatched += 1
                if pack.dispatched == len(pack.blocks):
                    self.open_pack = None
                    if pack.close_mode == "after":
                        pack.close_at = now + 1 + self.rng.randrange(4)
                    elif pack.close_mode == "late":
                        pack.close_at = now + self.rng.randrange(20, 400)
                job = block.job
                if block.r == 0 and job.harq_en and not block.skip:
                    self.gen_queue.append((now + 2, job))
                if not block.skip:
                    block.core = pack.core
                    self.core_queue[block.core].append(block)
                    self.order_core_queue(block.core)
                    if block.flags:
                        self.flag_queue.append((now + 1 + self.rng.randrange(3), block))
                        self.flag_queue.sort(key=lambda item: item[0])

        if self.close_drive is not None:
            if not int(dut.close_ready.value):
                self.errors.append(f"cycle {now}: close_ready low")
            else:
                self.close_queue.remove(self.close_drive)
                self.close_drive.close_sent = True

        ready = int(dut.rob_ready.value)
        for core in range(NUM_CORES):
            block = self.rob_drive[core]
            if block is None or not (ready >> core) & 1:
                continue
            self.core_word[core] += 1
            if self.rng.random() < 0.2:
                self.core_wait[core] = now + self.rng.randrange(1, 6)
            if self.core_word[core] == block.words:
                self.core_queue[core].remove(block)
                self.core_word[core] = 0
                self.rob_drive[core] = None
                self.order_core_queue(core)
                block.words_done = True
                self.core_wait[core] = now + self.rng.randrange(0, 40)
                self.done_pool.append(block)

        if self.status_drive is not None:
            self.done_pool.remove(self.status_drive)
            self.status_drive.status_sent = True

        if int(dut.rob_free_valid.value):
            self.slots_used -= 1
            self.rob_free += 1
            oldest = next((pack for pack in self.packs if not pack.freed), None)
            if oldest is None:
                self.errors.append(f"cycle {now}: a reorder slot returned with no pack in flight")
            else:
                oldest.freed = True
                missing = [b for b in oldest.blocks if b.dispatched_at < 0 or not (b.skip or b.status_sent)]
                if missing or not oldest.close_sent:
                    self.errors.append(f"cycle {now}: slot {oldest.rob} returned with {len(missing)} blocks "
                                       f"not finished, closed {oldest.close_sent}")

        if self.hwb_queue and self.hwb_queue[0][0] <= now and int(dut.hwb_ready.value):
            self.hwb_sent.append(self.hwb_queue.pop(0))

        # write address monitor
        if int(dut.sys_awvalid.value):
            if self.aw_start is None:
                self.aw_start = now
            if int(dut.sys_awready.value):
                addr = int(dut.sys_awaddr.value)
                length = int(dut.sys_awlen.value) + 1
                if (addr & 0xFFF) + 32 * length > 0x1000:
                    self.errors.append(f"burst at {addr:#x} of {length} beats crosses 4 KB")
                if int(dut.sys_awsize.value) != 5 or int(dut.sys_awburst.value) != 1 or int(dut.sys_awid.value):
                    self.errors.append("AW size, burst or id wrong")
                index = len(self.aw_log)
                self.aw_log.append({"addr": addr, "len": length, "start": self.aw_start, "b": None})
                if addr in self.error_addrs:
                    self.error_addrs.discard(addr)
                    self.error_index.add(index)
                self.aw_start = None
        if int(dut.sys_wvalid.value) and int(dut.sys_wready.value):
            self.w_cycles.append(now)

        # memory responses enter the delay line in order
        if int(dut.ram_bvalid.value):
            index = self.b_count + len(self.b_pending)
            delay = self.b_latency
            entry = self.aw_log[index] if index < len(self.aw_log) else None
            if entry is not None and not self.is_header(entry["addr"]):
                delay += self.data_extra
            at = max(self.b_last + 1, now + delay)
            self.b_last = at
            self.b_pending.append((at, 2 if index in self.error_index else 0))
        if int(dut.sys_bvalid.value):
            if not int(dut.sys_bready.value):
                self.errors.append("bready low outside reset")
            self.b_pending.pop(0)
            self.aw_log[self.b_count]["b"] = now
            self.b_count += 1

        # completions
        if int(dut.job_done_valid.value):
            self.job_done.append((now, int(dut.job_done_ring.value), int(dut.job_done_ring_index.value),
                                  int(dut.job_done_tb_pass.value), int(dut.job_done_error.value)))
        if int(dut.job_free_valid.value):
            self.job_free.append(int(dut.job_free_id.value))
        if int(dut.jobend_valid.value):
            self.jobend.append((int(dut.jobend_job.value), int(dut.jobend_pass.value)))
        if int(dut.hdr_issue_valid.value):
            self.hdr_issue.append((now, int(dut.hdr_issue_job.value)))
        if int(dut.wr_err_valid.value):
            self.wr_err.append(int(dut.wr_err_ring.value))
        if int(dut.hwb_done_valid.value):
            self.hwb_done.append(int(dut.hwb_done_err.value))

    def form_pack(self, now):
        """Opens a pack at the queue head: the first block sets the largest S its words allow,
        limited by max_log, and the following blocks that fit join it, up to S of them."""
        first = self.queue[0]
        fits = [log for log in range(self.max_log + 1) if first.skip or first.job.desc_err
                or self.words_of(first) <= ROB_WORDS >> log]
        slots_log = fits[-1] if self.rng.random() < 0.6 else self.rng.choice(fits)
        members = [first]
        for block in self.queue[1:]:
            if len(members) == 1 << slots_log or self.rng.random() >= self.join:
                break
            if not (block.job.desc_err or self.words_of(block) <= ROB_WORDS >> slots_log):
                break
            members.append(block)
        pack = Pack(rob=self.alloc, slots_log=slots_log, blocks=members, core=self.rng.randrange(NUM_CORES),
                    close_mode=self.rng.choice(self.close_modes))
        for lane, block in enumerate(members):
            block.pack = pack
            block.lane = lane
        if pack.close_mode == "before":
            pack.close_at = now
        self.close_queue.append(pack)
        self.packs.append(pack)
        self.open_pack = pack
        self.alloc = (self.alloc + 1) % ROB_SLOTS
        self.slots_used += 1

    def job_id_free(self, block):
        """A job's identifier is reused only after the job sixteen places earlier returned it."""
        return block.r != 0 or len(self.job_free) >= block.job.order - 15

    @staticmethod
    def words_of(block):
        """Reorder-buffer words the core writes for a block: those of its K' bits."""
        return 0 if block.job.desc_err else block.words

    def order_core_queue(self, core):
        """Blocks of a pack finish on their core in any order, packs in dispatch order."""
        queue = self.core_queue[core]
        if self.core_word[core] or self.rob_drive[core] is not None or len(queue) < 2:
            return
        head = queue[0].pack
        same = [b for b in queue if b.pack is head]
        if len(same) > 1 and self.rng.random() < 0.5:
            pick = self.rng.choice(same)
            queue.remove(pick)
            queue.insert(0, pick)

    def block_written(self, job, r):
        word = int.from_bytes(self.ram.read(job.status_addr + 32 + 4 * r, 4), "little")
        return word != int.from_bytes(bytes([FILL]) * 4, "little")

    def is_header(self, addr):
        return any(job.status_addr == addr for job in self.jobs)

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1

    async def reset(self, cycles=5):
        dut = self.dut
        for name in ("blk_valid", "rob_valid", "status_valid", "flags_valid", "gen_valid", "abort_valid", "hwb_valid",
                     "sys_bvalid", "close_valid"):
            getattr(dut, name).value = 0
        dut.ram_bready.value = 1
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.sys_awvalid.value) or int(dut.sys_wvalid.value) or int(dut.sys_bready.value):
                self.errors.append("AXI request or BREADY during reset")
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, limit):
        total = len(self.jobs)
        while len(self.job_done) < total or self.hwb_queue or len(self.hwb_done) < len(self.hwb_sent):
            await self.step()
            if self.cycle > limit:
                raise AssertionError(f"watchdog: {len(self.job_done)} of {total} jobs done after {limit} cycles")
        for _ in range(50):
            await self.step()

    # checks

    def check(self):
        errors = list(self.errors)
        mem = self.ram
        if len(self.job_done) != len(self.jobs):
            errors.append(f"{len(self.job_done)} completions for {len(self.jobs)} jobs")
        for order, job in enumerate(self.jobs):
            tag = f"job {order} (id {job.job_id})"
            # output data
            if not job.desc_err:
                expect = np.packbits(self.expected_output_bits(job)[: job.a].astype(np.uint8)).tobytes()
                limit = self.data_limit(job)
                got = mem.read(job.out_addr, job.a // 8 + 64)
                if got[:limit] != expect[:limit]:
                    first = next(i for i in range(limit) if got[i] != expect[i])
                    errors.append(f"{tag}: output byte {first} is {got[first]:#x}, expected {expect[first]:#x}")
                if any(x != FILL for x in got[limit:]):
                    first = next(i for i in range(limit, len(got)) if got[i] != FILL)
                    errors.append(f"{tag}: byte {first} written past the output end ({limit})")
                for block in job.blocks:
                    word = int.from_bytes(mem.read(job.status_addr + 32 + 4 * block.r, 4), "little")
                    expect_word = self.expected_block_word(block)
                    if word != expect_word:
                        errors.append(f"{tag}: block {block.r} word {word:#010x}, expected {expect_word:#010x}")
            else:
                if any(x != FILL for x in mem.read(job.status_addr + 32, 32)):
                    errors.append(f"{tag}: descriptor-error job wrote a block word")
            header = mem.read(job.status_addr, HEADER_BYTES)
            expect = self.expected_header(job)
            if header != expect:
                errors.append(f"{tag}: header {header.hex()} expected {expect.hex()}")
            # completion in job order
            if order < len(self.job_done):
                _, ring, ring_index, tb_pass, error = self.job_done[order]
                exp_pass = (int.from_bytes(expect[0:4], "little") >> 17) & 1
                flags = int.from_bytes(expect[0:4], "little")
                exp_error = int(bool(flags & (0xF << 19) & ~(1 << 23))) or int(job.hdr_error)
                if (ring, ring_index, tb_pass, error) != (job.ring, job.ring_index, exp_pass, exp_error):
                    errors.append(f"{tag}: completion {(ring, ring_index, tb_pass, error)} expected "
                                  f"{(job.ring, job.ring_index, exp_pass, exp_error)}")
            if order < len(self.job_free) and self.job_free[order] != job.job_id:
                errors.append(f"{tag}: identifier {self.job_free[order]} returned")
        exp_jobend = [(j.job_id, (int.from_bytes(self.expected_header(j)[0:4], "little") >> 17) & 1)
                      for j in self.jobs if j.harq_en and not j.desc_err and any(not b.skip for b in j.blocks)]
        if self.jobend != exp_jobend:
            errors.append(f"job ends {self.jobend}, expected {exp_jobend}")
        exp_wr_err = sorted(j.ring for j in self.jobs if j.wr_error or j.hdr_error)
        if sorted(self.wr_err) != exp_wr_err:
            errors.append(f"write errors on rings {self.wr_err}, expected {exp_wr_err}")
        if self.rob_free != len(self.packs):
            errors.append(f"{self.rob_free} slots returned for {len(self.packs)} packs")
        if self.close_queue:
            errors.append(f"{len(self.close_queue)} closes not taken")
        errors += self.check_header_order()
        return errors

    def check_header_order(self):
        errors = []
        issued = [job for _, job in self.hdr_issue]
        if issued != [job.job_id for job in self.jobs]:
            errors.append(f"header issue reported for jobs {issued}, expected {[j.job_id for j in self.jobs]}")
        for order, job in enumerate(self.jobs):
            headers = [i for i, aw in enumerate(self.aw_log) if aw["addr"] == job.status_addr]
            if len(headers) != 1:
                errors.append(f"job {job.job_id}: {len(headers)} header writes")
                continue
            header = self.aw_log[headers[0]]
            if order < len(self.hdr_issue) and self.hdr_issue[order][0] >= header["start"]:
                errors.append(f"job {job.job_id}: header issue reported at cycle {self.hdr_issue[order][0]}, "
                              f"its AW offered at cycle {header['start']}")
            data_end = job.out_addr + job.a // 8
            for aw in self.aw_log[: headers[0]]:
                mine = job.out_addr <= aw["addr"] < data_end or \
                    job.status_addr + 32 <= aw["addr"] < job.status_addr + 32 + 4 * 256
                if mine and (aw["b"] is None or aw["b"] >= header["start"]):
                    errors.append(f"job {job.job_id}: header at cycle {header['start']} before the response "
                                  f"of the write at {aw['addr']:#x} (cycle {aw['b']})")
        return errors


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    env = Env(dut, seed, **kwargs)
    await env.reset()
    return env


def finish(env):
    errors = env.check()
    for line in errors[:40]:
        env.dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"


@cocotb.test()
async def test_drain_order(dut):
    env = await start(dut, 11)
    env.add_job(24, bg2=True)
    env.add_job(1000, harq_en=True)
    env.add_job(3816)
    env.add_job(3832, bg2=False)
    env.add_job(4000, bg2=True, harq_en=True)
    env.add_job(20016, corrupt=True)
    env.add_job(1200, desc_err=True)
    env.add_job(8424, harq_en=True, out_addr=0x7FC0)
    env.add_job(4000, bg2=True, corrupt=True)
    env.add_job(12000, bg2=True)
    env.add_job(200, desc_err=True)
    env.add_job(16848, out_addr=0x5C000 - 0x20)
    for index in range(6):
        env.hwb_queue.append((200 + 500 * index, 0x3F0000 + 0x44 * index, 0x1000 + index))
    await env.run(200_000)
    for index, (_, addr, value) in enumerate(env.hwb_sent):
        got = int.from_bytes(env.ram.read(addr, 4), "little")
        if got != value:
            env.errors.append(f"head write {index}: {got:#x} at {addr:#x}, expected {value:#x}")
    if env.hwb_done != [0] * len(env.hwb_sent):
        env.errors.append(f"head write responses {env.hwb_done}")
    finish(env)


@cocotb.test()
async def test_header_after_responses(dut):
    env = await start(dut, 23, backpressure=0.1, data_extra=500)
    for _ in range(10):
        env.add_job(env.rng.choice([24, 96, 504, 1000, 3816, 4000]), bg2=env.rng.random() < 0.5, flags=False)
    await env.run(200_000)
    finish(env)


@cocotb.test()
async def test_abort(dut):
    env = await start(dut, 37)
    env.add_job(1000)

    # aborted before any status: every block aborted, no data
    whole = env.add_job(20016, harq_en=True)
    whole.aborted_from = 0
    for block in whole.blocks:
        block.status_hold = lambda e, j=whole: j.abort_sent
    env.aborts.append((lambda e, j=whole: all(b.dispatched_at >= 0 for b in j.blocks[:1]), whole))

    # aborted after the first block's word is written
    mid = env.add_job(33672)
    mid.aborted_from = 1

    env.aborts.append((lambda e, j=mid: e.block_written(j, 0), mid))
    for block in mid.blocks[1:]:
        block.status_hold = lambda e, j=mid: j.abort_sent
    env.add_job(4000, bg2=True)

    # a core that stops a block reports it aborted
    stopped = env.add_job(16848)
    stopped.aborted_from = 1
    stopped.blocks[1].core_aborted = 1
    for block in stopped.blocks[1:]:
        block.status_hold = lambda e, j=stopped: j.abort_sent
    env.aborts.append((lambda e, j=stopped: j.blocks[1].words_done and e.block_written(j, 0), stopped))

    # aborted while the job waits in the queue: every block is skipped
    queued = env.add_job(8424)
    queued.aborted_from = 0
    queued.blocks[0].dispatch_hold = lambda e, j=queued: j.abort_sent
    env.aborts.append((lambda e, j=queued: e.queue and e.queue[0] is j.blocks[0], queued))
    env.add_job(96, bg2=True)
    await env.run(200_000)
    finish(env)


@cocotb.test()
async def test_write_errors(dut):
    env = await start(dut, 41)
    env.add_job(1000)
    data = env.add_job(20016)
    data.wr_error = True
    env.error_addrs.add(data.out_addr + 32 * 16)
    status = env.add_job(4000, bg2=True)
    status.wr_error = True
    env.error_addrs.add(status.status_addr + 32)
    header = env.add_job(3816)
    header.hdr_error = True
    env.error_addrs.add(header.status_addr)
    env.add_job(24, bg2=True)
    env.hwb_queue.append((100, 0x3F0000, 0x55))
    env.error_addrs.add(0x3F0000 & ~31)
    await env.run(200_000)
    if env.hwb_done != [1]:
        env.errors.append(f"head write responses {env.hwb_done}, expected one error")
    finish(env)


@cocotb.test()
async def test_throughput(dut):
    env = await start(dut, 53, backpressure=0.0, b_latency=50)
    job = env.add_job(67368, flags=False)
    for block in job.blocks:
        block.status_hold = lambda e, j=job: all(b.words_done for b in j.blocks)
    await env.run(200_000)
    finish(env)
    data_end = job.out_addr + job.a // 8
    cycles = iter(env.w_cycles)
    data_cycles = []
    for aw in env.aw_log:
        beats = [next(cycles) for _ in range(aw["len"])]
        if job.out_addr <= aw["addr"] < data_end:
            data_cycles += beats
    span = data_cycles[-1] - data_cycles[0] + 1
    beats = len(data_cycles)
    rate = beats / span
    dut._log.info("output: %d data beats in %d cycles (%.3f per cycle)", beats, span, rate)
    assert rate >= 0.9, f"output rate {rate:.3f} beats per cycle"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await start(dut, 67)
    env.add_job(20016)
    env.add_job(4000, bg2=True)
    for _ in range(700):
        await env.step()
    await env.reset(cycles=3)
    env.clear(68)
    env.ram.write(0, bytes([FILL]) * MEM_SIZE)
    env.add_job(1000)
    env.add_job(8424, harq_en=True)
    await env.run(env.cycle + 200_000)
    finish(env)


# packing


def small_jobs(env, count, sizes=(24, 40, 100, 200, 472, 1000, 1700, 3816), multi=0.1):
    """One-block jobs of the sizes that packs hold, and now and then a job of two blocks."""
    for _ in range(count):
        if env.rng.random() < multi:
            env.add_job(env.rng.choice([4000, 5000]), bg2=True, harq_en=env.rng.random() < 0.3)
        else:
            env.add_job(env.rng.choice(sizes), bg2=env.rng.random() < 0.5, harq_en=env.rng.random() < 0.3,
                        corrupt=env.rng.random() < 0.1)


def pack_sizes(env):
    sizes = {}
    for pack in env.packs:
        key = (1 << pack.slots_log, len(pack.blocks))
        sizes[key] = sizes.get(key, 0) + 1
    return sizes


@cocotb.test()
async def test_packed_mixed(dut):
    """Packs of mixed S and block counts, the close before, right after or long after the blocks,
    blocks of a pack finishing in any order, with flags and a status entry per block."""
    env = await start(dut, 71)
    env.max_log = 3
    env.join = 0.95
    env.close_modes = ("before", "after", "late")
    small_jobs(env, 16, sizes=(24, 40, 100, 200), multi=0)
    small_jobs(env, 44, sizes=(24, 40, 100, 200, 472, 1000, 1700, 3816))
    await env.run(400_000)
    sizes = pack_sizes(env)
    dut._log.info("packs by (S, blocks): %s", sorted(sizes.items()))
    assert {s for s, _ in sizes} == {1, 2, 4, 8}, f"pack sizes {sizes}"
    assert (8, 8) in sizes and any(n < s for s, n in sizes)
    finish(env)


@cocotb.test()
async def test_packed_close_order(dut):
    """Closes that arrive before any block of their pack and closes that arrive after every block
    of it has drained; the reorder slot returns only then, in dispatch order."""
    env = await start(dut, 72, backpressure=0.0, b_latency=50)
    env.max_log = 3
    env.join = 1.0
    env.close_modes = ("before", "drained")
    small_jobs(env, 40, sizes=(24, 100, 200, 472))
    original = env.form_pack

    def form_pack(now):
        original(now)
        pack = env.open_pack
        if pack.close_mode == "drained":
            pack.close_at = None
            env.delayed.append(pack)

    env.delayed = []
    env.form_pack = form_pack

    async def release():
        while True:
            await RisingEdge(dut.clk)
            for pack in list(env.delayed):
                written = all(b.skip or env.block_written(b.job, b.r) for b in pack.blocks)
                if pack.dispatched == len(pack.blocks) and written:
                    pack.close_at = env.cycle + 20
                    env.delayed.remove(pack)

    cocotb.start_soon(release())
    await env.run(400_000)
    modes = {pack.close_mode for pack in env.packs}
    assert modes == {"before", "drained"}, modes
    finish(env)


@cocotb.test()
async def test_packed_abort(dut):
    """Aborted jobs whose blocks share packs with other jobs' blocks: a job aborted before its
    status, one whose core stopped its block, and one aborted while it waits for dispatch."""
    env = await start(dut, 73)
    env.max_log = 3
    env.join = 1.0
    env.close_modes = ("before", "after")
    small_jobs(env, 6, sizes=(24, 100, 200))
    early = env.add_job(200, harq_en=True)
    early.aborted_from = 0
    early.blocks[0].status_hold = lambda e, j=early: j.abort_sent
    env.aborts.append((lambda e, j=early: j.blocks[0].dispatched_at >= 0, early))
    small_jobs(env, 3, sizes=(24, 100))
    stopped = env.add_job(100)
    stopped.aborted_from = 0
    stopped.blocks[0].core_aborted = 1
    stopped.blocks[0].status_hold = lambda e, j=stopped: j.abort_sent
    env.aborts.append((lambda e, j=stopped: j.blocks[0].words_done, stopped))
    small_jobs(env, 3, sizes=(40, 472))
    queued = env.add_job(200)
    queued.aborted_from = 0
    queued.blocks[0].dispatch_hold = lambda e, j=queued: j.abort_sent
    env.aborts.append((lambda e, j=queued: e.queue and e.queue[0] is j.blocks[0], queued))
    small_jobs(env, 8, sizes=(24, 100, 200))
    await env.run(400_000)
    finish(env)
