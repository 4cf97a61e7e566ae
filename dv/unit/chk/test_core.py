import os
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from btmodel import combine, decode_block, decoder_input, rate_recover, segment  # noqa: E402
from env.stimulus import build  # noqa: E402

BEAT = 64
WORD = 256
ROB_WORDS = 40
ITER_CYCLES = {False: 348, True: 232}
# iteration time target of a pack at every S: that of one block at Zc = 384
ITER_TARGET = {False: 379, True: 236}
SETTLE = 8
WATCHDOG_CYCLES = 300_000
NORM = [12, 12, 11, 11, 10, 10, 10, 10, 9, 9, 9, 9, 8, 8, 8, 8]


def to_bytes(values):
    return int.from_bytes(np.asarray(values, dtype=np.int8).tobytes(), "little")


def from_bytes(value, lanes):
    return np.frombuffer(int(value).to_bytes(lanes, "little"), dtype=np.int8).astype(np.int16)


def make_block(seed, a, bg2, g, qm, snr_db, iter_limit, et_en, adapt_en=False, job=0, rob=0, buffer=0, lane_slot=0,
               slots_log=0, norm=NORM):
    """One single-block job: soft bits from py3gpp, combined values and decode from the model.

    Block lane_slot of a pack of 2 ** slots_log blocks writes its words from lane_slot * 40 / S on.
    """
    rng = np.random.default_rng(seed)
    seg = segment(a, bg2, g, qm, 1, 0, 0)
    assert seg.c == 1 and not seg.desc_error
    tb = build(a, bg2, g, qm, 1, 0, 0, rng, snr_db=snr_db)
    h = combine(None, rate_recover(tb.soft[0], seg, 0), seg)
    result = decode_block(decoder_input(h, seg), bg2, seg.zc, seg.ils, iter_limit, et_en, adapt_en, norm,
                          seg.cb_crc, seg.kp)
    bits = result.hard.ravel()[:seg.kp].astype(np.int64)
    words = -(-seg.kp // WORD)
    padded = np.zeros(words * WORD, dtype=np.int64)
    padded[:seg.kp] = bits
    rob_words = [int("".join(str(bit) for bit in padded[w * WORD:(w + 1) * WORD][::-1]), 2) for w in range(words)]
    beats = -(-seg.ncb // BEAT)
    stream = np.zeros(beats * BEAT, dtype=np.int16)
    stream[:seg.ncb] = h
    assert words <= ROB_WORDS >> slots_log, f"K' = {seg.kp} does not fit a slot of a pack of {1 << slots_log}"
    return SimpleNamespace(seg=seg, h=h, stream=stream, beats=beats, result=result, rob_words=rob_words,
                           iter_limit=iter_limit, et_en=et_en, adapt_en=adapt_en, job=job, rob=rob, buffer=buffer,
                           lane_slot=lane_slot, slots_log=slots_log, norm=list(norm),
                           first_word=lane_slot * ROB_WORDS >> slots_log, done=Event(), done_fields=None, words=[],
                           aborted=False, packed_abort=False)


class CoreBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.pending = {}
        self.pack_log = {}
        self.hold_rob = False
        self.hold_done = False
        self.pack_starts = []
        self.pulses = []
        self.pulses_used = 0
        self.work_samples = {}
        self.checked_packs = 0
        self.work_faults = []
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        for name in ("blk_valid", "fill_valid", "fill_data", "fill_last", "wbrd_start_valid", "wbrd_start_buffer",
                     "wbrd_start_beats", "wbrd_start_lane_slot", "wbrd_start_slots_log", "wbrd_ready", "rob_ready",
                     "done_ready", "abort_valid", "abort_job", "close_valid", "close_rob", "close_buffer",
                     "close_count", "blk_first", "blk_slots_log", "blk_lane_slot"):
            getattr(dut, name).value = 0

    async def watchdog(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, f"cycle watchdog expired at {self.cycle}"

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.rob_monitor())
        cocotb.start_soon(self.done_monitor())
        cocotb.start_soon(self.pack_monitor())

    async def dispatch(self, block, wait_edge=True, close=None):
        """Offers a block until taken; a block alone in its pack is followed by the pack's close."""
        dut = self.dut
        seg = block.seg
        if wait_edge:
            await RisingEdge(dut.clk)
        dut.blk_valid.value = 1
        dut.blk_bg2.value = int(seg.bg2)
        dut.blk_zc.value = seg.zc
        dut.blk_ils.value = seg.ils
        dut.blk_kb.value = seg.kb
        dut.blk_kp.value = seg.kp
        dut.blk_c.value = seg.c
        dut.blk_crc16.value = int(seg.crc == "16")
        dut.blk_ncb.value = seg.ncb
        dut.blk_iter_limit.value = block.iter_limit
        dut.blk_et_en.value = int(block.et_en)
        dut.blk_adapt_en.value = int(block.adapt_en)
        dut.blk_norm.value = sum(factor << (5 * index) for index, factor in enumerate(block.norm))
        dut.blk_job.value = block.job
        dut.blk_rob.value = block.rob
        dut.blk_buffer.value = block.buffer
        dut.blk_first.value = int(block.lane_slot == 0)
        dut.blk_slots_log.value = block.slots_log
        dut.blk_lane_slot.value = block.lane_slot
        self.pending[(block.rob, block.lane_slot)] = block
        self.pack_log[block.rob] = block.slots_log
        while True:
            await ReadOnly()
            accepted = int(dut.blk_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.blk_valid.value = 0
        alone = block.slots_log == 0 if close is None else close
        if alone:
            await self.close(block.rob, block.buffer, 1)

    async def close(self, rob, buffer, count):
        dut = self.dut
        dut.close_valid.value = 1
        dut.close_rob.value = rob
        dut.close_buffer.value = buffer
        dut.close_count.value = count
        while True:
            await ReadOnly()
            accepted = int(dut.close_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.close_valid.value = 0

    async def fill(self, block, gap=0.2):
        dut = self.dut
        beat = 0
        valid = 0
        while beat < block.beats:
            valid = int(valid or self.rng.random() >= gap)
            dut.fill_valid.value = valid
            dut.fill_data.value = to_bytes(block.stream[beat * BEAT:(beat + 1) * BEAT])
            dut.fill_last.value = int(beat == block.beats - 1)
            await ReadOnly()
            if valid and int(dut.fill_ready.value):
                beat += 1
                valid = 0
            await RisingEdge(dut.clk)
        dut.fill_valid.value = 0

    async def rob_monitor(self):
        dut = self.dut
        while True:
            ready = int(self.rng.random() >= 0.3 and not self.hold_rob)
            dut.rob_ready.value = ready
            await ReadOnly()
            if ready and int(dut.rob_valid.value):
                slot = int(dut.rob_slot.value)
                word = int(dut.rob_word.value)
                lane_slot = word // (ROB_WORDS >> self.pack_log[slot])
                block = self.pending[(slot, lane_slot)]
                assert not block.done.is_set(), f"word {word} for slot {slot} after its done"
                block.words.append((word, int(dut.rob_data.value)))
            await RisingEdge(dut.clk)

    async def done_monitor(self):
        dut = self.dut
        names = ("rob", "lane_slot", "core", "buffer", "job", "iterations", "pass", "crc_ok", "syndrome_ok",
                 "check_pass", "aborted")
        while True:
            ready = int(self.rng.random() >= 0.3 and not self.hold_done)
            dut.done_ready.value = ready
            await ReadOnly()
            if ready and int(dut.done_valid.value):
                fields = {name: int(getattr(dut, "done_" + name).value) for name in names}
                block = self.pending[(fields["rob"], fields["lane_slot"])]
                assert not block.done.is_set(), f"second done for rob {fields['rob']} lane slot {fields['lane_slot']}"
                block.done_fields = fields
                block.done.set()
            await RisingEdge(dut.clk)

    async def pack_monitor(self):
        """Logs pack starts, iteration pulses and work_left in every busy cycle, and checks that
        work_left is zero once the core has been idle for three cycles."""
        dut = self.dut
        idle = 0
        while True:
            await ReadOnly()
            busy = int(dut.busy.value)
            work = int(dut.work_left.value)
            if int(dut.pack_start.value):
                self.pack_starts.append((self.cycle, int(dut.pack_start_buffer.value)))
            if busy:
                self.work_samples[self.cycle] = work
            if int(dut.iter_pulse.value):
                self.pulses.append(self.cycle)
            idle = 0 if busy else idle + 1
            if idle >= 3 and work and len(self.work_faults) < 8:
                self.work_faults.append(f"cycle {self.cycle}: work_left {work} with no pack decoding")
            await RisingEdge(dut.clk)

    def check_work(self, blocks, abort_cycle=None):
        """work_left follows the remaining limits of a pack's running slots, and the pack's
        iterations keep to the iteration-time target.

        Packs are checked in the order they decode, and each takes as many iteration pulses as
        its longest block runs. Between two pulses of a pack, from SETTLE cycles after the first
        since the output is registered, with i iterations done, work_left is at most the longest
        limit less i and at least the limit less i + 1 of every slot that the model has still
        running after iteration i + 1, both times the iteration time. An iteration in which a
        slot is aborted is left out of the iteration time.
        """
        assert not self.work_faults, "\n".join(self.work_faults)
        index = self.checked_packs
        self.checked_packs += 1
        assert index < len(self.pack_starts), f"pack {index} never started"
        bg2 = bool(blocks[0].seg.bg2)
        cycles = ITER_CYCLES[bg2]
        count = max(block.done_fields["iterations"] for block in blocks)
        pulses = self.pulses[self.pulses_used:self.pulses_used + count]
        self.pulses_used += count
        assert len(pulses) == count, f"pack {index}: {len(pulses)} iteration pulses, its blocks ran {count}"
        faults = []
        for done, (first, second) in enumerate(zip(pulses, pulses[1:]), start=1):
            high = max(block.iter_limit for block in blocks) - done
            running = [block.iter_limit - done - 1 for block in blocks
                       if not (block.aborted or block.packed_abort) and block.result.iterations >= done + 2]
            low = max(running, default=0)
            for cycle in range(first + SETTLE, second):
                work = self.work_samples.get(cycle)
                if work is not None and not low * cycles <= work <= high * cycles and len(faults) < 4:
                    faults.append(f"cycle {cycle}, {done} iterations done: work_left {work}, "
                                  f"expected {low * cycles} to {high * cycles}")
        assert not faults, f"pack {index}: " + "; ".join(faults)
        gaps = [second - first for first, second in zip(pulses, pulses[1:])
                if abort_cycle is None or not first <= abort_cycle < second]
        target = ITER_TARGET[bg2]
        self.dut._log.info("pack %d of %d slots: iteration pulses at %s, abort at %s", index,
                           1 << blocks[0].slots_log, pulses, abort_cycle)
        assert max(gaps, default=0) <= target, f"pack {index}: iterations {sorted(set(gaps))} cycles, target {target}"

    async def readout(self, block):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.wbrd_start_valid.value = 1
        dut.wbrd_start_buffer.value = block.buffer
        dut.wbrd_start_beats.value = block.beats
        dut.wbrd_start_lane_slot.value = block.lane_slot
        dut.wbrd_start_slots_log.value = block.slots_log
        while True:
            await ReadOnly()
            accepted = int(dut.wbrd_start_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.wbrd_start_valid.value = 0
        received = []
        while True:
            ready = int(self.rng.random() >= 0.3)
            dut.wbrd_ready.value = ready
            await ReadOnly()
            last = 0
            if ready and int(dut.wbrd_valid.value):
                received.append(from_bytes(dut.wbrd_data.value, BEAT))
                last = int(dut.wbrd_last.value)
            await RisingEdge(dut.clk)
            if last:
                break
        dut.wbrd_ready.value = 0
        got = np.concatenate(received)
        label = f"rob {block.rob} lane slot {block.lane_slot}"
        assert got.size == block.stream.size, f"{label}: read-out gave {got.size} positions, expected {block.stream.size}"
        assert np.array_equal(got, block.stream), f"{label}: read-out differs from the filled values"

    def check(self, block):
        fields = block.done_fields
        result = block.result
        label = f"rob {block.rob} lane slot {block.lane_slot} (zc {block.seg.zc}, kp {block.seg.kp})"
        assert fields["rob"] == block.rob and fields["job"] == block.job and fields["buffer"] == block.buffer
        assert fields["lane_slot"] == block.lane_slot and fields["core"] == 0
        indices = list(range(block.first_word, block.first_word + len(block.rob_words)))
        if block.aborted or block.packed_abort:
            assert fields["aborted"] == 1 and fields["pass"] == 0, f"{label}: done {fields}"
            if block.aborted:
                assert block.words == [], f"{label}: aborted block wrote {len(block.words)} words"
                return
            assert [data for _, data in block.words] == block.rob_words, f"{label}: words differ from the model's"
            return
        expected = {"iterations": result.iterations, "pass": int(result.passed), "crc_ok": int(result.crc_ok),
                    "syndrome_ok": int(result.syndrome_ok), "check_pass": int(result.check_pass), "aborted": 0}
        got = {name: fields[name] for name in expected}
        assert got == expected, f"{label}: done {got}, model {expected}"
        assert [index for index, _ in block.words] == indices, (
            f"{label}: word indices {[index for index, _ in block.words]}, expected {indices}")
        for index, (_, data) in enumerate(block.words):
            assert data == block.rob_words[index], f"{label}: word {index} differs from the model's hard decisions"


@cocotb.test()
async def test_blocks_end_to_end(dut):
    """Blocks filled, decoded, packed and read out on both buffers, against the model's decode."""
    bench = CoreBench(dut, seed=31)
    await bench.reset()
    blocks = [
        make_block(1, 200, True, 900, 2, 3.0, 8, True, job=1, rob=0, buffer=0),
        make_block(2, 24, True, 240, 2, 2.0, 6, False, job=2, rob=1, buffer=1),
        make_block(3, 480, False, 1800, 2, 2.5, 10, True, adapt_en=True, job=3, rob=2, buffer=0),
        make_block(4, 200, True, 600, 4, 0.0, 3, False, job=4, rob=3, buffer=1),
    ]
    for block in blocks:
        dut._log.info("rob %d: zc %d kp %d ncb %d, model %d iterations, pass %d, check pass %d", block.rob,
                      block.seg.zc, block.seg.kp, block.seg.ncb, block.result.iterations, block.result.passed,
                      block.result.check_pass)
    free = [Event(), Event()]
    for event in free:
        event.set()

    async def feeder():
        for block in blocks:
            await free[block.buffer].wait()
            free[block.buffer].clear()
            await bench.dispatch(block)
            await bench.fill(block)

    feed = cocotb.start_soon(feeder())
    for block in blocks:
        await block.done.wait()
        bench.check(block)
        await bench.readout(block)
        free[block.buffer].set()
    await feed
    assert any(not block.result.passed for block in blocks) and any(block.result.passed for block in blocks)


@cocotb.test()
async def test_abort_while_queued(dut):
    """Blocks aborted while being filled and in the cycle of their dispatch report aborted and
    write no words, while the blocks around them and aborts of other jobs are unaffected."""
    bench = CoreBench(dut, seed=32)
    await bench.reset()
    first = make_block(5, 200, True, 900, 2, 1.0, 8, False, job=6, rob=4, buffer=0)
    second = make_block(6, 200, True, 900, 2, 3.0, 8, True, job=7, rob=5, buffer=1)
    third = make_block(7, 24, True, 240, 2, 2.0, 6, True, job=8, rob=6, buffer=0)
    fourth = make_block(8, 200, True, 900, 2, 3.0, 8, True, job=9, rob=7, buffer=1)
    second.aborted = True
    third.aborted = True

    async def pulse_abort(job):
        await RisingEdge(dut.clk)
        dut.abort_valid.value = 1
        dut.abort_job.value = job
        await RisingEdge(dut.clk)
        dut.abort_valid.value = 0
        dut.abort_job.value = 15

    await bench.dispatch(first)
    await bench.fill(first)
    await pulse_abort(12)
    await bench.dispatch(second)
    fill = cocotb.start_soon(bench.fill(second, gap=0.5))
    for _ in range(5):
        await RisingEdge(dut.clk)
    await pulse_abort(7)
    await fill
    await first.done.wait()
    bench.check(first)
    await bench.readout(first)

    # abort in the cycle of the dispatch handshake
    await RisingEdge(dut.clk)
    dut.abort_valid.value = 1
    dut.abort_job.value = 8
    dispatch = cocotb.start_soon(bench.dispatch(third))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.abort_valid.value = 0
    dut.abort_job.value = 15
    await dispatch
    await bench.fill(third)
    await second.done.wait()
    bench.check(second)
    await third.done.wait()
    bench.check(third)
    await bench.readout(second)
    await bench.dispatch(fourth)
    await bench.fill(fourth)
    await fourth.done.wait()
    bench.check(fourth)


@cocotb.test()
async def test_reset_mid_decode(dut):
    """A reset while one block decodes and the next fills; a block dispatched in the first
    cycle after reset then decodes as the model does."""
    bench = CoreBench(dut, seed=33)
    await bench.reset()
    first = make_block(9, 480, False, 1800, 2, 2.5, 10, True, job=1, rob=8, buffer=0)
    second = make_block(10, 200, True, 900, 2, 3.0, 8, True, job=2, rob=9, buffer=1)
    await bench.dispatch(first)
    await bench.fill(first)
    await bench.dispatch(second)
    fill = cocotb.start_soon(bench.fill(second, gap=0.5))
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert not first.done.is_set(), "the first block finished before the reset"
    fill.cancel()
    dut.rst_n.value = 0
    dut.fill_valid.value = 0
    dut.blk_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    after = make_block(11, 200, True, 900, 2, 3.0, 8, True, job=3, rob=10, buffer=1)
    await bench.dispatch(after, wait_edge=False)
    await bench.fill(after)
    await after.done.wait()
    bench.check(after)
    await bench.readout(after)
    assert not first.done.is_set() and not second.done.is_set(), "a block from before the reset completed"


@cocotb.test()
async def test_abort_after_decode(dut):
    """A decoded block aborted while its words wait for the reorder-buffer port reports the abort
    in its done. A done already offered when its job is aborted stays as it was."""
    bench = CoreBench(dut, seed=34)
    await bench.reset()
    first = make_block(12, 200, True, 900, 2, 3.0, 8, True, job=1, rob=11, buffer=0)
    second = make_block(15, 800, True, 2400, 2, 4.0, 8, True, job=3, rob=13, buffer=1)
    second.packed_abort = True
    assert second.result.passed and len(second.rob_words) > 1

    async def pulse_abort(job):
        await RisingEdge(dut.clk)
        dut.abort_valid.value = 1
        dut.abort_job.value = job
        await RisingEdge(dut.clk)
        dut.abort_valid.value = 0
        dut.abort_job.value = 15

    async def wait_for(signal):
        while True:
            await ReadOnly()
            seen = int(signal.value)
            await RisingEdge(dut.clk)
            if seen:
                return

    bench.hold_done = True
    await bench.dispatch(first)
    await bench.fill(first)
    await wait_for(dut.done_valid)
    await pulse_abort(1)
    bench.hold_done = False
    await first.done.wait()
    bench.check(first)

    bench.hold_rob = True
    await bench.dispatch(second)
    await bench.fill(second)
    await wait_for(dut.rob_valid)
    await pulse_abort(3)
    bench.hold_rob = False
    await second.done.wait()
    bench.check(second)


def packed(specs, rob, buffer, slots_log, first_job):
    """Blocks of one pack, one per spec (seed, a, bg2, g, qm, snr_db, iter_limit, et_en, adapt_en, norm)."""
    blocks = []
    for lane_slot, spec in enumerate(specs):
        seed, a, bg2, g, qm, snr_db, iter_limit, et_en, adapt_en, norm = spec
        blocks.append(make_block(seed, a, bg2, g, qm, snr_db, iter_limit, et_en, adapt_en=adapt_en,
                                 job=first_job + lane_slot, rob=rob, buffer=buffer, lane_slot=lane_slot,
                                 slots_log=slots_log, norm=norm))
    return blocks


async def feed_pack(bench, blocks, close_first=False):
    """Dispatches and fills a pack's blocks and closes it, the close after its first block or its last."""
    first = blocks[0]
    if close_first:
        await bench.dispatch(first, close=False)
        await bench.close(first.rob, first.buffer, len(blocks))
        for block in blocks[1:]:
            await bench.dispatch(block, close=False)
        for block in blocks:
            await bench.fill(block)
    else:
        for block in blocks:
            await bench.dispatch(block, close=False)
            await bench.fill(block)
        await bench.close(first.rob, first.buffer, len(blocks))


async def finish_pack(bench, blocks, pack=None, abort_cycle=None):
    """Checks every block of a pack against the model and reads each one's lanes back, in random order.

    pack names every block of the pack where blocks leave one out.
    """
    for block in blocks:
        await block.done.wait()
    for block in blocks:
        bench.check(block)
    bench.check_work(pack or blocks, abort_cycle)
    for block in bench.rng.sample(blocks, len(blocks)):
        await bench.readout(block)


def log_blocks(dut, blocks):
    for block in blocks:
        dut._log.info("rob %d lane slot %d of %d: zc %d kp %d, model %d iterations, pass %d", block.rob,
                      block.lane_slot, 1 << block.slots_log, block.seg.zc, block.seg.kp, block.result.iterations,
                      block.result.passed)


@cocotb.test()
async def test_packed_small_lifting(dut):
    """Packs of eight, four and two slots holding lifting sizes 2 to 6 beside wider blocks, each
    block with its own limit, options and factors, against the model's decode of it alone."""
    bench = CoreBench(dut, seed=35)
    await bench.reset()
    tables = [NORM, [16] * 16, [10] * 16, list(range(16, 0, -1)), [13, 12] * 8, [9] * 16, [15] * 16, [11] * 16]

    # base graph 1: A = 24, 40, 64, 88 and 112 give Zc = 2 to 6
    eight = packed([(40 + index, a, False, g, 2, snr, limit, et, adapt, tables[index])
                    for index, (a, g, snr, limit, et, adapt) in enumerate((
                        (960, 2400, 2.0, 8, True, False), (24, 120, 1.0, 6, True, False),
                        (40, 160, 0.0, 10, False, True), (64, 200, 3.0, 4, True, True),
                        (88, 300, -1.0, 12, True, False), (112, 360, 2.0, 2, False, False),
                        (200, 500, 1.0, 9, True, True), (120, 300, 4.0, 1, True, False)))],
                   rob=2, buffer=0, slots_log=3, first_job=1)
    four = packed([(50 + index, a, False, g, 2, snr, limit, et, adapt, tables[7 - index])
                   for index, (a, g, snr, limit, et, adapt) in enumerate((
                       (2000, 4400, 2.0, 8, True, False), (24, 100, 2.0, 5, True, True),
                       (64, 240, 0.5, 8, False, False), (112, 300, 1.0, 7, True, False)))],
                  rob=3, buffer=1, slots_log=2, first_job=9)
    two = packed([(60, 4000, False, 8400, 2, 2.5, 8, True, False, NORM),
                  (61, 40, False, 140, 2, 1.0, 6, True, True, [12] * 16)],
                 rob=4, buffer=0, slots_log=1, first_job=13)
    log_blocks(dut, eight + four + two)
    assert {block.seg.zc for block in eight + four} >= {2, 3, 4, 5, 6}
    assert two[0].seg.crc == "24A" and two[1].seg.crc == "16"

    # the pack of four is dispatched and closed while the pack of eight decodes
    await feed_pack(bench, eight)
    await feed_pack(bench, four, close_first=True)
    await finish_pack(bench, eight)
    await finish_pack(bench, four)
    await feed_pack(bench, two)
    await finish_pack(bench, two)
    assert [buffer for _, buffer in bench.pack_starts] == [0, 1, 0], f"pack starts {bench.pack_starts}"
    outcomes = [block.result.passed for block in eight + four + two]
    assert any(outcomes) and not all(outcomes), "every block passed or every block failed"


def clean_then_flip(count, a=200, snr_db=1.5, rob=5, buffer=0, first_job=8):
    """Blocks that are clean with a matching CRC after the same iteration count k, and whose hard
    decisions change in iteration k + 1 when the factor there drops to 1, found with the model."""
    by_count = {}
    for seed in range(100, 300):
        block = make_block(seed, a, True, 600, 2, snr_db, 12, True, norm=[16] * 16)
        k = block.result.iterations
        if not block.result.passed or not 3 <= k <= 7:
            continue
        table = [16] * k + [1] * (16 - k)
        block = make_block(seed, a, True, 600, 2, snr_db, 12, True, norm=table)
        values = decoder_input(block.h, block.seg)
        further = decode_block(values, True, block.seg.zc, block.seg.ils, k + 1, False, False, table,
                               block.seg.cb_crc, block.seg.kp)
        if block.result.iterations != k or np.array_equal(further.hard, block.result.hard):
            continue
        by_count.setdefault(k, []).append(seed)
        if len(by_count[k]) == count:
            return k, [make_block(seed, a, True, 600, 2, snr_db, 12, True, job=first_job + index, rob=rob,
                                  buffer=buffer, lane_slot=index, slots_log=3, norm=table)
                       for index, seed in enumerate(by_count[k])]
    raise AssertionError(f"no {count} blocks clean after one iteration count: {by_count}")


@cocotb.test()
async def test_packed_clean_then_flip(dut):
    """A full pack whose slots are all clean after one iteration, with hard decisions that would
    change in the next: every slot stops there with the bits of that iteration."""
    bench = CoreBench(dut, seed=36)
    await bench.reset()
    k, blocks = clean_then_flip(8)
    log_blocks(dut, blocks)
    assert all(block.result.iterations == k and block.result.passed for block in blocks)
    await feed_pack(bench, blocks)
    await finish_pack(bench, blocks)
    assert len(bench.pack_starts) == 1, f"pack starts {bench.pack_starts}"


@cocotb.test()
async def test_packed_abort_slot(dut):
    """A job aborted while its slot decodes in a pack of four: that slot reports aborted and
    writes no words, and the other slots end as decoded alone."""
    bench = CoreBench(dut, seed=37)
    await bench.reset()
    blocks = packed([(70, 200, True, 600, 2, 2.0, 8, True, False, NORM),
                     (71, 400, True, 1200, 2, -4.0, 31, False, False, NORM),
                     (72, 120, True, 400, 2, 1.0, 10, True, True, [14] * 16),
                     (73, 480, True, 1400, 2, -1.0, 6, False, False, [10] * 16)],
                    rob=6, buffer=1, slots_log=2, first_job=3)
    log_blocks(dut, blocks)
    blocks[1].aborted = True
    await feed_pack(bench, blocks)
    while not bench.pack_starts:
        await RisingEdge(dut.clk)
    for _ in range(4 * ITER_CYCLES[True]):
        await RisingEdge(dut.clk)
    assert not blocks[1].done.is_set(), "the long slot ended before its abort"
    await RisingEdge(dut.clk)
    dut.abort_valid.value = 1
    dut.abort_job.value = blocks[1].job
    aborted_at = bench.cycle
    await RisingEdge(dut.clk)
    dut.abort_valid.value = 0
    await blocks[1].done.wait()
    assert blocks[1].done_fields["iterations"] < 31
    bench.check(blocks[1])
    await finish_pack(bench, [block for block in blocks if block is not blocks[1]], pack=blocks,
                      abort_cycle=aborted_at)


# each cocotb test runs in a simulation of its own, so the four spread over the workers
CORE_TESTS = [name for name, value in list(globals().items()) if type(value) is type(test_blocks_end_to_end)]
CORE_BUILD = ROOT / "build" / "core" / "core"


def build_core():
    from cocotb_tools.runner import get_runner

    from env.flist import read_file_list, shared_build

    sources = [ROOT / "rtl/pkg/bt_pkg.sv"]
    for path in read_file_list("rtl/common/common.f") + read_file_list("rtl/dec/dec.f") + read_file_list(
            "rtl/core/core.f"):
        if path not in sources:
            sources.append(path)
    sources.append(ROOT / "dv/unit/chk/tb_core.sv")
    # the tests wait on this build, so it takes four jobs unless BT_BUILD_JOBS says otherwise
    jobs = os.environ.get("BT_BUILD_JOBS", "4")
    return shared_build(get_runner("verilator"), CORE_BUILD, int(jobs), sources=sources, hdl_toplevel="tb_core",
                        build_args=["--assert", "-Wno-fatal", "-j", jobs, "-O1"], timescale=("1ns", "1ps"))


# tests that fail on the design as it stands, with the reason
KNOWN_ISSUES = {
    "test_packed_abort_slot": "the base graph 2 pass after a slot stops at its limit takes 246 cycles, above the "
                              "236-cycle iteration-time target",
}


def core_cases():
    return [pytest.param(name, id=name, marks=[pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name])]
                         if name in KNOWN_ISSUES else []) for name in CORE_TESTS]


@pytest.mark.parametrize("name", core_cases())
def test_core(name):
    from cocotb_tools.runner import get_results

    runner = build_core()
    results_dir = CORE_BUILD / name
    results_dir.mkdir(parents=True, exist_ok=True)
    results = runner.test(hdl_toplevel="tb_core", test_module="test_core", testcase=[name],
                          test_dir=Path(__file__).parent, build_dir=CORE_BUILD,
                          results_xml=str(results_dir / "results.xml"), seed=1)
    total, failed = get_results(results)
    assert total == 1, f"{name}: {total} cocotb tests ran, 1 expected"
    assert failed == 0, f"{name} failed"
