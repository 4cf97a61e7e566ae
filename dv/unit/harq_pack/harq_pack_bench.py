import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

GROUP = 64
BEAT_BYTES = 64
NCB_MAX = 25_344
WATCHDOG_CYCLES = 400_000

# code width b, positions P of a storage unit and its beats B
FORMATS = {0: (8, 64, 1), 1: (6, 256, 3), 2: (4, 128, 1)}


def compress(value, fmt, scale):
    """Code of a combined value in -127 .. 127 (decoder arithmetic chapter, Soft-buffer compression)."""
    width = FORMATS[fmt][0]
    shift = 0 if fmt == 0 else scale
    limit = (1 << (width - 1)) - 1
    half = 1 << (shift - 1) if shift else 0
    magnitude = min(limit, (abs(value) + half) >> shift)
    return -magnitude if value < 0 else magnitude


def storage_beats(ncb, fmt):
    _, positions, beats = FORMATS[fmt]
    return -(-ncb // positions) * beats


def soft_buffer(values, fmt, scale):
    """The block's soft buffer (interface chapter, Data in memory): position P u + i at bits
    b i .. b i + b - 1 of unit u, bit n of the unit in byte n / 8, least significant bit first,
    positions from Ncb to the end of the last unit 0."""
    width, positions, beats = FORMATS[fmt]
    ncb = len(values)
    units = -(-ncb // positions)
    data = bytearray()
    for unit in range(units):
        bits = 0
        for index in range(positions):
            position = positions * unit + index
            code = compress(values[position], fmt, scale) if position < ncb else 0
            bits |= (code & ((1 << width) - 1)) << (width * index)
        data += bits.to_bytes(beats * BEAT_BYTES, "little")
    return bytes(data)


def check_reference():
    """The reference against the worked values of the arithmetic chapter."""
    assert compress(127, 1, 3) == 16
    assert compress(127, 2, 0) == 7
    assert compress(-127, 2, 0) == -7
    assert compress(127, 0, 5) == 127 and compress(-127, 0, 0) == -127
    assert compress(12, 1, 3) == 2 and compress(-12, 1, 3) == -2 and compress(11, 1, 3) == 1
    assert soft_buffer([1] * 64, 0, 0) == bytes([1] * 64)
    assert soft_buffer([-1, 1], 2, 0)[:2] == bytes([0x1F, 0x00])


def special_values(fmt, scale):
    """Values at each rounding half and saturation edge of the format and scale, and the range ends."""
    width = FORMATS[fmt][0]
    shift = 0 if fmt == 0 else scale
    limit = (1 << (width - 1)) - 1
    values = {0, 1, 127}
    if shift:
        values.update((2 * step + 1) << (shift - 1) for step in range(64))
        values.update(((2 * step + 1) << (shift - 1)) - 1 for step in range(64))
    edge = (limit << shift) - (1 << (shift - 1) if shift else 0)
    values.update(edge + delta for delta in (-1, 0, 1))
    values = [value for value in values if 0 <= value <= 127]
    return values + [-value for value in values]


class Block:
    def __init__(self, rng, fmt, scale, ncb, special=0.3, filler=True):
        self.fmt = fmt
        self.scale = scale
        self.ncb = ncb
        specials = special_values(fmt, scale)
        self.values = [rng.choice(specials) if rng.random() < special else rng.randint(-127, 127)
                       for _ in range(ncb)]
        if filler and ncb > 8:
            first = rng.randrange(ncb - 4)
            for position in range(first, min(ncb, first + rng.randint(1, 400))):
                self.values[position] = 127
        self.groups = -(-ncb // GROUP)

        # lanes from Ncb on carry whatever the core's buffer holds, and must not reach memory
        self.stream = self.values + [rng.randint(-128, 127) for _ in range(self.groups * GROUP - ncb)]
        self.expected = soft_buffer(self.values, fmt, scale)
        self.beats = []
        self.lasts = []
        self.in_cycles = []
        self.out_cycles = []

    def group_data(self, index):
        chunk = self.stream[index * GROUP:(index + 1) * GROUP]
        return int.from_bytes(bytes(value & 0xFF for value in chunk), "little")

    def name(self):
        return f"format {self.fmt} scale {self.scale} Ncb {self.ncb}"

    def check(self):
        count = storage_beats(self.ncb, self.fmt)
        assert len(self.beats) == count, f"{self.name()}: {len(self.beats)} beats, {count} storage beats"
        assert self.lasts == [0] * (count - 1) + [1], f"{self.name()}: last flags {self.lasts}"
        got = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in self.beats)
        if got != self.expected:
            first = next(index for index in range(len(got)) if got[index] != self.expected[index])
            raise AssertionError(f"{self.name()}: byte {first} (beat {first // BEAT_BYTES}) is "
                                 f"{got[first]:#04x}, expected {self.expected[first]:#04x}")

    def rate(self):
        """Positions a cycle from the first read-out beat taken to the last storage beat given."""
        return self.ncb / (self.out_cycles[-1] - self.in_cycles[0] + 1)


class PackBench:
    def __init__(self, dut, seed, in_gap=0.0, out_gap=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.in_gap = in_gap
        self.out_gap = out_gap
        self.cycle = 0
        self.pending = []
        self.stalls = 0
        for name in ("start", "fmt", "scale", "ncb", "groups", "in_valid", "in_data", "in_last", "out_ready"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        cocotb.start_soon(self.watchdog())

    async def watchdog(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, f"cycle watchdog expired at {self.cycle}"

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def wait_idle(self):
        while True:
            await ReadOnly()
            if int(self.dut.idle.value):
                return
            await RisingEdge(self.dut.clk)

    async def drive(self, blocks, stop_after=None):
        """Starts each block once the gearbox is idle and streams its groups, valid held until taken."""
        dut = self.dut
        for block in blocks:
            await self.wait_idle()
            await RisingEdge(dut.clk)
            dut.start.value = 1
            dut.fmt.value = block.fmt
            dut.scale.value = block.scale
            dut.ncb.value = block.ncb
            dut.groups.value = block.groups
            self.pending.append(block)
            await RisingEdge(dut.clk)
            dut.start.value = 0
            index = 0
            valid = 0
            while index < block.groups:
                if stop_after is not None and index == stop_after:
                    dut.in_valid.value = 0
                    return
                valid = int(valid or self.rng.random() >= self.in_gap)
                dut.in_valid.value = valid
                dut.in_data.value = block.group_data(index)
                dut.in_last.value = int(index == block.groups - 1)
                await ReadOnly()
                taken = valid and int(dut.in_ready.value)
                if valid and not taken:
                    self.stalls += 1
                if taken:
                    block.in_cycles.append(self.cycle)
                    index += 1
                    valid = 0
                await RisingEdge(dut.clk)
            dut.in_valid.value = 0
            dut.in_last.value = 0

    async def collect(self):
        """Takes storage beats under random backpressure and hands them to the oldest open block."""
        dut = self.dut
        while True:
            dut.out_ready.value = int(self.rng.random() >= self.out_gap)
            await ReadOnly()
            if int(dut.out_valid.value) and int(dut.out_ready.value):
                assert self.pending, f"storage beat at cycle {self.cycle} with no block started"
                block = self.pending[0]
                block.beats.append(int(dut.out_data.value))
                block.lasts.append(int(dut.out_last.value))
                block.out_cycles.append(self.cycle)
                if int(dut.out_last.value):
                    self.pending.pop(0)
            await RisingEdge(dut.clk)

    async def run(self, blocks):
        collector = cocotb.start_soon(self.collect())
        await self.drive(blocks)
        await self.wait_idle()
        collector.cancel()
        await RisingEdge(self.dut.clk)
        for block in blocks:
            block.check()
        assert not self.pending, f"{len(self.pending)} blocks without their last beat"
