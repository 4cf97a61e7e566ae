"""Queue benches for bt_fifo, bt_fifo_ram and bt_reg_slice against a Python deque."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common_tb import settings, start

WATCHDOG_NS = 200_000


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = settings()
        self.kind = self.cfg["kind"]
        self.capacity = self.cfg["capacity"]
        self.width = self.cfg["width"]
        self.rng = random.Random(seed)
        self.queue = deque()
        self.pushed = 0
        self.popped = 0
        self.dropped = 0
        self.starved = 0

    def drive(self, valid, ready):
        self.dut.i_valid.value = int(valid)
        self.dut.i_ready.value = int(ready)
        self.dut.i_data.value = self.rng.getrandbits(self.width)

    def check(self):
        """Compare outputs with the queue in ReadOnly and apply this cycle's handshakes."""
        dut = self.dut
        length = len(self.queue)
        o_valid = int(dut.o_valid.value)
        o_ready = int(dut.o_ready.value)
        assert o_ready == (length < self.capacity), f"o_ready {o_ready} with {length} entries"
        if self.kind == "fifo_ram":
            # ram read latency may hide a word for up to two cycles after it is counted
            assert not o_valid or length > 0, "o_valid with an empty queue"
            self.starved = self.starved + 1 if (length > 0 and not o_valid) else 0
            assert self.starved <= 2, f"{length} entries held back for {self.starved} cycles"
        else:
            assert o_valid == (length > 0), f"o_valid {o_valid} with {length} entries"
        if self.kind != "slice":
            assert int(dut.o_count.value) == length, f"o_count {int(dut.o_count.value)} with {length} entries"
        if o_valid:
            assert int(dut.o_data.value) == self.queue[0], (
                f"o_data {int(dut.o_data.value):#x}, expected {self.queue[0]:#x}"
            )
        if o_valid and int(dut.i_ready.value):
            self.queue.popleft()
            self.popped += 1
        if o_ready and int(dut.i_valid.value):
            self.queue.append(int(dut.i_data.value))
            self.pushed += 1

    async def cycle(self, valid, ready):
        await FallingEdge(self.dut.i_clk)
        self.drive(valid, ready)
        await ReadOnly()
        self.check()

    async def reset(self, cycles):
        """Reset with traffic still driven, then offer a word in the first cycle after it."""
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            self.drive(self.rng.random() < 0.5, self.rng.random() < 0.5)
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.dropped += len(self.queue)
        self.queue.clear()
        self.starved = 0
        self.drive(1, self.rng.random() < 0.5)
        await ReadOnly()
        self.check()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_traffic(dut):
    """Random push and pop rates with backpressure and resets in mid-traffic."""
    bench = Bench(dut, seed=11)
    bench.drive(0, 0)
    await start(dut)
    phases = [(0.9, 0.2), (0.2, 0.9), (0.5, 0.5), (1.0, 0.7), (0.7, 1.0), (1.0, 1.0), (0.1, 0.1)]
    for round_index in range(3):
        for push_rate, pop_rate in phases:
            for _ in range(250):
                await bench.cycle(bench.rng.random() < push_rate, bench.rng.random() < pop_rate)
        await bench.reset(cycles=1 + round_index)
    while bench.queue:
        await bench.cycle(0, bench.rng.random() < 0.8)
    assert bench.popped + bench.dropped == bench.pushed
    assert bench.pushed > 1000, f"only {bench.pushed} words pushed"
    dut._log.info("pushed %d, popped %d, dropped at reset %d", bench.pushed, bench.popped, bench.dropped)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def full_throughput(dut):
    """One word per cycle in and out once the pipeline is primed, from empty and from full.

    A single entry cannot take a word in the cycle it gives one away, so it runs at half rate.
    """
    bench = Bench(dut, seed=12)
    bench.drive(0, 0)
    await start(dut)
    cycles = 200
    expected = cycles if bench.capacity > 1 else cycles // 2
    for _ in range(cycles):
        await bench.cycle(1, 1)
    assert bench.pushed >= expected, f"{bench.pushed} words accepted in {cycles} cycles"
    assert bench.popped >= expected - 3, f"{bench.popped} words delivered in {cycles} cycles"

    while len(bench.queue) < bench.capacity:
        await bench.cycle(1, 0)
    for _ in range(4):
        await bench.cycle(0, 0)
    pushed, popped = bench.pushed, bench.popped
    for _ in range(cycles):
        await bench.cycle(1, 1)
    assert bench.popped - popped >= expected, f"{bench.popped - popped} words drained in {cycles} cycles"
    assert bench.pushed - pushed >= expected - 1, f"{bench.pushed - pushed} words accepted in {cycles} cycles"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def ready_ignores_downstream(dut):
    """o_ready is a function of state alone, so it must not follow i_ready within a cycle."""
    bench = Bench(dut, seed=13)
    bench.drive(0, 0)
    await start(dut)
    for _ in range(300):
        await FallingEdge(dut.i_clk)
        bench.drive(bench.rng.random() < 0.6, 0)
        await Timer(1, unit="ns")
        ready_low = int(dut.o_ready.value)
        dut.i_ready.value = 1
        await Timer(1, unit="ns")
        assert int(dut.o_ready.value) == ready_low, "o_ready follows i_ready"
        dut.i_ready.value = int(bench.rng.random() < 0.4)
        await ReadOnly()
        bench.check()
