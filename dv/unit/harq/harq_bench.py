import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus

from btmodel.ratematch import combine
from btmodel.segment import segment
from cocotbext.axi.constants import AxiResp
from env.axi_mem import SlowAxiRam
from harq_store import buffer_bytes, groups, stored_values, storage_beats, written_buffer

NUM_CORES = 4
ROB_SLOTS = 16
PACK_W = 3
HAZ_ENTRIES = 64
POS_PER_BEAT = 64
ACC_W = 12
HARQ_MEMORY = 1 << 20
SLOT_EMPTY, SLOT_HELD, SLOT_DONE, SLOT_INVALID = range(4)
STATE_NAMES = ("EMPTY", "HELD", "DONE", "INVALID")

# far above the longest gap between handshakes of any test, the 1,500-cycle decodes included
STALL_LIMIT = 20000


def seg_of(a, bg2, g, qm=2):
    seg = segment(a, bg2, g, qm, 1, 0, 0)
    assert not seg.errors, seg.errors
    return seg


@dataclass
class Job:
    """One transport block as the dispatcher and the output unit see it."""

    job: int
    slot: int
    seg: object
    harq_addr: int
    harq_en: bool = True
    new_data: bool = True
    # soft-buffer format and the scale field as the descriptor gives it
    fmt: int = 0
    scale: int = 0
    passes: list = None
    decode_cycles: int = 40
    blocks: list = field(default_factory=list)
    aborted: bool = False
    jobend_sent: bool = False
    gen: int = None

    @property
    def c(self):
        return self.seg.c


@dataclass
class Block:
    job: Job
    r: int
    sums: np.ndarray
    sum_err: bool = False
    passed: bool = False
    gate: object = None
    # filled in by the harness
    rob: int = None
    lane_slot: int = 0
    pack: object = None
    started: bool = False
    # storage beats of the region that read with an error response, for the expected values
    failed_beats: tuple = ()
    core: int = None
    buffer: int = None
    fill: list = field(default_factory=list)
    h: np.ndarray = None
    flags: int = None
    flags_cycle: int = None
    first_fill_cycle: int = None
    last_fill_cycle: int = None
    dispatch_cycle: int = None
    done_cycle: int = None
    released: bool = False
    done: bool = False
    wb_sent: bool = False
    refused: int = 0

    @property
    def seg(self):
        return self.job.seg

    @property
    def beats(self):
        """Storage beats of the block's soft buffer."""
        return storage_beats(self.seg.ncb, self.job.fmt)

    @property
    def groups(self):
        """Groups of 64 positions, the beats of the sum, fill and read-out streams."""
        return groups(self.seg.ncb)

    @property
    def size(self):
        return buffer_bytes(self.seg.ncb, self.job.fmt)

    @property
    def region(self):
        return self.job.harq_addr + self.r * self.size

    @property
    def blkid(self):
        return self.rob << PACK_W | self.lane_slot

    @property
    def region_end(self):
        return self.region + self.beats * POS_PER_BEAT


@dataclass
class Pack:
    """Blocks that share a reorder slot and an input buffer, each in its own lane slot."""

    rob: int
    core: int
    buffer: int
    slots_log: int
    blocks: list = field(default_factory=list)
    closed: bool = False
    releases: int = 0

    @property
    def released(self):
        return self.releases == sum(1 for b in self.blocks if b.job.harq_en)


def random_sums(rng, seg, spread=300):
    s = np.array([rng.randint(-spread, spread) for _ in range(seg.ncb)], dtype=np.int64)
    return s


class ErrorJunkRam(SlowAxiRam):
    """The memory model, except that a read with an error response returns a pattern rather
    than zeros, so that the unit must clear the values of a failed beat itself."""

    JUNK = int.from_bytes(bytes([0x5A, 0xA5, 0x3C, 0xC3]) * 16, "little")

    async def _answer_reads(self):
        while True:
            if not self._read_queue or self._read_queue[0][0] > self.cycle:
                await RisingEdge(self.clock)
                continue
            _, ident, address, beats = self._read_queue.popleft()
            base = address - address % self.byte_lanes
            for beat in range(beats):
                word = base + beat * self.byte_lanes
                r = self.r._transaction_obj()
                r.rid = ident
                r.rlast = beat == beats - 1
                failed = self._in_region(self.read_errors, word, self.byte_lanes)
                r.rresp = AxiResp.SLVERR if failed else AxiResp.OKAY
                r.rdata = self.JUNK if failed else int.from_bytes(self.read(word, self.byte_lanes), "little")
                await self.r.send(r)
            self.reads_open -= 1


class Harness:
    def __init__(self, dut, seed=1, stall=0.1, latency=300, pack_slots=1):
        self.dut = dut
        self.pack_slots = pack_slots
        self.open_pack = None
        self.packs = []
        self.rng = random.Random(seed)
        self.stall = stall
        self.cycle = 0
        self.blocks = []
        self.jobs = []
        self.next_dispatch = 0
        self.rob_next = 0
        self.rob_order = []
        self.rob_block = {}
        self.busy = [[False, False] for _ in range(NUM_CORES)]
        self.core_pointer = 0
        self.sum_index = 0
        self.sum_beat = 0
        self.fill_index = 0
        self.fill_queue = []
        self.decoding = []
        self.wb_queue = []
        self.readout = [[] for _ in range(NUM_CORES)]
        self.gens = {}
        self.flag_log = []
        self.wr_err_log = []
        self.release_log = []
        self.errors = []
        self.pending_aborts = []
        self.pending_clears = []
        self.jobend_log = []
        self.hold_jobend = set()
        self.hold_wb = set()
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        self.mem = ErrorJunkRam(AxiBus.from_prefix(dut, "harq"), dut.clk, dut.rst_n, HARQ_MEMORY,
                                latency=latency, stall=stall, seed=seed, name="harq")
        self._idle_inputs()

    def _idle_inputs(self):
        d = self.dut
        for name in ("blk_valid", "sum_valid", "sum_last", "sum_err", "wb_valid", "wb_cancel",
                     "wb_aborted", "jobend_valid", "jobend_pass", "abort_valid", "slot_clear",
                     "wbrd_valid", "wbrd_last", "wbrd_start_ready", "fill_ready", "slot_sel",
                     "slot_clear_slot", "abort_job", "jobend_job", "wb_blk", "wb_core", "wb_buffer",
                     "sum", "wbrd_data"):
            getattr(d, name).value = 0
        for name in ("blk_rob", "blk_lane_slot", "blk_slots_log", "blk_core", "blk_buffer", "blk_job", "blk_slot", "blk_r", "blk_c",
                     "blk_first", "blk_harq_en", "blk_new_data", "blk_bg2", "blk_ncb", "blk_kp",
                     "blk_zc", "blk_beats", "blk_groups", "blk_fmt", "blk_scale", "blk_harq_addr"):
            getattr(d, name).value = 0

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # ready low in the first cycle out of reset, high from the second
        self.ready_after_reset = []
        for _ in range(3):
            await ReadOnly()
            self.ready_after_reset.append((int(self.dut.harq_rready.value), int(self.dut.harq_bready.value)))
            await RisingEdge(self.dut.clk)
        # slot table sweep
        for _ in range(300):
            await RisingEdge(self.dut.clk)

    def add_job(self, job, sums=None, sum_errs=None, gates=None):
        rng = self.rng
        self.jobs.append(job)
        for r in range(job.c):
            s = sums[r] if sums is not None else random_sums(rng, job.seg)
            block = Block(job=job, r=r, sums=s)
            block.passed = job.passes[r] if job.passes else False
            block.sum_err = bool(sum_errs and sum_errs[r])
            block.gate = gates[r] if gates else None
            job.blocks.append(block)
            self.blocks.append(block)
        return job

    # one cycle of every model
    async def run(self, until, limit=200000):
        d = self.dut
        start = self.cycle
        quiet = 0
        while not until():
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: {limit} cycles without finishing")
            if quiet > STALL_LIMIT:
                raise AssertionError(f"watchdog: {STALL_LIMIT} cycles without a handshake")
            self._drive()
            await ReadOnly()
            fires = self._sample()
            quiet = 0 if any(fires.values()) else quiet + 1
            await RisingEdge(d.clk)
            self.cycle += 1
            self._update(fires)
        assert not self.errors, "\n".join(self.errors[:10])

    def _pick_buffer(self):
        for step in range(NUM_CORES):
            core = (self.core_pointer + step) % NUM_CORES
            if not self.busy[core][0]:
                return core, 0
            if not self.busy[core][1]:
                return core, 1
        return None

    def _drive(self):
        d = self.dut
        rng = self.rng

        # an abort counts for dispatch in its own cycle
        d.abort_valid.value = 0
        if self.pending_aborts:
            job = self.pending_aborts.pop(0)
            job.aborted = True
            d.abort_valid.value = 1
            d.abort_job.value = job.job

        # dispatch, blocks of an aborted job are not dispatched
        self.offer = None
        d.blk_valid.value = 0
        while self.next_dispatch < len(self.blocks) and self.blocks[self.next_dispatch].job.aborted:
            self.next_dispatch += 1
        while self.sum_index < self.next_dispatch and self.blocks[self.sum_index].rob is None:
            self.sum_index += 1
        block = self.blocks[self.next_dispatch] if self.next_dispatch < len(self.blocks) else None
        ready = block is not None and not block.job.aborted and (block.gate is None or block.gate(self))
        pack = self.open_pack
        if pack is not None and not (ready and self._joins(pack, block)):
            pack.closed = True
            self._free_buffer(pack)
            self.open_pack = pack = None
        place = None
        if ready and pack is not None:
            place = (pack.rob, len(pack.blocks), pack.core, pack.buffer, pack.slots_log)
        elif ready and len(self.rob_order) < ROB_SLOTS:
            pick = self._pick_buffer()
            if pick:
                slots_log = self.pack_slots.bit_length() - 1
                place = (self.rob_next, 0, pick[0], pick[1], slots_log)
        if place is not None:
            rob, lane_slot, core, buffer, slots_log = place
            job = block.job
            seg = job.seg
            d.blk_valid.value = 1
            d.blk_rob.value = rob
            d.blk_lane_slot.value = lane_slot
            d.blk_slots_log.value = slots_log
            d.blk_core.value = core
            d.blk_buffer.value = buffer
            d.blk_job.value = job.job
            d.blk_slot.value = job.slot
            d.blk_r.value = block.r
            d.blk_c.value = job.c
            d.blk_first.value = int(block.r == 0)
            d.blk_harq_en.value = int(job.harq_en)
            d.blk_new_data.value = int(job.new_data)
            d.blk_bg2.value = int(seg.bg2)
            d.blk_ncb.value = seg.ncb
            d.blk_kp.value = seg.kp
            d.blk_zc.value = seg.zc
            d.blk_beats.value = block.beats
            d.blk_groups.value = block.groups
            d.blk_fmt.value = job.fmt
            d.blk_scale.value = job.scale
            d.blk_harq_addr.value = block.region
            self.offer = (block, place)

        # sums of the block at the head of the order
        d.sum_valid.value = 0
        if self.sum_index < self.next_dispatch and rng.random() >= self.stall:
            block = self.blocks[self.sum_index]
            if block.rob is not None:
                beat = self.sum_beat
                value = 0
                for lane in range(POS_PER_BEAT):
                    k = beat * POS_PER_BEAT + lane
                    s = int(block.sums[k]) if k < block.seg.ncb else 0
                    value |= (s & ((1 << ACC_W) - 1)) << (lane * ACC_W)
                last = beat == block.groups - 1
                d.sum.value = value
                d.sum_valid.value = 1
                d.sum_last.value = int(last)
                d.sum_err.value = int(last and block.sum_err)

        d.fill_ready.value = int(rng.random() >= self.stall)

        # write-back requests, one per cycle in the cycle of the done
        d.wb_valid.value = 0
        if self.wb_queue and self.wb_queue[0].job.job not in self.hold_wb:
            block = self.wb_queue[0]
            job = block.job
            d.wb_valid.value = 1
            d.wb_blk.value = block.blkid
            d.wb_core.value = block.core
            d.wb_buffer.value = block.buffer
            d.wb_cancel.value = int(job.c == 1 and block.passed and not job.aborted)
            d.wb_aborted.value = int(job.aborted)

        # core read-out
        d.wbrd_start_ready.value = sum(1 << c for c in range(NUM_CORES) if rng.random() >= self.stall)
        valid = 0
        last = 0
        data = 0
        for core in range(NUM_CORES):
            if self.readout[core] and rng.random() >= self.stall:
                beats, index = self.readout[core][0]
                valid |= 1 << core
                last |= int(index == len(beats) - 1) << core
                data |= beats[index] << (core * 512)
        d.wbrd_valid.value = valid
        d.wbrd_last.value = last
        d.wbrd_data.value = data

        # job end, abort and clear pulses
        d.jobend_valid.value = 0
        for job in self.jobs:
            if job.jobend_sent or not job.harq_en:
                continue
            if (job.harq_en and job.job not in self.hold_jobend
                    and all(b.done for b in job.blocks if b.rob is not None)
                    and (job.aborted or all(b.rob is not None for b in job.blocks))):
                d.jobend_valid.value = 1
                d.jobend_job.value = job.job
                d.jobend_pass.value = int(not job.aborted and all(b.passed for b in job.blocks))
                self.jobend_now = job
            break
        d.slot_clear.value = 0
        if self.pending_clears:
            d.slot_clear.value = 1
            d.slot_clear_slot.value = self.pending_clears.pop(0)

    def _sample(self):
        d = self.dut
        f = {}
        f["blk"] = self.offer is not None and int(d.blk_ready.value) == 1
        if self.offer is not None and not f["blk"]:
            self.offer[0].refused += 1
        f["sum"] = int(d.sum_valid.value) == 1 and int(d.sum_ready.value) == 1
        f["fill"] = int(d.fill_valid.value) == 1 and int(d.fill_ready.value) == 1
        if f["fill"]:
            f["fill_core"] = int(d.fill_core.value)
            f["fill_data"] = int(d.fill_data.value)
            f["fill_last"] = int(d.fill_last.value)
        f["flags"] = (int(d.flags_blk.value), int(d.flags.value)) if int(d.flags_valid.value) else None
        f["gen"] = (int(d.gen_job.value), int(d.gen.value)) if int(d.gen_valid.value) else None
        f["wb"] = int(d.wb_valid.value) == 1 and int(d.wb_ready.value) == 1
        start_valid = int(d.wbrd_start_valid.value)
        start_ready = int(d.wbrd_start_ready.value)
        f["start"] = [(c, int(d.wbrd_start_buffer.value), int(d.wbrd_start_beats.value),
                       int(d.wbrd_start_slot.value), int(d.wbrd_start_slots_log.value))
                      for c in range(NUM_CORES) if (start_valid & start_ready) >> c & 1]
        rd = int(d.wbrd_valid.value) & int(d.wbrd_ready.value)
        f["readout"] = [c for c in range(NUM_CORES) if rd >> c & 1]
        f["release"] = ((int(d.release_core.value), int(d.release_buffer.value))
                        if int(d.release_valid.value) else None)
        f["wr_err"] = int(d.wr_err_slot.value) if int(d.wr_err_valid.value) else None
        f["jobend"] = int(d.jobend_valid.value) == 1
        return f

    def _update(self, f):
        rng = self.rng
        if f["blk"]:
            block, (rob, lane_slot, core, buffer, slots_log) = self.offer
            block.rob, block.lane_slot, block.core, block.buffer = rob, lane_slot, core, buffer
            block.dispatch_cycle = self.cycle
            if lane_slot == 0:
                self.open_pack = Pack(rob=rob, core=core, buffer=buffer, slots_log=slots_log)
                self.packs.append(self.open_pack)
                self.busy[core][buffer] = True
                self.core_pointer = (core + 1) % NUM_CORES
                self.rob_order.append(self.open_pack)
                self.rob_next = (self.rob_next + 1) % ROB_SLOTS
            block.pack = self.open_pack
            self.open_pack.blocks.append(block)
            if len(self.open_pack.blocks) == self.pack_slots:
                self.open_pack.closed = True
                self.open_pack = None
            self.rob_block[block.blkid] = block
            self.next_dispatch += 1

        if f["sum"]:
            block = self.blocks[self.sum_index]
            self.sum_beat += 1
            if self.sum_beat == block.groups:
                self.sum_beat = 0
                self.sum_index += 1

        if f["fill"]:
            while self.fill_index < len(self.blocks) and self.blocks[self.fill_index].rob is None:
                self.fill_index += 1
            block = self.blocks[self.fill_index]
            if f["fill_core"] != block.core:
                self.errors.append(f"fill beat for core {f['fill_core']}, block on core {block.core}")
            if not block.fill:
                block.first_fill_cycle = self.cycle
            block.fill.append(f["fill_data"])
            last = len(block.fill) == block.groups
            if f["fill_last"] != int(last):
                self.errors.append(f"fill last misplaced in job {block.job.job} block {block.r}")
            if last:
                block.last_fill_cycle = self.cycle
                values = []
                for word in block.fill:
                    raw = word.to_bytes(64, "little")
                    values.extend(np.frombuffer(raw, dtype=np.int8).astype(np.int16))
                block.h = np.array(values[: block.seg.ncb], dtype=np.int16)
                self.fill_index += 1
                delay = block.job.decode_cycles + rng.randint(0, 8)
                self.decoding.append((self.cycle + delay, block))

        if f["flags"] is not None:
            blkid, flags = f["flags"]
            block = self.rob_block.get(blkid)
            if block is None or block.flags is not None:
                self.errors.append(f"unexpected flags for block {blkid >> PACK_W}.{blkid % (1 << PACK_W)}")
            else:
                block.flags = flags
                block.flags_cycle = self.cycle
        if f["gen"] is not None:
            job, gen = f["gen"]
            self.gens.setdefault(job, []).append(gen)

        # decode finished, write-back or buffer free; reorder slots return in order
        finished = [item for item in self.decoding if item[0] <= self.cycle]
        for item in finished:
            self.decoding.remove(item)
            block = item[1]
            block.done = True
            block.done_cycle = self.cycle
            if block.job.harq_en:
                self.wb_queue.append(block)
            self._free_buffer(block.pack)
        if f["wb"]:
            self.wb_queue.pop(0).wb_sent = True
        while self.rob_order and self.rob_order[0].closed and all(b.done for b in self.rob_order[0].blocks):
            self.rob_order.pop(0)

        for core, buffer, beats, slot, slots_log in f["start"]:
            owner = [b for b in self.blocks if b.core == core and b.buffer == buffer and b.done
                     and not b.released and b.job.harq_en and b.lane_slot == slot and not b.started]
            if len(owner) != 1:
                self.errors.append(f"read-out start for core {core} buffer {buffer} slot {slot}"
                                   f" owned by {len(owner)}")
                continue
            block = owner[0]
            block.started = True
            if beats != block.groups:
                self.errors.append(f"read-out of {beats} beats, block has {block.groups} groups")
            if slots_log != block.pack.slots_log:
                self.errors.append(f"read-out with slots_log {slots_log}, pack has {block.pack.slots_log}")
            words = []
            for word in block.fill:
                raw = bytearray(word.to_bytes(64, "little"))
                words.append(raw)
            # bytes from Ncb on carry junk, the unit must write them as 0
            flat = bytearray(b"".join(words))
            for k in range(block.seg.ncb, len(flat)):
                flat[k] = 0x5A
            words = [int.from_bytes(flat[i * 64:(i + 1) * 64], "little") for i in range(block.groups)]
            self.readout[core].append((words, 0))
        for core in f["readout"]:
            words, index = self.readout[core][0]
            if index + 1 == len(words):
                self.readout[core].pop(0)
            else:
                self.readout[core][0] = (words, index + 1)

        if f["release"] is not None:
            core, buffer = f["release"]
            owner = [p for p in self.packs if p.core == core and p.buffer == buffer and not p.released]
            if not self.busy[core][buffer] or len(owner) != 1:
                self.errors.append(f"release of free buffer {core}.{buffer}")
            else:
                pack = owner[0]
                pack.releases += 1
                if pack.released:
                    for block in pack.blocks:
                        block.released = True
                self._free_buffer(pack)
            self.release_log.append((self.cycle, core, buffer))
        if f["wr_err"] is not None:
            self.wr_err_log.append((self.cycle, f["wr_err"]))
        if f["jobend"]:
            self.jobend_now.jobend_sent = True
            self.jobend_log.append((self.cycle, self.jobend_now.job))

    def _joins(self, pack, block):
        """A block joins the open pack unless it is full or would read what a block of the pack writes."""
        if len(pack.blocks) >= self.pack_slots:
            return False
        if block.job.harq_en and not block.job.new_data:
            for other in pack.blocks:
                if other.job.harq_en and other.region < block.region_end and block.region < other.region_end:
                    return False
        return True

    def _free_buffer(self, pack):
        """The buffer is free once its pack is closed, every block done and every HARQ block released."""
        if pack.closed and all(b.done for b in pack.blocks) and pack.released:
            self.busy[pack.core][pack.buffer] = False

    def all_done(self):
        return self.next_dispatch == len(self.blocks) and all(
            (b.rob is None) or (b.done and (b.released or not b.job.harq_en)) for b in self.blocks
        ) and all(j.jobend_sent or not j.harq_en for j in self.jobs) and self.mem.idle() and not self.wb_queue

    async def finish(self, limit=200000):
        await self.run(self.all_done, limit)
        for _ in range(20):
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def slot_info(self, slot):
        d = self.dut
        d.slot_sel.value = slot
        for _ in range(3):
            await RisingEdge(d.clk)
        await ReadOnly()
        info = (int(d.slot_state.value), int(d.slot_gen.value), int(d.slot_rec_valid.value),
                int(d.slot_rec_c.value), int(d.slot_rec_ncb.value), int(d.slot_rec_fmt.value),
                int(d.slot_rec_scale.value))
        await RisingEdge(d.clk)
        return info

    def region_bytes(self, block):
        return np.frombuffer(self.mem.read(block.region, block.size), dtype=np.int8)

    def store(self, block, raw):
        """Places a soft buffer in the block's region, as if an earlier write-back had left it."""
        assert len(raw) == block.size
        self.mem.write(block.region, raw)


class ViewWatch:
    """Cycle count and the slot view in every cycle out of reset, with a hook for each cycle and each reset."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sels = {}
        self.views = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            now = self.cycle
            if not int(dut.rst_n.value):
                self.in_reset()
                continue
            self.sels[now] = int(dut.slot_sel.value)
            self.views[now] = (int(dut.slot_state.value), int(dut.slot_gen.value), int(dut.slot_rec_valid.value),
                               int(dut.slot_rec_c.value), int(dut.slot_rec_ncb.value))
            self.sample(now)

    def in_reset(self):
        pass

    def sample(self, now):
        pass

    def viewing(self, slot, now):
        """The view of cycle now is of the slot, selected there for the last three cycles."""
        return now in self.views and all(self.sels.get(now - back) == slot for back in range(3))


class JobEndWatch(ViewWatch):
    """Job ends and write responses at the ports, besides the view."""

    def __init__(self, dut):
        self.ends = {}
        self.responses = []
        super().__init__(dut)

    def sample(self, now):
        dut = self.dut
        if int(dut.jobend_valid.value):
            self.ends[int(dut.jobend_job.value)] = now
        if int(dut.harq_bvalid.value) and int(dut.harq_bready.value):
            self.responses.append(now)

    def shown(self, slot, state, since):
        """First cycle from since on in which the view, on the slot for three cycles, reads state."""
        for now in sorted(self.views):
            if now >= since and self.views[now][0] == state and self.viewing(slot, now):
                return now
        return None


def stored_for(block, prev_h):
    """What the block reads back of the buffer that combined values prev_h were written as."""
    job, ncb = block.job, block.seg.ncb
    raw = written_buffer(prev_h, job.fmt, job.scale, ncb)
    return stored_values(raw, job.fmt, job.scale, ncb, block.failed_beats)


def expected_h(block, prev_h=None, stored=None):
    """Combined values of a block, from the values it reads back, or from nothing."""
    if stored is None and prev_h is not None:
        stored = stored_for(block, prev_h)
    return combine(stored, block.sums, block.seg)


def check_fill(block, prev_h=None, stored=None):
    want = expected_h(block, prev_h, stored)
    got = block.h
    assert got is not None, f"job {block.job.job} block {block.r} never filled"
    bad = np.nonzero(want != got)[0]
    if bad.size:
        k = bad[0]
        read = None
        if stored is not None or prev_h is not None:
            read = (stored if stored is not None else stored_for(block, prev_h))[k]
        raise AssertionError(f"job {block.job.job} block {block.r}: {bad.size} positions differ, first {k}"
                             f" want {want[k]} got {got[k]} stored {read} sum {block.sums[k]}"
                             f" positions {bad[:12].tolist()}")
    return want


FLAG_BUS, FLAG_RD, FLAG_COMBINED, FLAG_RESTARTED = 8, 4, 2, 1


def check_flags(block, bus=0, rd=0, combined=0, restarted=0):
    want = bus * FLAG_BUS | rd * FLAG_RD | combined * FLAG_COMBINED | restarted * FLAG_RESTARTED
    assert block.flags == want, f"job {block.job.job} block {block.r}: flags {block.flags:04b}, want {want:04b}"
    assert block.flags_cycle <= block.last_fill_cycle, "flags after the last fill beat"


def check_region(harness, block, h):
    job = block.job
    want = np.frombuffer(written_buffer(h, job.fmt, job.scale, block.seg.ncb), dtype=np.int8)
    got = harness.region_bytes(block)
    bad = np.nonzero(want != got)[0]
    assert bad.size == 0, (f"job {block.job.job} block {block.r} region: {bad.size} bytes differ, first {bad[0]}"
                           f" want {want[bad[0]]} got {got[bad[0]]}")
