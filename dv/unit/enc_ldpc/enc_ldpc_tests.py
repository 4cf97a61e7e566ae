import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from btmodel.tables import INFO_COLS, LIFTING_SIZES, set_index
from ldpc_model import circular_buffer_words, encode, info_column_values, syndrome_zero

WATCHDOG_CYCLES = 20_000
ENCODE_TIME_LIMIT = {False: 316, True: 197}
JOB_SLOTS = 16


class Block:
    def __init__(self, rng, bg2, zc, tag, job=0, drop=False, aborted=False, zero_info=False):
        self.bg2 = bg2
        self.zc = zc
        self.ils = set_index(zc)
        self.tag = tag
        self.job = job
        self.drop = drop
        self.aborted = aborted
        size = INFO_COLS[bg2] * zc
        if zero_info:
            self.info = np.zeros(size, dtype=np.int8)
        else:
            self.info = np.array([rng.getrandbits(1) for _ in range(size)], dtype=np.int8)
        self.columns = info_column_values(self.info, bg2, zc)
        self.words = None
        if not (drop or aborted):
            codeword = encode(self.info, bg2, zc, self.ils)
            assert syndrome_zero(codeword, bg2, zc, self.ils), \
                f"model codeword fails the parity check (bg2 {bg2}, Zc {zc})"
            self.words = circular_buffer_words(codeword, bg2, zc)


class Bench:
    def __init__(self, dut, seed, info_gap=0.0, pop_delay=(0, 0)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.info_gap = info_gap
        self.pop_delay = pop_delay
        self.cycle = 0
        self.in_reset = True
        self.to_send = deque()
        self.expected = deque()
        self.writes = {0: [], 1: []}
        self.done = 0
        self.errors = []
        self.aborted_jobs = set()
        self.first_read = None
        self.last_write = None
        self.times = []
        self.timing_block = None
        dut.rst_n.value = 0
        dut.info_we.value = 0
        dut.info_col.value = 0
        dut.info_wdata.value = 0
        dut.info_push.value = 0
        dut.push_bg2.value = 0
        dut.push_zc.value = 2
        dut.push_ils.value = 0
        dut.push_job.value = 0
        dut.push_tag.value = 0
        dut.push_drop.value = 0
        dut.aborted.value = 0
        dut.cb_pop.value = 0
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
        cocotb.start_soon(self._producer())
        cocotb.start_soon(self._consumer())
        cocotb.start_soon(self._monitor())

    async def reset(self, cycles=6):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.to_send.clear()
        self.expected.clear()
        self.writes = {0: [], 1: []}
        self.aborted_jobs.clear()
        self.dut.aborted.value = 0
        self.first_read = None
        self.last_write = None
        self.dut.rst_n.value = 1
        self.in_reset = False

    def add(self, block):
        self.to_send.append(block)
        self.expected.append(block)
        if block.aborted:
            self.aborted_jobs.add(block.job)
            self._drive_aborted()

    def _drive_aborted(self):
        value = 0
        for job in self.aborted_jobs:
            value |= 1 << job
        self.dut.aborted.value = value

    async def _producer(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.info_we.value = 0
            dut.info_push.value = 0
            if self.in_reset or not self.to_send:
                continue
            if not int(dut.info_free.value):
                continue
            block = self.to_send.popleft()
            # every info column of the base graph, except for a dropped record
            if not block.drop:
                column = 0
                while column < len(block.columns):
                    if self.info_gap and self.rng.random() < self.info_gap:
                        dut.info_we.value = 0
                    else:
                        dut.info_we.value = 1
                        dut.info_col.value = column
                        dut.info_wdata.value = block.columns[column]
                        column += 1
                    await RisingEdge(dut.clk)
                    if self.in_reset:
                        break
                dut.info_we.value = 0
                if self.in_reset:
                    continue
            dut.info_push.value = 1
            dut.push_bg2.value = int(block.bg2)
            dut.push_zc.value = block.zc
            dut.push_ils.value = block.ils
            dut.push_job.value = block.job
            dut.push_tag.value = block.tag
            dut.push_drop.value = int(block.drop)
            # the hand-over flags move one edge after the push
            await RisingEdge(dut.clk)
            dut.info_push.value = 0

    async def _consumer(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.cb_pop.value = 0
            if self.in_reset or not int(dut.cb_full.value):
                continue
            low, high = self.pop_delay
            for _ in range(self.rng.randint(low, high)):
                await RisingEdge(dut.clk)
                if self.in_reset:
                    break
            if self.in_reset:
                continue
            self._check(int(dut.cb_rbuf.value), int(dut.cb_tag.value), int(dut.cb_drop.value))
            dut.cb_pop.value = 1
            await RisingEdge(dut.clk)
            dut.cb_pop.value = 0

    def _check(self, buffer, tag, drop):
        if not self.expected:
            self.errors.append(f"record {tag} with no block expected")
            return
        block = self.expected.popleft()
        writes = self.writes[buffer]
        self.writes[buffer] = []
        self.done += 1
        if tag != block.tag:
            self.errors.append(f"record {tag} where block {block.tag} was expected")
            return
        if block.drop or block.aborted:
            if not drop:
                self.errors.append(f"block {tag} not passed as dropped")
            if writes:
                self.errors.append(f"dropped block {tag} wrote {len(writes)} words")
            return
        if drop:
            self.errors.append(f"block {tag} dropped")
            return
        addresses = [address for address, _ in writes]
        if addresses != list(range(len(block.words))):
            self.errors.append(f"block {tag} (bg2 {block.bg2}, Zc {block.zc}) wrote words "
                               f"{addresses[:8]}... ({len(addresses)}), expected 0 to {len(block.words) - 1}")
            return
        for address, data in writes:
            if data != block.words[address]:
                self.errors.append(f"block {tag} (bg2 {block.bg2}, Zc {block.zc}, set {block.ils}) "
                                   f"word {address} differs")
                return

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if self.in_reset or not int(dut.rst_n.value):
                continue
            if int(dut.info_re.value) and self.first_read is None:
                self.first_read = self.cycle
            if int(dut.cb_we.value):
                self.writes[int(dut.cb_wbuf.value)].append(
                    (int(dut.cb_waddr.value), int(dut.cb_wdata.value)))
                self.last_write = self.cycle

    async def run(self, limit=WATCHDOG_CYCLES):
        """Waits for every expected block, with a watchdog on progress."""
        last_done, last_cycle = self.done, self.cycle
        while self.expected:
            await RisingEdge(self.dut.clk)
            if self.done != last_done:
                last_done, last_cycle = self.done, self.cycle
            assert self.cycle - last_cycle < limit, \
                f"watchdog: no block finished in {limit} cycles, {len(self.expected)} left"
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        assert not self.errors, "; ".join(self.errors[:5])


def all_sizes():
    return [(bg2, zc) for bg2 in (False, True) for zc in LIFTING_SIZES]


@cocotb.test()
async def test_access_after_reset(dut):
    """A block pushed in the first cycle after reset, at the smallest lifting size."""
    bench = Bench(dut, seed=11)
    await bench.reset()
    bench.add(Block(bench.rng, False, 2, tag=1))
    bench.add(Block(bench.rng, True, 2, tag=2))
    await bench.run()


@cocotb.test()
async def test_every_lifting_size(dut):
    """Both base graphs at every lifting size, so every set, back to back."""
    bench = Bench(dut, seed=21)
    await bench.reset()
    for tag, (bg2, zc) in enumerate(all_sizes()):
        bench.add(Block(bench.rng, bg2, zc, tag=tag % 256))
    await bench.run()
    assert bench.done == len(all_sizes())


@cocotb.test()
async def test_backpressure(dut):
    """Random sizes with gaps in the info writes and random periods without a free buffer."""
    bench = Bench(dut, seed=31, info_gap=0.3, pop_delay=(0, 400))
    await bench.reset()
    sizes = all_sizes()
    for tag in range(40):
        bg2, zc = bench.rng.choice(sizes)
        bench.add(Block(bench.rng, bg2, zc, tag=tag))
    await bench.run()


@cocotb.test()
async def test_dropped_and_aborted(dut):
    """Dropped records and records of aborted jobs pass without writes between encoded ones."""
    bench = Bench(dut, seed=41, pop_delay=(0, 30))
    await bench.reset()
    for tag in range(40):
        bg2 = bench.rng.random() < 0.5
        zc = bench.rng.choice(LIFTING_SIZES)
        kind = bench.rng.random()
        if kind < 0.25:
            bench.add(Block(bench.rng, bg2, zc, tag=tag, job=1, drop=True))
        elif kind < 0.45:
            bench.add(Block(bench.rng, bg2, zc, tag=tag, job=2 + tag % 3, aborted=True))
        else:
            bench.add(Block(bench.rng, bg2, zc, tag=tag, job=5 + tag % 4))
    await bench.run()


@cocotb.test()
async def test_reset_mid_block(dut):
    """Reset while a large block is encoded, then blocks from the first cycle after reset."""
    bench = Bench(dut, seed=51, pop_delay=(0, 20))
    await bench.reset()
    bench.add(Block(bench.rng, False, 384, tag=1))
    bench.add(Block(bench.rng, True, 352, tag=2))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if int(dut.busy.value) and bench.first_read is not None and bench.cycle - bench.first_read > 120:
            break
    assert int(dut.busy.value), "block did not start"
    await bench.reset()
    assert not int(dut.busy.value), "busy after reset"
    bench.add(Block(bench.rng, False, 384, tag=3))
    bench.add(Block(bench.rng, True, 2, tag=4))
    bench.add(Block(bench.rng, False, 208, tag=5))
    await bench.run()


@cocotb.test()
async def test_encode_time(dut):
    """Cycles from the first info-column read to the last circular-buffer word at Zc = 384."""
    bench = Bench(dut, seed=61)
    await bench.reset()
    results = {}
    for tag, bg2 in enumerate((False, True, False, True)):
        bench.first_read = None
        bench.last_write = None
        bench.add(Block(bench.rng, bg2, 384, tag=tag))
        await bench.run()
        cycles = bench.last_write - bench.first_read + 1
        results.setdefault(bg2, []).append(cycles)
    for bg2, cycles in results.items():
        name = "BG2" if bg2 else "BG1"
        dut._log.info(f"encode time {name} Zc 384: {cycles[0]} cycles (limit {ENCODE_TIME_LIMIT[bg2]})")
        assert max(cycles) <= ENCODE_TIME_LIMIT[bg2], \
            f"{name} encode time {max(cycles)} cycles above {ENCODE_TIME_LIMIT[bg2]}"
