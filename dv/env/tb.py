from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge, RisingEdge

from env import regs
from env.apb_pins import drive_setup, release
from env.axi_mem import high
from env.desc import Descriptor, unpack_block_status, unpack_header
from env.ring_bench import POISON, SYS_MEMORY, RingBench

SOFT_AREA = 0x0200_0000
HARQ_MEMORY = 0x0400_0000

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


class Testbench(RingBench):
    def __init__(self, dut, latency=300, stall=0.1, seed=1, watchdog=2_000_000):
        super().__init__(dut, (("sys", SYS_MEMORY), ("harq", HARQ_MEMORY)), RESET_QUIET, latency, stall, seed,
                         watchdog)
        self.harq = self.memories[1]
        self.soft_next = SOFT_AREA
        self.harq_next = 0

    async def write_burst(self, writes):
        """APB writes back to back, each access phase followed at once by the next setup phase."""
        dut = self.dut
        await self.apb.wait()
        await RisingEdge(dut.clk)
        for address, value in writes:
            drive_setup(dut, True, address, value)
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            await FallingEdge(dut.clk)
            assert high(dut.apb_pready) and not high(dut.apb_pslverr), f"APB write to {address:#x} not taken"
            await RisingEdge(dut.clk)
        release(dut)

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
        def make_job(index, sequence):
            return Job(ring, index, job_desc, sequence=sequence, **faults)

        return await self.post(ring, job_desc, make_job, doorbell)

    async def slot_info(self, slot):
        await self.write(regs.SLOT_SEL, slot)
        info = await self.read(regs.SLOT_INFO)
        record = await self.read(regs.SLOT_RECORD)
        return {
            "state": info & 3,
            "generation": info >> 8 & 0x7F,
            "record_valid": info >> 16 & 1,
            "record_c": record & 0xFF,
            "record_ncb": record >> 16 & 0x7FFF,
            "record_fmt": record >> 8 & 0x3,
            "record_scale": record >> 12 & 0x7,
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
