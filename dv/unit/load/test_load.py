import random
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from btmodel import LIFTING_SIZES, decoder_input  # noqa: E402

LANES = 384
BEAT = 64
IN_COLS = 66
PACK_SLOTS = 8
WATCHDOG_CYCLES = 400_000


def to_bytes(values):
    return int.from_bytes(np.asarray(values, dtype=np.int8).tobytes(), "little")


def from_bytes(value, lanes):
    return np.frombuffer(int(value).to_bytes(lanes, "little"), dtype=np.int8).astype(np.int16)


def make_block(rng, zc, bg2, buffer, ncb=None, fill=None, lane_slot=0, slots_log=0, first=True):
    nc = 52 if bg2 else 68
    info = 10 if bg2 else 22
    n = (nc - 2) * zc
    if ncb is None:
        ncb = n if rng.random() < 0.3 else rng.randint((info - 2) * zc, n)
    h = np.array([rng.randint(-127, 127) for _ in range(ncb)], dtype=np.int16)
    if fill is not None:
        h[:] = fill
    beats = -(-ncb // BEAT)
    stream = np.zeros(beats * BEAT, dtype=np.int16)
    stream[:ncb] = h
    seg = SimpleNamespace(nc=nc, zc=zc, ncb=ncb)
    return SimpleNamespace(zc=zc, bg2=bg2, ncb=ncb, buffer=buffer, h=h, beats=beats, stream=stream,
                           expected=decoder_input(h, seg), ncols=nc - 2, filled=Event(),
                           fill_cycles=None, readout_cycles=None, lane_slot=lane_slot, slots_log=slots_log,
                           first=first)


class LoadBench:
    def __init__(self, dut, seed, fill_gap=0.3, ready_gap=0.3, done_gap=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.fill_gap = fill_gap
        self.ready_gap = ready_gap
        self.done_gap = done_gap
        self.cycle = 0
        self.buffer_free = [Event(), Event()]
        for event in self.buffer_free:
            event.set()
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        self.idle_inputs()

    def idle_inputs(self):
        dut = self.dut
        for name in ("blk_valid", "blk_zc", "blk_bg2", "blk_ncb", "blk_buffer", "blk_lane_slot", "blk_slots_log",
                     "blk_first", "done_ready", "fill_valid", "fill_data", "fill_last", "rd_valid", "rd_buffer",
                     "rd_col", "wbrd_start_valid", "wbrd_start_buffer", "wbrd_start_lane_slot",
                     "wbrd_start_slots_log", "wbrd_start_beats", "wbrd_ready"):
            getattr(dut, name).value = 0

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

    async def head(self, blocks):
        """Presents each block at the head of the command queue until its buffer is complete."""
        dut = self.dut
        for block in blocks:
            await self.buffer_free[block.buffer].wait()
            self.buffer_free[block.buffer].clear()
            await RisingEdge(dut.clk)
            dut.blk_valid.value = 1
            dut.blk_zc.value = block.zc
            dut.blk_bg2.value = block.bg2
            dut.blk_ncb.value = block.ncb
            dut.blk_buffer.value = block.buffer
            dut.blk_lane_slot.value = block.lane_slot
            dut.blk_slots_log.value = block.slots_log
            dut.blk_first.value = int(block.first)
            block.presented.set()
            while True:
                dut.done_ready.value = int(self.rng.random() >= self.done_gap)
                await ReadOnly()
                done = int(dut.blk_ready.value)
                await RisingEdge(dut.clk)
                if done:
                    break
            dut.blk_valid.value = 0
            dut.done_ready.value = 0
            block.filled.set()

    async def fill(self, blocks):
        dut = self.dut
        for block in blocks:
            await block.presented.wait()
            beat = 0
            first = last = None
            valid = 0
            while beat < block.beats:
                await RisingEdge(dut.clk)
                valid = int(valid or self.rng.random() >= self.fill_gap)
                dut.fill_valid.value = valid
                dut.fill_data.value = to_bytes(block.stream[beat * BEAT:(beat + 1) * BEAT])
                dut.fill_last.value = int(beat == block.beats - 1)
                await ReadOnly()
                if valid and int(dut.fill_ready.value):
                    first = self.cycle if first is None else first
                    last = self.cycle
                    beat += 1
                    valid = 0
            block.fill_cycles = last - first + 1
            await RisingEdge(dut.clk)
            dut.fill_valid.value = 0
            dut.fill_last.value = 0

    async def read_columns(self, buffer, columns):
        """Reads columns through the decoder port, one request per cycle, data two cycles later."""
        dut = self.dut
        requests = list(columns)
        pending = [None, None]
        data = {}
        while requests or any(item is not None for item in pending):
            await RisingEdge(dut.clk)
            column = requests.pop(0) if requests else None
            dut.rd_valid.value = int(column is not None)
            dut.rd_buffer.value = buffer
            dut.rd_col.value = column if column is not None else 0
            await ReadOnly()
            arrived = pending.pop(0)
            if arrived is not None:
                data[arrived] = from_bytes(dut.rd_data.value, LANES)
            pending.append(column)
        await RisingEdge(dut.clk)
        dut.rd_valid.value = 0
        return data

    async def readout(self, buffer, beats, lane_slot=0, slots_log=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.wbrd_start_valid.value = 1
        dut.wbrd_start_buffer.value = buffer
        dut.wbrd_start_lane_slot.value = lane_slot
        dut.wbrd_start_slots_log.value = slots_log
        dut.wbrd_start_beats.value = beats
        while True:
            await ReadOnly()
            accepted = int(dut.wbrd_start_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.wbrd_start_valid.value = 0
        start = self.cycle
        received = []
        lasts = []
        while True:
            ready = int(self.rng.random() >= self.ready_gap)
            dut.wbrd_ready.value = ready
            await ReadOnly()
            if ready and int(dut.wbrd_valid.value):
                received.append(from_bytes(dut.wbrd_data.value, BEAT))
                lasts.append(int(dut.wbrd_last.value))
                if lasts[-1]:
                    await RisingEdge(dut.clk)
                    break
            await RisingEdge(dut.clk)
        dut.wbrd_ready.value = 0
        return received, lasts, self.cycle - start

    def check_columns(self, block, data):
        for column in range(block.ncols):
            expected = np.zeros(LANES, dtype=np.int16)
            expected[:block.zc] = block.expected[column + 2]
            got = data[column]
            bad = np.nonzero(got != expected)[0]
            assert bad.size == 0, (
                f"zc {block.zc} bg2 {block.bg2} ncb {block.ncb}: buffer {block.buffer} column {column} "
                f"lanes {bad[:8].tolist()} read {got[bad[:8]].tolist()} expected {expected[bad[:8]].tolist()}")

    def check_readout(self, block, received, lasts):
        assert len(received) == block.beats, f"zc {block.zc}: {len(received)} beats, expected {block.beats}"
        assert lasts == [0] * (block.beats - 1) + [1], f"zc {block.zc}: last flags {lasts}"
        got = np.concatenate(received)
        bad = np.nonzero(got != block.stream)[0]
        assert bad.size == 0, (
            f"zc {block.zc} ncb {block.ncb}: read-out positions {bad[:8].tolist()} read {got[bad[:8]].tolist()} "
            f"expected {block.stream[bad[:8]].tolist()}")

    async def consume(self, blocks):
        for block in blocks:
            await block.filled.wait()
            columns = list(range(IN_COLS if self.rng.random() < 0.2 else block.ncols))
            if self.rng.random() < 0.5:
                # the last column first, in the cycle after the buffer is reported complete
                columns.reverse()
            data = await self.read_columns(block.buffer, columns)
            self.check_columns(block, data)
            received, lasts, cycles = await self.readout(block.buffer, block.beats)
            self.check_readout(block, received, lasts)
            block.readout_cycles = cycles
            self.dut._log.info("block zc %d bg2 %d ncb %d buffer %d: %d beats, fill %s cycles, read-out %d cycles",
                               block.zc, block.bg2, block.ncb, block.buffer, block.beats, block.fill_cycles, cycles)
            self.buffer_free[block.buffer].set()

    async def run(self, blocks):
        for block in blocks:
            block.presented = Event()
        head = cocotb.start_soon(self.head(blocks))
        fill = cocotb.start_soon(self.fill(blocks))
        await self.consume(blocks)
        await head
        await fill


def random_blocks(rng, count):
    sizes = [2, 7, 15, 64, 384, 288]
    sizes += [rng.choice(LIFTING_SIZES) for _ in range(count - len(sizes))]
    rng.shuffle(sizes)
    return [make_block(rng, zc, rng.random() < 0.4, index % 2) for index, zc in enumerate(sizes)]


@cocotb.test()
async def test_random_lifting_sizes(dut):
    """Fill, decoder reads and read-out for random lifting sizes with stalls on every port."""
    bench = LoadBench(dut, seed=11)
    await bench.reset()
    blocks = random_blocks(bench.rng, 30)
    await bench.run(blocks)
    dut._log.info("checked %d blocks, lifting sizes %s", len(blocks), sorted({block.zc for block in blocks}))


@cocotb.test()
async def test_every_lifting_size(dut):
    """Every lifting size once on each graph with light stalls, Ncb below N on half of them."""
    bench = LoadBench(dut, seed=12, fill_gap=0.1, ready_gap=0.1, done_gap=0.1)
    await bench.reset()
    rng = bench.rng
    blocks = []
    for index, zc in enumerate(LIFTING_SIZES):
        bg2 = index % 2 == 1
        nc = 52 if bg2 else 68
        info = 10 if bg2 else 22
        ncb = (nc - 2) * zc if index % 4 < 2 else rng.randint((info - 2) * zc, (nc - 2) * zc - 1)
        blocks.append(make_block(rng, zc, bg2, index % 2, ncb=ncb))
    await bench.run(blocks)


@cocotb.test()
async def test_stale_columns(dut):
    """A buffer refilled with a smaller block reads zero where the larger block left values."""
    bench = LoadBench(dut, seed=13)
    await bench.reset()
    rng = bench.rng
    blocks = [make_block(rng, 384, False, 0, fill=-5), make_block(rng, 352, True, 1, fill=9),
              make_block(rng, 7, True, 0, ncb=(10 - 2) * 7 + 3), make_block(rng, 15, False, 1, ncb=20 * 15)]
    await bench.run(blocks)


@cocotb.test()
async def test_full_rate(dut):
    """The fill takes a beat per cycle for Zc of 64 or more, and the read-out does at Zc = 384."""
    bench = LoadBench(dut, seed=14, fill_gap=0.0, ready_gap=0.0, done_gap=0.0)
    await bench.reset()
    sizes = [(384, False), (384, False), (352, True), (288, False), (64, False), (72, True)]
    blocks = [make_block(bench.rng, zc, bg2, index % 2, ncb=(50 if bg2 else 66) * zc)
              for index, (zc, bg2) in enumerate(sizes)]
    await bench.run(blocks)
    for block in blocks:
        dut._log.info("zc %d: %d beats filled in %d cycles, %d columns, read out in %d cycles", block.zc,
                      block.beats, block.fill_cycles, block.ncols, block.readout_cycles)
        assert block.fill_cycles == block.beats, f"fill took {block.fill_cycles} cycles for {block.beats} beats"
        if block.zc % BEAT == 0:
            assert block.readout_cycles <= block.beats + 6, (
                f"read-out took {block.readout_cycles} cycles for {block.beats} beats")
        else:
            assert block.readout_cycles <= block.beats + block.ncols + 6, (
                f"read-out took {block.readout_cycles} cycles for {block.beats} beats")


@cocotb.test()
async def test_reset_mid_fill(dut):
    """A reset during a fill and a read-out leaves the unit ready for a block in the first cycle after it."""
    bench = LoadBench(dut, seed=15)
    await bench.reset()
    rng = bench.rng
    first = [make_block(rng, 384, False, 0), make_block(rng, 96, False, 1)]
    for block in first:
        block.presented = Event()
    head = cocotb.start_soon(bench.head(first))
    fill = cocotb.start_soon(bench.fill(first))
    await first[0].filled.wait()
    readout = cocotb.start_soon(bench.readout(0, first[0].beats))
    for _ in range(40):
        await RisingEdge(dut.clk)
    head.cancel()
    fill.cancel()
    readout.cancel()
    dut.rst_n.value = 0
    bench.idle_inputs()
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.buffer_free = [Event(), Event()]
    for event in bench.buffer_free:
        event.set()
    blocks = [make_block(rng, 384, False, 1), make_block(rng, 26, True, 0), make_block(rng, 7, True, 1)]
    await bench.run(blocks)


class BufferModel:
    """Contents of the two input buffers as the decoder port shows them, from the placement rule."""

    def __init__(self):
        self.lanes = [np.zeros((IN_COLS, LANES), dtype=np.int16) for _ in range(2)]
        self.known = [np.zeros((IN_COLS, LANES), dtype=bool) for _ in range(2)]
        self.used = [np.zeros(LANES, dtype=bool) for _ in range(2)]

    def fill(self, block):
        width = LANES >> block.slots_log
        base = block.lane_slot * width
        if block.first:
            self.used[block.buffer][:] = False
        self.used[block.buffer][base:base + width] = True
        image = self.lanes[block.buffer]
        image[:block.ncols, base:base + width] = 0
        image[:block.ncols, base:base + block.zc] = block.expected[2:]
        self.known[block.buffer][:block.ncols, base:base + width] = True

    def column(self, buffer, column):
        used = self.used[buffer]
        return np.where(used, self.lanes[buffer][column], 0), self.known[buffer][column] | ~used


class PackBench(LoadBench):
    def __init__(self, dut, seed, **gaps):
        super().__init__(dut, seed, **gaps)
        self.model = BufferModel()

    async def fill_one(self, block):
        block.presented = Event()
        self.buffer_free[block.buffer].set()
        head = cocotb.start_soon(self.head([block]))
        fill = cocotb.start_soon(self.fill([block]))
        await head
        await fill
        self.model.fill(block)

    async def check_buffer(self, buffer, label):
        columns = list(range(IN_COLS))
        self.rng.shuffle(columns)
        data = await self.read_columns(buffer, columns)
        checked = 0
        for column in range(IN_COLS):
            expected, known = self.model.column(buffer, column)
            got = data[column]
            bad = np.nonzero((got != expected) & known)[0]
            assert bad.size == 0, (
                f"{label}: buffer {buffer} column {column} lanes {bad[:8].tolist()} read {got[bad[:8]].tolist()} "
                f"expected {expected[bad[:8]].tolist()}")
            checked += int(known.sum())
        return checked

    async def read_block(self, block):
        received, lasts, cycles = await self.readout(block.buffer, block.beats, block.lane_slot, block.slots_log)
        self.check_readout(block, received, lasts)
        block.readout_cycles = cycles

    async def run_pack(self, buffer, slots_log, sizes, bg2, check_each=True):
        """Fills a pack slot by slot, checks the whole buffer after each block, then reads the blocks out."""
        rng = self.rng
        blocks = []
        for lane_slot, zc in enumerate(sizes):
            block = make_block(rng, zc, bg2, buffer, lane_slot=lane_slot, slots_log=slots_log,
                               first=lane_slot == 0)
            await self.fill_one(block)
            blocks.append(block)
            if check_each or lane_slot == len(sizes) - 1:
                await self.check_buffer(buffer, f"S {1 << slots_log} after slot {lane_slot} zc {zc}")
        order = list(blocks)
        rng.shuffle(order)
        for block in order:
            await self.read_block(block)
        self.dut._log.info("pack of S %d on buffer %d, bg2 %d, zc %s: fill, decoder reads and read-out match",
                           1 << slots_log, buffer, bg2, [block.zc for block in blocks])
        return blocks

    async def prime(self):
        """Writes every lane of both buffers with a known full-width block, so that stale lanes are modelled."""
        for buffer in range(2):
            block = make_block(self.rng, LANES, False, buffer, ncb=66 * LANES)
            await self.fill_one(block)


def pack_sizes(rng, slots_log, count):
    width = LANES >> slots_log
    sizes = [zc for zc in LIFTING_SIZES if zc <= width]
    return [rng.choice(sizes) for _ in range(count)]


@cocotb.test()
async def test_pack_slots(dut):
    """Full packs of every S with mixed lifting sizes: each slot writes only its lanes and reads out alone."""
    bench = PackBench(dut, seed=21, fill_gap=0.2, ready_gap=0.2, done_gap=0.2)
    await bench.reset()
    await bench.prime()
    rng = bench.rng
    for index, slots_log in enumerate((0, 1, 2, 3, 3, 2, 1)):
        slots = 1 << slots_log
        sizes = pack_sizes(rng, slots_log, slots)
        # the widest lifting size of the slot on one block of every pack
        sizes[rng.randrange(slots)] = max(zc for zc in LIFTING_SIZES if zc <= LANES >> slots_log)
        await bench.run_pack(index % 2, slots_log, sizes, bg2=rng.random() < 0.5)


@cocotb.test()
async def test_pack_partial(dut):
    """Packs with fewer blocks than slots: the lanes of empty slots read as zero, whatever they held before."""
    bench = PackBench(dut, seed=22)
    await bench.reset()
    await bench.prime()
    rng = bench.rng
    cases = [(3, 1), (3, 5), (2, 3), (1, 1), (3, 7), (2, 1), (3, 2)]
    for index, (slots_log, count) in enumerate(cases):
        sizes = pack_sizes(rng, slots_log, count)
        await bench.run_pack(index % 2, slots_log, sizes, bg2=index % 3 == 0)
    # a single block after the packs sees every lane again
    for buffer in range(2):
        await bench.run_pack(buffer, 0, [rng.choice(LIFTING_SIZES)], bg2=False)


@cocotb.test()
async def test_pack_random(dut):
    """Random packs of every S with random lifting sizes, Ncb, graphs and block counts, with stalls."""
    bench = PackBench(dut, seed=23, fill_gap=0.3, ready_gap=0.3, done_gap=0.3)
    await bench.reset()
    await bench.prime()
    rng = bench.rng
    for index in range(14):
        slots_log = rng.randrange(4)
        count = rng.randint(1, 1 << slots_log)
        await bench.run_pack(index % 2, slots_log, pack_sizes(rng, slots_log, count), bg2=rng.random() < 0.5,
                             check_each=rng.random() < 0.5)


@cocotb.test()
async def test_pack_overlap(dut):
    """Each pack fills while the blocks of the pack before it are read out of the other buffer."""
    bench = PackBench(dut, seed=24, fill_gap=0.2, ready_gap=0.2, done_gap=0.2)
    await bench.reset()
    await bench.prime()
    rng = bench.rng
    previous = []
    for index in range(10):
        buffer = index % 2
        slots_log = rng.randrange(4)
        sizes = pack_sizes(rng, slots_log, rng.randint(1, 1 << slots_log))
        bg2 = rng.random() < 0.5
        order = list(previous)
        rng.shuffle(order)

        async def read_all(blocks=order):
            for block in blocks:
                await bench.read_block(block)

        readout = cocotb.start_soon(read_all())
        blocks = []
        for lane_slot, zc in enumerate(sizes):
            block = make_block(rng, zc, bg2, buffer, lane_slot=lane_slot, slots_log=slots_log, first=lane_slot == 0)
            await bench.fill_one(block)
            blocks.append(block)
        await readout
        await bench.check_buffer(buffer, f"S {1 << slots_log} pack {index}")
        previous = blocks
    for block in previous:
        await bench.read_block(block)


def test_load():
    import cocotb_tools.runner
    from cocotb_tools.runner import get_results, get_runner

    from env.unit_bench import check_counts, cocotb_selection

    sources = [ROOT / "rtl/pkg/bt_pkg.sv"]
    for name in ("bt_fifo", "bt_reg_slice"):
        sources.append(ROOT / "rtl/common" / f"{name}.sv")
    sources += [ROOT / path for path in (ROOT / "rtl/common/ram.f").read_text().split()]
    for name in ("bt_lane_shift", "bt_col_unpack", "bt_load"):
        sources.append(ROOT / "rtl/core" / f"{name}.sv")
    sources.append(ROOT / "dv/unit/load/tb_load.sv")
    build_dir = ROOT / "build" / "core" / "load"
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_load", build_dir=build_dir, always=True,
                 build_args=["--assert", "-Wno-fatal", "-j", "2", "-O1"], timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_load", test_module="test_load", test_dir=Path(__file__).parent,
                          build_dir=build_dir, results_xml=str(build_dir / "results.xml"), seed=1,
                          testcase=cocotb_selection())
    check_counts(*get_results(results), 9)
