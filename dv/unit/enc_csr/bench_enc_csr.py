import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

NUM_RINGS = 4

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
RING = {
    "RING_BASE_LO": (0x00, "RW", 0, 0xFFFF_FFC0),
    "RING_BASE_HI": (0x04, "RW", 0, 0xFF),
    "RING_SIZE": (0x08, "RW", 0, 0xFFFF),
    "RING_TAIL": (0x0C, "RW", 0, 0xFFFF),
    "RING_HEAD": (0x10, "RO", 0, 0),
    "RING_WB_LO": (0x14, "RW", 0, 0xFFFF_FFFC),
    "RING_WB_HI": (0x18, "RW", 0, 0xFF),
    "RING_CTRL": (0x1C, "RW", 0, 0x3),
    "RING_STATUS": (0x20, "W1C", 0, 0xE),
    "IRQ_COUNT": (0x24, "RW", 0, 0xFF),
    "IRQ_TIMER": (0x28, "RW", 0, 0xFFFF_FFFF),
}
# the decoder's HARQ registers, its other cores' counters and every gap of the map
UNMAPPED = (0x01C, 0x028, 0x02C, 0x030, 0x034, 0x03C, 0x040, 0x07C, 0x08C, 0x090, 0x094, 0x098,
            0x0A0, 0x0BC, 0x0C0, 0x0FC, 0x12C, 0x13C, 0x1EC, 0x200, 0x400, 0x8000, 0xFFFC, 0x001,
            0x00A, 0x103, 0x086, 0x1000, 0x1014, 0x102C, 0x2080, 0x1100, 0xF124)
COUNTERS = ("BUSY_CYCLES", "JOBS", "BLOCKS")
IRQ_ALL = 0xFF


def ring_addr(ring, name):
    return 0x100 + 0x40 * ring + RING[name][0]


def reg(name):
    return GLOBAL[name][0]


class Peer:
    """Drives the unit's non-APB inputs, plays the head-write path and counts what it drove."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.done_queue = []
        self.pulses = []
        self.hwb_latency = 20
        self.hwb_ready_rate = 1.0
        self.hwb_error = set()
        self.hwb_requests = []
        self.hwb_pending = []
        self.hwb_responses = []
        self.irq_cycles = []
        self.abort_reqs = []
        self.restarts = []
        self.violations = []
        self.busy_rate = 0.0
        self.job_rate = 0.0
        self.block_rate = 0.0
        self.counts = [0, 0, 0]
        self.in_reset = False

    def forget(self):
        """A reset abandons every head write in flight and every queued event."""
        self.done_queue.clear()
        self.pulses.clear()
        self.hwb_pending.clear()

    def drive(self):
        dut = self.dut
        now = self.cycle
        for name in ("job_done_valid", "wr_err_valid", "desc_rd_err_valid", "abort_rsp_valid",
                     "hwb_done_valid"):
            getattr(dut, name).value = 0
        if self.done_queue and self.done_queue[0][0] <= now:
            _, ring = self.done_queue.pop(0)
            dut.job_done_valid.value = 1
            dut.job_done_ring.value = ring
            dut.job_done_ring_index.value = self.rng.randrange(1 << 16)
        for entry in list(self.pulses):
            at, name, values = entry
            if at <= now:
                self.pulses.remove(entry)
                getattr(dut, name).value = 1
                for key, value in values.items():
                    getattr(dut, key).value = value
        dut.hwb_ready.value = int(self.rng.random() < self.hwb_ready_rate)
        if self.hwb_pending and self.hwb_pending[0][0] <= now:
            _, err = self.hwb_pending.pop(0)
            dut.hwb_done_valid.value = 1
            dut.hwb_done_err.value = err
        dut.busy.value = int(self.rng.random() < self.busy_rate)
        dut.job_pulse.value = int(self.rng.random() < self.job_rate)
        dut.block_pulse.value = int(self.rng.random() < self.block_rate)

    def sample(self):
        dut = self.dut
        now = self.cycle
        if not int(dut.rst_n.value):
            return
        if int(dut.hwb_valid.value) and int(dut.hwb_ready.value):
            index = len(self.hwb_requests)
            self.hwb_requests.append((now, int(dut.hwb_addr.value), int(dut.hwb_data.value)))
            at = max([now + self.hwb_latency] + [t + 1 for t, _ in self.hwb_pending])
            self.hwb_pending.append((at, int(index in self.hwb_error)))
        if int(dut.hwb_done_valid.value):
            self.hwb_responses.append(now)
        if int(dut.irq.value):
            self.irq_cycles.append(now)
        if int(dut.abort_req_valid.value):
            self.abort_reqs.append((now, int(dut.abort_req_ring.value),
                                    int(dut.abort_req_index.value)))
        restart = int(dut.ring_restart.value)
        if restart:
            self.restarts.append((now, restart))
        access = int(dut.apb_psel.value) and int(dut.apb_penable.value)
        if access and not int(dut.apb_pready.value):
            self.violations.append(f"cycle {now}: wait state")
        for index, name in enumerate(("busy", "job_pulse", "block_pulse")):
            self.counts[index] += int(getattr(dut, name).value)
        # a clear in the cycle of a count wins
        if access and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) == reg("CNT_CTRL") \
                and int(dut.apb_pwdata.value) & 1 and int(dut.apb_pstrb.value) & 1:
            self.counts = [0, 0, 0]

    async def run(self):
        dut = self.dut
        while True:
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.clk)
            self.cycle += 1


async def wait_cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


async def start(dut, seed=1):
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    dut.idle.value = 1
    for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb",
                 "apb_pprot", "desc_rd_err_ring", "wr_err_ring", "abort_rsp_found", "hwb_done_err",
                 "job_done_ring", "job_done_ring_index"):
        getattr(dut, name).value = 0
    peer = Peer(dut, seed)
    peer.drive()
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.apb_pready.value), "PREADY high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(peer.run())
    apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
    apb.return_int = True
    await RisingEdge(dut.clk)
    return apb, peer


async def read(apb, addr, error=False):
    return await apb.read(addr, error_expected=error)


def finish(peer, errors):
    errors = errors + peer.violations
    for line in errors[:40]:
        peer.dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"


async def check_reset_values(apb, dut, errors, where):
    for name, (offset, _, value, _) in GLOBAL.items():
        got = await read(apb, offset)
        if got != value:
            errors.append(f"{where}: {name} {got:#x}, expected {value:#x}")
    for ring in range(NUM_RINGS):
        for name, (_, _, value, _) in RING.items():
            got = await read(apb, ring_addr(ring, name))
            if got != value:
                errors.append(f"{where}: ring {ring} {name} {got:#x}, expected {value:#x}")
    if int(dut.age_limit.value) != 4096 or int(dut.enable.value) or int(dut.ring_enable.value):
        errors.append(f"{where}: outputs not at their reset values")
    if int(dut.hwb_valid.value) or int(dut.irq.value) or int(dut.abort_req_valid.value):
        errors.append(f"{where}: request or interrupt after reset")


async def setup_ring(apb, ring, size=8, count=0, timer=0, wb=False, wb_addr=0x12_3456_7890):
    await apb.write(ring_addr(ring, "RING_SIZE"), size)
    await apb.write(ring_addr(ring, "IRQ_COUNT"), count)
    await apb.write(ring_addr(ring, "IRQ_TIMER"), timer)
    await apb.write(ring_addr(ring, "RING_WB_LO"), wb_addr & 0xFFFF_FFFF)
    await apb.write(ring_addr(ring, "RING_WB_HI"), wb_addr >> 32)
    await apb.write(ring_addr(ring, "RING_CTRL"), 1 | (2 if wb else 0))
    await apb.write(reg("IRQ_ENABLE"), IRQ_ALL)


async def complete(dut, peer, ring, count, gap=3):
    for index in range(count):
        peer.done_queue.append((peer.cycle + 1 + index * gap, ring))
    while peer.done_queue:
        await RisingEdge(dut.clk)
    await wait_cycles(dut, 2)


@cocotb.test()
async def test_reset_values(dut):
    apb, peer = await start(dut)
    errors = []
    await check_reset_values(apb, dut, errors, "after reset")
    dut.idle.value = 0
    await RisingEdge(dut.clk)
    if await read(apb, reg("STATUS")) != 0:
        errors.append("STATUS.idle does not follow the job queue")
    dut.idle.value = 1
    finish(peer, errors)


@cocotb.test()
async def test_access_types(dut):
    apb, peer = await start(dut)
    rng = random.Random(5)
    errors = []
    rw = [(name, offset, mask) for name, (offset, kind, _, mask) in GLOBAL.items() if kind == "RW"]
    for ring in range(NUM_RINGS):
        rw += [(f"ring {ring} {name}", ring_addr(ring, name), mask)
               for name, (_, kind, _, mask) in RING.items()
               if kind == "RW" and name not in ("RING_TAIL", "RING_CTRL")]
    for name, offset, mask in rw:
        for value in (0xFFFF_FFFF, 0, rng.randrange(1 << 32)):
            await apb.write(offset, value)
            got = await read(apb, offset)
            if got != value & mask:
                errors.append(f"{name}: wrote {value:#x}, read {got:#x}")
        await apb.write(offset, 0)
        await apb.write(offset, 0xFFFF_FFFF, strb=0b0101)
        got = await read(apb, offset)
        if got != 0x00FF_00FF & mask:
            errors.append(f"{name}: partial write read {got:#x}")
        await apb.write(offset, 0)
    await apb.write(reg("AGE_LIMIT"), 4096)

    # read-only registers keep their value
    for name in ("ID", "VERSION", "STATUS", "ABORT_STATUS") + COUNTERS:
        offset, _, value, _ = GLOBAL[name]
        await apb.write(offset, 0x5A5A_5A5A)
        got = await read(apb, offset)
        if got != value:
            errors.append(f"{name}: {got:#x} after a write")
    await apb.write(ring_addr(2, "RING_HEAD"), 0x1234)
    if await read(apb, ring_addr(2, "RING_HEAD")):
        errors.append("RING_HEAD written")

    # write-only registers read 0
    for name in ("ABORT", "CNT_CTRL"):
        await apb.write(reg(name), 0x7FFF_FFFE)
        if await read(apb, reg(name)):
            errors.append(f"{name} reads non-zero")

    # RING_CTRL and RING_TAIL, with the ring's size set
    for ring in range(NUM_RINGS):
        await apb.write(ring_addr(ring, "RING_SIZE"), 0xFFFF)
        await apb.write(ring_addr(ring, "RING_CTRL"), 0xFFFF_FFFF)
        if await read(apb, ring_addr(ring, "RING_CTRL")) != 3:
            errors.append(f"ring {ring} RING_CTRL")
        for value in (0xFFFE, 0x1234, 0):
            await apb.write(ring_addr(ring, "RING_TAIL"), value)
            if await read(apb, ring_addr(ring, "RING_TAIL")) != value:
                errors.append(f"ring {ring} RING_TAIL {value:#x}")
        await apb.write(ring_addr(ring, "RING_CTRL"), 0)

    # write one to clear
    for ring in range(NUM_RINGS):
        await apb.write(ring_addr(ring, "RING_SIZE"), 4)
        await apb.write(ring_addr(ring, "RING_TAIL"), 4)
        peer.pulses.append((peer.cycle, "wr_err_valid", {"wr_err_ring": ring}))
        peer.pulses.append((peer.cycle + 1, "desc_rd_err_valid", {"desc_rd_err_ring": ring}))
        await wait_cycles(dut, 4)
        got = await read(apb, ring_addr(ring, "RING_STATUS"))
        if got != 0xF:
            errors.append(f"ring {ring} RING_STATUS {got:#x}, expected 0xf")
        await apb.write(ring_addr(ring, "RING_STATUS"), 0x4)
        got = await read(apb, ring_addr(ring, "RING_STATUS"))
        if got != 0xB:
            errors.append(f"ring {ring} RING_STATUS {got:#x} after clearing bit 2")
        await apb.write(ring_addr(ring, "RING_STATUS"), 0xF)
        got = await read(apb, ring_addr(ring, "RING_STATUS"))
        if got != 0x1:
            errors.append(f"ring {ring} RING_STATUS {got:#x}, halted must stay until re-enable")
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
    await apb.write(reg("AGE_LIMIT"), 0x1234)
    for offset in UNMAPPED:
        await apb.write(offset, 0xFFFF_FFFF, error_expected=True)
        got = await read(apb, offset, error=True)
        if got:
            errors.append(f"{offset:#x}: read {got:#x} with PSLVERR")
    if await read(apb, reg("AGE_LIMIT")) != 0x1234:
        errors.append("an unmapped write changed AGE_LIMIT")
    for name, (offset, _, _, _) in GLOBAL.items():
        await read(apb, offset)
    if int(dut.irq.value) or int(dut.ring_enable.value) or int(dut.enable.value) or peer.abort_reqs:
        errors.append("an unmapped write had an effect")
    finish(peer, errors)


@cocotb.test()
async def test_doorbell_range(dut):
    apb, peer = await start(dut)
    errors = []
    for ring in range(NUM_RINGS):
        await setup_ring(apb, ring, size=8)
        await apb.write(ring_addr(ring, "RING_TAIL"), 7)
        await wait_cycles(dut, 2)
        tail = (int(dut.ring_tail.value) >> (16 * ring)) & 0xFFFF
        if tail != 7:
            errors.append(f"ring {ring} tail output {tail}")
        if await read(apb, reg("IRQ_STATUS")):
            errors.append(f"ring {ring} interrupt on a good doorbell")
        await apb.write(ring_addr(ring, "RING_TAIL"), 8)
        if await read(apb, ring_addr(ring, "RING_TAIL")) != 7:
            errors.append(f"ring {ring} out-of-range tail taken")
        if await read(apb, ring_addr(ring, "RING_STATUS")) != 0x2:
            errors.append(f"ring {ring} tail_err not set")
        if await read(apb, reg("IRQ_STATUS")) != 1 << (4 + ring):
            errors.append(f"ring {ring} error interrupt not set")
        await wait_cycles(dut, 2)
        if not int(dut.irq.value):
            errors.append(f"ring {ring} o_irq low")
        if int(dut.ring_halted.value):
            errors.append(f"ring {ring} halted by a tail error")
        await apb.write(ring_addr(ring, "RING_STATUS"), 0x2)
        await apb.write(reg("IRQ_STATUS"), IRQ_ALL)
        await wait_cycles(dut, 3)
        if int(dut.irq.value):
            errors.append(f"ring {ring} o_irq stays high after the clear")
        await apb.write(ring_addr(ring, "RING_TAIL"), 0xFFFF, strb=0b0010)
        if await read(apb, ring_addr(ring, "RING_TAIL")) != 7:
            errors.append(f"ring {ring} partial doorbell above the size taken")
        await apb.write(ring_addr(ring, "RING_STATUS"), 0x2)
        await apb.write(reg("IRQ_STATUS"), IRQ_ALL)
    finish(peer, errors)


@cocotb.test()
async def test_coalescing_count(dut):
    apb, peer = await start(dut)
    errors = []
    for ring in range(NUM_RINGS):
        await setup_ring(apb, ring, size=5, count=ring + 2)
        group = ring + 2
        await complete(dut, peer, ring, group - 1)
        if await read(apb, reg("IRQ_STATUS")):
            errors.append(f"ring {ring} interrupt before IRQ_COUNT completions")
        if await read(apb, ring_addr(ring, "RING_HEAD")) != (group - 1) % 5:
            errors.append(f"ring {ring} head not advanced")
        await complete(dut, peer, ring, 1)
        if await read(apb, reg("IRQ_STATUS")) != 1 << ring:
            errors.append(f"ring {ring} no interrupt at IRQ_COUNT completions")
        await wait_cycles(dut, 1)
        if not int(dut.irq.value):
            errors.append(f"ring {ring} o_irq low with an enabled bit set")
        await apb.write(reg("IRQ_STATUS"), 1 << ring)
        await complete(dut, peer, ring, group - 1)
        if await read(apb, reg("IRQ_STATUS")):
            errors.append(f"ring {ring} the count was not reset when the bit was set")
        await complete(dut, peer, ring, 1)
        if await read(apb, reg("IRQ_STATUS")) != 1 << ring:
            errors.append(f"ring {ring} no interrupt at the second group")
        if await read(apb, ring_addr(ring, "RING_HEAD")) != (2 * group) % 5:
            errors.append(f"ring {ring} head did not wrap at RING_SIZE")
        await apb.write(ring_addr(ring, "IRQ_COUNT"), 0)
        await apb.write(reg("IRQ_STATUS"), 1 << ring)
        await complete(dut, peer, ring, 1)
        if await read(apb, reg("IRQ_STATUS")) != 1 << ring:
            errors.append(f"ring {ring} IRQ_COUNT 0 does not signal every completion")
        await apb.write(reg("IRQ_STATUS"), 1 << ring)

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
        timer = 30 + 17 * ring
        await setup_ring(apb, ring, size=100, count=50, timer=timer)
        peer.done_queue.append((peer.cycle + 2, ring))
        done_at = None
        set_at = None
        for _ in range(timer + 40):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if done_at is None and int(dut.job_done_valid.value):
                done_at = peer.cycle
            if set_at is None and int(dut.dut.regs.irq_status_r.value) & (1 << ring):
                set_at = peer.cycle
        if done_at is None or set_at is None:
            errors.append(f"ring {ring} completion at {done_at}, interrupt at {set_at}")
        elif not timer <= set_at - done_at <= timer + 2:
            errors.append(f"ring {ring} interrupt {set_at - done_at} cycles after the completion, "
                          f"IRQ_TIMER {timer}")
        await RisingEdge(dut.clk)
        await apb.write(reg("IRQ_STATUS"), 1 << ring)
        await wait_cycles(dut, 2 * timer)
        if await read(apb, reg("IRQ_STATUS")):
            errors.append(f"ring {ring} timer fired with nothing pending")
        await apb.write(ring_addr(ring, "RING_CTRL"), 0)
    finish(peer, errors)


@cocotb.test()
async def test_head_write_back(dut):
    apb, peer = await start(dut)
    errors = []
    peer.hwb_latency = 300
    peer.hwb_ready_rate = 0.6
    addresses = [0x12_3456_7890, 0x00_0000_1000, 0xFF_FFFF_FFFC, 0x40_0000_0040]
    for ring in range(NUM_RINGS):
        await setup_ring(apb, ring, size=16, count=ring + 1, wb=True, wb_addr=addresses[ring])
    for ring in range(NUM_RINGS):
        peer.done_queue += [(peer.cycle + 2 + 2 * index + ring, ring) for index in range(ring + 1)]
    peer.done_queue.sort()
    set_at = {}
    for _ in range(900):
        await RisingEdge(dut.clk)
        await ReadOnly()
        status = int(dut.dut.regs.irq_status_r.value)
        for ring in range(NUM_RINGS):
            if status >> ring & 1 and ring not in set_at:
                set_at[ring] = peer.cycle
    requests = peer.hwb_requests
    responses = peer.hwb_responses

    # each interrupt follows the response of the head write that covers its last completion
    for ring in range(NUM_RINGS):
        covering = [index for index, (_, addr, head) in enumerate(requests)
                    if addr == addresses[ring] and head == ring + 1]
        if not covering or covering[0] >= len(responses) or ring not in set_at:
            errors.append(f"ring {ring}: no covering head write or no interrupt")
        elif set_at[ring] <= responses[covering[0]]:
            errors.append(f"ring {ring}: interrupt at {set_at[ring]}, "
                          f"head write response at {responses[covering[0]]}")
        heads = [head for _, addr, head in requests if addr == addresses[ring]]
        if heads != sorted(heads) or heads[-1] != ring + 1:
            errors.append(f"ring {ring}: heads written {heads}")
    status = await read(apb, reg("IRQ_STATUS"))
    if status != 0xF:
        errors.append(f"IRQ_STATUS {status:#x}, expected every ring's completion")

    # a failing head write halts its ring
    await apb.write(ring_addr(1, "IRQ_COUNT"), 1)
    await apb.write(reg("IRQ_STATUS"), IRQ_ALL)
    peer.hwb_error.add(len(peer.hwb_requests))
    await complete(dut, peer, 1, 1)
    await wait_cycles(dut, 400)
    if await read(apb, ring_addr(1, "RING_STATUS")) != 0x9:
        errors.append("head write error not reported in RING_STATUS")
    if int(dut.ring_halted.value) != 2:
        errors.append(f"halted rings {int(dut.ring_halted.value):#x}, expected ring 1")
    if await read(apb, reg("IRQ_STATUS")) != (1 << 5) | (1 << 1):
        errors.append("error and completion bits after a failed head write")
    finish(peer, errors)


@cocotb.test()
async def test_ring_enable_and_errors(dut):
    apb, peer = await start(dut)
    errors = []
    await setup_ring(apb, 2, size=8)
    await apb.write(ring_addr(2, "RING_TAIL"), 5)
    await complete(dut, peer, 2, 2)
    peer.pulses.append((peer.cycle, "desc_rd_err_valid", {"desc_rd_err_ring": 2}))
    await wait_cycles(dut, 3)
    if int(dut.ring_halted.value) != 4:
        errors.append("descriptor read error did not halt ring 2 alone")
    if await read(apb, reg("IRQ_STATUS")) != (1 << 6) | (1 << 2):
        errors.append("descriptor read error without its interrupt")
    peer.pulses.append((peer.cycle, "wr_err_valid", {"wr_err_ring": 3}))
    await wait_cycles(dut, 3)
    if int(dut.ring_halted.value) != 0xC:
        errors.append("output write error did not halt ring 3")
    await apb.write(ring_addr(2, "RING_CTRL"), 0)
    if not int(dut.ring_halted.value) & 4:
        errors.append("disable cleared the halt")
    restarts = len(peer.restarts)
    await apb.write(ring_addr(2, "RING_CTRL"), 1)
    await wait_cycles(dut, 2)
    if len(peer.restarts) != restarts + 1 or peer.restarts[-1][1] != 4:
        errors.append(f"restart pulses {peer.restarts}")
    if int(dut.ring_halted.value) & 4:
        errors.append("re-enable did not clear the halt")
    for name in ("RING_HEAD", "RING_TAIL"):
        if await read(apb, ring_addr(2, name)):
            errors.append(f"{name} not reset by enable")
    base = 0xAB_CDEF_0040
    await apb.write(ring_addr(2, "RING_BASE_LO"), base & 0xFFFF_FFFF)
    await apb.write(ring_addr(2, "RING_BASE_HI"), base >> 32)
    await wait_cycles(dut, 2)
    if (int(dut.ring_base.value) >> 80) & ((1 << 40) - 1) != base:
        errors.append("ring base output")
    finish(peer, errors)


@cocotb.test()
async def test_abort_command(dut):
    apb, peer = await start(dut)
    errors = []
    await apb.write(reg("ABORT"), (1 << 31) | (2 << 16) | 0x1234)
    await apb.write(reg("ABORT"), (1 << 31) | (1 << 16) | 0x0055)
    status = await read(apb, reg("ABORT_STATUS"))
    if status != 1:
        errors.append(f"ABORT_STATUS {status:#x} while busy")
    if [(r, i) for _, r, i in peer.abort_reqs] != [(2, 0x1234)]:
        errors.append(f"abort requests {peer.abort_reqs}")
    peer.pulses.append((peer.cycle, "abort_rsp_valid", {"abort_rsp_found": 1}))
    await wait_cycles(dut, 3)
    if await read(apb, reg("ABORT_STATUS")) != 0x6:
        errors.append("ABORT_STATUS after a found abort")
    await apb.write(reg("ABORT"), 0x0001_0007)
    if len(peer.abort_reqs) != 1:
        errors.append("abort without start bit")
    await apb.write(reg("ABORT"), (1 << 31) | (3 << 16) | 7)
    if await read(apb, reg("ABORT_STATUS")) != 1:
        errors.append("second abort not busy")
    peer.pulses.append((peer.cycle, "abort_rsp_valid", {"abort_rsp_found": 0}))
    await wait_cycles(dut, 3)
    if await read(apb, reg("ABORT_STATUS")) != 0x4:
        errors.append("ABORT_STATUS after an abort that found nothing")
    if [(r, i) for _, r, i in peer.abort_reqs] != [(2, 0x1234), (3, 7)]:
        errors.append(f"abort requests {peer.abort_reqs}")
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
        await setup_ring(apb, ring, size=12, count=3, timer=40, wb=ring % 2 == 0,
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
    await check_reset_values(apb, dut, errors, "after reset in traffic")
    if len(peer.hwb_requests) != requests or len(peer.abort_reqs) != aborts:
        errors.append("head write or abort requested after reset")
    if any(cycle > released for cycle in peer.irq_cycles):
        errors.append("interrupt after reset")

    # the rings work again
    await setup_ring(apb, 1, size=4, count=1)
    await apb.write(ring_addr(1, "RING_TAIL"), 3)
    await complete(dut, peer, 1, 1)
    if await read(apb, ring_addr(1, "RING_HEAD")) != 1:
        errors.append("head does not advance after reset")
    if await read(apb, reg("IRQ_STATUS")) != 1 << 1:
        errors.append("no completion interrupt after reset")
    finish(peer, errors)


async def first_access(dut, write, addr, data=0):
    """One APB access whose setup phase is the first cycle after reset; returns (rdata, slverr)."""
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await wait_cycles(dut, 3)
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write)
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    ready = int(dut.apb_pready.value)
    rdata = int(dut.apb_prdata.value)
    slverr = int(dut.apb_pslverr.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return ready, rdata, slverr


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    apb, peer = await start(dut)
    errors = []
    await apb.write(reg("AGE_LIMIT"), 77)
    await setup_ring(apb, 0, size=4)

    ready, _, slverr = await first_access(dut, True, reg("CTRL"), 1)
    if not ready or slverr:
        errors.append("first write after reset not completed")
    await RisingEdge(dut.clk)
    if not int(dut.enable.value):
        errors.append("write in the first access after reset lost")
    if await read(apb, reg("AGE_LIMIT")) != 4096:
        errors.append("AGE_LIMIT not reset")
    if await read(apb, ring_addr(0, "RING_SIZE")) or int(dut.ring_enable.value):
        errors.append("ring registers not reset")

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
