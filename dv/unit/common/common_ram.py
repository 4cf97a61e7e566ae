"""RAM wrappers against a dictionary model; words never written are not checked."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from common_tb import PERIOD_NS, settings

WATCHDOG_NS = 2_000_000
RANDOM_CYCLES = 3000
MACRO_DEPTHS = (32, 64, 128, 256, 512, 2048)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        cfg = settings()
        self.width = cfg["width"]
        self.depth = cfg["depth"]
        self.two_port = cfg["ports"] == 2
        self.select = cfg.get("select")
        self.random_cycles = cfg.get("random_cycles", RANDOM_CYCLES)
        self.rng = random.Random(seed)
        self.memory = {}
        self.expected = None
        self.reads = 0
        self.hot = self.hot_addresses()

    def hot_addresses(self):
        """Ends of the array and of every possible macro row, where the row decode changes."""
        addresses = {0, self.depth - 1}
        for macro_depth in MACRO_DEPTHS:
            for boundary in range(macro_depth, self.depth, macro_depth):
                addresses.update((boundary - 1, boundary))
        return sorted(addresses)

    async def start(self):
        dut = self.dut
        for name in ("i_en", "i_we", "i_addr", "i_waddr", "i_wdata", "i_re", "i_raddr"):
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        if self.select is not None:
            dut.i_select.value = self.select
            await Timer(1, unit="ns")
            got = (int(dut.o_ports.value), int(dut.o_depth.value), int(dut.o_width.value))
            wanted = (2 if self.two_port else 1, self.depth, self.width)
            assert got == wanted, f"bench instance {self.select} is {got}, the test expects {wanted}"
        cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
        await FallingEdge(dut.i_clk)

    def address(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(self.hot)
        return self.rng.randrange(self.depth)

    def data(self):
        return self.rng.getrandbits(self.width)

    def check_read(self):
        """Compare o_rdata with the word captured by the read of the previous cycle."""
        if self.expected is not None:
            address, value = self.expected
            got = int(self.dut.o_rdata.value) & ((1 << self.width) - 1)
            assert got == value, f"read of {address}: got {got:#x}, expected {value:#x}"
            self.reads += 1
        self.expected = None

    def read(self, address):
        if address in self.memory:
            self.expected = (address, self.memory[address])

    async def cycle(self, write=False, write_address=0, data=0, read=False, read_address=0):
        """One clock; on the one-port wrapper a write wins over a read."""
        dut = self.dut
        if self.two_port:
            dut.i_we.value = int(write)
            dut.i_waddr.value = write_address
            dut.i_wdata.value = data
            dut.i_re.value = int(read)
            dut.i_raddr.value = read_address
        else:
            dut.i_en.value = int(write or read)
            dut.i_we.value = int(write)
            dut.i_addr.value = write_address if write else read_address
            dut.i_wdata.value = data
        await ReadOnly()
        self.check_read()
        if read and (self.two_port or not write):
            self.read(read_address)
        if write:
            self.memory[write_address] = data
        await FallingEdge(dut.i_clk)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_access(dut):
    """Every word written and read back, directed collisions, then random traffic with idle gaps."""
    bench = Bench(dut, seed=51)
    await bench.start()
    depth = bench.depth

    # every word, back to back
    for address in range(depth):
        await bench.cycle(write=True, write_address=address, data=bench.data())
    for address in range(depth):
        await bench.cycle(read=True, read_address=address)
    await bench.idle(1)
    assert bench.reads == depth, f"{bench.reads} of {depth} words read back"

    # a read after idle cycles, and a read whose data are left unread for idle cycles
    for gap in (1, 2, 5):
        first, second = bench.address(), bench.address()
        await bench.cycle(read=True, read_address=first)
        await bench.idle(gap)
        await bench.cycle(read=True, read_address=second)
        await bench.idle(gap)

    # same word written and read: the write of the cycle before is seen, the one of this cycle is not
    for address in (3 % depth, depth - 1):
        await bench.cycle(write=True, write_address=address, data=bench.data())
        await bench.cycle(write=True, write_address=address, data=bench.data(), read=True, read_address=address)
        await bench.cycle(read=True, read_address=address)
        await bench.idle(1)
        await bench.cycle(read=True, read_address=address)
        await bench.cycle(write=True, write_address=address, data=bench.data())
        await bench.idle(2)
        await bench.cycle(read=True, read_address=address)
        await bench.idle(1)

    start_reads = bench.reads
    for _ in range(bench.random_cycles):
        if bench.rng.random() < 0.15:
            await bench.idle(bench.rng.randrange(1, 4))
            continue
        write = bench.rng.random() < 0.5
        read = bench.two_port and bench.rng.random() < 0.6 or not write
        write_address = bench.address()
        if bench.two_port and bench.rng.random() < 0.3:
            read_address = write_address
        else:
            read_address = bench.address()
        await bench.cycle(write, write_address, bench.data(), read, read_address)
    await bench.idle(1)
    checked = bench.reads - start_reads
    assert checked > bench.random_cycles // 3, f"only {checked} random reads checked"
