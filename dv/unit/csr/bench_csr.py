import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env import csr_bench
from env.csr_bench import (check_abort_command, check_access_types, check_coalescing_count, check_coalescing_timer,
                           check_doorbell, check_earlier_write_error, check_first_write, check_head_write_at_enable,
                           check_head_write_error,
                           check_head_writes, check_reset_values, check_restart, check_ring_periods, check_unmapped,
                           complete, finish, halt_ring, interrupt_cycles, read, setup_ring, wait_cycles)

NUM_CORES = 4

# offset, access, reset value, writable bits (register map of the interface chapter)
GLOBAL = {
    "ID": (0x000, "RO", 0x4254_4C44, 0),
    "VERSION": (0x004, "RO", 0x0001_0001, 0),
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
    "PACK_CTRL": (0x03C, "RW", 0x31, 0x31),
}
COUNTERS = ("BUSY_CYCLES", "ITERATIONS", "BLOCKS", "PACKS")
UNMAPPED = (0x040, 0x07C, 0x0C0, 0x0FC, 0x12C, 0x13C, 0x1EC, 0x200, 0x400, 0x8000, 0xFFFC,
            0x001, 0x00A, 0x103)
SLOT_INPUTS = ("slot_state", "slot_gen", "slot_rec_valid", "slot_rec_c", "slot_rec_ncb", "slot_rec_fmt",
               "slot_rec_scale", "harq_err_slot")
# slot view of an unused slot: state, generation, record valid, C, Ncb, format and scale
EMPTY_VIEW = (3, 0, 0, 0, 0, 0, 0)


def reg(name):
    return GLOBAL[name][0]


def counter_addr(core, index):
    return 0x080 + 0x10 * core + 4 * index


SLOT_CLEARS = 4
# cycles from a clear pulse to the HARQ unit's answer in the top with no job in flight: the
# clear queue's register, the slot table's take and the five cycles to the software view
CLEAR_DELAY = 6


def cleared(view):
    """A slot after a clear: EMPTY at the next generation, the record cleared."""
    return (0, (view[1] + 1) & 0x7F, 0, 0, 0, 0, 0)


class DecoderPeer(csr_bench.Peer):
    """Adds the decoder's slot view, HARQ errors and per-core counter pulses to the common peer.

    It plays the HARQ unit's side of a slot clear: each clear pulse is answered on
    i_slot_clear_done after clear_delay cycles, one answer per cycle and in order, or not
    until hold_answers is cleared. The answer applies the clear to the slot table, whose view
    is shown one cycle after SLOT_SEL. From the completed SLOT_CMD writes and the answers it
    expects the wait states of the interface chapter: a SLOT_CMD write waits while four clears
    are unanswered, a read of SLOT_INFO or SLOT_RECORD while any is.
    """

    PULSES = csr_bench.Peer.PULSES + ("harq_err_valid", "slot_clear_done")

    def __init__(self, dut):
        super().__init__(dut, GLOBAL)
        self.slots = {}
        self.sel = 0
        self.slot_clears = []
        self.clear_delay = CLEAR_DELAY
        self.hold_answers = False
        self.answer_queue = deque()
        self.answers = []
        self.answering = None
        self.clear_writes = 0
        self.pulses_due = deque()
        self.busy = 0
        self.iter_pulse = 0
        self.block_pulse = 0
        self.pack_start = 0

    def outstanding(self):
        """Clears written in earlier cycles that the HARQ unit has not answered in an earlier cycle."""
        return self.clear_writes - sum(1 for cycle, _ in self.answers if cycle < self.cycle)

    def view(self, slot):
        return self.slots.get(slot, EMPTY_VIEW)

    def zero_counts(self):
        return [[0] * len(COUNTERS) for _ in range(NUM_CORES)]

    def reset_unit(self):
        self.answer_queue.clear()
        self.pulses_due.clear()
        self.answering = None
        self.clear_writes = len(self.answers)

    def drive_counters(self):
        dut = self.dut
        dut.core_busy.value = self.busy
        dut.core_iter_pulse.value = self.iter_pulse
        dut.core_block_pulse.value = self.block_pulse
        dut.core_pack_start.value = self.pack_start

        # the answer of the oldest clear, and the slot view with it applied
        self.answering = None
        if self.answer_queue and not self.hold_answers and self.answer_queue[0][0] <= self.cycle:
            _, slot = self.answer_queue.popleft()
            self.slots[slot] = cleared(self.view(slot))
            self.answering = slot
            dut.slot_clear_done.value = 1
        state, gen, valid, c, ncb, fmt, scale = self.view(self.sel)
        dut.slot_state.value = state
        dut.slot_gen.value = gen
        dut.slot_rec_valid.value = valid
        dut.slot_rec_c.value = c
        dut.slot_rec_ncb.value = ncb
        dut.slot_rec_fmt.value = fmt
        dut.slot_rec_scale.value = scale

    def expect_wait(self, write, addr):
        if write:
            return addr == reg("SLOT_CMD") and self.outstanding() >= SLOT_CLEARS
        return addr in (reg("SLOT_INFO"), reg("SLOT_RECORD")) and self.outstanding() > 0

    def access_done(self, write, addr, data, strb):
        if write and addr == reg("SLOT_CMD") and data & strb & 1:
            self.clear_writes += 1
            self.pulses_due.append(self.cycle + 1)

    def sample_unit(self):
        dut = self.dut
        now = self.cycle
        if self.answering is not None:
            self.answers.append((now, self.answering))
        self.sel = int(dut.slot_sel.value)
        if self.outstanding() > SLOT_CLEARS:
            self.violations.append(f"cycle {now}: {self.outstanding()} clears unanswered")
        due = self.pulses_due[0] if self.pulses_due else None
        if int(dut.slot_clear_valid.value):
            slot = int(dut.slot_clear_slot.value)
            self.slot_clears.append((now, slot))
            if due != now:
                self.violations.append(f"cycle {now}: clear pulse of slot {slot:#x}, expected one at {due}")
            else:
                self.pulses_due.popleft()
            at = max([now + self.clear_delay] + [entry[0] + 1 for entry in self.answer_queue])
            self.answer_queue.append((at, slot))
        elif due is not None and due <= now:
            self.pulses_due.popleft()
            self.violations.append(f"cycle {now}: clear pulse lost, due at {due}")

    def count(self):
        dut = self.dut
        pulses = (int(dut.core_busy.value), int(dut.core_iter_pulse.value), int(dut.core_block_pulse.value),
                  int(dut.core_pack_start.value))
        for core in range(NUM_CORES):
            for index in range(len(COUNTERS)):
                self.counts[core][index] += (pulses[index] >> core) & 1


async def start(dut):
    peer = DecoderPeer(dut)
    apb = await csr_bench.start(dut, peer, SLOT_INPUTS)
    return apb, peer


@cocotb.test()
async def test_reset_values(dut):
    apb, peer = await start(dut)
    errors = []
    await check_reset_values(dut, apb, GLOBAL, errors)
    for core in range(NUM_CORES):
        for index, name in enumerate(COUNTERS):
            got = await read(apb, counter_addr(core, index))
            if got:
                errors.append(f"core {core} {name}: {got:#x}")
    finish(peer, errors)


@cocotb.test()
async def test_access_types(dut):
    apb, peer = await start(dut)
    errors = []
    await check_access_types(dut, apb, peer, GLOBAL, errors)

    # interrupt status and the HARQ error record
    peer.pulses.append((peer.cycle, "harq_err_valid", {"harq_err_slot": 0x42}))
    await wait_cycles(dut, 3)
    got = await read(apb, reg("IRQ_STATUS"))
    if got != 0x1F0:
        errors.append(f"IRQ_STATUS {got:#x}, expected 0x1f0")
    await apb.write(reg("IRQ_STATUS"), 0x0A0)
    got = await read(apb, reg("IRQ_STATUS"))
    if got != 0x150:
        errors.append(f"IRQ_STATUS {got:#x} after clearing 0xa0")
    got = await read(apb, reg("HARQ_ERR"))
    if got != 0x4201:
        errors.append(f"HARQ_ERR {got:#x}")
    peer.pulses.append((peer.cycle, "harq_err_valid", {"harq_err_slot": 0x17}))
    await wait_cycles(dut, 3)
    if await read(apb, reg("HARQ_ERR")) != 0x4201:
        errors.append("HARQ_ERR did not keep the first slot")
    await apb.write(reg("HARQ_ERR"), 1)
    if await read(apb, reg("HARQ_ERR")) != 0:
        errors.append("HARQ_ERR not cleared")
    got = await read(apb, reg("STATUS"))
    if got != 0xF1:
        errors.append(f"STATUS {got:#x}, expected all rings halted and idle")

    # slot view and command
    peer.slots[0x33] = (2, 0x15, 1, 0x98, 0x6100, 0, 0)
    await apb.write(reg("SLOT_SEL"), 0x33)
    await wait_cycles(dut, 2)
    if int(dut.slot_sel.value) != 0x33:
        errors.append("slot select not driven")
    got = await read(apb, reg("SLOT_INFO"))
    if got != (1 << 16) | (0x15 << 8) | 2:
        errors.append(f"SLOT_INFO {got:#x}")
    got = await read(apb, reg("SLOT_RECORD"))
    if got != (0x6100 << 16) | 0x98:
        errors.append(f"SLOT_RECORD {got:#x}")
    await apb.write(reg("SLOT_CMD"), 1)
    await apb.write(reg("SLOT_CMD"), 0)
    await wait_cycles(dut, 2)
    if [slot for _, slot in peer.slot_clears] != [0x33]:
        errors.append(f"slot clears {peer.slot_clears}")

    # the generation fills bits 14:8
    peer.slots[0x34] = (1, 0x7F, 0, 0, 0, 0, 0)
    await apb.write(reg("SLOT_SEL"), 0x34)
    await wait_cycles(dut, 2)
    got = await read(apb, reg("SLOT_INFO"))
    if got != (0x7F << 8) | 1:
        errors.append(f"SLOT_INFO {got:#x} for generation 0x7f")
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
    await check_doorbell(dut, apb, GLOBAL, 1, errors)
    finish(peer, errors)


@cocotb.test()
async def test_coalescing_count(dut):
    apb, peer = await start(dut)
    errors = []
    await check_coalescing_count(dut, apb, peer, GLOBAL, 2, 4, errors)
    finish(peer, errors)


@cocotb.test()
async def test_coalescing_timer(dut):
    apb, peer = await start(dut)
    errors = []
    await check_coalescing_timer(dut, apb, peer, GLOBAL, 3, 60, dut.dut.irq_status_r, errors)
    finish(peer, errors)


@cocotb.test()
async def test_head_write_order(dut):
    apb, peer = await start(dut)
    errors = []
    peer.hwb_latency = 300
    peer.hwb_ready_delay = 3
    await setup_ring(apb, GLOBAL, 0, size=16, count=3, wb=True, wb_addr=0x12_3456_7890)
    await setup_ring(apb, GLOBAL, 1, size=16, count=1, wb=True, wb_addr=0x00_0000_1000)
    await complete(dut, peer, 0, 3, gap=1)
    await complete(dut, peer, 1, 1)
    set_at = await interrupt_cycles(dut, peer, dut.dut.irq_status_r, 700)
    check_head_writes(peer, set_at, {0: (0x12_3456_7890, 3), 1: (0x1000, 1)}, errors)
    requests = peer.hwb_requests
    if not requests or requests[0][1] != 0x12_3456_7890 or 0x1000 not in [r[1] for r in requests]:
        errors.append(f"head write addresses {[hex(r[1]) for r in requests]}")
    status = await read(apb, reg("IRQ_STATUS"))
    if status != 0x3:
        errors.append(f"IRQ_STATUS {status:#x}, expected both rings")
    await check_head_write_error(dut, apb, peer, GLOBAL, errors)
    finish(peer, errors)


@cocotb.test()
async def test_ring_enable(dut):
    apb, peer = await start(dut)
    errors = []
    await halt_ring(dut, apb, peer, GLOBAL, 2)
    if not int(dut.ring_halted.value) & 4:
        errors.append("descriptor read error did not halt")
    await check_restart(dut, apb, peer, 2, 0, errors)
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
    peer.busy = 0b0101
    peer.iter_pulse = 0b0010
    await wait_cycles(dut, 10)
    peer.busy = 0
    peer.iter_pulse = 0
    await wait_cycles(dut, 3)
    values = [[await read(apb, counter_addr(core, index)) for index in range(len(COUNTERS))]
              for core in range(NUM_CORES)]
    if values != peer.counts or values[0][0] < 9:
        errors.append(f"counters {values}, expected {peer.counts}")

    # a clear in the cycle of a count wins
    peer.block_pulse = 0b1000
    await apb.write(reg("CNT_CTRL"), 1)
    peer.block_pulse = 0
    await wait_cycles(dut, 2)
    after = await read(apb, counter_addr(3, 2))
    if after != peer.counts[3][2]:
        errors.append(f"BLOCKS {after} after a clear under counting, expected {peer.counts[3][2]}")
    if await read(apb, counter_addr(0, 0)):
        errors.append("clear missed BUSY_CYCLES")
    finish(peer, errors)


def pack_fields(value):
    """PACK_CTRL as the interface chapter gives it: enable in bit 0, log2 of the most slots in 5:4."""
    return value & 1, (value >> 4) & 3


@cocotb.test()
async def test_pack_ctrl(dut):
    apb, peer = await start(dut)
    errors = []
    if (int(dut.pack_enable.value), int(dut.pack_max_log.value)) != (1, 3):
        errors.append("packing outputs not at enable 1, 8 slots after reset")
    if await read(apb, reg("PACK_CTRL")) != 0x31:
        errors.append("PACK_CTRL not 0x31 after reset")

    # every field value, with the reserved bits set in the write
    for value in (0x00, 0x01, 0x10, 0x21, 0x30, 0x31, 0xFFFF_FFCE, 0xFFFF_FFFF):
        await apb.write(reg("PACK_CTRL"), value)
        await wait_cycles(dut, 1)
        enable, max_log = pack_fields(value)
        got = await read(apb, reg("PACK_CTRL"))
        if got != (max_log << 4) | enable:
            errors.append(f"PACK_CTRL wrote {value:#x}, read {got:#x}")
        outputs = (int(dut.pack_enable.value), int(dut.pack_max_log.value))
        if outputs != (enable, max_log):
            errors.append(f"PACK_CTRL {value:#x}: outputs {outputs}, expected {(enable, max_log)}")

    # a write with byte 0 off leaves both fields
    await apb.write(reg("PACK_CTRL"), 0x20)
    await apb.write(reg("PACK_CTRL"), 0x31, strb=0b1110)
    if await read(apb, reg("PACK_CTRL")) != 0x20:
        errors.append("PACK_CTRL took a write without its byte strobe")

    # a counter clear leaves it
    await apb.write(reg("CNT_CTRL"), 1)
    if await read(apb, reg("PACK_CTRL")) != 0x20:
        errors.append("PACK_CTRL changed by a counter clear")
    finish(peer, errors)


@cocotb.test()
async def test_pack_counters(dut):
    apb, peer = await start(dut)
    errors = []
    rng = random.Random(11)

    # random pulses on every counter input, counted by the peer
    for _ in range(40):
        peer.busy = rng.randrange(16)
        peer.iter_pulse = rng.randrange(16)
        peer.block_pulse = rng.randrange(16)
        peer.pack_start = rng.randrange(16)
        await wait_cycles(dut, rng.randrange(1, 4))
    peer.busy = peer.iter_pulse = peer.block_pulse = peer.pack_start = 0
    await wait_cycles(dut, 3)
    values = [[await read(apb, counter_addr(core, index)) for index in range(len(COUNTERS))]
              for core in range(NUM_CORES)]
    if values != peer.counts:
        errors.append(f"counters {values}, expected {peer.counts}")
    if min(row[3] for row in values) == 0:
        errors.append("a PACKS counter never counted")

    # a clear in the cycle of a pack start wins, and the next start counts from 0
    peer.pack_start = 0b0110
    await apb.write(reg("CNT_CTRL"), 1)
    peer.pack_start = 0
    await wait_cycles(dut, 2)
    for core in range(NUM_CORES):
        got = await read(apb, counter_addr(core, 3))
        if got != peer.counts[core][3]:
            errors.append(f"core {core} PACKS {got} after a clear, expected {peer.counts[core][3]}")
    peer.pack_start = 0b1001
    await wait_cycles(dut, 1)
    peer.pack_start = 0
    await wait_cycles(dut, 2)
    got = [await read(apb, counter_addr(core, 3)) for core in range(NUM_CORES)]
    if got != [row[3] for row in peer.counts] or got[0] != 1 or got[3] != 1:
        errors.append(f"PACKS {got} after one start on cores 0 and 3, expected {[row[3] for row in peer.counts]}")
    finish(peer, errors)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    apb, peer = await start(dut)
    errors = []
    await check_first_write(dut, apb, GLOBAL, errors)
    finish(peer, errors)


def slot_record(c, fmt, scale, ncb):
    """SLOT_RECORD as the interface chapter places its fields."""
    return c | fmt << 8 | scale << 12 | ncb << 16


@cocotb.test()
async def test_slot_record_fields(dut):
    """SLOT_RECORD's format and scale beside C and Ncb, and the release in VERSION."""
    apb, peer = await start(dut)
    errors = []
    got = await read(apb, reg("VERSION"))
    if (got >> 16, got & 0xFFFF) != (1, 1):
        errors.append(f"VERSION {got:#x}, expected release 1.1")

    # every format code and scale, each field at both ends, the others walking
    rng = random.Random(31)
    views = [(0xFF, 3, 7, 0x7FFF), (0x01, 0, 0, 0), (0x80, 3, 0, 0x4000), (0, 0, 7, 0)]
    views += [(rng.randrange(256), fmt, scale, rng.randrange(1 << 15))
              for fmt in range(4) for scale in range(8)]
    for slot, (c, fmt, scale, ncb) in enumerate(views):
        peer.slots[slot] = (1, slot & 0x7F, 1, c, ncb, fmt, scale)
        await apb.write(reg("SLOT_SEL"), slot)
        await wait_cycles(dut, 2)
        got = await read(apb, reg("SLOT_RECORD"))
        if got != slot_record(c, fmt, scale, ncb):
            errors.append(f"slot {slot} SLOT_RECORD {got:#010x}, expected "
                          f"{slot_record(c, fmt, scale, ncb):#010x}")
        got = await read(apb, reg("SLOT_INFO"))
        if got != (1 << 16) | ((slot & 0x7F) << 8) | 1:
            errors.append(f"slot {slot} SLOT_INFO {got:#x} beside a format and scale")
    finish(peer, errors)


def info_word(view):
    """SLOT_INFO as the interface chapter places its fields."""
    state, gen, valid, *_ = view
    return valid << 16 | gen << 8 | state


def record_word(view):
    _, _, _, c, ncb, fmt, scale = view
    return slot_record(c, fmt, scale, ncb)


async def settle_clears(dut, peer, limit=200):
    for _ in range(limit):
        if not peer.outstanding() and not peer.answer_queue:
            break
        await RisingEdge(dut.clk)
    await wait_cycles(dut, 2)


@cocotb.test()
async def test_slot_cmd_wait(dut):
    """Five to eight back-to-back SLOT_CMD writes with the answers held: the fifth waits for the first answer."""
    apb, peer = await start(dut)
    errors = []
    for writes, slot, hold in ((5, 0x21, 40), (6, 0x22, 61), (8, 0x23, 100), (7, 0x24, 3)):
        view = (2, 0x7C, 1, 0x10, 0x500, 1, 2)
        peer.slots[slot] = view
        await apb.write(reg("SLOT_SEL"), slot)
        first, pulses = len(peer.transfers), len(peer.slot_clears)
        answered = len(peer.answers)
        peer.hold_answers = True
        for _ in range(writes):
            apb.write_nowait(reg("SLOT_CMD"), 1)
        await wait_cycles(dut, 12 + hold)
        await ReadOnly()
        done = len(peer.transfers) - first
        waiting = int(dut.apb_psel.value) and int(dut.apb_penable.value) and not int(dut.apb_pready.value)
        if done != 4 or not waiting or len(peer.slot_clears) - pulses != 4:
            errors.append(f"{writes} writes held {hold} cycles: {done} done, fifth waiting {waiting}, "
                          f"{len(peer.slot_clears) - pulses} clear pulses, expected 4, 1 and 4")
        await RisingEdge(dut.clk)
        peer.hold_answers = False
        await apb.wait()
        await settle_clears(dut, peer)
        transfers = peer.transfers[first:]
        answers = peer.answers[answered:]
        waits = [end - begin for begin, end, *_ in transfers]
        if len(transfers) != writes or waits[:4] != [0] * 4 or any(waits[5:]) or waits[4] < hold:
            errors.append(f"{writes} writes: wait states {waits}, expected only the fifth's")
        elif transfers[4][1] != answers[0][0] + 1:
            errors.append(f"{writes} writes: fifth completed in cycle {transfers[4][1]}, first answer in "
                          f"{answers[0][0]}")
        clears = peer.slot_clears[pulses:]
        if [entry[1] for entry in clears] != [slot] * writes or len(answers) != writes:
            errors.append(f"{writes} writes: clears {clears}, {len(answers)} answers")
        want = (0, (0x7C + writes) & 0x7F, 0, 0, 0, 0, 0)
        got = await read(apb, reg("SLOT_INFO"))
        if got != info_word(want):
            errors.append(f"{writes} clears of slot {slot:#x}: SLOT_INFO {got:#x}, expected {info_word(want):#x}")
    finish(peer, errors)


@cocotb.test()
async def test_slot_view_wait(dut):
    """SLOT_INFO and SLOT_RECORD reads behind unanswered clears complete in the cycle after the last answer."""
    apb, peer = await start(dut)
    errors = []

    async def clear_then_read(what, name, clears=1, hold=0, sel=None, others=()):
        """Clears written back to back, a SLOT_SEL write and other reads, then the slot view read.

        The read must complete in the cycle after the last answer of the clears before it,
        with the view the HARQ model shows then, and no other access may wait.
        """
        first = len(peer.transfers)
        answered = len(peer.answers)
        peer.hold_answers = bool(hold)
        for _ in range(clears):
            apb.write_nowait(reg("SLOT_CMD"), 1)
        if sel is not None:
            apb.write_nowait(reg("SLOT_SEL"), sel)
        for other in others:
            apb.read_nowait(reg(other))
        if hold:
            await wait_cycles(dut, hold)
            peer.hold_answers = False
        got = await read(apb, reg(name))
        await settle_clears(dut, peer)
        begin, end, *_ = peer.transfers[-1]
        before = [cycle for cycle, _ in peer.answers[answered:] if cycle < end]
        view = peer.view(peer.sel)
        want = info_word(view) if name == "SLOT_INFO" else record_word(view)
        waits = [t[1] - t[0] for t in peer.transfers[first:-1]]
        if not before or end != before[-1] + 1 or got != want or any(waits):
            errors.append(f"{what}: {name} {got:#x} in cycle {end} after {end - begin} wait states, answers "
                          f"in {before}, expected {want:#x} in the cycle after the last; other accesses "
                          f"waited {waits}")
        return end - begin

    # the answer after 1, 6 and 23 cycles, each on a slot with a record
    for delay in (1, 6, 23):
        peer.clear_delay = delay
        slot = 0x50 + delay
        peer.slots[slot] = (2, 0x33, 1, 0x42, 0x1234, 2, 3)
        await apb.write(reg("SLOT_SEL"), slot)
        waited = await clear_then_read(f"delay {delay}", "SLOT_INFO")
        if waited != delay:
            errors.append(f"delay {delay}: the read right after SLOT_CMD waited {waited} cycles")
        peer.slots[slot] = (1, 0x34, 1, 0x42, 0x1234, 2, 3)
        await clear_then_read(f"delay {delay}", "SLOT_RECORD")

    # answers held: another slot's clear holds the view of the selected one, and other
    # registers, SLOT_SEL and SLOT_CMD reads among them, do not wait
    peer.clear_delay = 6
    peer.slots[0x60] = (2, 0x10, 1, 0x8, 0x700, 0, 0)
    peer.slots[0x61] = (1, 0x20, 1, 0x9, 0x800, 2, 4)
    await apb.write(reg("SLOT_SEL"), 0x60)
    await clear_then_read("other slot", "SLOT_RECORD", hold=30, sel=0x61,
                          others=("ID", "SLOT_SEL", "IRQ_STATUS", "HARQ_ERR", "PACK_CTRL"))
    await apb.write(reg("SLOT_SEL"), 0x60)
    await clear_then_read("held 40 cycles", "SLOT_INFO", hold=40, others=("SLOT_CMD", "STATUS"))
    await clear_then_read("two held", "SLOT_RECORD", clears=2, hold=25)
    await clear_then_read("four held", "SLOT_INFO", clears=4, hold=30)
    if peer.view(0x60)[1] != 0x18 or peer.view(0x61) != (1, 0x20, 1, 0x9, 0x800, 2, 4):
        errors.append(f"slot views {peer.view(0x60)} and {peer.view(0x61)} after the clears")
    finish(peer, errors)


@cocotb.test()
async def test_ring_periods(dut):
    """Completions of jobs fetched before an enable move neither the head, its write-back nor the interrupt."""
    apb, peer = await start(dut)
    errors = []
    await check_ring_periods(dut, apb, peer, GLOBAL, 1, True, 2, 0, errors)
    await check_ring_periods(dut, apb, peer, GLOBAL, 3, False, 4, 50, errors)
    await check_ring_periods(dut, apb, peer, GLOBAL, 0, True, 1, 0, errors)
    finish(peer, errors)


@cocotb.test()
async def test_earlier_write_error(dut):
    """A write error of a job fetched before the last enable still halts the ring and sets wr_err."""
    apb, peer = await start(dut)
    errors = []
    await check_earlier_write_error(dut, apb, peer, GLOBAL, 2, errors)
    finish(peer, errors)


@cocotb.test()
async def test_head_write_at_enable(dut):
    """A completion before the enable whose head write is taken in the enable's cycle is not counted after it."""
    apb, peer = await start(dut)
    errors = []
    await check_head_write_at_enable(dut, apb, peer, GLOBAL, 1, errors)
    finish(peer, errors)
