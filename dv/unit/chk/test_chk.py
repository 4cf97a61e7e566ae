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
WATCHDOG_CYCLES = 200_000
CRC_LENGTH = {"24A": 24, "24B": 24, "16": 16}
DONE_FIELDS = ("rob", "core", "buffer", "job", "iterations", "pass", "crc_ok", "syndrome_ok", "check_pass",
               "aborted")


def make_block(rng, kind=None, kp=None, zc=None, mode=None):
    """Hard decisions of one block, its CRC kind and the model's verdict."""
    kind = kind or rng.choice(["24A", "24B", "16"])
    if kp is None:
        if kind == "16":
            kp = rng.choice([40, 41, 100, rng.randint(40, 3840)])
        elif kind == "24A":
            kp = rng.randint(3848, 8448)
        else:
            kp = rng.choice([rng.randint(64, 3840), rng.randint(3841, 8448), 8448])
    if zc is None:
        fitting = [size for size in LIFTING_SIZES if BANK_COLS * size >= kp]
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
                           crc_ok=crc_remainder(bits, kind) == 0, rob_words=rob, mode=mode)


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
        for name in ("start_valid", "start_zc", "start_kp", "start_c", "start_crc16", "hd_valid", "hd_bank",
                     "hd_col", "hd_bits", "crc_req_valid", "crc_req_bank", "end_valid", "end_zc", "end_kp",
                     "end_rob", "end_core", "end_buffer", "end_job", "end_bank", "end_iterations", "end_pass",
                     "end_crc_ok", "end_syndrome_ok", "end_check_pass", "end_aborted", "rob_ready", "done_ready",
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

    async def start(self, block):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.start_valid.value = 1
        dut.start_zc.value = block.zc
        dut.start_kp.value = block.kp
        dut.start_c.value = self.rng.randint(2, 152) if block.kind == "24B" else 1
        dut.start_crc16.value = int(block.kind == "16")
        await RisingEdge(dut.clk)
        dut.start_valid.value = 0

    async def write_bank(self, bank, block, gaps=True):
        """Writes every column in random order, some of them twice with stale data first."""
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
            dut.hd_bank.value = bank
            dut.hd_col.value = column
            dut.hd_bits.value = lanes_to_int(lanes)
        await RisingEdge(dut.clk)
        dut.hd_valid.value = 0

    async def crc(self, bank):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.crc_req_valid.value = 1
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

    async def finish(self, bank, block, fields):
        """Presents the block end, collects its reorder-buffer words and its done."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.end_valid.value = 1
        dut.end_zc.value = block.zc
        dut.end_kp.value = block.kp
        dut.end_bank.value = bank
        for name, value in fields.items():
            getattr(dut, "end_" + name).value = value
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
                    done = {name: int(getattr(dut, "done_" + name).value) for name in fields}
            await RisingEdge(dut.clk)
            if done is not None:
                break
        dut.rob_ready.value = 0
        dut.done_ready.value = 0
        return words, done, self.cycle - start

    async def finish_collect(self, aborted):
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

    def check_finish(self, block, fields, words, done):
        assert done == fields, f"done fields {done}, expected {fields}"
        if fields["aborted"]:
            assert words == [], "an aborted block wrote words"
            return
        assert [slot for slot, _, _ in words] == [fields["rob"]] * len(block.rob_words)
        assert [index for _, index, _ in words] == list(range(len(block.rob_words))), (
            f"word indices {[index for _, index, _ in words]}")
        for index, (_, _, data) in enumerate(words):
            assert data == block.rob_words[index], (
                f"kp {block.kp} zc {block.zc}: word {index} is {data:064x}, expected {block.rob_words[index]:064x}")

    def random_fields(self, aborted=False):
        rng = self.rng
        passed = 0 if aborted else rng.randint(0, 1)
        return {"rob": rng.randrange(16), "core": rng.randrange(4), "buffer": rng.randint(0, 1),
                "job": rng.randrange(16), "iterations": rng.randint(1, 31), "pass": passed,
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


async def present_end(dut, bank, block, fields):
    await RisingEdge(dut.clk)
    dut.end_valid.value = 1
    dut.end_zc.value = block.zc
    dut.end_kp.value = block.kp
    dut.end_bank.value = bank
    for name, value in fields.items():
        getattr(dut, "end_" + name).value = value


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
    offered_fields = dict(bench.random_fields(), job=1, rob=1)
    waiting_fields = dict(bench.random_fields(), job=2, rob=2, **{"pass": 1})
    await bench.start(offered)
    await bench.start(waiting)
    await bench.write_bank(0, offered)
    await bench.write_bank(1, waiting)

    # the first done is held, so the second end waits behind it
    dut.rob_ready.value = 1
    dut.done_ready.value = 0
    await present_end(dut, 0, offered, offered_fields)
    await wait_until(dut, "end_ready", 1)
    await RisingEdge(dut.clk)
    dut.end_valid.value = 0
    await wait_until(dut, "done_valid", 1)
    await RisingEdge(dut.clk)
    await present_end(dut, 1, waiting, waiting_fields)
    for job in (2, 9, 1):
        for _ in range(3):
            await RisingEdge(dut.clk)
        await pulse_abort(dut, job)
    await ReadOnly()
    assert not int(dut.end_ready.value), "end taken while the previous done was held"
    done = {name: int(getattr(dut, "done_" + name).value) for name in offered_fields}
    assert done == offered_fields, f"offered done changed to {done}, was {offered_fields}"
    await RisingEdge(dut.clk)
    dut.done_ready.value = 1
    await wait_until(dut, "end_ready", 1)
    await RisingEdge(dut.clk)
    dut.end_valid.value = 0
    dut.done_ready.value = 0
    words, done, _ = await bench.finish_collect(aborted=True)
    expected = dict(waiting_fields, aborted=1, **{"pass": 0})
    assert done == expected, f"done {done}, expected {expected}"
    assert words == [], "a block aborted while its end waited wrote words"

    # an abort in the cycle the end is taken, and one while the words are packed
    for abort_at in (0, 6):
        block = make_block(rng, kind="24B", kp=8448, zc=384)
        fields = dict(bench.random_fields(), job=3 + abort_at, rob=3, **{"pass": 1})
        await bench.start(block)
        await bench.write_bank(0, block)
        await RisingEdge(dut.clk)
        dut.rob_ready.value = 0
        dut.end_valid.value = 1
        dut.end_zc.value = block.zc
        dut.end_kp.value = block.kp
        dut.end_bank.value = 0
        for name, value in fields.items():
            getattr(dut, "end_" + name).value = value
        if abort_at == 0:
            dut.abort_valid.value = 1
            dut.abort_job.value = fields["job"]
        await ReadOnly()
        assert int(dut.end_ready.value), "end not taken at once by an idle unit"
        await RisingEdge(dut.clk)
        dut.end_valid.value = 0
        dut.abort_valid.value = 0
        collect = cocotb.start_soon(bench.finish_collect(aborted=False))
        if abort_at:
            while len(bench.collected) < abort_at:
                await RisingEdge(dut.clk)
            await pulse_abort(dut, fields["job"])
        words, done = (await collect)[:2]
        expected = dict(fields, aborted=1, **{"pass": 0})
        assert done == expected, f"abort at word {abort_at}: done {done}, expected {expected}"
        assert [index for _, index, _ in words] == list(range(len(block.rob_words)))
        assert [data for _, _, data in words] == block.rob_words, "words of a block aborted while packing differ"


def test_chk():
    from cocotb_tools.runner import get_results, get_runner

    from env.unit_bench import check_counts, cocotb_selection

    sources = [ROOT / "rtl/pkg/bt_pkg.sv"]
    for name in ("bt_fifo", "bt_crc"):
        sources.append(ROOT / "rtl/common" / f"{name}.sv")
    sources += [ROOT / path for path in (ROOT / "rtl/common/ram.f").read_text().split()]
    for name in ("bt_lane_shift", "bt_col_unpack", "bt_chk"):
        sources.append(ROOT / "rtl/core" / f"{name}.sv")
    sources.append(ROOT / "dv/unit/chk/tb_chk.sv")
    build_dir = ROOT / "build" / "core" / "chk"
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_chk", build_dir=build_dir, always=True,
                 build_args=["--assert", "-Wno-fatal", "-j", "2", "-O1"], timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_chk", test_module="test_chk", test_dir=Path(__file__).parent,
                          build_dir=build_dir, results_xml=str(build_dir / "results.xml"), seed=1,
                          testcase=cocotb_selection())
    check_counts(*get_results(results), 6)
