import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env import csr_bench
from env.csr_bench import (NUM_RINGS, check_abort_command, check_access_types, check_coalescing_count,
                           check_coalescing_timer, check_doorbell, check_earlier_write_error, check_first_write,
                           check_head_write_at_enable, check_head_write_error, check_head_writes, check_reset_values,
                           check_restart, check_ring_periods, check_unmapped, complete, finish, first_access,
                           halt_ring, interrupt_cycles, read, ring_addr, setup_ring, wait_cycles)

# register map of the encoder interface chapter: offset, access, reset value, writable bits
GLOBAL = {
    "ID": (0x000, "RO", 0x4254_454E, 0),
    "VERSION": (0x004, "RO", 0x0001_0000, 0),
    "CTRL": (0x008, "RW", 0, 0x1),
    "STATUS": (0x00C, "RO", 0x1, 0),
    "AGE_LIMIT": (0x010, "RW", 4096, 0xFFFF_FFFF),
    "IRQ_STATUS": (0x014, "W1C", 0, 0xFF),
    "IRQ_ENABLE": (0x018, "RW", 0, 0xFF),
    "ABORT": (0x020, "WO", 0, 0),
    "ABORT_STATUS": (0x024, "RO", 0, 0),
    "CNT_CTRL": (0x038, "WO", 0, 0),
    "BUSY_CYCLES": (0x080, "RO", 0, 0),
    "JOBS": (0x084, "RO", 0, 0),
    "BLOCKS": (0x088, "RO", 0, 0),
}
# the decoder's HARQ registers, its other cores' counters and every gap of the map
UNMAPPED = (0x01C, 0x028, 0x02C, 0x030, 0x034, 0x03C, 0x040, 0x07C, 0x08C, 0x090, 0x094, 0x098,
            0x0A0, 0x0BC, 0x0C0, 0x0FC, 0x12C, 0x13C, 0x1EC, 0x200, 0x400, 0x8000, 0xFFFC, 0x001,
            0x00A, 0x103, 0x086, 0x1000, 0x1014, 0x102C, 0x2080, 0x1100, 0xF124)
COUNTERS = ("BUSY_CYCLES", "JOBS", "BLOCKS")


def reg(name):
    return GLOBAL[name][0]


class EncoderPeer(csr_bench.Peer):
    """Adds random ring indices, head-write stalls and the encoder's one set of counter pulses."""

    def __init__(self, dut, seed=1):
        super().__init__(dut, GLOBAL, seed)
        self.busy_rate = 0.0
        self.job_rate = 0.0
        self.block_rate = 0.0

    def zero_counts(self):
        return [0, 0, 0]

    def done_index(self):
        return self.rng.randrange(1 << 16)

    def drive_counters(self):
        self.dut.busy.value = int(self.rng.random() < self.busy_rate)
        self.dut.job_pulse.value = int(self.rng.random() < self.job_rate)
        self.dut.block_pulse.value = int(self.rng.random() < self.block_rate)

    def count(self):
        for index, name in enumerate(("busy", "job_pulse", "block_pulse")):
            self.counts[index] += int(getattr(self.dut, name).value)


async def start(dut, seed=1):
    peer = EncoderPeer(dut, seed)
    apb = await csr_bench.start(dut, peer)
    return apb, peer


@cocotb.test()
async def test_reset_values(dut):
    apb, peer = await start(dut)
    errors = []
    await check_reset_values(dut, apb, GLOBAL, errors)
    dut.idle.value = 0
    await RisingEdge(dut.clk)
    if await read(apb, reg("STATUS")) != 0:
        errors.append("STATUS.idle does not follow the job queue")
    dut.idle.value = 1
    finish(peer, errors)


@cocotb.test()
async def test_access_types(dut):
    apb, peer = await start(dut)
    errors = []
    await check_access_types(dut, apb, peer, GLOBAL, errors)
    got = await read(apb, reg("IRQ_STATUS"))
    if got != 0xF0:
        errors.append(f"IRQ_STATUS {got:#x}, expected 0xf0")
    await apb.write(reg("IRQ_STATUS"), 0x1A0)
    got = await read(apb, reg("IRQ_STATUS"))
    if got != 0x50:
        errors.append(f"IRQ_STATUS {got:#x} after clearing 0xa0")
    got = await read(apb, reg("STATUS"))
    if got != 0xF1:
        errors.append(f"STATUS {got:#x}, expected all rings halted and idle")
    finish(peer, errors)


@cocotb.test()
async def test_pslverr(dut):
    apb, peer = await start(dut)
    errors = []
    await check_unmapped(dut, apb, peer, GLOBAL, UNMAPPED, errors)
    finish(peer, errors)


@cocotb.test()
async def test_doorbell_range(dut):
    apb, peer = await start(dut)
    errors = []
    for ring in range(NUM_RINGS):
        await check_doorbell(dut, apb, GLOBAL, ring, errors)
    finish(peer, errors)


@cocotb.test()
async def test_coalescing_count(dut):
    apb, peer = await start(dut)
    errors = []
    for ring in range(NUM_RINGS):
        await check_coalescing_count(dut, apb, peer, GLOBAL, ring, ring + 2, errors)

    # a completion and a clear of its bit in one cycle: the completion is counted after it
    await apb.write(ring_addr(1, "IRQ_COUNT"), 1)
    await complete(dut, peer, 1, 1)
    peer.done_queue.append((peer.cycle + 3, 1))
    await apb.write(reg("IRQ_STATUS"), 1 << 1)
    await wait_cycles(dut, 4)
    if await read(apb, reg("IRQ_STATUS")) != 1 << 1:
        errors.append("completion lost against a clear of its bit")
    finish(peer, errors)


@cocotb.test()
async def test_coalescing_timer(dut):
    apb, peer = await start(dut)
    errors = []
    for ring in range(NUM_RINGS):
        await check_coalescing_timer(dut, apb, peer, GLOBAL, ring, 30 + 17 * ring, dut.dut.regs.irq_status_r, errors)
    finish(peer, errors)


@cocotb.test()
async def test_head_write_back(dut):
    apb, peer = await start(dut)
    errors = []
    peer.hwb_latency = 300
    peer.hwb_ready_rate = 0.6
    addresses = [0x12_3456_7890, 0x00_0000_1000, 0xFF_FFFF_FFFC, 0x40_0000_0040]
    for ring in range(NUM_RINGS):
        await setup_ring(apb, GLOBAL, ring, size=16, count=ring + 1, wb=True, wb_addr=addresses[ring])
    for ring in range(NUM_RINGS):
        peer.done_queue += [(peer.cycle + 2 + 2 * index + ring, ring) for index in range(ring + 1)]
    peer.done_queue.sort()
    set_at = await interrupt_cycles(dut, peer, dut.dut.regs.irq_status_r, 900)
    check_head_writes(peer, set_at, {ring: (addresses[ring], ring + 1) for ring in range(NUM_RINGS)}, errors)
    status = await read(apb, reg("IRQ_STATUS"))
    if status != 0xF:
        errors.append(f"IRQ_STATUS {status:#x}, expected every ring's completion")
    await check_head_write_error(dut, apb, peer, GLOBAL, errors)
    finish(peer, errors)


@cocotb.test()
async def test_ring_enable_and_errors(dut):
    apb, peer = await start(dut)
    errors = []
    await halt_ring(dut, apb, peer, GLOBAL, 2)
    if int(dut.ring_halted.value) != 4:
        errors.append("descriptor read error did not halt ring 2 alone")
    if await read(apb, reg("IRQ_STATUS")) != (1 << 6) | (1 << 2):
        errors.append("descriptor read error without its interrupt")
    peer.pulses.append((peer.cycle, "wr_err_valid", {"wr_err_ring": 3}))
    await wait_cycles(dut, 3)
    if int(dut.ring_halted.value) != 0xC:
        errors.append("output write error did not halt ring 3")
    await check_restart(dut, apb, peer, 2, 0x8, errors)
    finish(peer, errors)


@cocotb.test()
async def test_abort_command(dut):
    apb, peer = await start(dut)
    errors = []
    await check_abort_command(dut, apb, peer, GLOBAL, errors)
    finish(peer, errors)


@cocotb.test()
async def test_counters(dut):
    apb, peer = await start(dut)
    errors = []
    peer.busy_rate, peer.job_rate, peer.block_rate = 0.7, 0.2, 0.4
    await wait_cycles(dut, 200)
    peer.busy_rate = peer.job_rate = peer.block_rate = 0.0
    await wait_cycles(dut, 3)
    values = [await read(apb, reg(name)) for name in COUNTERS]
    if values != peer.counts or min(values) == 0:
        errors.append(f"counters {values}, expected {peer.counts}")

    # a clear under counting: the count of the clear's cycle is lost
    for _ in range(3):
        peer.busy_rate, peer.job_rate, peer.block_rate = 1.0, 0.5, 0.5
        await wait_cycles(dut, 17)
        await apb.write(reg("CNT_CTRL"), 1)
        await wait_cycles(dut, 23)
        peer.busy_rate = peer.job_rate = peer.block_rate = 0.0
        await wait_cycles(dut, 3)
        values = [await read(apb, reg(name)) for name in COUNTERS]
        if values != peer.counts:
            errors.append(f"counters {values} after a clear under counting, expected {peer.counts}")
    await apb.write(reg("CNT_CTRL"), 0)
    if [await read(apb, reg(name)) for name in COUNTERS] != peer.counts:
        errors.append("CNT_CTRL written with 0 cleared the counters")
    finish(peer, errors)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    apb, peer = await start(dut, seed=7)
    errors = []
    peer.hwb_latency = 60
    peer.hwb_ready_rate = 0.5
    for ring in range(NUM_RINGS):
        await setup_ring(apb, GLOBAL, ring, size=12, count=3, timer=40, wb=ring % 2 == 0,
                         wb_addr=0x1000 * (ring + 1))
        await apb.write(ring_addr(ring, "RING_TAIL"), 9)
    await apb.write(reg("CTRL"), 1)
    await apb.write(reg("AGE_LIMIT"), 99)
    peer.busy_rate, peer.job_rate, peer.block_rate = 0.5, 0.1, 0.3
    rng = random.Random(11)
    peer.done_queue = sorted((peer.cycle + rng.randrange(200), rng.randrange(4)) for _ in range(30))
    await apb.write(reg("ABORT"), (1 << 31) | 5)
    await wait_cycles(dut, 120)
    if not peer.hwb_pending:
        errors.append("no head write in flight when reset starts")

    # reset with completions, head writes and counts in flight
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    peer.forget()
    peer.busy_rate = peer.job_rate = peer.block_rate = 0.0
    await wait_cycles(dut, 5)
    await ReadOnly()
    if int(dut.apb_pready.value) or int(dut.hwb_valid.value):
        errors.append("PREADY or a head write request in reset")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    peer.counts = [0, 0, 0]
    requests = len(peer.hwb_requests)
    aborts = len(peer.abort_reqs)
    released = peer.cycle
    await RisingEdge(dut.clk)
    await check_reset_values(dut, apb, GLOBAL, errors, "after reset in traffic")
    if len(peer.hwb_requests) != requests or len(peer.abort_reqs) != aborts:
        errors.append("head write or abort requested after reset")
    if any(cycle > released for cycle in peer.irq_cycles):
        errors.append("interrupt after reset")

    # the rings work again
    await setup_ring(apb, GLOBAL, 1, size=4, count=1)
    await apb.write(ring_addr(1, "RING_TAIL"), 3)
    await complete(dut, peer, 1, 1)
    if await read(apb, ring_addr(1, "RING_HEAD")) != 1:
        errors.append("head does not advance after reset")
    if await read(apb, reg("IRQ_STATUS")) != 1 << 1:
        errors.append("no completion interrupt after reset")
    finish(peer, errors)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    apb, peer = await start(dut)
    errors = []
    await check_first_write(dut, apb, GLOBAL, errors)

    ready, rdata, slverr = await first_access(dut, False, reg("ID"))
    if not ready or slverr or rdata != GLOBAL["ID"][2]:
        errors.append(f"first read after reset: ready {ready}, data {rdata:#x}, error {slverr}")

    ready, _, slverr = await first_access(dut, True, ring_addr(3, "RING_SIZE"), 6)
    if not ready or slverr:
        errors.append("first ring write after reset not completed")
    await apb.write(ring_addr(3, "RING_CTRL"), 1)
    await apb.write(ring_addr(3, "RING_TAIL"), 5)
    await wait_cycles(dut, 2)
    if await read(apb, ring_addr(3, "RING_SIZE")) != 6:
        errors.append("ring write in the first access after reset lost")
    if (int(dut.ring_tail.value) >> 48) & 0xFFFF != 5:
        errors.append("doorbell after the first access not taken")

    ready, _, slverr = await first_access(dut, True, 0x01C, 1)
    if not ready or not slverr:
        errors.append("unmapped first access after reset without PSLVERR")
    finish(peer, errors)


@cocotb.test()
async def test_ring_periods(dut):
    """Completions of jobs fetched before an enable move neither the head, its write-back nor the interrupt."""
    apb, peer = await start(dut)
    errors = []
    for ring, wb, count, timer in ((0, False, 2, 0), (1, True, 1, 0), (2, True, 3, 40), (3, False, 1, 0)):
        await check_ring_periods(dut, apb, peer, GLOBAL, ring, wb, count, timer, errors)
    await check_earlier_write_error(dut, apb, peer, GLOBAL, 3, errors)
    finish(peer, errors)


@cocotb.test()
async def test_head_write_at_enable(dut):
    """A completion before the enable whose head write is taken in the enable's cycle is not counted after it."""
    apb, peer = await start(dut)
    errors = []
    await check_head_write_at_enable(dut, apb, peer, GLOBAL, 2, errors)
    finish(peer, errors)
