import random
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

PACK_SLOTS = 8
LANES = 384
CRC_KIND_24A = 0
CRC_KIND_24B = 1
CRC_KIND_16 = 2
WATCHDOG_CYCLES = 200_000

SLOT_FIELDS = ("job", "rob", "zc", "ils", "kb", "kp", "crc_kind", "iter_limit", "et_en", "adapt_en", "aborted",
               "norm")


def crc_kind(block):
    if block.c > 1:
        return CRC_KIND_24B
    return CRC_KIND_16 if block.crc16 else CRC_KIND_24A


def field(value, index, width):
    return (int(value) >> (index * width)) & ((1 << width) - 1)


class PackModel:
    """Packs as the specification forms them: every dispatched block, its close, loads and aborts."""

    def __init__(self):
        self.dispatched = []
        self.unloaded = []
        self.packs = []
        self.next_start = 0
        self.started_last_cycle = None

    def oldest(self):
        return self.packs[self.next_start] if self.next_start < len(self.packs) else None

    def offer_expected(self, cycle):
        pack = self.oldest()
        if pack is None or pack.close_cycle is None or pack.close_cycle >= cycle:
            return False
        if len(pack.dispatched) != len(pack.blocks):
            return False
        return all(block.loaded_cycle is not None and block.loaded_cycle < cycle for block in pack.blocks)

    def abort(self, job):
        for pack in self.packs[self.next_start:]:
            for block in pack.dispatched:
                if block.job == job:
                    block.aborted = True

    def expected_slot(self, pack, slot):
        block = next((block for block in pack.blocks if block.lane_slot == slot), None)
        if block is None:
            return {name: 0 for name in SLOT_FIELDS}
        return {"job": block.job, "rob": pack.rob, "zc": block.zc, "ils": block.ils, "kb": block.kb,
                "kp": block.kp, "crc_kind": crc_kind(block), "iter_limit": block.iter_limit,
                "et_en": block.et_en, "adapt_en": block.adapt_en, "aborted": int(block.aborted),
                "norm": block.norm}


class PackBench:
    def __init__(self, dut, seed, load_gap=0.3, start_gap=0.3, abort_rate=0.0, mask_rate=0.0, free_delay=20,
                 clock=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.load_gap = load_gap
        self.start_gap = start_gap
        self.abort_rate = abort_rate
        self.mask_rate = mask_rate
        self.free_delay = free_delay
        self.model = PackModel()
        self.cycle = 0
        self.job_w = len(dut.blk_job)
        self.rob_w = len(dut.blk_rob)
        self.jobs = 1 << self.job_w
        self.abort_mask = 0
        self.offered = 0
        self.buffer_free = [Event(), Event()]
        for event in self.buffer_free:
            event.set()
        self.widths = {"job": self.job_w, "rob": self.rob_w, "zc": 9, "ils": 3, "kb": 5, "kp": 14, "crc_kind": 2,
                       "iter_limit": 5, "et_en": 1, "adapt_en": 1, "aborted": 1,
                       "norm": len(dut.blk_norm)}
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        for name in ("blk_valid", "blk_job", "blk_rob", "blk_zc", "blk_ils", "blk_kb", "blk_kp", "blk_c",
                     "blk_crc16", "blk_iter_limit", "blk_et_en", "blk_adapt_en", "blk_norm", "blk_bg2", "blk_ncb",
                     "blk_buffer", "blk_lane_slot", "blk_slots_log", "blk_first", "close_valid", "close_rob",
                     "close_buffer", "close_count", "abort_valid", "abort_job", "abort_mask", "load_ready",
                     "start_ready"):
            getattr(dut, name).value = 0

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def make_pack(self, buffer, slots_log, count, bg2=None):
        rng = self.rng
        width = LANES >> slots_log
        bg2 = rng.random() < 0.5 if bg2 is None else bg2
        pack = SimpleNamespace(buffer=buffer, slots_log=slots_log, rob=rng.randrange(1 << self.rob_w), bg2=bg2,
                               blocks=[], dispatched=[], close_cycle=None, accept_cycle=None,
                               opened=Event(), all_dispatched=Event(), closed=Event())
        for lane_slot in range(count):
            c = 1 if rng.random() < 0.7 else rng.randint(2, 40)
            pack.blocks.append(SimpleNamespace(
                job=rng.randrange(self.jobs), zc=rng.randint(2, width), ils=rng.randrange(8), kb=rng.randrange(32),
                kp=rng.randrange(1 << 14), c=c, crc16=int(rng.random() < 0.5), iter_limit=rng.randrange(32),
                et_en=rng.randrange(2), adapt_en=rng.randrange(2), norm=rng.getrandbits(self.widths["norm"]),
                ncb=rng.randrange(1 << 15), lane_slot=lane_slot, first=int(lane_slot == 0), pack=pack,
                push_cycle=None, loaded_cycle=None, aborted=False))
        return pack

    async def monitor(self):
        dut = self.dut
        model = self.model
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, f"cycle watchdog expired at {self.cycle}"
            await ReadOnly()
            cycle = self.cycle

            # dispatch
            if int(dut.blk_valid.value) and int(dut.blk_ready.value):
                block = self.pushing
                block.push_cycle = cycle
                block.aborted = bool((self.abort_mask >> block.job) & 1)
                block.pack.dispatched.append(block)
                model.unloaded.append(block)

            # live abort, which also reaches a block dispatched in the same cycle
            if int(dut.abort_valid.value):
                model.abort(int(dut.abort_job.value))

            # close
            if int(dut.close_valid.value) and int(dut.close_ready.value):
                self.closing.close_cycle = cycle

            # fill order
            if int(dut.load_valid.value):
                assert model.unloaded, f"cycle {cycle}: load offered with no block waiting"
                head = model.unloaded[0]
                assert head.push_cycle < cycle
                got = (int(dut.load_zc.value), int(dut.load_bg2.value), int(dut.load_ncb.value),
                       int(dut.load_buffer.value), int(dut.load_lane_slot.value), int(dut.load_slots_log.value),
                       int(dut.load_first.value))
                expected = (head.zc, int(head.pack.bg2), head.ncb, head.pack.buffer, head.lane_slot,
                            head.pack.slots_log, head.first)
                assert got == expected, f"cycle {cycle}: load head {got}, expected {expected}"
                if int(dut.load_ready.value):
                    head.loaded_cycle = cycle
                    model.unloaded.pop(0)

            # pack start pulse, in the cycle after the decoder takes the pack
            started = model.started_last_cycle
            assert int(dut.pack_start.value) == int(started is not None), (
                f"cycle {cycle}: pack_start {int(dut.pack_start.value)}, expected {int(started is not None)}")
            if started is not None:
                assert int(dut.pack_start_buffer.value) == started.buffer
            model.started_last_cycle = None

            # offer
            expected_valid = model.offer_expected(cycle)
            assert int(dut.start_valid.value) == int(expected_valid), (
                f"cycle {cycle}: start_valid {int(dut.start_valid.value)}, expected {int(expected_valid)}")
            if expected_valid:
                self.check_pack(model.oldest(), cycle)
                if int(dut.start_ready.value):
                    pack = model.oldest()
                    pack.accept_cycle = cycle
                    model.next_start += 1
                    model.started_last_cycle = pack
                    self.offered += 1
                    cocotb.start_soon(self.free_later(pack.buffer))

    def check_pack(self, pack, cycle):
        dut = self.dut
        head = (int(dut.start_buffer.value), int(dut.start_bg2.value), int(dut.start_slots_log.value),
                int(dut.start_used.value))
        used = sum(1 << block.lane_slot for block in pack.blocks)
        expected = (pack.buffer, int(pack.bg2), pack.slots_log, used)
        assert head == expected, f"cycle {cycle}: pack buffer, bg2, slots_log, used {head}, expected {expected}"
        for slot in range(PACK_SLOTS):
            want = self.model.expected_slot(pack, slot)
            for name in SLOT_FIELDS:
                got = field(getattr(dut, f"start_{name}").value, slot, self.widths[name])
                assert got == want[name], (
                    f"cycle {cycle}: buffer {pack.buffer} slot {slot} {name} {got}, expected {want[name]}")

    async def free_later(self, buffer):
        for _ in range(self.rng.randint(1, self.free_delay)):
            await RisingEdge(self.dut.clk)
        self.buffer_free[buffer].set()

    async def dispatch(self, packs):
        dut = self.dut
        rng = self.rng
        for pack in packs:
            await self.buffer_free[pack.buffer].wait()
            self.buffer_free[pack.buffer].clear()
            self.model.packs.append(pack)
            pack.opened.set()
            for block in pack.blocks:
                for _ in range(rng.choice((0, 0, 1, 3))):
                    await RisingEdge(dut.clk)
                self.pushing = block
                dut.blk_valid.value = 1
                for name in ("job", "zc", "ils", "kb", "kp", "c", "crc16", "iter_limit", "et_en", "adapt_en",
                             "norm", "ncb", "lane_slot", "first"):
                    getattr(dut, f"blk_{name}").value = getattr(block, name)
                dut.blk_rob.value = pack.rob
                dut.blk_bg2.value = int(pack.bg2)
                dut.blk_buffer.value = pack.buffer
                dut.blk_slots_log.value = pack.slots_log
                while True:
                    await ReadOnly()
                    accepted = int(dut.blk_ready.value)
                    await RisingEdge(dut.clk)
                    if accepted:
                        break
                dut.blk_valid.value = 0
            pack.all_dispatched.set()

    async def close(self, packs):
        dut = self.dut
        rng = self.rng
        for pack in packs:
            await pack.opened.wait()
            if rng.random() < 0.6:
                await pack.all_dispatched.wait()
            for _ in range(rng.choice((0, 0, 2, 10))):
                await RisingEdge(dut.clk)
            self.closing = pack
            dut.close_valid.value = 1
            dut.close_rob.value = pack.rob
            dut.close_buffer.value = pack.buffer
            dut.close_count.value = len(pack.blocks)
            while True:
                await ReadOnly()
                accepted = int(dut.close_ready.value)
                await RisingEdge(dut.clk)
                if accepted:
                    break
            dut.close_valid.value = 0

    async def consumers(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            dut.load_ready.value = int(rng.random() >= self.load_gap)
            dut.start_ready.value = int(rng.random() >= self.start_gap)
            live = rng.random() < self.abort_rate
            dut.abort_valid.value = int(live)
            dut.abort_job.value = rng.randrange(self.jobs) if live else 0
            if rng.random() < self.mask_rate:
                self.abort_mask ^= 1 << rng.randrange(self.jobs)
                dut.abort_mask.value = self.abort_mask

    def start(self, packs):
        self.tasks = [cocotb.start_soon(self.monitor())]
        self.tasks += [cocotb.start_soon(self.consumers()), cocotb.start_soon(self.dispatch(packs)),
                       cocotb.start_soon(self.close(packs))]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def run(self, packs):
        self.tasks = [cocotb.start_soon(self.monitor())]
        await RisingEdge(self.dut.clk)
        cocotb.start_soon(self.consumers())
        dispatch = cocotb.start_soon(self.dispatch(packs))
        close = cocotb.start_soon(self.close(packs))
        await dispatch
        await close
        while self.offered < len(packs):
            await RisingEdge(self.dut.clk)
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        assert all(pack.accept_cycle is not None for pack in packs)
        aborted = sum(block.aborted for pack in packs for block in pack.blocks)
        self.dut._log.info("%d packs, %d blocks, %d aborted, taken by cycle %d", len(packs),
                           sum(len(pack.blocks) for pack in packs), aborted, self.cycle)


def free_buffers(rng, count, slots_choice):
    """Packs on alternating or repeated buffers, in dispatch order."""
    plan = []
    buffer = 0
    for _ in range(count):
        slots_log = rng.choice(slots_choice)
        plan.append((buffer, slots_log, rng.randint(1, 1 << slots_log)))
        if rng.random() < 0.7:
            buffer ^= 1
    return plan


@cocotb.test()
async def test_single_blocks(dut):
    """One block per pack, as with packing disabled: every block is offered alone once loaded and closed."""
    bench = PackBench(dut, seed=31)
    await bench.reset()
    packs = [bench.make_pack(index % 2, 0, 1) for index in range(40)]
    await bench.run(packs)


@cocotb.test()
async def test_full_packs(dut):
    """Full packs of every S on both buffers, with the close before, among or after the blocks."""
    bench = PackBench(dut, seed=32)
    await bench.reset()
    packs = [bench.make_pack(index % 2, slots_log, 1 << slots_log)
             for index, slots_log in enumerate([3, 3, 2, 2, 1, 1, 0, 0, 3, 1, 2, 0] * 2)]
    await bench.run(packs)


@cocotb.test()
async def test_random_packs(dut):
    """Random packs with random block counts, stalls on the fill and the decoder, and quick buffer reuse."""
    bench = PackBench(dut, seed=33, load_gap=0.5, start_gap=0.6, free_delay=4)
    await bench.reset()
    plan = free_buffers(bench.rng, 200, (0, 1, 2, 3))
    packs = [bench.make_pack(buffer, slots_log, count) for buffer, slots_log, count in plan]
    await bench.run(packs)


@cocotb.test()
async def test_aborts(dut):
    """Aborts live and in the dispatch mask mark exactly the queued and waiting blocks of the job."""
    bench = PackBench(dut, seed=34, load_gap=0.4, start_gap=0.7, abort_rate=0.02, mask_rate=0.03)
    await bench.reset()
    plan = free_buffers(bench.rng, 150, (1, 2, 3))
    packs = [bench.make_pack(buffer, slots_log, count) for buffer, slots_log, count in plan]
    await bench.run(packs)
    aborted = sum(block.aborted for pack in packs for block in pack.blocks)
    assert 0 < aborted < sum(len(pack.blocks) for pack in packs), f"{aborted} aborted blocks"


@cocotb.test()
async def test_reset(dut):
    """A reset with packs queued, loading and offered empties every pack, and the next packs form as usual."""
    bench = PackBench(dut, seed=35, load_gap=0.5, start_gap=0.8)
    await bench.reset()
    rng = bench.rng
    plan = free_buffers(rng, 30, (0, 1, 2, 3))
    bench.start([bench.make_pack(buffer, slots_log, count) for buffer, slots_log, count in plan])
    for _ in range(90):
        await RisingEdge(dut.clk)
    bench.stop()
    dut._log.info("reset after %d packs taken, %d blocks dispatched", bench.offered,
                  sum(len(pack.dispatched) for pack in bench.model.packs))
    assert bench.model.packs, "no pack was open at the reset"
    after = PackBench(dut, seed=36, clock=False)
    await after.reset()
    plan = free_buffers(after.rng, 30, (0, 1, 2, 3))
    await after.run([after.make_pack(buffer, slots_log, count) for buffer, slots_log, count in plan])


def test_core_pack():
    import cocotb_tools.runner
    from cocotb_tools.runner import get_results, get_runner

    from env.unit_bench import check_counts, cocotb_selection

    sources = [ROOT / "rtl/pkg" / name for name in ("bt_pkg.sv", "bt_bg_pkg.sv", "bt_order_pkg.sv")]
    sources += [ROOT / "rtl/dec/bt_dec_pkg.sv", ROOT / "rtl/common/bt_fifo.sv", ROOT / "rtl/core/bt_core_pack.sv",
                ROOT / "dv/unit/load/tb_core_pack.sv"]
    build_dir = ROOT / "build" / "core" / "core_pack"
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_core_pack", build_dir=build_dir, always=True,
                 build_args=["--assert", "-Wno-fatal", "-j", "2", "-O1"], timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_core_pack", test_module="test_core_pack", test_dir=Path(__file__).parent,
                          build_dir=build_dir, results_xml=str(build_dir / "results.xml"), seed=1,
                          testcase=cocotb_selection())
    check_counts(*get_results(results), 5)
