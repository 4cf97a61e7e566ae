import logging
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus

from env import regs
from env.axi_mem import SlowAxiRam, high
from env.desc import Descriptor, unpack_block_status, unpack_header

RING_AREA = 0x0100_0000
RING_WB_AREA = 0x0180_0000
SOFT_AREA = 0x0200_0000
OUT_AREA = 0x0800_0000
STATUS_AREA = 0x0C00_0000
SYS_MEMORY = 0x1000_0000
HARQ_MEMORY = 0x0400_0000
CLOCK_NS = 2.5
POISON = 0xA5

# outputs that must be low while reset is held
RESET_QUIET = ("sys_arvalid", "sys_awvalid", "sys_wvalid", "sys_rready", "sys_bready", "harq_arvalid",
               "harq_awvalid", "harq_wvalid", "harq_rready", "harq_bready", "apb_pready")


@dataclass
class Job:
    ring: int
    index: int
    desc: Descriptor
    sequence: int = 0
    transport: object = None
    abort_from: int = None
    soft_errors: tuple = ()
    harq_read_errors: dict = field(default_factory=dict)
    harq_write_errors: tuple = ()
    doorbell_cycle: int = 0
    expected: dict = field(default_factory=dict)


class Testbench:
    def __init__(self, dut, latency=300, stall=0.1, seed=1, watchdog=2_000_000):
        self.dut = dut
        self.log = logging.getLogger("tb")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        self.sys = SlowAxiRam(AxiBus.from_prefix(dut, "sys"), dut.clk, dut.rst_n, SYS_MEMORY,
                              latency=latency, stall=stall, seed=seed, name="sys")
        self.harq = SlowAxiRam(AxiBus.from_prefix(dut, "harq"), dut.clk, dut.rst_n, HARQ_MEMORY,
                               latency=latency, stall=stall, seed=seed + 1, name="harq")
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        for name in ("cocotb.tb_top.sys", "cocotb.tb_top.harq", "cocotb.tb_top"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.cycles = 0
        self.watchdog_limit = watchdog
        self.ring_size = [0] * 4
        self.ring_tail = [0] * 4
        self.ring_sequence = [0] * 4
        self.ring_wb = [True] * 4
        self.soft_next = SOFT_AREA
        self.out_next = OUT_AREA
        self.status_next = STATUS_AREA
        self.harq_next = 0
        self.irq_log = []
        self.reset_faults = []
        self.jobs = []
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        irq = False
        reset_edges = 0
        quiet = [getattr(self.dut, name) for name in RESET_QUIET]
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
        self.sys.flush()
        self.harq.flush()
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.ring_tail = [0] * 4

    async def write(self, address, value, strobes=-1, error=False):
        await self.apb.write(address, value, strb=strobes, error_expected=error)

    async def write_burst(self, writes):
        """APB writes back to back, each access phase followed at once by the next setup phase."""
        dut = self.dut
        await self.apb.wait()
        await RisingEdge(dut.clk)
        for address, value in writes:
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 1
            dut.apb_paddr.value = address
            dut.apb_pwdata.value = value
            dut.apb_pstrb.value = 0xF
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            await FallingEdge(dut.clk)
            assert high(dut.apb_pready) and not high(dut.apb_pslverr), f"APB write to {address:#x} not taken"
            await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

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

    def allocate(self, job_desc, soft, offset=0, harq_bytes=0):
        """Places the soft bits in memory and gives the job fresh output, status and HARQ areas.

        The output and status areas are filled with a poison byte so that every byte the block
        leaves alone can be told from one it wrote.
        """
        soft = bytes(soft)
        job_desc.soft_addr = self.soft_next + offset
        self.sys.write(job_desc.soft_addr, soft)
        self.soft_next += (offset + len(soft) + 0x1000) & ~0xFFF
        out_bytes = job_desc.tbs // 8
        job_desc.out_addr = self.out_next
        self.sys.write(job_desc.out_addr, bytes([POISON]) * (out_bytes + 64))
        self.sys.watch.append((job_desc.out_addr, job_desc.out_addr + out_bytes + 64))
        self.out_next += (out_bytes + 64 + 0x1000) & ~0xFFF
        job_desc.status_addr = self.status_next
        self.sys.write(job_desc.status_addr, bytes([POISON]) * 0x400)
        self.sys.watch.append((job_desc.status_addr, job_desc.status_addr + 0x400))
        self.status_next += 0x1000
        if harq_bytes:
            job_desc.harq_addr = self.alloc_harq(harq_bytes)

    def alloc_harq(self, length):
        address = self.harq_next
        self.harq_next += (length + 0xFFF) & ~0xFFF
        assert self.harq_next <= HARQ_MEMORY, "HARQ memory exhausted"
        return address

    async def submit(self, ring, job_desc, doorbell=True, **faults):
        index = self.ring_tail[ring]
        self.sys.write(self.ring_base(ring) + 64 * index, job_desc.pack())
        self.ring_tail[ring] = (index + 1) % self.ring_size[ring]
        job = Job(ring, index, job_desc, sequence=self.ring_sequence[ring], **faults)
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
            await ClockCycles(self.dut.clk, 50)
            assert self.cycles - start < limit, f"ring {ring} head stuck at {await self.ring_head(ring)}"

    async def wait_jobs(self, jobs, limit=1_000_000):
        last = {}
        for job in jobs:
            if job.ring not in last or job.sequence > last[job.ring].sequence:
                last[job.ring] = job
        for ring, job in last.items():
            await self.wait_head(ring, (job.index + 1) % self.ring_size[ring], limit)

    async def quiesce(self, settle=400, limit=200_000):
        """Waits until no job is in flight and neither memory has a transaction open."""
        start = self.cycles
        quiet_since = None
        while True:
            idle = (await self.read(regs.STATUS)) & 1 and self.sys.idle() and self.harq.idle()
            if idle:
                quiet_since = self.cycles if quiet_since is None else quiet_since
                if self.cycles - quiet_since >= settle:
                    return
            else:
                quiet_since = None
            assert self.cycles - start < limit, "block did not become idle"
            await ClockCycles(self.dut.clk, 50)

    async def slot_info(self, slot):
        await self.write(regs.SLOT_SEL, slot)
        info = await self.read(regs.SLOT_INFO)
        record = await self.read(regs.SLOT_RECORD)
        return {
            "state": info & 3,
            "generation": info >> 8 & 0x1F,
            "record_valid": info >> 16 & 1,
            "record_c": record & 0xFF,
            "record_ncb": record >> 16 & 0x7FFF,
        }

    async def busy_cycles(self):
        return [await self.read(regs.core_counter(core, "busy")) for core in range(4)]

    def header(self, job):
        return unpack_header(self.sys.read(job.desc.status_addr, 32))

    def block_status(self, job, r):
        raw = self.sys.read(job.desc.status_addr + 32 + 4 * r, 4)
        return unpack_block_status(int.from_bytes(raw, "little"))

    def output(self, job):
        return self.sys.read(job.desc.out_addr, job.desc.tbs // 8)

    def harq_region(self, address, length):
        return self.harq.read(address, length)
