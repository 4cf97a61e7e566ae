import random
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from py3gpp import nrCRCEncode  # noqa: E402

from btmodel import LIFTING_SIZES, crc_remainder  # noqa: E402
from btmodel.crc import CRC_POLY  # noqa: E402

LANES = 384
WORD = 256
BANK_COLS = 22
PACK_SLOTS = 8
ROB_WORDS = 40
WATCHDOG_CYCLES = 400_000
CRC_LENGTH = {"24A": 24, "24B": 24, "16": 16}
KIND_CODE = {"24A": 0, "24B": 1, "16": 2}
KP_RANGE = {"16": (40, 3840), "24A": (3848, 8448), "24B": (64, 8448)}
END_FIELDS = ("buffer", "iterations", "pass", "crc_ok", "syndrome_ok", "check_pass", "aborted")
DONE_FIELDS = ("rob", "lane_slot", "core", "job") + END_FIELDS


def make_block(rng, kind=None, kp=None, zc=None, mode=None, width=LANES):
    """Hard decisions of one block of at most width lanes, its CRC kind and the model's verdict.
    In a slot narrower than the smallest CRC24A block the K' range of the kind is left, because
    the check itself does not depend on K'."""
    kind = kind or rng.choice(["24A", "24B", "16"])
    if kp is None:
        low, high = KP_RANGE[kind]
        cap = BANK_COLS * max(size for size in LIFTING_SIZES if size <= width)
        high = min(high, cap)
        if low > high:
            low = CRC_LENGTH[kind] + 16
        if kind == "16" and width == LANES:
            kp = rng.choice([40, 41, 100, rng.randint(40, 3840)])
        elif kind == "24B" and width == LANES:
            kp = rng.choice([rng.randint(64, 3840), rng.randint(3841, 8448), 8448])
        else:
            kp = rng.choice([low, high, rng.randint(low, high), rng.randint(low, high)])
    if zc is None:
        fitting = [size for size in LIFTING_SIZES if BANK_COLS * size >= kp and size <= width]
        zc = fitting[0] if rng.random() < 0.5 else rng.choice(fitting)
    mode = mode or rng.choice(["valid", "valid", "random", "flip"])
    payload = np.array([rng.randint(0, 1) for _ in range(kp - CRC_LENGTH[kind])], dtype=np.int64)
    bits = nrCRCEncode(payload, kind).ravel().astype(np.int64)
    if mode == "random":
        bits = np.array([rng.randint(0, 1) for _ in range(kp)], dtype=np.int64)
    elif mode == "flip":
        bits[rng.randrange(kp)] ^= 1
    elif mode == "high":
        bits[kp - CRC_LENGTH[kind]:] ^= top_term_error(kind, kp)
    assert bits.size == kp
    ncols = -(-kp // zc)
    columns = []
    for column in range(BANK_COLS):
        lanes = np.zeros(LANES, dtype=np.int64)
        if column < ncols:
            chunk = bits[column * zc:(column + 1) * zc]
            lanes[:chunk.size] = chunk
            junk = zc - chunk.size
            lanes[chunk.size:zc] = [rng.randint(0, 1) for _ in range(junk)]
        else:
            lanes[:zc] = [rng.randint(0, 1) for _ in range(zc)]
        columns.append(lanes)
    words = -(-kp // WORD)
    padded = np.zeros(words * WORD, dtype=np.int64)
    padded[:kp] = bits
    rob = [int("".join(str(bit) for bit in padded[w * WORD:(w + 1) * WORD][::-1]), 2) for w in range(words)]
    return SimpleNamespace(kind=kind, kp=kp, zc=zc, ncols=ncols, bits=bits, columns=columns,
                           crc_ok=crc_remainder(bits, kind) == 0, rob_words=rob, mode=mode, rob=0, job=0)


def poly_mulmod(a, b, kind):
    width, poly = CRC_POLY[kind]
    product = 0
    for bit in range(width):
        if b >> bit & 1:
            product ^= a << bit
    for bit in range(2 * width - 2, width - 1, -1):
        if product >> bit & 1:
            product ^= ((1 << width) | poly) << (bit - width)
    return product


def top_term_error(kind, kp):
    """Parity-bit flips after which a register that computes M x^L mod g over the padded
    stream ends as the single term x^(L-4), so that only its upper bits are set."""
    width, poly = CRC_POLY[kind]
    shift = width + (-kp) % WORD
    inverse_x = (poly >> 1) | (1 << (width - 1))
    power = 1
    for _ in range(shift):
        power = poly_mulmod(power, inverse_x, kind)
    error = poly_mulmod(1 << (width - 4), power, kind)
    return np.array([error >> (width - 1 - index) & 1 for index in range(width)], dtype=np.int64)


def lanes_to_int(lanes):
    value = 0
    for index in np.nonzero(lanes)[0]:
        value |= 1 << int(index)
    return value


def slot_base(lane_slot, slots_log):
    """First reorder-buffer word of a lane slot: g * 40 / S."""
    return lane_slot * ROB_WORDS // (1 << slots_log)


class ChkBench:
    def __init__(self, dut, seed, rob_gap=0.3, done_gap=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rob_gap = rob_gap
        self.done_gap = done_gap
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        self.idle_inputs()

    def idle_inputs(self):
        for name in ("start_valid", "start_slots_log", "start_used", "start_zc", "start_kp", "start_kind",
                     "start_job", "start_rob", "hd_valid", "hd_bank", "hd_mask", "hd_col", "hd_bits",
                     "crc_req_valid", "crc_req_slot", "crc_req_bank", "end_valid", "end_lane_slot",
                     "end_pack_last", "end_buffer", "end_bank", "end_iterations", "end_pass", "end_crc_ok",
                     "end_syndrome_ok", "end_check_pass", "end_aborted", "rob_ready", "done_ready",
                     "abort_valid", "abort_job"):
            getattr(self.dut, name).value = 0

    async def watchdog(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, f"cycle watchdog expired at {self.cycle}"

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def start_pack(self, slots, slots_log):
        """The decoder accepts a pack; slots[g] is the block in lane slot g or None."""
        dut = self.dut
        await RisingEdge(dut.clk)
        zc = kp = kind = job = rob = used = 0
        job_w = len(dut.abort_job)
        for index, block in enumerate(slots):
            if block is None:
                continue
            used |= 1 << index
            zc |= block.zc << (9 * index)
            kp |= block.kp << (14 * index)
            kind |= KIND_CODE[block.kind] << (2 * index)
            job |= block.job << (job_w * index)
            rob |= block.rob << (4 * index)
        dut.start_valid.value = 1
        dut.start_slots_log.value = slots_log
        dut.start_used.value = used
        dut.start_zc.value = zc
        dut.start_kp.value = kp
        dut.start_kind.value = kind
        dut.start_job.value = job
        dut.start_rob.value = rob
        await RisingEdge(dut.clk)
        dut.start_valid.value = 0

    async def start(self, block, job=None, rob=None):
        block.job = self.rng.randrange(16) if job is None else job
        block.rob = self.rng.randrange(16) if rob is None else rob
        await self.start_pack([block], 0)

    async def write_bank(self, bank, block, gaps=True):
        """Writes every column of a lone block in random order, some of them twice with stale data first."""
        dut = self.dut
        writes = []
        for column in range(BANK_COLS):
            if self.rng.random() < 0.2:
                stale = np.zeros(LANES, dtype=np.int64)
                stale[:block.zc] = [self.rng.randint(0, 1) for _ in range(block.zc)]
                writes.append((column, stale, 0))
            writes.append((column, block.columns[column], 1))
        self.rng.shuffle(writes)
        ordered = [w for w in writes if not w[2]] + [w for w in writes if w[2]]
        for column, lanes, _ in ordered:
            await RisingEdge(dut.clk)
            while gaps and self.rng.random() < 0.2:
                dut.hd_valid.value = 0
                await RisingEdge(dut.clk)
            dut.hd_valid.value = 1
            dut.hd_bank.value = 0xFF if bank else 0
            dut.hd_mask.value = 1
            dut.hd_col.value = column
            dut.hd_bits.value = lanes_to_int(lanes)
        await RisingEdge(dut.clk)
        dut.hd_valid.value = 0

    async def crc(self, bank, slot=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.crc_req_valid.value = 1
        dut.crc_req_slot.value = slot
        dut.crc_req_bank.value = bank
        while True:
            await ReadOnly()
            accepted = int(dut.crc_req_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.crc_req_valid.value = 0
        start = self.cycle
        while True:
            await ReadOnly()
            if int(dut.crc_done.value):
                ok = int(dut.crc_ok.value)
                await RisingEdge(dut.clk)
                return ok, self.cycle - start
            await RisingEdge(dut.clk)

    def drive_end(self, bank, fields, lane_slot=0, pack_last=1):
        dut = self.dut
        dut.end_valid.value = 1
        dut.end_lane_slot.value = lane_slot
        dut.end_pack_last.value = pack_last
        dut.end_bank.value = bank
        for name in END_FIELDS:
            getattr(dut, "end_" + name).value = fields[name]

    async def finish(self, bank, block, fields):
        """Presents the end of a lone block, collects its reorder-buffer words and its done."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.drive_end(bank, fields)
        while True:
            await ReadOnly()
            accepted = int(dut.end_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.end_valid.value = 0
        start = self.cycle
        words = []
        while True:
            rob_ready = int(self.rng.random() >= self.rob_gap)
            done_ready = int(self.rng.random() >= self.done_gap)
            dut.rob_ready.value = rob_ready
            dut.done_ready.value = done_ready
            await ReadOnly()
            if int(dut.rob_valid.value) and rob_ready:
                words.append((int(dut.rob_slot.value), int(dut.rob_word.value), int(dut.rob_data.value)))
            done = None
            if int(dut.done_valid.value):
                expected_words = 0 if fields["aborted"] else len(block.rob_words)
                assert len(words) == expected_words, (
                    f"done with {len(words)} of {expected_words} words accepted")
                assert not int(dut.rob_valid.value), "done while a word is still offered"
                if done_ready:
                    done = {name: int(getattr(dut, "done_" + name).value) for name in DONE_FIELDS}
            await RisingEdge(dut.clk)
            if done is not None:
                break
        dut.rob_ready.value = 0
        dut.done_ready.value = 0
        return words, done, self.cycle - start

    async def finish_collect(self):
        """Collects the words and done of a block whose end has been taken."""
        dut = self.dut
        start = self.cycle
        self.collected = []
        while True:
            rob_ready = int(self.rng.random() >= self.rob_gap)
            done_ready = int(self.rng.random() >= self.done_gap)
            dut.rob_ready.value = rob_ready
            dut.done_ready.value = done_ready
            await ReadOnly()
            if int(dut.rob_valid.value) and rob_ready:
                self.collected.append((int(dut.rob_slot.value), int(dut.rob_word.value), int(dut.rob_data.value)))
            done = None
            if int(dut.done_valid.value) and done_ready:
                done = {name: int(getattr(dut, "done_" + name).value) for name in DONE_FIELDS}
            await RisingEdge(dut.clk)
            if done is not None:
                break
        dut.rob_ready.value = 0
        dut.done_ready.value = 0
        return self.collected, done, self.cycle - start

    @staticmethod
    def expected_done(block, fields, lane_slot=0):
        return dict(fields, rob=block.rob, job=block.job, lane_slot=lane_slot, core=0)

    def check_finish(self, block, fields, words, done):
        expected = self.expected_done(block, fields)
        assert done == expected, f"done fields {done}, expected {expected}"
        if fields["aborted"]:
            assert words == [], "an aborted block wrote words"
            return
        assert [slot for slot, _, _ in words] == [block.rob] * len(block.rob_words)
        assert [index for _, index, _ in words] == list(range(len(block.rob_words))), (
            f"word indices {[index for _, index, _ in words]}")
        for index, (_, _, data) in enumerate(words):
            assert data == block.rob_words[index], (
                f"kp {block.kp} zc {block.zc}: word {index} is {data:064x}, expected {block.rob_words[index]:064x}")

    def random_fields(self, aborted=False):
        rng = self.rng
        passed = 0 if aborted else rng.randint(0, 1)
        return {"buffer": rng.randint(0, 1), "iterations": rng.randint(1, 31), "pass": passed,
                "crc_ok": rng.randint(0, 1), "syndrome_ok": rng.randint(0, 1), "check_pass": rng.randint(0, 1),
                "aborted": int(aborted)}


@cocotb.test()
async def test_crc_kinds(dut):
    """CRC24A, CRC24B and CRC16 over many K' and lifting sizes, against py3gpp-encoded blocks."""
    bench = ChkBench(dut, seed=21)
    await bench.reset()
    counts = {}
    for index in range(90):
        block = make_block(bench.rng, kind=["24A", "24B", "16"][index % 3])
        bank = bench.rng.randint(0, 1)
        await bench.start(block)
        await bench.write_bank(bank, block)
        ok, _ = await bench.crc(bank)
        assert ok == int(block.crc_ok), (
            f"{block.kind} kp {block.kp} zc {block.zc} ({block.mode}): crc_ok {ok}, model {int(block.crc_ok)}")
        key = (block.kind, int(block.crc_ok))
        counts[key] = counts.get(key, 0) + 1
        fields = bench.random_fields()
        words, done, _ = await bench.finish(bank, block, fields)
        bench.check_finish(block, fields, words, done)
    dut._log.info("crc checks by kind and verdict: %s", counts)
    assert all(counts.get((kind, verdict), 0) > 0 for kind in CRC_LENGTH for verdict in (0, 1))


@cocotb.test()
async def test_crc_edges(dut):
    """Final words of every length class, K' = 22 Zc, and the smallest and largest blocks."""
    bench = ChkBench(dut, seed=22, rob_gap=0.0, done_gap=0.0)
    await bench.reset()
    cases = [("16", 40, 2), ("16", 40, 7), ("16", 256, 12), ("16", 257, 12), ("16", 255, 12), ("16", 511, 24),
             ("24A", 3848, 176), ("24A", 8448, 384), ("24B", 8448, 384), ("24B", 3840, 384), ("24B", 1000, 384),
             ("24B", 2560, 120), ("24B", 1027, 352), ("16", 3840, 176), ("24A", 4097, 208),
             ("16", 220, 10), ("16", 330, 15), ("24B", 3872, 176), ("24A", 7744, 352)]
    for kind, kp, zc in cases:
        for mode in ("valid", "flip", "high"):
            block = make_block(bench.rng, kind=kind, kp=kp, zc=zc, mode=mode)
            await bench.start(block)
            await bench.write_bank(1, block, gaps=False)
            ok, cycles = await bench.crc(1)
            assert ok == int(block.crc_ok), f"{kind} kp {kp} zc {zc} ({mode}): crc_ok {ok}"
            fields = bench.random_fields()
            words, done, pack_cycles = await bench.finish(1, block, fields)
            bench.check_finish(block, fields, words, done)
            if kp == 8448 and mode == "valid":
                dut._log.info("%s over K' 8448 at zc 384: crc %d cycles, %d words packed in %d cycles", kind,
                              cycles, len(words), pack_cycles)
                assert cycles <= 33 + 25, f"crc over 8448 bits took {cycles} cycles"


@cocotb.test()
async def test_pack_words(dut):
    """Reorder-buffer words and done fields, with stalls on both outputs and aborted blocks."""
    bench = ChkBench(dut, seed=23)
    await bench.reset()
    for index in range(40):
        block = make_block(bench.rng)
        bank = index % 2
        aborted = bench.rng.random() < 0.15
        fields = bench.random_fields(aborted)
        await bench.start(block)
        await bench.write_bank(bank, block)
        words, done, _ = await bench.finish(bank, block, fields)
        bench.check_finish(block, fields, words, done)


@cocotb.test()
async def test_decoder_sequence(dut):
    """The decoder takes the next block while the running one still asks for CRCs, and the next
    block's bank is written while the running block is packed."""
    bench = ChkBench(dut, seed=24, rob_gap=0.5, done_gap=0.5)
    await bench.reset()
    rng = bench.rng
    block = make_block(rng)
    await bench.start(block)
    for index in range(20):
        upcoming = make_block(rng)
        rounds = rng.randint(1, 3)
        started = False
        for iteration in range(rounds):
            bank = iteration % 2
            await bench.write_bank(bank, block)
            if not started and (iteration == rounds - 1 or rng.random() < 0.5):
                await bench.start(upcoming)
                started = True
            ok, _ = await bench.crc(bank)
            assert ok == int(block.crc_ok), f"block {index} {block.kind} kp {block.kp} zc {block.zc}: crc_ok {ok}"
        fields = bench.random_fields(aborted=rng.random() < 0.1)
        writer = cocotb.start_soon(bench.write_bank(1 - bank, upcoming))
        words, done, _ = await bench.finish(bank, block, fields)
        await writer
        bench.check_finish(block, fields, words, done)
        block = upcoming


@cocotb.test()
async def test_reset_mid_pack(dut):
    """A reset while words are being packed; the first request after reset is served."""
    bench = ChkBench(dut, seed=25, rob_gap=0.8)
    await bench.reset()
    block = make_block(bench.rng, kind="24B", kp=8448, zc=384)
    await bench.start(block)
    await bench.write_bank(0, block)
    task = cocotb.start_soon(bench.finish(0, block, bench.random_fields()))
    for _ in range(12):
        await RisingEdge(dut.clk)
    task.cancel()
    dut.rst_n.value = 0
    bench.idle_inputs()
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    block = make_block(bench.rng, kind="16", kp=200, zc=10)
    await bench.start(block)
    await bench.write_bank(1, block, gaps=False)
    ok, _ = await bench.crc(1)
    assert ok == int(block.crc_ok)
    fields = bench.random_fields()
    words, done, _ = await bench.finish(1, block, fields)
    bench.check_finish(block, fields, words, done)


async def pulse_abort(dut, job):
    dut.abort_valid.value = 1
    dut.abort_job.value = job
    await RisingEdge(dut.clk)
    dut.abort_valid.value = 0


async def wait_until(dut, name, value):
    while True:
        await ReadOnly()
        if int(getattr(dut, name).value) == value:
            return
        await RisingEdge(dut.clk)


@cocotb.test()
async def test_late_abort(dut):
    """Aborts that reach a block after the decoder ended it: while its end waits, in the cycle
    its end is taken and while its words are packed, each reported in the done. An abort of a
    block whose done is offered leaves the offered done unchanged."""
    bench = ChkBench(dut, seed=26)
    await bench.reset()
    rng = bench.rng
    offered = make_block(rng, kind="16", kp=200, zc=10)
    waiting = make_block(rng, kind="24B", kp=3840, zc=176)
    offered_fields = bench.random_fields()
    waiting_fields = dict(bench.random_fields(), **{"pass": 1})
    await bench.start(offered, job=1, rob=1)
    await bench.start(waiting, job=2, rob=2)
    await bench.write_bank(0, offered)
    await bench.write_bank(1, waiting)

    # the first done is held, so the second end waits behind it
    dut.rob_ready.value = 1
    dut.done_ready.value = 0
    await RisingEdge(dut.clk)
    bench.drive_end(0, offered_fields)
    await wait_until(dut, "end_ready", 1)
    await RisingEdge(dut.clk)
    dut.end_valid.value = 0
    await wait_until(dut, "done_valid", 1)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    bench.drive_end(1, waiting_fields)
    for job in (2, 9, 1):
        for _ in range(3):
            await RisingEdge(dut.clk)
        await pulse_abort(dut, job)
    await ReadOnly()
    assert not int(dut.end_ready.value), "end taken while the previous done was held"
    done = {name: int(getattr(dut, "done_" + name).value) for name in DONE_FIELDS}
    expected = bench.expected_done(offered, offered_fields)
    assert done == expected, f"offered done changed to {done}, was {expected}"
    await RisingEdge(dut.clk)
    dut.done_ready.value = 1
    await wait_until(dut, "end_ready", 1)
    await RisingEdge(dut.clk)
    dut.end_valid.value = 0
    dut.done_ready.value = 0
    words, done, _ = await bench.finish_collect()
    expected = bench.expected_done(waiting, dict(waiting_fields, aborted=1, **{"pass": 0}))
    assert done == expected, f"done {done}, expected {expected}"
    assert words == [], "a block aborted while its end waited wrote words"

    # an abort in the cycle the end is taken, and one while the words are packed
    for abort_at in (0, 6):
        block = make_block(rng, kind="24B", kp=8448, zc=384)
        fields = dict(bench.random_fields(), **{"pass": 1})
        await bench.start(block, job=3 + abort_at, rob=3)
        await bench.write_bank(0, block)
        await RisingEdge(dut.clk)
        dut.rob_ready.value = 0
        bench.drive_end(0, fields)
        if abort_at == 0:
            dut.abort_valid.value = 1
            dut.abort_job.value = block.job
        await ReadOnly()
        assert int(dut.end_ready.value), "end not taken at once by an idle unit"
        await RisingEdge(dut.clk)
        dut.end_valid.value = 0
        dut.abort_valid.value = 0
        collect = cocotb.start_soon(bench.finish_collect())
        if abort_at:
            while len(bench.collected) < abort_at:
                await RisingEdge(dut.clk)
            await pulse_abort(dut, block.job)
        words, done = (await collect)[:2]
        expected = bench.expected_done(block, dict(fields, aborted=1, **{"pass": 0}))
        assert done == expected, f"abort at word {abort_at}: done {done}, expected {expected}"
        assert [index for _, index, _ in words] == list(range(len(block.rob_words)))
        assert [data for _, _, data in words] == block.rob_words, "words of a block aborted while packing differ"


# packed decoding


class PackRun:
    """One pack decoded by a modelled decoder: every running slot writes its bank of the
    iteration's parity, the CRC of a slot's clean iteration is read while the next iteration
    writes the other bank, and each slot ends at its own iteration, in any order."""

    def __init__(self, bench, slots_log, blocks, stops, crc_iterations, aborts=(), late_aborts=0.0):
        self.bench = bench
        self.late_aborts = late_aborts
        self.late = {}
        self.slots_log = slots_log
        self.width = LANES >> slots_log
        self.blocks = blocks
        self.stops = stops
        self.crc_iterations = crc_iterations
        self.aborts = set(aborts)
        self.history = {g: [] for g in blocks}
        self.fields = {}
        self.crc_results = []

    def iteration_block(self, slot, iteration):
        """Bits of a slot in one iteration: its final block in its stop iteration, other data before."""
        final = self.blocks[slot]
        if iteration == self.stops[slot]:
            return final
        rng = self.bench.rng
        return make_block(rng, kind=final.kind, kp=final.kp, zc=final.zc, width=self.width,
                          mode=rng.choice(["valid", "random", "flip"]))

    async def write_iteration(self, iteration, running):
        """Writes the info columns of every running slot, a column for all of them in one cycle or
        split over several masks, with junk in the lanes of the slots that do not write."""
        dut = self.bench.dut
        rng = self.bench.rng
        data = {slot: self.iteration_block(slot, iteration) for slot in running}
        for slot in running:
            self.history[slot].append(data[slot])
        columns = list(range(BANK_COLS))
        rng.shuffle(columns)
        for column in columns:
            groups = [list(running)]
            if len(running) > 1 and rng.random() < 0.3:
                cut = rng.randrange(1, len(running))
                groups = [list(running)[:cut], list(running)[cut:]]
            for group in groups:
                bits = [rng.randint(0, 1) for _ in range(LANES)]
                lanes = np.array(bits, dtype=np.int64)
                mask = 0
                for slot in group:
                    lanes[slot * self.width:(slot + 1) * self.width] = data[slot].columns[column][:self.width]
                    mask |= 1 << slot
                await RisingEdge(dut.clk)
                while rng.random() < 0.1:
                    dut.hd_valid.value = 0
                    await RisingEdge(dut.clk)
                dut.hd_valid.value = 1
                dut.hd_mask.value = mask
                dut.hd_bank.value = rng.randrange(256) & ~mask | (0xFF & mask if iteration % 2 else 0)
                dut.hd_col.value = column
                dut.hd_bits.value = lanes_to_int(lanes)
        await RisingEdge(dut.clk)
        dut.hd_valid.value = 0
        return data

    async def checks(self, iteration, data, slots):
        """CRC requests of one iteration, one at a time, in a random slot order."""
        order = list(slots)
        self.bench.rng.shuffle(order)
        for slot in order:
            ok, _ = await self.bench.crc(iteration % 2, slot)
            self.crc_results.append((slot, iteration, ok, int(data[slot].crc_ok)))

    async def ends(self, iteration, slots, last_slot):
        """End records of the slots that stopped in this iteration, the pack's last one last."""
        bench = self.bench
        dut = bench.dut
        order = list(slots)
        bench.rng.shuffle(order)
        if last_slot in order:
            order.remove(last_slot)
            order.append(last_slot)
        for slot in order:
            aborted = slot in self.aborts
            fields = bench.random_fields(aborted)
            self.fields[slot] = fields
            await RisingEdge(dut.clk)
            bench.drive_end(iteration % 2, fields, lane_slot=slot, pack_last=int(slot == last_slot))
            while True:
                await ReadOnly()
                taken = int(dut.end_ready.value)
                await RisingEdge(dut.clk)
                if taken:
                    break
            dut.end_valid.value = 0
            if slot != last_slot and not aborted and bench.rng.random() < self.late_aborts:
                for _ in range(bench.rng.randrange(4)):
                    await RisingEdge(dut.clk)
                self.late[slot] = self.blocks[slot].job
                await pulse_abort(dut, self.blocks[slot].job)

    async def run(self, overrun=False):
        """With overrun, each slot also writes the iteration after its stop into the other bank, as
        the decoder does while the stopping iteration's CRC is checked, and its end follows."""
        slots = sorted(self.blocks)
        last_iteration = max(self.stops.values()) + int(overrun)
        last_slot = max(slots, key=lambda g: (self.stops[g], g))
        pending = None
        for iteration in range(last_iteration + 2):
            running = [g for g in slots
                       if self.stops[g] >= iteration or (overrun and self.stops[g] + 1 == iteration)]
            writer = cocotb.start_soon(self.write_iteration(iteration, running)) if running else None
            data = None
            if pending is not None:
                previous, previous_data = pending
                checked = [g for g in previous_data if previous in self.crc_iterations.get(g, ())]
                await self.checks(previous, previous_data, checked)
                if overrun and writer is not None:
                    data = await writer
                    writer = None
                stopped = [g for g in previous_data if self.stops[g] == previous]
                await self.ends(previous, stopped, last_slot)
            if writer is not None:
                data = await writer
            pending = (iteration, data) if data is not None else None


class Monitor:
    """Accepts reorder-buffer words and dones with random stalls and keeps them in order."""

    def __init__(self, bench):
        self.bench = bench
        self.words = []
        self.dones = []
        self.cycle = 0
        self.offered = None
        self.aborts = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.bench.dut
        rng = self.bench.rng
        while True:
            rob_ready = int(rng.random() >= self.bench.rob_gap)
            done_ready = int(rng.random() >= self.bench.done_gap)
            dut.rob_ready.value = rob_ready
            dut.done_ready.value = done_ready
            await ReadOnly()
            self.cycle += 1
            if int(dut.abort_valid.value):
                self.aborts.append((self.cycle, int(dut.abort_job.value)))
            if int(dut.rob_valid.value) and rob_ready:
                self.words.append((int(dut.rob_slot.value), int(dut.rob_word.value), int(dut.rob_data.value)))
            if int(dut.done_valid.value) and self.offered is None:
                self.offered = self.cycle
            if int(dut.done_valid.value) and done_ready:
                done = {name: int(getattr(dut, "done_" + name).value) for name in DONE_FIELDS}
                self.dones.append((done, len(self.words), self.offered))
                self.offered = None
            await RisingEdge(dut.clk)

    async def wait_dones(self, count, limit=20_000):
        for _ in range(limit):
            if len(self.dones) >= count:
                return
            await RisingEdge(self.bench.dut.clk)
        raise AssertionError(f"{len(self.dones)} of {count} dones after {limit} cycles")


def check_pack(run, monitor, first_done, first_word):
    """Every slot's done and words against its final block, the last slot's done last."""
    dones = monitor.dones[first_done:]
    words = monitor.words[first_word:]
    slots = sorted(run.blocks)
    assert len(dones) == len(slots), f"{len(dones)} dones for {len(slots)} slots"
    last_slot = max(slots, key=lambda g: (run.stops[g], g))
    assert dones[-1][0]["lane_slot"] == last_slot, "the pack's last slot did not finish last"
    seen = set()
    late_words = 0
    for done, word_count, offered in dones:
        slot = done["lane_slot"]
        assert slot in run.blocks and slot not in seen, f"done for lane slot {slot}"
        seen.add(slot)
        block = run.blocks[slot]
        expected = dict(run.fields[slot], rob=block.rob, job=block.job, lane_slot=slot, core=0)
        base = slot_base(slot, run.slots_log)
        mine = [(index, data) for rob, index, data in words[:word_count - first_word]
                if rob == block.rob and base <= index < base + ROB_WORDS // (1 << run.slots_log)]
        aborted_at = [cycle for cycle, job in monitor.aborts if job == block.job and slot in run.late]
        if aborted_at and offered > aborted_at[0]:
            # aborted after its end was taken: no words if it waited, all of them if it was copied
            expected.update(aborted=1, **{"pass": 0})
            run.late_hits = getattr(run, "late_hits", 0) + 1
            if not mine:
                run.late_waiting = getattr(run, "late_waiting", 0) + 1
                late_words += len(block.rob_words)
                assert done == expected, f"slot {slot}: done {done}, expected {expected}"
                continue
        assert done == expected, f"slot {slot}: done {done}, expected {expected}"
        if expected["aborted"] and not (aborted_at and mine):
            assert mine == [], f"aborted slot {slot} wrote words"
            continue
        assert [index for index, _ in mine] == list(range(base, base + len(block.rob_words))), (
            f"slot {slot} of S={1 << run.slots_log}: word indices {[index for index, _ in mine]}")
        for offset, (_, data) in enumerate(mine):
            assert data == block.rob_words[offset], (
                f"slot {slot} kp {block.kp} zc {block.zc} stop {run.stops[slot]}: word {offset} is {data:064x}, "
                f"expected {block.rob_words[offset]:064x}")
    assert len(words) == sum(0 if run.fields[g]["aborted"] else len(run.blocks[g].rob_words)
                             for g in slots) - late_words, "words written outside the slots' places"
    for slot, iteration, ok, model in run.crc_results:
        assert ok == model, f"slot {slot} iteration {iteration}: crc_ok {ok}, model {model}"


def random_pack(rng, slots_log, kinds=None, full=None):
    """Blocks of a pack of 2^slots_log slots, each with its own K', Zc, CRC kind, job and rob."""
    count = 1 << slots_log
    width = LANES >> slots_log
    full = rng.random() < 0.6 if full is None else full
    used = count if full else rng.randint(1, count)
    blocks = {}
    rob = rng.randrange(16)
    jobs = rng.sample(range(16), used)
    for slot in range(used):
        kind = kinds[slot % len(kinds)] if kinds else None
        block = make_block(rng, kind=kind, width=width)
        block.job = jobs[slot]
        block.rob = rob
        blocks[slot] = block
    return blocks


async def run_pack(bench, monitor, slots_log, blocks, max_iterations=4, aborts=(), clean_together=False,
                   late_aborts=0.0):
    rng = bench.rng
    if clean_together:
        stop = rng.randint(1, max_iterations)
        stops = {g: stop for g in blocks}
    else:
        stops = {g: rng.randint(0, max_iterations) for g in blocks}
    crc_iterations = {g: {i for i in range(stops[g] + 1) if i == stops[g] or rng.random() < 0.4} for g in blocks}
    run = PackRun(bench, slots_log, blocks, stops, crc_iterations, aborts, late_aborts)
    first_done = len(monitor.dones)
    first_word = len(monitor.words)
    slots = [blocks.get(g) for g in range(1 << slots_log)]
    await bench.start_pack(slots, slots_log)
    await run.run()
    await monitor.wait_dones(first_done + len(blocks))
    check_pack(run, monitor, first_done, first_word)
    return run


@cocotb.test()
async def test_packed_slots(dut):
    """Packs of every S with slots that end at their own iteration in any order, per-slot K',
    Zc, CRC kind, bank and mask, against each slot's block decoded alone."""
    bench = ChkBench(dut, seed=31)
    await bench.reset()
    monitor = Monitor(bench)
    sizes = {}
    for index in range(32):
        slots_log = index % 4
        blocks = random_pack(bench.rng, slots_log)
        await run_pack(bench, monitor, slots_log, blocks)
        sizes[1 << slots_log] = sizes.get(1 << slots_log, 0) + len(blocks)
    dut._log.info("slots decoded by S: %s", sizes)


@cocotb.test()
async def test_packed_crc_kinds(dut):
    """Every CRC kind in every lane slot, with passing and failing checks, at every S."""
    bench = ChkBench(dut, seed=32)
    await bench.reset()
    monitor = Monitor(bench)
    verdicts = set()
    rotations = (["24A", "24B", "16"], ["16", "24A", "24B"], ["24B", "16", "24A"])
    for slots_log in range(4):
        for kinds in rotations:
            blocks = random_pack(bench.rng, slots_log, kinds=kinds, full=True)
            run = await run_pack(bench, monitor, slots_log, blocks, max_iterations=2)
            for slot, _, ok, _ in run.crc_results:
                verdicts.add((run.blocks[slot].kind, slot % 8, ok))
    for kind in CRC_LENGTH:
        for verdict in (0, 1):
            assert any(k == kind and ok == verdict for k, _, ok in verdicts), f"no {kind} check with ok {verdict}"
        assert {slot for k, slot, _ in verdicts if k == kind} == set(range(8)), f"{kind} not checked in every slot"


@cocotb.test()
async def test_packed_clean_together(dut):
    """Every slot of a full pack clean in the same iteration: the CRCs and copies read the banks
    of that iteration while the next one writes new bits into the other bank, and the copies of
    the slots ended first are served while the last end waits."""
    bench = ChkBench(dut, seed=33, rob_gap=0.5, done_gap=0.6)
    await bench.reset()
    monitor = Monitor(bench)
    for slots_log in (3, 2, 1, 3, 3):
        blocks = random_pack(bench.rng, slots_log, full=True)
        for block in blocks.values():
            assert block.kp <= BANK_COLS * block.zc
        stops = {g: 2 for g in blocks}
        crc_iterations = {g: {0, 1, 2} for g in blocks}
        run = PackRun(bench, slots_log, blocks, stops, crc_iterations)
        first_done = len(monitor.dones)
        first_word = len(monitor.words)
        await bench.start_pack([blocks.get(g) for g in range(1 << slots_log)], slots_log)
        await run.run(overrun=True)
        await monitor.wait_dones(first_done + len(blocks))
        check_pack(run, monitor, first_done, first_word)
        for slot in blocks:
            assert not np.array_equal(run.history[slot][2].bits, run.history[slot][3].bits) or \
                run.history[slot][2] is run.history[slot][3]


@cocotb.test()
async def test_packed_banks_during_next_iteration(dut):
    """A slot's bank of iteration i is checked and copied while the slots that go on write
    iteration i + 1 into the other bank, with both parities at the end."""
    bench = ChkBench(dut, seed=34, rob_gap=0.2, done_gap=0.2)
    await bench.reset()
    monitor = Monitor(bench)
    for index in range(12):
        slots_log = 3 - index % 3
        blocks = random_pack(bench.rng, slots_log, full=True)
        slots = sorted(blocks)
        stops = {g: (g + index) % 4 for g in slots}
        stops[slots[0]] = 2 * (index % 2)
        stops[slots[-1]] = 5
        crc_iterations = {g: set(range(stops[g] + 1)) for g in slots}
        run = PackRun(bench, slots_log, blocks, stops, crc_iterations)
        first_done = len(monitor.dones)
        first_word = len(monitor.words)
        await bench.start_pack([blocks.get(g) for g in range(1 << slots_log)], slots_log)
        await run.run()
        await monitor.wait_dones(first_done + len(blocks))
        check_pack(run, monitor, first_done, first_word)
        assert {stops[g] % 2 for g in slots} == {0, 1}


@cocotb.test()
async def test_packed_aborts(dut):
    """Aborted slots in a pack write no words and report aborted, and an abort that reaches a
    slot after its end was taken marks it aborted, with no words while it waits and all of them
    once its copy has started; the other slots complete."""
    bench = ChkBench(dut, seed=35, rob_gap=0.6, done_gap=0.7)
    await bench.reset()
    monitor = Monitor(bench)
    late = waiting = 0
    for index in range(24):
        slots_log = 1 + index % 3
        blocks = random_pack(bench.rng, slots_log, full=True)
        aborts = {g for g in blocks if bench.rng.random() < 0.3}
        run = await run_pack(bench, monitor, slots_log, blocks, aborts=aborts, late_aborts=0.5)
        late += getattr(run, "late_hits", 0)
        waiting += getattr(run, "late_waiting", 0)
    dut._log.info("slots aborted after their end was taken: %d, %d of them before their copy", late, waiting)
    assert 0 < waiting < late


def test_chk():
    import cocotb_tools.runner
    from cocotb_tools.runner import get_results, get_runner

    from env.unit_bench import check_counts, cocotb_selection

    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    sources = [ROOT / "rtl/pkg" / f"{name}.sv" for name in ("bt_pkg", "bt_bg_pkg", "bt_order_pkg")]
    sources.append(ROOT / "rtl/dec/bt_dec_pkg.sv")
    for name in ("bt_fifo", "bt_crc"):
        sources.append(ROOT / "rtl/common" / f"{name}.sv")
    sources += [ROOT / path for path in (ROOT / "rtl/common/ram.f").read_text().split()]
    for name in ("bt_lane_shift", "bt_col_unpack", "bt_chk_bank", "bt_chk"):
        sources.append(ROOT / "rtl/core" / f"{name}.sv")
    sources.append(ROOT / "dv/unit/chk/tb_chk.sv")
    build_dir = ROOT / "build" / "core" / "chk"
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_chk", build_dir=build_dir, always=True,
                 build_args=["--assert", "-Wno-fatal", "-j", "2", "-O1"], timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_chk", test_module="test_chk", test_dir=Path(__file__).parent,
                          build_dir=build_dir, results_xml=str(build_dir / "results.xml"), seed=1,
                          testcase=cocotb_selection())
    check_counts(*get_results(results), 11)
