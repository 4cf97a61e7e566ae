"""Per-cycle driver of the bt_enc_rm bench: buffer writer, record hand-over, and the two output streams."""

import random
from collections import deque
from dataclasses import dataclass

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from enc_rm_model import buffer_words, random_buffer, rate_match

PERIOD_NS = 2.5
BEAT_BITS = 64
JOB_SLOTS = 16


@dataclass
class Block:
    """One handed-over record and what the unit must give for it."""

    name: str
    params: object
    job: int
    r: int
    drop: bool = False
    aborted: bool = False
    words: list = None
    expected: np.ndarray = None

    @property
    def dropped(self):
        return self.drop or self.aborted


def make_block(name, params, rng, job=0, r=0, drop=False, aborted=False):
    params.check()
    d = random_buffer(params, rng)
    block = Block(name, params, job, r, drop, aborted)
    if not drop:
        block.words = buffer_words(d)
        block.expected = rate_match(d, params)
    return block


class Bench:
    def __init__(self, dut, seed, write_gap=0.0, blk_stall=0.0, bits_stall=0.0):
        self.dut = dut
        self.gaps = random.Random(seed)
        self.noise = random.Random(seed + 1)
        self.write_gap = write_gap
        self.blk_stall = blk_stall
        self.bits_stall = bits_stall
        self.clock_started = False
        self.cycle = 0
        self.aborted_jobs = 0
        self.clear()

    def clear(self):
        self.to_write = deque()
        self.writing = None
        self.word = 0
        self.blk_expect = deque()
        self.bits_expect = deque()
        self.received = []
        self.done = []
        self.beat_log = []

    def add(self, block):
        if block.aborted:
            self.aborted_jobs |= 1 << block.job
        self.to_write.append(block)
        self.blk_expect.append(block)

    async def start_clock(self):
        if not self.clock_started:
            Clock(self.dut.i_clk, PERIOD_NS, unit="ns").start()
            self.clock_started = True

    async def reset(self, cycles=4):
        await self.start_clock()
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.i_cb_we.value = 0
        dut.i_cb_waddr.value = 0
        dut.i_cb_wdata.value = 0
        dut.i_cb_push.value = 0
        dut.i_blk_ready.value = 0
        dut.i_bits_ready.value = 0
        dut.i_aborted.value = self.aborted_jobs
        for name in ("i_kp", "i_zc", "i_f", "i_ncb", "i_k0", "i_qm", "i_e", "i_r", "i_job", "i_drop"):
            getattr(dut, name).value = 0
        dut.i_noise.value = self.noise.getrandbits(64)

    def drive_record(self, block):
        dut = self.dut
        p = block.params
        dut.i_kp.value = p.kp
        dut.i_zc.value = p.zc
        dut.i_f.value = p.f
        dut.i_ncb.value = p.ncb
        dut.i_k0.value = p.k0
        dut.i_qm.value = p.qm
        dut.i_e.value = p.e
        dut.i_r.value = block.r
        dut.i_job.value = block.job
        dut.i_drop.value = int(block.drop)

    def step_writer(self):
        """Writes the next block's words while a buffer is free, then pushes its record; returns the action."""
        dut = self.dut
        dut.i_cb_we.value = 0
        dut.i_cb_push.value = 0
        if self.writing is None:
            if not self.to_write or not int(dut.o_cb_free.value):
                return None
            self.writing = self.to_write.popleft()
            self.word = 0
        block = self.writing
        if self.gaps.random() < self.write_gap:
            return None
        words = block.words or []
        if self.word < len(words):
            dut.i_cb_we.value = 1
            dut.i_cb_waddr.value = self.word
            dut.i_cb_wdata.value = words[self.word]
            self.word += 1
            return "write"
        dut.i_cb_push.value = 1
        self.drive_record(block)
        dut.i_noise.value = self.noise.getrandbits(64)
        self.writing = None
        return "push"

    def step_outputs(self):
        """Samples both streams and draws the ready of the next edge."""
        dut = self.dut
        blk_ready = self.gaps.random() >= self.blk_stall
        bits_ready = self.gaps.random() >= self.bits_stall
        dut.i_blk_ready.value = int(blk_ready)
        dut.i_bits_ready.value = int(bits_ready)
        if int(dut.o_blk_valid.value) and blk_ready:
            self.take_blk()
        if int(dut.o_bits_valid.value) and bits_ready:
            self.take_beat()

    def take_blk(self):
        dut = self.dut
        assert self.blk_expect, "record with none expected"
        assert not self.bits_expect, "record offered before the previous block's last bit"
        block = self.blk_expect.popleft()
        got = (int(dut.o_blk_e.value), int(dut.o_blk_r.value), int(dut.o_blk_job.value), int(dut.o_blk_drop.value))
        want = (block.params.e, block.r, block.job, int(block.dropped))
        assert got == want, f"{block.name}: record (E, r, job, drop) {got}, expected {want}"
        if block.dropped:
            self.done.append(block)
        else:
            self.bits_expect.append(block)
            self.received = []

    def take_beat(self):
        dut = self.dut
        assert self.bits_expect, "bit beat with no block expected"
        block = self.bits_expect[0]
        count = int(dut.o_bits_count.value)
        last = int(dut.o_bits_last.value)
        assert 1 <= count <= BEAT_BITS, f"{block.name}: beat of {count} bits"
        value = int(dut.o_bits.value)
        bits = np.array([(value >> i) & 1 for i in range(count)], dtype=np.uint8)
        self.received.append(bits)
        self.beat_log.append((self.cycle, block.name, count, last))
        have = sum(b.size for b in self.received)
        assert have <= block.params.e, f"{block.name}: {have} bits, more than E = {block.params.e}"
        if last:
            got = np.concatenate(self.received)
            assert got.size == block.params.e, f"{block.name}: last beat after {got.size} of {block.params.e} bits"
            if not np.array_equal(got, block.expected):
                first = int(np.flatnonzero(got != block.expected)[0])
                raise AssertionError(f"{block.name}: bit {first} of {got.size} differs")
            self.bits_expect.popleft()
            self.done.append(block)
        else:
            assert have < block.params.e, f"{block.name}: E bits without the last flag"

    def all_done(self):
        return not self.blk_expect and not self.bits_expect and not self.to_write and self.writing is None

    async def run(self, limit, stop_after=None):
        """Runs until every block is checked, or stop_after cycles; a cycle watchdog ends a hang."""
        dut = self.dut
        start = self.cycle
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            dut.i_aborted.value = self.aborted_jobs
            if self.all_done():
                dut.i_blk_ready.value = 0
                dut.i_bits_ready.value = 0
                dut.i_cb_we.value = 0
                dut.i_cb_push.value = 0
                await RisingEdge(dut.i_clk)
                return
            assert self.cycle - start < limit, f"watchdog: {len(self.done)} blocks done after {limit} cycles"
            self.step_outputs()
            self.step_writer()
            if stop_after is not None and self.cycle - start >= stop_after:
                return
