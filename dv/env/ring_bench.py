import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus

from env import regs
from env.axi_mem import SlowAxiRam, high

RING_AREA = 0x0100_0000
RING_WB_AREA = 0x0180_0000
OUT_AREA = 0x0800_0000
STATUS_AREA = 0x0C00_0000
SYS_MEMORY = 0x1000_0000
CLOCK_NS = 2.5
POISON = 0xA5


class RingBench:
    """Clock, memories, APB master, port monitor and ring bookkeeping of a block fed by four job rings.

    memories lists (prefix, size) of the block's AXI ports, the system port first. Each memory
    takes the seed plus its position, so that the system port keeps the bench's seed.
    """

    POLL = 50
    SETTLE = 400
    IDLE_LIMIT = 200_000

    def __init__(self, dut, memories, quiet, latency, stall, seed, watchdog):
        self.dut = dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        self.memories = [SlowAxiRam(AxiBus.from_prefix(dut, name), dut.clk, dut.rst_n, size, latency=latency,
                                    stall=stall, seed=seed + position, name=name)
                         for position, (name, size) in enumerate(memories)]
        self.sys = self.memories[0]
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        top = f"cocotb.{dut._name}"
        for name in [f"{top}.{memory.name}" for memory in self.memories] + [top]:
            logging.getLogger(name).setLevel(logging.WARNING)
        self.quiet = quiet
        self.cycles = 0
        self.watchdog_limit = watchdog
        self.ring_size = [0] * 4
        self.ring_tail = [0] * 4
        self.ring_sequence = [0] * 4
        self.ring_wb = [True] * 4
        self.out_next = OUT_AREA
        self.status_next = STATUS_AREA
        self.irq_log = []
        self.reset_faults = []
        self.jobs = []
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        irq = False
        reset_edges = 0
        quiet = [getattr(self.dut, name) for name in self.quiet]
        while True:
            await RisingEdge(self.dut.clk)
            self.cycles += 1
            assert self.cycles < self.watchdog_limit, f"cycle watchdog expired at {self.cycles} cycles"
            level = high(self.dut.irq)
            if level != irq:
                self.irq_log.append((self.cycles, level))
                irq = level

            # a synchronous reset shows from the second edge it is held
            if high(self.dut.rst_n):
                reset_edges = 0
                continue
            reset_edges += 1
            if reset_edges >= 2:
                for signal in quiet:
                    if str(signal.value) != "0" and len(self.reset_faults) < 16:
                        self.reset_faults.append((self.cycles, signal._name, str(signal.value)))

    async def reset(self, cycles=10):
        self.dut.rst_n.value = 0
        for memory in self.memories:
            memory.flush()
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.ring_tail = [0] * 4

    async def write(self, address, value, strobes=-1, error=False):
        await self.apb.write(address, value, strb=strobes, error_expected=error)

    async def read(self, address, error=False):
        return int(await self.apb.read(address, error_expected=error))

    def ring_base(self, ring):
        return RING_AREA + ring * 0x10000

    def ring_wb_address(self, ring):
        return RING_WB_AREA + ring * 0x40

    async def start_ring(self, ring, size=64, wb=True, irq_count=1, irq_timer=0, enable=True):
        base = self.ring_base(ring)
        await self.write(regs.ring(ring, regs.RING_CTRL), 0)
        await self.write(regs.ring(ring, regs.RING_BASE_LO), base & 0xFFFFFFC0)
        await self.write(regs.ring(ring, regs.RING_BASE_HI), base >> 32)
        await self.write(regs.ring(ring, regs.RING_SIZE), size)
        wb_address = self.ring_wb_address(ring)
        self.sys.write(wb_address, bytes(4))
        await self.write(regs.ring(ring, regs.RING_WB_LO), wb_address & 0xFFFFFFFC)
        await self.write(regs.ring(ring, regs.RING_WB_HI), wb_address >> 32)
        await self.write(regs.ring(ring, regs.IRQ_COUNT), irq_count)
        await self.write(regs.ring(ring, regs.IRQ_TIMER), irq_timer)
        await self.write(regs.ring(ring, regs.RING_CTRL), 1 | (2 if wb else 0))
        self.ring_size[ring] = size
        self.ring_tail[ring] = 0
        self.ring_wb[ring] = wb
        if enable:
            await self.write(regs.CTRL, 1)

    async def post(self, ring, desc, make_job, doorbell=True):
        """Places a descriptor at the ring's tail and rings the doorbell; make_job(index, sequence) gives the job."""
        index = self.ring_tail[ring]
        self.sys.write(self.ring_base(ring) + 64 * index, desc.pack())
        self.ring_tail[ring] = (index + 1) % self.ring_size[ring]
        job = make_job(index, self.ring_sequence[ring])
        self.ring_sequence[ring] += 1
        self.jobs.append(job)
        if doorbell:
            await self.doorbell(ring)
        job.doorbell_cycle = self.cycles
        return job

    async def doorbell(self, ring):
        await self.write(regs.ring(ring, regs.RING_TAIL), self.ring_tail[ring])

    def ring_head_in_memory(self, ring):
        return int.from_bytes(self.sys.read(self.ring_wb_address(ring), 4), "little")

    async def ring_head(self, ring):
        if self.ring_wb[ring]:
            return self.ring_head_in_memory(ring)
        return await self.read(regs.ring(ring, regs.RING_HEAD)) & 0xFFFF

    async def wait_head(self, ring, head, limit=1_000_000):
        start = self.cycles
        while await self.ring_head(ring) != head:
            await ClockCycles(self.dut.clk, self.POLL)
            assert self.cycles - start < limit, f"ring {ring} head stuck at {await self.ring_head(ring)}"

    async def wait_jobs(self, jobs, limit=1_000_000):
        last = {}
        for job in jobs:
            if job.ring not in last or job.sequence > last[job.ring].sequence:
                last[job.ring] = job
        for ring, job in last.items():
            await self.wait_head(ring, (job.index + 1) % self.ring_size[ring], limit)

    async def quiesce(self, settle=None, limit=None):
        """Waits until no job is in flight and no memory has a transaction open."""
        settle = self.SETTLE if settle is None else settle
        limit = self.IDLE_LIMIT if limit is None else limit
        start = self.cycles
        quiet_since = None
        while True:
            idle = (await self.read(regs.STATUS)) & 1 and all(memory.idle() for memory in self.memories)
            if idle:
                quiet_since = self.cycles if quiet_since is None else quiet_since
                if self.cycles - quiet_since >= settle:
                    return
            else:
                quiet_since = None
            assert self.cycles - start < limit, "block did not become idle"
            await ClockCycles(self.dut.clk, self.POLL)
