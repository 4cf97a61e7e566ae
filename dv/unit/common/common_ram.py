"""RAM wrappers against a dictionary model; words never written are not checked."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import PERIOD_NS, settings

WATCHDOG_NS = 500_000


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        cfg = settings()
        self.width = cfg["width"]
        self.depth = cfg["depth"]
        self.rng = random.Random(seed)
        self.memory = {}
        self.expected = None
        self.reads = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_NS, unit="ns").start())
        await FallingEdge(self.dut.i_clk)

    def check_read(self):
        """Compare o_rdata with the word captured by the read of the previous cycle."""
        if self.expected is not None:
            address, value = self.expected
            got = int(self.dut.o_rdata.value)
            assert got == value, f"read of {address}: got {got:#x}, expected {value:#x}"
            self.reads += 1
        self.expected = None

    def read(self, address):
        if address in self.memory:
            self.expected = (address, self.memory[address])


async def one_port_cycle(bench, enable, write, address, data):
    dut = bench.dut
    dut.i_en.value = int(enable)
    dut.i_we.value = int(write)
    dut.i_addr.value = address
    dut.i_wdata.value = data
    await ReadOnly()
    bench.check_read()
    if enable and write:
        bench.memory[address] = data
    elif enable:
        bench.read(address)
    await FallingEdge(dut.i_clk)


async def two_port_cycle(bench, write, write_address, data, read, read_address):
    dut = bench.dut
    dut.i_we.value = int(write)
    dut.i_waddr.value = write_address
    dut.i_wdata.value = data
    dut.i_re.value = int(read)
    dut.i_raddr.value = read_address
    await ReadOnly()
    bench.check_read()
    if read:
        bench.read(read_address)
    if write:
        bench.memory[write_address] = data
    await FallingEdge(dut.i_clk)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_access(dut):
    """Random reads and writes; on the two-port wrapper, many reads hit the word being written."""
    bench = Bench(dut, seed=51)
    await bench.start()
    two_port = settings()["ports"] == 2
    depth = bench.depth

    # directed read-during-write of one address
    if two_port:
        await two_port_cycle(bench, 1, 3, 0x111, 0, 0)
        await two_port_cycle(bench, 1, 3, 0x222, 1, 3)
        await two_port_cycle(bench, 0, 0, 0, 1, 3)
        await two_port_cycle(bench, 0, 0, 0, 0, 0)
        assert bench.reads == 2
    else:
        await one_port_cycle(bench, 1, 1, 3, 0x111)
        await one_port_cycle(bench, 1, 0, 3, 0)
        await one_port_cycle(bench, 1, 1, 3, 0x222)
        await one_port_cycle(bench, 1, 0, 3, 0)
        await one_port_cycle(bench, 0, 0, 0, 0)
        assert bench.reads == 2

    for _ in range(3000):
        address = bench.rng.randrange(depth)
        data = bench.rng.getrandbits(bench.width)
        if two_port:
            read_address = address if bench.rng.random() < 0.3 else bench.rng.randrange(depth)
            await two_port_cycle(
                bench, bench.rng.random() < 0.5, address, data, bench.rng.random() < 0.6, read_address
            )
        else:
            await one_port_cycle(bench, bench.rng.random() < 0.8, bench.rng.random() < 0.5, address, data)
    assert bench.reads > 1000, f"only {bench.reads} reads checked"
