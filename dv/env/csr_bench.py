import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from env.apb_pins import access

NUM_RINGS = 4
ADDR_W = 40

# offset, access, reset value, writable bits of one ring's registers (interface chapter)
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

# inputs held at 0 from the start, besides those the peer drives every cycle
QUIET_INPUTS = ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
                "desc_rd_err_ring", "wr_err_ring", "abort_rsp_found", "hwb_done_err", "job_done_ring",
                "job_done_ring_index")


def ring_addr(ring, name):
    return 0x100 + 0x40 * ring + RING[name][0]


def merge(old, data, strb):
    """A register written with byte strobes."""
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
    return (old & ~mask) | (data & mask)


class RingModel:
    """One ring's head, head write-back and periods, by the rules of the interface chapter.

    Each enable from 0 to 1 starts a period. A read, and the job it becomes, belongs to the
    period it started in. Reads end in the order they started and jobs complete in ring
    order, so the oldest read or job is the one that ends. A completion of a job of an
    earlier period moves neither the head nor the head write-back and is not counted towards
    the interrupt. Events in the cycle of the enable's write belong to the period before it,
    as the write takes effect at the end of its access phase.

    A head write carries a head that the period passed through since the last head write and
    covers the completions up to it, which count towards the interrupt when its response
    arrives. Without write-back a completion counts at once.
    """

    def __init__(self, number):
        self.number = number
        self.reset()

    def reset(self):
        self.enable = False
        self.wb = False
        self.size = 0
        self.wb_addr = 0
        self.period = 0
        self.reads = deque()
        self.jobs = deque()
        self.head = 0
        # heads after each completion of the period that no head write covers yet
        self.unwritten = []
        # the same, of the period before the last enable, for a write loaded before it
        self.stale = []
        # completions of the period, those counted towards the interrupt, and completions of
        # jobs of earlier periods
        self.done = 0
        self.counted = 0
        self.old_done = 0

    def start(self):
        self.reads.append(self.period)

    def end(self, job, errors, now):
        if not self.reads:
            errors.append(f"cycle {now}: bench fault, ring {self.number} read ended with none in flight")
            return
        period = self.reads.popleft()
        if job:
            self.jobs.append(period)

    def complete(self, errors, now):
        if not self.jobs:
            errors.append(f"cycle {now}: bench fault, ring {self.number} completion with no job in flight")
            return
        if self.jobs.popleft() != self.period:
            self.old_done += 1
            return
        self.head = 0 if self.head + 1 == self.size else (self.head + 1) & 0xFFFF
        self.done += 1
        if self.wb:
            self.unwritten.append(self.head)
        else:
            self.counted += 1

    def take(self, head):
        """A head write of this ring on the bus: the completions it covers, or None if it may not be."""
        for heads in (self.unwritten, self.stale):
            if head in heads:
                index = len(heads) - 1 - heads[::-1].index(head)
                del heads[:index + 1]
                return index + 1 if heads is self.unwritten else 0
        return None

    def write_ctrl(self, value):
        enable = bool(value & 1)
        if enable and not self.enable:
            self.period += 1
            self.head = 0
            self.stale = self.unwritten
            self.unwritten = []
        self.enable = enable
        self.wb = bool(value & 2)
        if not self.wb:
            self.counted += len(self.unwritten)
            self.unwritten = []


class Peer:
    """Drives the register block's non-APB inputs, plays the head-write path and records the block's requests.

    It plays the job queue's descriptor reads as well (read_start, read_job, read_drop) and
    keeps a RingModel of every ring from the reads, completions and register writes it sees,
    against which it checks each head write. It checks every access phase for the wait
    states that expect_wait gives. A bench subclasses it for the inputs its block alone has:
    the counter pulses, and the decoder's slot view and slot clear answers.
    """

    PULSES = ("job_done_valid", "wr_err_valid", "desc_rd_err_valid", "abort_rsp_valid", "hwb_done_valid")

    def __init__(self, dut, registers, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cnt_ctrl = registers["CNT_CTRL"][0]
        self.cycle = 0
        self.done_queue = []
        self.pulses = []
        self.hwb_latency = 20
        self.hwb_ready_delay = 0
        self.hwb_ready_rate = 1.0
        self.hwb_wait = 0
        self.hwb_error = set()
        self.hwb_requests = []
        self.hwb_pending = []
        self.hwb_responses = []
        self.irq_cycles = []
        self.abort_reqs = []
        self.restarts = []
        self.violations = []
        self.counts = self.zero_counts()
        self.ring_offsets = {name: offset for name, (offset, *_rest) in RING.items()}
        self.models = [RingModel(ring) for ring in range(NUM_RINGS)]
        # descriptor reads of the job queue: (cycle, "start" | "job" | "drop", ring)
        self.read_plan = []
        # a completion due on a ring with no job in flight is first given a read that
        # becomes a job, unless the test drives the reads itself
        self.auto_jobs = True
        self.read_log = []
        # head writes on the bus, as (cycle, ring, head, completions covered, period)
        self.hwb_heads = []
        self.hwb_awaiting = deque()
        self.hwb_ready_fn = None
        self.transfers = []
        self._transfer = None

    def zero_counts(self):
        return []

    def done_index(self):
        return 0

    def drive_counters(self):
        pass

    def count(self):
        pass

    def sample_unit(self):
        pass

    def after_edge(self):
        pass

    def forget(self):
        """A reset abandons every head write in flight and every queued event."""
        self.done_queue.clear()
        self.pulses.clear()
        self.hwb_pending.clear()
        self.read_plan.clear()

    def expect_wait(self, write, addr):
        """Whether an access phase to this register must take a wait state in this cycle."""
        return False

    def access_done(self, write, addr, data, strb):
        """An access completed in this cycle."""

    def drive(self):
        dut = self.dut
        now = self.cycle
        for name in self.PULSES:
            getattr(dut, name).value = 0
        reads = {"start": 0, "job": 0, "drop": 0}
        for entry in [entry for entry in self.read_plan if entry[0] <= now]:
            self.read_plan.remove(entry)
            _, kind, ring = entry
            reads[kind] |= 1 << ring
        if self.done_queue and self.done_queue[0][0] <= now:
            ring = self.done_queue[0][1]
            if self.models[ring].jobs or not self.auto_jobs:
                self.done_queue.pop(0)
                dut.job_done_valid.value = 1
                dut.job_done_ring.value = ring
                dut.job_done_ring_index.value = self.done_index()
            elif not (reads["start"] | reads["job"] | reads["drop"]) >> ring & 1:
                # a read that becomes a job at once, for the completion in the next cycle
                reads["start"] |= 1 << ring
                reads["job"] |= 1 << ring
        dut.read_start.value = reads["start"]
        dut.read_job.value = reads["job"]
        dut.read_drop.value = reads["drop"]
        for entry in list(self.pulses):
            at, name, values = entry
            if at <= now:
                self.pulses.remove(entry)
                getattr(dut, name).value = 1
                for key, value in values.items():
                    getattr(dut, key).value = value
        if self.hwb_ready_fn is not None:
            dut.hwb_ready.value = int(self.hwb_ready_fn(now))
        else:
            dut.hwb_ready.value = int(now >= self.hwb_wait and self.rng.random() < self.hwb_ready_rate)
        if self.hwb_pending and self.hwb_pending[0][0] <= now:
            _, err = self.hwb_pending.pop(0)
            dut.hwb_done_valid.value = 1
            dut.hwb_done_err.value = err
        self.drive_counters()

    def sample(self):
        dut = self.dut
        now = self.cycle
        if not int(dut.rst_n.value):
            for model in self.models:
                model.reset()
            self.hwb_awaiting.clear()
            self._transfer = None
            self.reset_unit()
            return
        self.sample_unit()
        if int(dut.hwb_valid.value) and int(dut.hwb_ready.value):
            index = len(self.hwb_requests)
            addr, head = int(dut.hwb_addr.value), int(dut.hwb_data.value)
            self.hwb_requests.append((now, addr, head))
            self._check_head_write(now, addr, head)
            at = max([now + self.hwb_latency] + [t + 1 for t, _ in self.hwb_pending])
            self.hwb_pending.append((at, int(index in self.hwb_error)))
            self.hwb_wait = now + 1 + self.hwb_ready_delay
        if int(dut.hwb_done_valid.value):
            self.hwb_responses.append(now)
            self._count_responses()
        if int(dut.irq.value):
            self.irq_cycles.append(now)
        if int(dut.abort_req_valid.value):
            self.abort_reqs.append((now, int(dut.abort_req_ring.value), int(dut.abort_req_index.value)))
        restart = int(dut.ring_restart.value)
        if restart:
            self.restarts.append((now, restart))
        self._sample_rings(now)

        access = int(dut.apb_psel.value) and int(dut.apb_penable.value)
        write = int(dut.apb_pwrite.value)
        addr = int(dut.apb_paddr.value)
        ready = int(dut.apb_pready.value)
        if access:
            if self._transfer is None:
                self._transfer = now
            if self.expect_wait(write, addr):
                if ready:
                    self.violations.append(f"cycle {now}: no wait state on {'write' if write else 'read'} "
                                           f"of {addr:#x}")
            elif not ready:
                self.violations.append(f"cycle {now}: wait state on {'write' if write else 'read'} of {addr:#x}")
        self.count()

        # a clear in the cycle of a count wins
        if access and write and addr == self.cnt_ctrl \
                and int(dut.apb_pwdata.value) & 1 and int(dut.apb_pstrb.value) & 1:
            self.counts = self.zero_counts()

        if access and ready:
            data = int(dut.apb_pwdata.value) if write else int(dut.apb_prdata.value)
            strb = int(dut.apb_pstrb.value)
            self.transfers.append((self._transfer, now, write, addr, data))
            self._transfer = None
            self.access_done(write, addr, data, strb)
            if write and 0x100 <= addr < 0x200:
                self._write_ring(addr, data, strb)

    def reset_unit(self):
        pass

    def _check_head_write(self, now, addr, head):
        """A head write carries a head of the period, after the last one written."""
        rings = [model for model in self.models if model.wb_addr == addr]
        if len(rings) > 1:
            rings = [model for model in rings if head in model.unwritten + model.stale] or rings
        if len(rings) != 1:
            self.violations.append(f"cycle {now}: head write to {addr:#x}, which {len(rings)} rings name")
            self.hwb_heads.append((now, None, head, 0, 0))
            self.hwb_awaiting.append((None, 0, 0))
            return
        model = rings[0]
        covered = model.take(head)
        if covered is None:
            self.violations.append(f"cycle {now}: ring {model.number} head write of {head}, which no "
                                   f"completion of the period left unwritten (head {model.head})")
            covered = 0
        self.hwb_heads.append((now, model.number, head, covered, model.period))
        self.hwb_awaiting.append((model.number, covered, model.period))

    def _count_responses(self):
        """A head write's response counts the completions it covers, unless the ring was enabled since."""
        if self.hwb_awaiting:
            ring, covered, period = self.hwb_awaiting.popleft()
            if ring is not None and self.models[ring].period == period:
                self.models[ring].counted += covered

    def _sample_rings(self, now):
        dut = self.dut
        start, job, drop = int(dut.read_start.value), int(dut.read_job.value), int(dut.read_drop.value)
        done = int(dut.job_done_valid.value)
        done_ring = int(dut.job_done_ring.value)
        for model in self.models:
            bit = 1 << model.number
            if start & bit:
                model.start()
                self.read_log.append((now, "start", model.number))
            if (job | drop) & bit:
                if job & drop & bit:
                    self.violations.append(f"cycle {now}: bench fault, ring {model.number} read both a job and "
                                           f"a drop")
                model.end(bool(job & bit), self.violations, now)
                self.read_log.append((now, "job" if job & bit else "drop", model.number))
            if done and done_ring == model.number:
                model.complete(self.violations, now)

    def _write_ring(self, addr, data, strb):
        ring, offset = (addr - 0x100) >> 6, addr & 0x3F
        model = self.models[ring]
        if offset == self.ring_offsets["RING_CTRL"]:
            model.write_ctrl(merge(int(model.enable) | int(model.wb) << 1, data, strb))
        elif offset == self.ring_offsets["RING_SIZE"]:
            model.size = merge(model.size, data, strb) & 0xFFFF
        elif offset == self.ring_offsets["RING_WB_LO"]:
            low = merge(model.wb_addr & 0xFFFF_FFFF, data, strb) & 0xFFFF_FFFC
            model.wb_addr = (model.wb_addr & ~0xFFFF_FFFF) | low
        elif offset == self.ring_offsets["RING_WB_HI"]:
            high = merge(model.wb_addr >> 32, data, strb) & 0xFF
            model.wb_addr = (model.wb_addr & 0xFFFF_FFFF) | high << 32

    async def run(self):
        dut = self.dut
        while True:
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.after_edge()


async def reset(dut, cycles=4):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.apb_pready.value), "PREADY high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def start(dut, peer, inputs=()):
    """Clock, reset and the peer; returns the APB master."""
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    dut.idle.value = 1
    for name in QUIET_INPUTS + ("read_start", "read_job", "read_drop") + tuple(inputs):
        getattr(dut, name).value = 0
    peer.drive()
    await reset(dut)
    cocotb.start_soon(peer.run())
    apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
    apb.return_int = True
    await RisingEdge(dut.clk)
    return apb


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


async def setup_ring(apb, registers, ring, size=8, count=0, timer=0, wb=False, wb_addr=0x12_3456_7890):
    await apb.write(ring_addr(ring, "RING_SIZE"), size)
    await apb.write(ring_addr(ring, "IRQ_COUNT"), count)
    await apb.write(ring_addr(ring, "IRQ_TIMER"), timer)
    await apb.write(ring_addr(ring, "RING_WB_LO"), wb_addr & 0xFFFF_FFFF)
    await apb.write(ring_addr(ring, "RING_WB_HI"), wb_addr >> 32)
    await apb.write(ring_addr(ring, "RING_CTRL"), 1 | (2 if wb else 0))
    offset, _, _, every_irq = registers["IRQ_ENABLE"]
    await apb.write(offset, every_irq)


async def complete(dut, peer, ring, count, gap=3):
    for index in range(count):
        peer.done_queue.append((peer.cycle + 1 + index * gap, ring))
    while peer.done_queue:
        await RisingEdge(dut.clk)
    await wait_cycles(dut, 2)


async def first_access(dut, write, addr, data=0):
    """One APB access whose setup phase is the first cycle after a reset; returns (ready, rdata, slverr)."""
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await wait_cycles(dut, 3)
    dut.rst_n.value = 1
    ready, slverr, rdata = await access(dut, write, addr, data)
    return int(ready), rdata, int(slverr)


async def check_reset_values(dut, apb, registers, errors, where="after reset"):
    for name, (offset, _, value, _) in registers.items():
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


async def check_access_types(dut, apb, peer, registers, errors):
    """Every access type of the map, up to the ring status bits and the halt they leave."""
    rng = random.Random(5)
    rw = [(name, offset, mask) for name, (offset, kind, _, mask) in registers.items() if kind == "RW"]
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
    await apb.write(registers["AGE_LIMIT"][0], 4096)

    # read-only registers keep their value
    for name, (offset, kind, value, _) in registers.items():
        if kind != "RO":
            continue
        await apb.write(offset, 0x5A5A_5A5A)
        got = await read(apb, offset)
        if got != value:
            errors.append(f"{name}: {got:#x} after a write")
    await apb.write(ring_addr(2, "RING_HEAD"), 0x1234)
    if await read(apb, ring_addr(2, "RING_HEAD")):
        errors.append("RING_HEAD written")

    # write-only registers read 0
    for name, (offset, kind, _, _) in registers.items():
        if kind != "WO":
            continue
        await apb.write(offset, 0x7FFF_FFFE)
        if await read(apb, offset):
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


async def check_unmapped(dut, apb, peer, registers, unmapped, errors):
    await apb.write(registers["AGE_LIMIT"][0], 0x1234)
    for offset in unmapped:
        await apb.write(offset, 0xFFFF_FFFF, error_expected=True)
        got = await read(apb, offset, error=True)
        if got:
            errors.append(f"{offset:#x}: read {got:#x} with PSLVERR")
    if await read(apb, registers["AGE_LIMIT"][0]) != 0x1234:
        errors.append("an unmapped write changed AGE_LIMIT")
    for offset, *_ in registers.values():
        await read(apb, offset)
    if int(dut.irq.value) or int(dut.ring_enable.value) or int(dut.enable.value) or peer.abort_reqs:
        errors.append("an unmapped write had an effect")


async def check_doorbell(dut, apb, registers, ring, errors):
    irq_status = registers["IRQ_STATUS"][0]
    every_irq = registers["IRQ_ENABLE"][3]
    await setup_ring(apb, registers, ring, size=8)
    await apb.write(ring_addr(ring, "RING_TAIL"), 7)
    await wait_cycles(dut, 2)
    tail = (int(dut.ring_tail.value) >> (16 * ring)) & 0xFFFF
    if tail != 7:
        errors.append(f"ring {ring} tail output {tail}")
    if await read(apb, irq_status):
        errors.append(f"ring {ring} interrupt on a good doorbell")
    await apb.write(ring_addr(ring, "RING_TAIL"), 8)
    if await read(apb, ring_addr(ring, "RING_TAIL")) != 7:
        errors.append(f"ring {ring} out-of-range tail taken")
    if await read(apb, ring_addr(ring, "RING_STATUS")) != 0x2:
        errors.append(f"ring {ring} tail_err not set")
    if await read(apb, irq_status) != 1 << (4 + ring):
        errors.append(f"ring {ring} error interrupt not set")
    await wait_cycles(dut, 2)
    if not int(dut.irq.value):
        errors.append(f"ring {ring} o_irq low")
    if int(dut.ring_halted.value):
        errors.append(f"ring {ring} halted by a tail error")
    await apb.write(ring_addr(ring, "RING_STATUS"), 0x2)
    await apb.write(irq_status, every_irq)
    await wait_cycles(dut, 3)
    if int(dut.irq.value):
        errors.append(f"ring {ring} o_irq stays high after the clear")
    await apb.write(ring_addr(ring, "RING_TAIL"), 0xFFFF, strb=0b0010)
    if await read(apb, ring_addr(ring, "RING_TAIL")) != 7:
        errors.append(f"ring {ring} partial doorbell above the size taken")
    await apb.write(ring_addr(ring, "RING_STATUS"), 0x2)
    await apb.write(irq_status, every_irq)


async def check_coalescing_count(dut, apb, peer, registers, ring, group, errors):
    """Two groups of IRQ_COUNT completions on a ring of five entries, then IRQ_COUNT 0."""
    irq_status = registers["IRQ_STATUS"][0]
    await setup_ring(apb, registers, ring, size=5, count=group)
    await complete(dut, peer, ring, group - 1)
    if await read(apb, irq_status):
        errors.append(f"ring {ring} interrupt before IRQ_COUNT completions")
    if await read(apb, ring_addr(ring, "RING_HEAD")) != (group - 1) % 5:
        errors.append(f"ring {ring} head not advanced")
    await complete(dut, peer, ring, 1)
    if await read(apb, irq_status) != 1 << ring:
        errors.append(f"ring {ring} no interrupt at IRQ_COUNT completions")
    await wait_cycles(dut, 1)
    if not int(dut.irq.value):
        errors.append(f"ring {ring} o_irq low with an enabled bit set")
    await apb.write(irq_status, 1 << ring)
    await complete(dut, peer, ring, group - 1)
    if await read(apb, ring_addr(ring, "RING_HEAD")) != (2 * group - 1) % 5:
        errors.append(f"ring {ring} head did not wrap at RING_SIZE in the second group")
    if await read(apb, irq_status):
        errors.append(f"ring {ring} the count was not reset when the bit was set")
    await complete(dut, peer, ring, 1)
    if await read(apb, irq_status) != 1 << ring:
        errors.append(f"ring {ring} no interrupt at the second group")
    if await read(apb, ring_addr(ring, "RING_HEAD")) != (2 * group) % 5:
        errors.append(f"ring {ring} head did not wrap at RING_SIZE")
    await apb.write(ring_addr(ring, "IRQ_COUNT"), 0)
    await apb.write(irq_status, 1 << ring)
    await complete(dut, peer, ring, 1)
    if await read(apb, irq_status) != 1 << ring:
        errors.append(f"ring {ring} IRQ_COUNT 0 does not signal every completion")
    await apb.write(irq_status, 1 << ring)


async def check_coalescing_timer(dut, apb, peer, registers, ring, timer, status_probe, errors):
    """One completion short of IRQ_COUNT must raise the ring's bit IRQ_TIMER cycles later."""
    irq_status = registers["IRQ_STATUS"][0]
    await setup_ring(apb, registers, ring, size=100, count=50, timer=timer)
    peer.done_queue.append((peer.cycle + 2, ring))
    done_at = None
    set_at = None
    for _ in range(timer + 40):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if done_at is None and int(dut.job_done_valid.value):
            done_at = peer.cycle
        if set_at is None and int(status_probe.value) & (1 << ring):
            set_at = peer.cycle
    if done_at is None or set_at is None:
        errors.append(f"ring {ring} completion at {done_at}, interrupt at {set_at}")
    elif not timer <= set_at - done_at <= timer + 2:
        errors.append(f"ring {ring} interrupt {set_at - done_at} cycles after the completion, IRQ_TIMER {timer}")
    await RisingEdge(dut.clk)
    await apb.write(irq_status, 1 << ring)
    await wait_cycles(dut, 2 * timer)
    if await read(apb, irq_status):
        errors.append(f"ring {ring} timer fired with nothing pending")
    await apb.write(ring_addr(ring, "RING_CTRL"), 0)


async def interrupt_cycles(dut, peer, status_probe, cycles):
    """The first cycle in which each ring's IRQ_STATUS bit is seen set."""
    set_at = {}
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        status = int(status_probe.value)
        for ring in range(NUM_RINGS):
            if status >> ring & 1 and ring not in set_at:
                set_at[ring] = peer.cycle
    return set_at


def check_head_writes(peer, set_at, last_heads, errors):
    """Each interrupt follows the response of the head write that covers its last completion.

    last_heads maps a ring to its write-back address and the head its last completion leaves.
    """
    requests = peer.hwb_requests
    responses = peer.hwb_responses
    for ring, (address, last) in last_heads.items():
        covering = [index for index, (_, addr, head) in enumerate(requests) if addr == address and head == last]
        if not covering or covering[0] >= len(responses) or ring not in set_at:
            errors.append(f"ring {ring}: no covering head write or no interrupt")
        elif set_at[ring] <= responses[covering[0]]:
            errors.append(f"ring {ring}: interrupt at {set_at[ring]}, head write response at {responses[covering[0]]}")
        heads = [head for _, addr, head in requests if addr == address]
        if not heads or heads != sorted(heads) or heads[-1] != last:
            errors.append(f"ring {ring}: heads written {heads}")


async def check_head_write_error(dut, apb, peer, registers, errors):
    """A failing head write halts ring 1 alone and raises its error and completion bits."""
    irq_status = registers["IRQ_STATUS"][0]
    await apb.write(ring_addr(1, "IRQ_COUNT"), 1)
    await apb.write(irq_status, registers["IRQ_ENABLE"][3])
    peer.hwb_error.add(len(peer.hwb_requests))
    await complete(dut, peer, 1, 1)
    await wait_cycles(dut, 400)
    if await read(apb, ring_addr(1, "RING_STATUS")) != 0x9:
        errors.append("head write error not reported in RING_STATUS")
    if int(dut.ring_halted.value) != 2:
        errors.append(f"halted rings {int(dut.ring_halted.value):#x}, expected ring 1")
    if await read(apb, irq_status) != (1 << 5) | (1 << 1):
        errors.append("error and completion bits after a failed head write")


async def halt_ring(dut, apb, peer, registers, ring):
    """Two completions on the ring, then a descriptor read error that halts it."""
    await setup_ring(apb, registers, ring, size=8)
    await apb.write(ring_addr(ring, "RING_TAIL"), 5)
    await complete(dut, peer, ring, 2)
    peer.pulses.append((peer.cycle, "desc_rd_err_valid", {"desc_rd_err_ring": ring}))
    await wait_cycles(dut, 3)


async def check_restart(dut, apb, peer, ring, halted, errors):
    """Disables and re-enables a halted ring; halted is the mask of rings that must stay halted after it."""
    await apb.write(ring_addr(ring, "RING_CTRL"), 0)
    if not int(dut.ring_halted.value) >> ring & 1:
        errors.append("disable cleared the halt")
    restarts = len(peer.restarts)
    await apb.write(ring_addr(ring, "RING_CTRL"), 1)
    await wait_cycles(dut, 2)
    if len(peer.restarts) != restarts + 1 or peer.restarts[-1][1] != 1 << ring:
        errors.append(f"restart pulses {peer.restarts}")
    if int(dut.ring_halted.value) != halted:
        errors.append(f"halted rings {int(dut.ring_halted.value):#x} after re-enable, expected {halted:#x}")
    for name in ("RING_HEAD", "RING_TAIL"):
        if await read(apb, ring_addr(ring, name)):
            errors.append(f"{name} not reset by enable")
    base = 0xAB_CDEF_0040
    await apb.write(ring_addr(ring, "RING_BASE_LO"), base & 0xFFFF_FFFF)
    await apb.write(ring_addr(ring, "RING_BASE_HI"), base >> 32)
    await wait_cycles(dut, 2)
    if (int(dut.ring_base.value) >> (ADDR_W * ring)) & ((1 << ADDR_W) - 1) != base:
        errors.append("ring base output")


async def check_abort_command(dut, apb, peer, registers, errors):
    abort = registers["ABORT"][0]
    abort_status = registers["ABORT_STATUS"][0]
    await apb.write(abort, (1 << 31) | (2 << 16) | 0x1234)
    await apb.write(abort, (1 << 31) | (1 << 16) | 0x0055)
    status = await read(apb, abort_status)
    if status != 1:
        errors.append(f"ABORT_STATUS {status:#x} while busy")
    if [(r, i) for _, r, i in peer.abort_reqs] != [(2, 0x1234)]:
        errors.append(f"abort requests {peer.abort_reqs}")
    peer.pulses.append((peer.cycle, "abort_rsp_valid", {"abort_rsp_found": 1}))
    await wait_cycles(dut, 3)
    if await read(apb, abort_status) != 0x6:
        errors.append("ABORT_STATUS after a found abort")
    await apb.write(abort, 0x0001_0007)
    if len(peer.abort_reqs) != 1:
        errors.append("abort without start bit")
    await apb.write(abort, (1 << 31) | (3 << 16) | 7)
    if await read(apb, abort_status) != 1:
        errors.append("second abort not busy")
    peer.pulses.append((peer.cycle, "abort_rsp_valid", {"abort_rsp_found": 0}))
    await wait_cycles(dut, 3)
    if await read(apb, abort_status) != 0x4:
        errors.append("ABORT_STATUS after an abort that found nothing")
    if [(r, i) for _, r, i in peer.abort_reqs] != [(2, 0x1234), (3, 7)]:
        errors.append(f"abort requests {peer.abort_reqs}")


async def check_first_write(dut, apb, registers, errors):
    """A write of CTRL whose setup phase is the first cycle after a reset that follows register writes."""
    await apb.write(registers["AGE_LIMIT"][0], 77)
    await setup_ring(apb, registers, 0, size=4)
    ready, _, slverr = await first_access(dut, True, registers["CTRL"][0], 1)
    if not ready or slverr:
        errors.append("first write after reset not completed")
    await RisingEdge(dut.clk)
    if not int(dut.enable.value):
        errors.append("write in the first access after reset lost")
    if await read(apb, registers["AGE_LIMIT"][0]) != 4096:
        errors.append("AGE_LIMIT not reset")
    if await read(apb, ring_addr(0, "RING_SIZE")) or int(dut.ring_enable.value):
        errors.append("ring registers not reset")


async def run_events(dut, peer, plan, settle=4):
    """Drives reads, completions and write errors at cycle offsets from now, then waits for them.

    plan holds (offset, kind, ring): kind "start", "job" or "drop" for a descriptor read,
    "done" for a completion and "wr_err" for a write error response.
    """
    now = peer.cycle
    for offset, kind, ring in plan:
        at = now + 1 + offset
        if kind == "done":
            peer.done_queue.append((at, ring))
        elif kind == "wr_err":
            peer.pulses.append((at, "wr_err_valid", {"wr_err_ring": ring}))
        else:
            peer.read_plan.append((at, kind, ring))
    peer.done_queue.sort()
    while peer.done_queue or peer.read_plan or peer.pulses:
        await RisingEdge(dut.clk)
    await wait_cycles(dut, settle)


class Coalescing:
    """A ring completion bit of IRQ_STATUS by the interface chapter, from the completions counted.

    update() is called at quiet points, after IRQ_TIMER cycles without a completion.
    """

    def __init__(self, model, count, timer):
        self.model = model
        self.threshold = max(count, 1)
        self.timer = timer
        self.seen = model.counted
        self.pending = 0
        self.bit = False

    def update(self):
        for _ in range(self.model.counted - self.seen):
            self.pending += 1
            if self.pending >= self.threshold:
                self.bit, self.pending = True, 0
        self.seen = self.model.counted
        if self.timer and self.pending:
            self.bit, self.pending = True, 0

    def enable(self):
        self.update()
        self.pending = 0


async def check_ring_periods(dut, apb, peer, registers, ring, wb, count, timer, errors):
    """Completions around two re-enables of a ring, with reads and jobs of earlier periods in flight.

    Period 1 starts five reads, three of which become jobs, and completes one. The ring is
    disabled and a second job completes. Enabled again (period 2), an earlier read becomes a
    job and the other is dropped, and two reads of period 2 start. One earlier job completes,
    and the ring is enabled a third time while jobs of periods 1 and 2 still run and a read
    of period 2 is in flight. Only the two jobs of period 3 move the head and the head
    write-back and count towards the interrupt. RING_HEAD, every head write and the
    completion bit are checked against the ring model at each step.
    """
    irq_status = registers["IRQ_STATUS"][0]
    model = peer.models[ring]
    peer.auto_jobs = False
    wb_addr = 0x40_0000_1000 + 0x100 * ring
    ctrl = 2 if wb else 0
    quiet = peer.hwb_latency + timer + 12
    await setup_ring(apb, registers, ring, size=8, count=count, timer=timer, wb=wb, wb_addr=wb_addr)
    bits = Coalescing(model, count, timer)

    async def check(step, head, writes, bit):
        await wait_cycles(dut, quiet)
        bits.update()
        got = await read(apb, ring_addr(ring, "RING_HEAD"))
        if got != model.head or got != head:
            errors.append(f"ring {ring} {step}: RING_HEAD {got}, model {model.head}, expected {head}")
        heads = [entry[2] for entry in peer.hwb_heads if entry[1] == ring]
        if heads != (writes if wb else []):
            errors.append(f"ring {ring} {step}: heads written {heads}, expected {writes if wb else []}")
        got = await read(apb, irq_status) >> ring & 1
        if got != int(bits.bit) or got != bit:
            errors.append(f"ring {ring} {step}: completion bit {got}, model {int(bits.bit)}, expected {bit}")
        if got:
            await apb.write(irq_status, 1 << ring)
            bits.bit = False

    async def enable_again(step):
        await apb.write(ring_addr(ring, "RING_CTRL"), ctrl)
        await wait_cycles(dut, 3)
        await apb.write(ring_addr(ring, "RING_CTRL"), ctrl | 1)
        bits.enable()
        if await read(apb, ring_addr(ring, "RING_HEAD")):
            errors.append(f"ring {ring} {step}: RING_HEAD not 0 after the enable")

    # period 1: reads r1 to r5, jobs j1 to j3, j1 completes
    await run_events(dut, peer, [(0, "start", ring), (1, "start", ring), (2, "start", ring), (2, "job", ring),
                                 (3, "start", ring), (3, "job", ring), (4, "start", ring), (5, "job", ring),
                                 (8, "done", ring)])
    await check("period 1", 1, [1], int(count <= 1 or bool(timer)))

    # disabled: j2 completes, still of the period
    await apb.write(ring_addr(ring, "RING_CTRL"), ctrl)
    await run_events(dut, peer, [(2, "done", ring)])
    await check("disabled", 2, [1, 2], int(count <= 2 or bool(timer)))

    # period 2: r4 becomes j4 and r5 is dropped, r6 and r7 start, r6 becomes j6, j3 completes
    await apb.write(ring_addr(ring, "RING_CTRL"), ctrl | 1)
    bits.enable()
    await run_events(dut, peer, [(0, "job", ring), (1, "drop", ring), (2, "start", ring), (3, "start", ring),
                                 (5, "job", ring), (7, "done", ring)])
    await check("period 2", 0, [1, 2], 0)

    # period 3, with j4 of period 1, j6 of period 2 and the read r7 of period 2 in flight
    await enable_again("period 3")
    await run_events(dut, peer, [(0, "job", ring), (1, "start", ring), (2, "start", ring), (3, "job", ring),
                                 (4, "job", ring), (6, "done", ring), (8, "done", ring), (10, "done", ring)])
    await check("period 3, earlier jobs done", 0, [1, 2], 0)
    await run_events(dut, peer, [(0, "done", ring)])
    await check("period 3, first job", 1, [1, 2, 1], int(count <= 1 or bool(timer)))
    await run_events(dut, peer, [(0, "done", ring)])
    await check("period 3, second job", 2, [1, 2, 1, 2], int(count <= 2 or bool(timer)))
    if model.old_done != 4 or model.jobs or model.reads:
        errors.append(f"ring {ring}: {model.old_done} earlier completions, {len(model.jobs)} jobs and "
                      f"{len(model.reads)} reads left, expected 4, 0 and 0")
    await apb.write(ring_addr(ring, "RING_CTRL"), 0)
    peer.auto_jobs = True


async def check_earlier_write_error(dut, apb, peer, registers, ring, errors):
    """A write error of a job fetched before the last enable halts the ring and sets wr_err."""
    irq_status = registers["IRQ_STATUS"][0]
    model = peer.models[ring]
    peer.auto_jobs = False
    await setup_ring(apb, registers, ring, size=8, count=1, wb=True, wb_addr=0x22_0000_0040)
    await apb.write(ring_addr(ring, "RING_TAIL"), 5)
    await run_events(dut, peer, [(0, "start", ring), (1, "start", ring), (1, "job", ring), (2, "job", ring)])
    await apb.write(ring_addr(ring, "RING_CTRL"), 0)
    await apb.write(ring_addr(ring, "RING_CTRL"), 3)
    await apb.write(ring_addr(ring, "RING_TAIL"), 3)
    await wait_cycles(dut, 2)
    if int(dut.ring_halted.value) >> ring & 1:
        errors.append(f"ring {ring} halted after the enable")
    requests = len(peer.hwb_requests)

    # the first earlier job's output write fails, then both earlier jobs complete
    await run_events(dut, peer, [(0, "wr_err", ring), (4, "done", ring), (6, "done", ring)], settle=40)
    got = await read(apb, ring_addr(ring, "RING_STATUS"))
    if got != 0x9:
        errors.append(f"ring {ring} RING_STATUS {got:#x} after an earlier job's write error, expected 0x9")
    if not int(dut.ring_halted.value) >> ring & 1:
        errors.append(f"ring {ring} not halted by an earlier job's write error")
    got = await read(apb, irq_status)
    if got & (0x11 << ring) != 0x10 << ring:
        errors.append(f"IRQ_STATUS {got:#x}, expected ring {ring}'s error bit alone")
    if await read(apb, ring_addr(ring, "RING_HEAD")) or model.head or len(peer.hwb_requests) != requests:
        errors.append(f"ring {ring}: earlier jobs moved the head or wrote it back")
    if await read(apb, ring_addr(ring, "RING_TAIL")) != 3:
        errors.append(f"ring {ring}: tail lost by the halt")

    # the next enable clears the halt, and a job of the new period completes as usual
    await apb.write(ring_addr(ring, "RING_CTRL"), 0)
    await apb.write(ring_addr(ring, "RING_CTRL"), 3)
    await apb.write(irq_status, 0x11 << ring)
    await run_events(dut, peer, [(0, "start", ring), (1, "job", ring), (3, "done", ring)], settle=40)
    if await read(apb, ring_addr(ring, "RING_STATUS")) != 0x8:
        errors.append(f"ring {ring} RING_STATUS after re-enable, expected wr_err alone")
    if await read(apb, ring_addr(ring, "RING_HEAD")) != 1 or await read(apb, irq_status) & (0x11 << ring) != 1 << ring:
        errors.append(f"ring {ring}: the new period's completion not counted after the halt")
    await apb.write(ring_addr(ring, "RING_CTRL"), 0)
    await apb.write(ring_addr(ring, "RING_STATUS"), 0xE)
    await apb.write(irq_status, 0x11 << ring)
    peer.auto_jobs = True


async def check_head_write_at_enable(dut, apb, peer, registers, ring, errors):
    """An earlier job's completion swept across the enable, with the head write-back kept on while disabled.

    The ring is disabled with RING_CTRL = 2, so the head write-back stays on, and a job of the
    period completes at offsets -4 to +1 cycles from the access phase of the enable's write,
    which is driven by hand. Whatever the head write of that completion does, no completion of
    the new period has happened, so the ring's completion bit must stay clear.
    """
    irq_status = registers["IRQ_STATUS"][0]
    model = peer.models[ring]
    peer.auto_jobs = False
    ctrl = ring_addr(ring, "RING_CTRL")
    lead = 8
    for offset in range(-4, 2):
        await setup_ring(apb, registers, ring, size=8, count=1, wb=True, wb_addr=0x33_0000_0100)
        await run_events(dut, peer, [(0, "start", ring), (1, "job", ring)])
        await apb.write(ctrl, 2)
        await apb.write(irq_status, registers["IRQ_ENABLE"][3])
        await ReadOnly()
        now = peer.cycle
        peer.done_queue.append((now + lead + offset, ring))
        for _ in range(lead - 1):
            await RisingEdge(dut.clk)
        await access(dut, True, ctrl, 3)
        enabled = [begin for begin, _, write, addr, data in peer.transfers if write and addr == ctrl and data == 3]
        await wait_cycles(dut, peer.hwb_latency + 20)
        status = await read(apb, irq_status)
        head = await read(apb, ring_addr(ring, "RING_HEAD"))
        if enabled[-1] != now + lead:
            errors.append(f"offset {offset}: enable written in cycle {enabled[-1]}, planned {now + lead}")
        if status >> ring & 1 or head != model.head or head:
            errors.append(f"ring {ring}, completion {offset} cycles from the enable: completion bit "
                          f"{status >> ring & 1}, RING_HEAD {head}, expected 0 and 0")
        await apb.write(ctrl, 0)
        await apb.write(irq_status, registers["IRQ_ENABLE"][3])
    peer.auto_jobs = True
