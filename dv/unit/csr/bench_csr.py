import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

NUM_RINGS = 4
NUM_CORES = 4

# offset, access, reset value, writable bits (register map of the interface chapter)
GLOBAL = {
    "ID": (0x000, "RO", 0x4254_4C44, 0),
    "VERSION": (0x004, "RO", 0x0001_0000, 0),
    "CTRL": (0x008, "RW", 0, 0x1),
    "STATUS": (0x00C, "RO", 0x1, 0),
    "AGE_LIMIT": (0x010, "RW", 4096, 0xFFFF_FFFF),
    "IRQ_STATUS": (0x014, "W1C", 0, 0x1FF),
    "IRQ_ENABLE": (0x018, "RW", 0, 0x1FF),
    "HARQ_ERR": (0x01C, "W1C", 0, 0x1),
    "ABORT": (0x020, "WO", 0, 0),
    "ABORT_STATUS": (0x024, "RO", 0, 0),
    "SLOT_SEL": (0x028, "RW", 0, 0xFF),
    "SLOT_INFO": (0x02C, "RO", 0x3, 0),
    "SLOT_RECORD": (0x030, "RO", 0, 0),
    "SLOT_CMD": (0x034, "WO", 0, 0),
    "CNT_CTRL": (0x038, "WO", 0, 0),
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
COUNTERS = ("BUSY_CYCLES", "ITERATIONS", "BLOCKS")
UNMAPPED = (0x03C, 0x040, 0x07C, 0x08C, 0x0BC, 0x0C0, 0x0FC, 0x12C, 0x13C, 0x1EC, 0x200, 0x400, 0x8000, 0xFFFC,
            0x001, 0x00A, 0x103)


def ring_addr(ring, name):
    return 0x100 + 0x40 * ring + RING[name][0]


def counter_addr(core, index):
    return 0x080 + 0x10 * core + 4 * index


class Peer:
    """Drives the unit's non-APB inputs and records its outputs, one step per cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.slots = {}
        self.done_queue = []
        self.pulses = []
        self.hwb_ready_delay = 0
        self.hwb_latency = 20
        self.hwb_error = set()
        self.hwb_requests = []
        self.hwb_wait = 0
        self.hwb_pending = []
        self.events = []
        self.irq_cycles = []
        self.abort_reqs = []
        self.slot_clears = []
        self.restarts = []
        self.violations = []
        self.busy = 0
        self.iter_pulse = 0
        self.block_pulse = 0
        self.counts = [[0] * 3 for _ in range(NUM_CORES)]

    def drive(self):
        dut = self.dut
        now = self.cycle
        for name in ("job_done_valid", "wr_err_valid", "desc_rd_err_valid", "abort_rsp_valid", "harq_err_valid",
                     "hwb_done_valid"):
            getattr(dut, name).value = 0
        if self.done_queue and self.done_queue[0][0] <= now:
            _, ring = self.done_queue.pop(0)
            dut.job_done_valid.value = 1
            dut.job_done_ring.value = ring
            dut.job_done_ring_index.value = 0
        for entry in list(self.pulses):
            at, name, values = entry
            if at <= now:
                self.pulses.remove(entry)
                getattr(dut, name).value = 1
                for key, value in values.items():
                    getattr(dut, key).value = value
        dut.hwb_ready.value = int(now >= self.hwb_wait)
        if self.hwb_pending and self.hwb_pending[0][0] <= now:
            _, err = self.hwb_pending.pop(0)
            dut.hwb_done_valid.value = 1
            dut.hwb_done_err.value = err
        dut.core_busy.value = self.busy
        dut.core_iter_pulse.value = self.iter_pulse
        dut.core_block_pulse.value = self.block_pulse

    def sample(self):
        dut = self.dut
        now = self.cycle
        sel = int(dut.slot_sel.value)
        state, gen, valid, c, ncb = self.slots.get(sel, (3, 0, 0, 0, 0))
        self.slot_view = (state, gen, valid, c, ncb)
        if int(dut.hwb_valid.value) and int(dut.hwb_ready.value):
            index = len(self.hwb_requests)
            self.hwb_requests.append((now, int(dut.hwb_addr.value), int(dut.hwb_data.value)))
            at = max([now + self.hwb_latency] + [t + 1 for t, _ in self.hwb_pending])
            self.hwb_pending.append((at, int(index in self.hwb_error)))
            self.hwb_wait = now + 1 + self.hwb_ready_delay
        if int(dut.hwb_done_valid.value):
            self.events.append((now, "hwb_done"))
        if int(dut.job_done_valid.value):
            self.events.append((now, "done", int(dut.job_done_ring.value)))
        if int(dut.irq.value):
            self.irq_cycles.append(now)
        if int(dut.abort_req_valid.value):
            self.abort_reqs.append((now, int(dut.abort_req_ring.value), int(dut.abort_req_index.value)))
        if int(dut.slot_clear_valid.value):
            self.slot_clears.append((now, int(dut.slot_clear_slot.value)))
        restart = int(dut.ring_restart.value)
        if restart:
            self.restarts.append((now, restart))
        access = int(dut.rst_n.value) and int(dut.apb_psel.value) and int(dut.apb_penable.value)
        if access and not int(dut.apb_pready.value):
            self.violations.append(f"cycle {now}: wait state")
        pulses = (int(dut.core_busy.value), int(dut.core_iter_pulse.value), int(dut.core_block_pulse.value))
        for core in range(NUM_CORES):
            for index in range(3):
                self.counts[core][index] += (pulses[index] >> core) & 1
        if access and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) == 0x038 \
                and int(dut.apb_pwdata.value) & 1 and int(dut.apb_pstrb.value) & 1:
            self.counts = [[0] * 3 for _ in range(NUM_CORES)]

    async def run(self):
        dut = self.dut
        while True:
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.clk)
            self.cycle += 1
            state, gen, valid, c, ncb = self.slot_view
            dut.slot_state.value = state
            dut.slot_gen.value = gen
            dut.slot_rec_valid.value = valid
            dut.slot_rec_c.value = c
            dut.slot_rec_ncb.value = ncb


async def reset(dut, cycles=4):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.apb_pready.value), "PREADY high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    dut.idle.value = 1
    for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
                 "slot_state", "slot_gen", "slot_rec_valid", "slot_rec_c", "slot_rec_ncb", "harq_err_slot",
                 "desc_rd_err_ring", "wr_err_ring", "abort_rsp_found", "hwb_done_err", "job_done_ring",
                 "job_done_ring_index"):
        getattr(dut, name).value = 0
    peer = Peer(dut)
    peer.drive()
    await reset(dut)
    cocotb.start_soon(peer.run())
    apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
    apb.return_int = True
    await RisingEdge(dut.clk)
    return apb, peer


async def read(apb, addr, error=False):
    return await apb.read(addr, error_expected=error)


async def wait_cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


def finish(peer, errors):
    errors = errors + peer.violations
    for line in errors[:40]:
        peer.dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"


@cocotb.test()
async def test_reset_values(dut):
    apb, peer = await start(dut)
    errors = []
    for name, (offset, _, value, _) in GLOBAL.items():
        got = await read(apb, offset)
        if got != value:
            errors.append(f"{name}: {got:#x}, expected {value:#x}")
    for ring in range(NUM_RINGS):
        for name, (_, _, value, _) in RING.items():
            got = await read(apb, ring_addr(ring, name))
            if got != value:
                errors.append(f"ring {ring} {name}: {got:#x}, expected {value:#x}")
    for core in range(NUM_CORES):
        for index, name in enumerate(COUNTERS):
            got = await read(apb, counter_addr(core, index))
            if got:
                errors.append(f"core {core} {name}: {got:#x}")
    if int(dut.age_limit.value) != 4096 or int(dut.enable.value) or int(dut.ring_enable.value):
        errors.append("outputs not at reset values")
    finish(peer, errors)


@cocotb.test()
async def test_access_types(dut):
    apb, peer = await start(dut)
    rng = random.Random(5)
    errors = []
    rw = [(name, offset, mask) for name, (offset, kind, _, mask) in GLOBAL.items() if kind == "RW"]
    for ring in range(NUM_RINGS):
        rw += [(f"ring {ring} {name}", ring_addr(ring, name), mask) for name, (_, kind, _, mask) in RING.items()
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

    # read-only registers keep their value
    for name in ("ID", "VERSION", "STATUS", "ABORT_STATUS", "SLOT_INFO", "SLOT_RECORD"):
        offset, _, value, _ = GLOBAL[name]
        await apb.write(offset, 0x5A5A_5A5A)
        got = await read(apb, offset)
        if got != value:
            errors.append(f"{name}: {got:#x} after a write")
    await apb.write(ring_addr(2, "RING_HEAD"), 0x1234)
    if await read(apb, ring_addr(2, "RING_HEAD")):
        errors.append("RING_HEAD written")

    # write-only registers read 0
    for name in ("ABORT", "SLOT_CMD", "CNT_CTRL"):
        await apb.write(GLOBAL[name][0], 0x7FFF_FFFE)
        if await read(apb, GLOBAL[name][0]):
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
    peer.pulses.append((peer.cycle, "harq_err_valid", {"harq_err_slot": 0x42}))
    await wait_cycles(dut, 3)
    got = await read(apb, GLOBAL["IRQ_STATUS"][0])
    if got != 0x1F0:
        errors.append(f"IRQ_STATUS {got:#x}, expected 0x1f0")
    await apb.write(GLOBAL["IRQ_STATUS"][0], 0x0A0)
    got = await read(apb, GLOBAL["IRQ_STATUS"][0])
    if got != 0x150:
        errors.append(f"IRQ_STATUS {got:#x} after clearing 0xa0")
    got = await read(apb, GLOBAL["HARQ_ERR"][0])
    if got != 0x4201:
        errors.append(f"HARQ_ERR {got:#x}")
    peer.pulses.append((peer.cycle, "harq_err_valid", {"harq_err_slot": 0x17}))
    await wait_cycles(dut, 3)
    if await read(apb, GLOBAL["HARQ_ERR"][0]) != 0x4201:
        errors.append("HARQ_ERR did not keep the first slot")
    await apb.write(GLOBAL["HARQ_ERR"][0], 1)
    if await read(apb, GLOBAL["HARQ_ERR"][0]) != 0:
        errors.append("HARQ_ERR not cleared")
    got = await read(apb, GLOBAL["STATUS"][0])
    if got != 0xF1:
        errors.append(f"STATUS {got:#x}, expected all rings halted and idle")

    # slot view and command
    peer.slots[0x33] = (2, 0x15, 1, 0x98, 0x6100)
    await apb.write(GLOBAL["SLOT_SEL"][0], 0x33)
    await wait_cycles(dut, 2)
    if int(dut.slot_sel.value) != 0x33:
        errors.append("slot select not driven")
    got = await read(apb, GLOBAL["SLOT_INFO"][0])
    if got != (1 << 16) | (0x15 << 8) | 2:
        errors.append(f"SLOT_INFO {got:#x}")
    got = await read(apb, GLOBAL["SLOT_RECORD"][0])
    if got != (0x6100 << 16) | 0x98:
        errors.append(f"SLOT_RECORD {got:#x}")
    await apb.write(GLOBAL["SLOT_CMD"][0], 1)
    await apb.write(GLOBAL["SLOT_CMD"][0], 0)
    await wait_cycles(dut, 2)
    if [slot for _, slot in peer.slot_clears] != [0x33]:
        errors.append(f"slot clears {peer.slot_clears}")
    finish(peer, errors)


@cocotb.test()
async def test_pslverr(dut):
    apb, peer = await start(dut)
    errors = []
    await apb.write(GLOBAL["AGE_LIMIT"][0], 0x1234)
    for offset in UNMAPPED:
        await apb.write(offset, 0xFFFF_FFFF, error_expected=True)
        got = await read(apb, offset, error=True)
        if got:
            errors.append(f"{offset:#x}: read {got:#x} with PSLVERR")
    if await read(apb, GLOBAL["AGE_LIMIT"][0]) != 0x1234:
        errors.append("an unmapped write changed AGE_LIMIT")
    for name, (offset, _, _, _) in GLOBAL.items():
        if name in ("ABORT", "SLOT_CMD", "CNT_CTRL", "IRQ_STATUS"):
            continue
        await read(apb, offset)
    if int(dut.irq.value) or int(dut.ring_enable.value) or int(dut.enable.value):
        errors.append("an unmapped write had an effect")
    finish(peer, errors)


async def setup_ring(apb, ring, size=8, count=0, timer=0, wb=False, wb_addr=0x12_3456_7890):
    await apb.write(ring_addr(ring, "RING_SIZE"), size)
    await apb.write(ring_addr(ring, "IRQ_COUNT"), count)
    await apb.write(ring_addr(ring, "IRQ_TIMER"), timer)
    await apb.write(ring_addr(ring, "RING_WB_LO"), wb_addr & 0xFFFF_FFFF)
    await apb.write(ring_addr(ring, "RING_WB_HI"), wb_addr >> 32)
    await apb.write(ring_addr(ring, "RING_CTRL"), 1 | (2 if wb else 0))
    await apb.write(GLOBAL["IRQ_ENABLE"][0], 0x1FF)


@cocotb.test()
async def test_doorbell_range(dut):
    apb, peer = await start(dut)
    errors = []
    await setup_ring(apb, 1, size=8)
    await apb.write(ring_addr(1, "RING_TAIL"), 7)
    await wait_cycles(dut, 2)
    tail = (int(dut.ring_tail.value) >> 16) & 0xFFFF
    if tail != 7:
        errors.append(f"tail output {tail}")
    if await read(apb, GLOBAL["IRQ_STATUS"][0]):
        errors.append("interrupt on a good doorbell")
    await apb.write(ring_addr(1, "RING_TAIL"), 8)
    if await read(apb, ring_addr(1, "RING_TAIL")) != 7:
        errors.append("out-of-range tail taken")
    if await read(apb, ring_addr(1, "RING_STATUS")) != 0x2:
        errors.append("tail_err not set")
    if await read(apb, GLOBAL["IRQ_STATUS"][0]) != 1 << 5:
        errors.append("ring error interrupt not set")
    await wait_cycles(dut, 2)
    if not int(dut.irq.value):
        errors.append("o_irq low")
    await apb.write(ring_addr(1, "RING_STATUS"), 0x2)
    await apb.write(GLOBAL["IRQ_STATUS"][0], 0x1FF)
    await wait_cycles(dut, 3)
    if int(dut.irq.value):
        errors.append("o_irq stays high after the clear")
    await apb.write(ring_addr(1, "RING_TAIL"), 0xFFFF, strb=0b0010)
    if await read(apb, ring_addr(1, "RING_TAIL")) != 7:
        errors.append("partial doorbell above the size taken")
    finish(peer, errors)


async def complete(dut, peer, ring, count, gap=3):
    for index in range(count):
        peer.done_queue.append((peer.cycle + 1 + index * gap, ring))
    while peer.done_queue:
        await RisingEdge(dut.clk)
    await wait_cycles(dut, 2)


@cocotb.test()
async def test_coalescing_count(dut):
    apb, peer = await start(dut)
    errors = []
    await setup_ring(apb, 2, size=5, count=4)
    await complete(dut, peer, 2, 3)
    if await read(apb, GLOBAL["IRQ_STATUS"][0]):
        errors.append("interrupt before IRQ_COUNT completions")
    if await read(apb, ring_addr(2, "RING_HEAD")) != 3:
        errors.append("head not advanced")
    await complete(dut, peer, 2, 1)
    if await read(apb, GLOBAL["IRQ_STATUS"][0]) != 1 << 2:
        errors.append("no interrupt at IRQ_COUNT completions")
    await apb.write(GLOBAL["IRQ_STATUS"][0], 1 << 2)
    await complete(dut, peer, 2, 3)
    if await read(apb, ring_addr(2, "RING_HEAD")) != 2:
        errors.append("head did not wrap at RING_SIZE")
    if await read(apb, GLOBAL["IRQ_STATUS"][0]):
        errors.append("the count was not reset when the bit was set")
    await complete(dut, peer, 2, 1)
    if await read(apb, GLOBAL["IRQ_STATUS"][0]) != 1 << 2:
        errors.append("no interrupt at the second group")
    await apb.write(ring_addr(2, "IRQ_COUNT"), 0)
    await apb.write(GLOBAL["IRQ_STATUS"][0], 1 << 2)
    await complete(dut, peer, 2, 1)
    if await read(apb, GLOBAL["IRQ_STATUS"][0]) != 1 << 2:
        errors.append("IRQ_COUNT 0 does not signal every completion")
    finish(peer, errors)


@cocotb.test()
async def test_coalescing_timer(dut):
    apb, peer = await start(dut)
    errors = []
    timer = 60
    await setup_ring(apb, 3, size=100, count=50, timer=timer)
    peer.done_queue.append((peer.cycle + 2, 3))
    done_at = None
    set_at = None
    for _ in range(timer + 40):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if done_at is None and int(dut.job_done_valid.value):
            done_at = peer.cycle
        if set_at is None and int(dut.dut.irq_status_r.value) & (1 << 3):
            set_at = peer.cycle
    if done_at is None or set_at is None:
        errors.append(f"completion at {done_at}, interrupt at {set_at}")
    elif not timer <= set_at - done_at <= timer + 2:
        errors.append(f"interrupt {set_at - done_at} cycles after the completion, IRQ_TIMER {timer}")
    await RisingEdge(dut.clk)
    await apb.write(GLOBAL["IRQ_STATUS"][0], 1 << 3)
    await wait_cycles(dut, 2 * timer)
    if await read(apb, GLOBAL["IRQ_STATUS"][0]):
        errors.append("timer fired with nothing pending")
    finish(peer, errors)


@cocotb.test()
async def test_head_write_order(dut):
    apb, peer = await start(dut)
    errors = []
    peer.hwb_latency = 300
    peer.hwb_ready_delay = 3
    await setup_ring(apb, 0, size=16, count=3, wb=True, wb_addr=0x12_3456_7890)
    await setup_ring(apb, 1, size=16, count=1, wb=True, wb_addr=0x00_0000_1000)
    await complete(dut, peer, 0, 3, gap=1)
    await complete(dut, peer, 1, 1)
    set_at = {}
    for _ in range(700):
        await RisingEdge(dut.clk)
        await ReadOnly()
        status = int(dut.dut.irq_status_r.value)
        for ring in (0, 1):
            if status >> ring & 1 and ring not in set_at:
                set_at[ring] = peer.cycle
    events = peer.events
    requests = peer.hwb_requests
    done_times = [e[0] for e in events if e[1] == "hwb_done"]

    # each interrupt follows the response of the head write that covers its last completion
    for ring, addr, head in ((0, 0x12_3456_7890, 3), (1, 0x1000, 1)):
        index = next((i for i, r in enumerate(requests) if r[1] == addr and r[2] == head), None)
        if index is None or index >= len(done_times) or ring not in set_at:
            errors.append(f"ring {ring}: no covering head write or no interrupt")
        elif set_at[ring] <= done_times[index]:
            errors.append(f"ring {ring}: interrupt at {set_at[ring]}, head write response at {done_times[index]}")
    if not requests or requests[0][1] != 0x12_3456_7890 or 0x1000 not in [r[1] for r in requests]:
        errors.append(f"head write addresses {[hex(r[1]) for r in requests]}")
    last_ring0 = [r for r in requests if r[1] == 0x12_3456_7890][-1]
    if last_ring0[2] != 3:
        errors.append(f"last head written for ring 0 is {last_ring0[2]}, expected 3")
    dones = [e[0] for e in events if e[1] == "hwb_done"]
    status = await read(apb, GLOBAL["IRQ_STATUS"][0])
    if status != 0x3:
        errors.append(f"IRQ_STATUS {status:#x}, expected both rings")

    # a failing head write halts the ring
    await apb.write(GLOBAL["IRQ_STATUS"][0], 0x1FF)
    peer.hwb_error.add(len(peer.hwb_requests))
    await complete(dut, peer, 1, 1)
    await wait_cycles(dut, 400)
    if await read(apb, ring_addr(1, "RING_STATUS")) != 0x9:
        errors.append("head write error not reported in RING_STATUS")
    if not int(dut.ring_halted.value) & 2:
        errors.append("ring 1 not halted")
    if await read(apb, GLOBAL["IRQ_STATUS"][0]) != (1 << 5) | (1 << 1):
        errors.append("error and completion bits after a failed head write")
    if not dones:
        errors.append("no head write responses")
    finish(peer, errors)


@cocotb.test()
async def test_ring_enable(dut):
    apb, peer = await start(dut)
    errors = []
    await setup_ring(apb, 2, size=8)
    await apb.write(ring_addr(2, "RING_TAIL"), 5)
    await complete(dut, peer, 2, 2)
    peer.pulses.append((peer.cycle, "desc_rd_err_valid", {"desc_rd_err_ring": 2}))
    await wait_cycles(dut, 3)
    if not int(dut.ring_halted.value) & 4:
        errors.append("descriptor read error did not halt")
    await apb.write(ring_addr(2, "RING_CTRL"), 0)
    if not int(dut.ring_halted.value) & 4:
        errors.append("disable cleared the halt")
    restarts = len(peer.restarts)
    await apb.write(ring_addr(2, "RING_CTRL"), 1)
    await wait_cycles(dut, 2)
    if len(peer.restarts) != restarts + 1 or peer.restarts[-1][1] != 4:
        errors.append(f"restart pulses {peer.restarts}")
    if int(dut.ring_halted.value):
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
    await apb.write(GLOBAL["ABORT"][0], (1 << 31) | (2 << 16) | 0x1234)
    await apb.write(GLOBAL["ABORT"][0], (1 << 31) | (1 << 16) | 0x0055)
    status = await read(apb, GLOBAL["ABORT_STATUS"][0])
    if status != 1:
        errors.append(f"ABORT_STATUS {status:#x} while busy")
    if [(r, i) for _, r, i in peer.abort_reqs] != [(2, 0x1234)]:
        errors.append(f"abort requests {peer.abort_reqs}")
    peer.pulses.append((peer.cycle, "abort_rsp_valid", {"abort_rsp_found": 1}))
    await wait_cycles(dut, 3)
    if await read(apb, GLOBAL["ABORT_STATUS"][0]) != 0x6:
        errors.append("ABORT_STATUS after a found abort")
    await apb.write(GLOBAL["ABORT"][0], 0x0001_0007)
    if len(peer.abort_reqs) != 1:
        errors.append("abort without start bit")
    await apb.write(GLOBAL["ABORT"][0], (1 << 31) | (3 << 16) | 7)
    if await read(apb, GLOBAL["ABORT_STATUS"][0]) != 1:
        errors.append("second abort not busy")
    peer.pulses.append((peer.cycle, "abort_rsp_valid", {"abort_rsp_found": 0}))
    await wait_cycles(dut, 3)
    if await read(apb, GLOBAL["ABORT_STATUS"][0]) != 0x4:
        errors.append("ABORT_STATUS after an abort that found nothing")
    finish(peer, errors)


@cocotb.test()
async def test_counters(dut):
    apb, peer = await start(dut)
    errors = []
    peer.busy = 0b0101
    peer.iter_pulse = 0b0010
    await wait_cycles(dut, 10)
    peer.busy = 0
    peer.iter_pulse = 0
    await wait_cycles(dut, 3)
    values = [[await read(apb, counter_addr(core, index)) for index in range(3)] for core in range(NUM_CORES)]
    if values != peer.counts or values[0][0] < 9:
        errors.append(f"counters {values}, expected {peer.counts}")

    # a clear in the cycle of a count wins
    peer.block_pulse = 0b1000
    await apb.write(GLOBAL["CNT_CTRL"][0], 1)
    peer.block_pulse = 0
    await wait_cycles(dut, 2)
    after = await read(apb, counter_addr(3, 2))
    if after != peer.counts[3][2]:
        errors.append(f"BLOCKS {after} after a clear under counting, expected {peer.counts[3][2]}")
    if await read(apb, counter_addr(0, 0)):
        errors.append("clear missed BUSY_CYCLES")
    finish(peer, errors)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    apb, peer = await start(dut)
    errors = []
    await apb.write(GLOBAL["AGE_LIMIT"][0], 77)
    await setup_ring(apb, 0, size=4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await wait_cycles(dut, 3)
    dut.rst_n.value = 1

    # setup phase in the first cycle after reset, access phase in the next
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = GLOBAL["CTRL"][0]
    dut.apb_pwdata.value = 1
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    if not int(dut.apb_pready.value) or int(dut.apb_pslverr.value):
        errors.append("first access after reset not completed")
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    await RisingEdge(dut.clk)
    if not int(dut.enable.value):
        errors.append("write in the first access after reset lost")
    if await read(apb, GLOBAL["AGE_LIMIT"][0]) != 4096:
        errors.append("AGE_LIMIT not reset")
    if await read(apb, ring_addr(0, "RING_SIZE")) or int(dut.ring_enable.value):
        errors.append("ring registers not reset")
    finish(peer, errors)
