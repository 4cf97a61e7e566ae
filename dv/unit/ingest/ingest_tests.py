import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiReadBus

from latency_ram import LatencyRamRead

MEM_SIZE = 1 << 20
BEAT = 32
WATCHDOG_CYCLES = 400_000


def expected_beats(memory, address, length, errors, map_llr=True):
    """Output beats of one block: LLR bytes, count, last and error flag."""
    data = bytearray(memory.read(address, length))
    for index, value in enumerate(data):
        if map_llr and value == 0x80:
            data[index] = 0x81
    first = address - address % BEAT
    end = -(-(address + length) // BEAT) * BEAT
    failed = any(errors(word) for word in range(first, end, BEAT))
    beats = []
    for start in range(0, length, BEAT):
        chunk = bytes(data[start:start + BEAT])
        last = start + BEAT >= length
        beats.append((chunk.ljust(BEAT, b"\0"), len(chunk), last, failed and last))
    return beats


class Bench:
    def __init__(self, dut, seed, latency=300, ar_stall=0.1, r_stall=0.1, ready_rate=0.9,
                 map_llr=None):
        self.dut = dut
        # the encoder's build passes +map_llr=0
        if map_llr is None:
            map_llr = cocotb.plusargs.get("map_llr", "1") != "0"
        self.map_llr = map_llr
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        self.cycle = 0
        self.blocks = deque()
        self.expected = deque()
        self.open_blocks = 0
        self.received = []
        self.beat_cycles = []
        self.desc_requests = deque()
        self.desc_expected = deque()
        self.desc_latency = []
        self.rready_low = 0
        self.in_reset = True
        self.released = 0
        dut.rst_n.setimmediatevalue(0)
        dut.clk.setimmediatevalue(0)
        self.memory = LatencyRamRead(AxiReadBus.from_prefix(dut, "sys"), dut.clk, dut.rst_n,
                                     size=MEM_SIZE, latency=latency, seed=seed)
        self.memory.set_stall(ar_stall, r_stall)
        data = bytearray(self.rng.getrandbits(8) for _ in range(MEM_SIZE))
        for _ in range(MEM_SIZE // 16):
            data[self.rng.randrange(MEM_SIZE)] = 0x80
        self.memory.write(0, bytes(data))
        dut.blk_valid.value = 0
        dut.blk_soft_addr.value = 0
        dut.blk_e.value = 0
        dut.llr_ready.value = 0
        dut.desc_req_valid.value = 0
        dut.desc_req_addr.value = 0
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
        cocotb.start_soon(self._run())

    async def reset(self, cycles=8):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.released = self.cycle
        self.blocks.clear()
        self.expected.clear()
        self.open_blocks = 0
        self.desc_requests.clear()
        self.desc_expected.clear()
        self.dut.blk_valid.value = 0
        self.dut.desc_req_valid.value = 0
        self.in_reset = False

    def add_block(self, address, length):
        self.blocks.append((address, length))
        self.expected.append(expected_beats(self.memory, address, length, self.memory.error_beat,
                                            self.map_llr))
        self.open_blocks += 1

    def add_desc(self, address):
        self.desc_requests.append(address)

    async def _run(self):
        dut = self.dut
        blk_active = False
        desc_active = False
        desc_beat = 0
        current = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                blk_active = desc_active = False
                current = None
                desc_beat = 0
                continue
            # RREADY rises in the cycle after reset is released
            if not int(dut.sys_rready.value) and self.cycle > self.released + 2:
                self.rready_low += 1

            # soft-bit blocks
            if blk_active and int(dut.blk_ready.value):
                blk_active = False
            if not blk_active and self.blocks and self.rng.random() < 0.7:
                address, length = self.blocks.popleft()
                dut.blk_soft_addr.value = address
                dut.blk_e.value = length
                blk_active = True
            dut.blk_valid.value = int(blk_active)

            # llr output
            if int(dut.llr_valid.value) and int(dut.llr_ready.value):
                if current is None:
                    assert self.expected, "LLR beat for no block"
                    current = deque(self.expected.popleft())
                data, count, last, failed = current.popleft()
                got = int(dut.llr.value).to_bytes(BEAT, "little")
                got_count = int(dut.llr_count.value)
                got_last = int(dut.llr_last.value)
                got_err = int(dut.llr_err.value)
                assert (got, got_count, got_last, got_err) == (data, count, int(last), int(failed)), \
                    f"LLR beat mismatch at cycle {self.cycle}: count {got_count}/{count} " \
                    f"last {got_last}/{int(last)} err {got_err}/{int(failed)} data equal {got == data}"
                self.received.append((count, last))
                self.beat_cycles.append(self.cycle)
                if last:
                    current = None
                    self.open_blocks -= 1
            dut.llr_ready.value = int(self.rng.random() < self.ready_rate)

            # descriptor reads
            if desc_active and int(dut.desc_req_ready.value):
                desc_active = False
            if not desc_active and self.desc_requests:
                address = self.desc_requests.popleft()
                dut.desc_req_addr.value = address
                desc_active = True
                data = self.memory.read(address, 2 * BEAT)
                failed = [self.memory.error_beat(address), self.memory.error_beat(address + BEAT)]
                self.desc_expected.append((self.cycle, data, failed))
            dut.desc_req_valid.value = int(desc_active)
            if int(dut.desc_rsp_valid.value):
                assert self.desc_expected, "descriptor beat without a request"
                start, data, failed = self.desc_expected[0]
                got = int(dut.desc_rsp_data.value).to_bytes(BEAT, "little")
                assert got == data[desc_beat * BEAT:(desc_beat + 1) * BEAT], "descriptor data"
                assert int(dut.desc_rsp_err.value) == int(failed[desc_beat]), "descriptor error flag"
                assert int(dut.desc_rsp_last.value) == desc_beat, "descriptor last flag"
                if desc_beat == 1:
                    self.desc_expected.popleft()
                    self.desc_latency.append(self.cycle - start)
                desc_beat ^= 1

    def idle(self):
        return self.open_blocks == 0 and not self.desc_requests \
            and not self.desc_expected

    async def drain(self, limit=WATCHDOG_CYCLES):
        start = self.cycle
        while not self.idle():
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, "watchdog: blocks did not complete"
        for _ in range(20):
            await RisingEdge(self.dut.clk)
        assert self.rready_low == 0, "RREADY low outside reset"

    def check_bursts(self):
        soft = [entry for entry in self.memory.ar_log if entry[1] == 1]
        assert all(1 <= beats <= 32 for _, _, _, beats in soft), "soft-bit burst above 32 beats"
        ends = sorted(cycle for cycle, ident, _, last in self.memory.beat_log if ident == 1 and last)
        worst = 0
        for index, (cycle, _, _, _) in enumerate(soft):
            done = sum(1 for end in ends if end < cycle)
            worst = max(worst, index + 1 - done)
        assert worst <= 16, f"{worst} soft-bit bursts outstanding"
        return worst


def random_block(rng):
    kind = rng.random()
    if kind < 0.5:
        length = rng.randint(1, 700)
    elif kind < 0.85:
        length = rng.randint(700, 5000)
    else:
        length = rng.randint(5000, 17000)
    if rng.random() < 0.3:
        page = rng.randrange(1, MEM_SIZE // 4096 - 8) * 4096
        address = page - rng.randint(1, min(length, 200) + 40)
    else:
        address = rng.randrange(0, MEM_SIZE - length - 64)
    return address, length


@cocotb.test()
async def test_random_blocks(dut):
    """Random lengths and alignments, 4 KB crossings, 300-cycle latency, 10% stalls."""
    bench = Bench(dut, seed=11)
    bench.memory.read_errors = [(0x40000, 0x40020), (0x81234 & ~31, (0x81234 & ~31) + 64)]
    await bench.reset()
    rng = random.Random(12)
    for _ in range(160):
        bench.add_block(*random_block(rng))
    bench.add_block(0x40000 - 100, 200)
    bench.add_block(0x81200, 1000)
    bench.add_block(0x3FFE0, 33)
    await bench.drain()
    worst = bench.check_bursts()
    dut._log.info("blocks %d, beats %d, most soft bursts outstanding %d",
                  163, len(bench.received), worst)


@cocotb.test()
async def test_short_blocks(dut):
    """Blocks of 1 to 70 bytes at every offset in a beat, back to back."""
    bench = Bench(dut, seed=21, latency=40, ar_stall=0.1, r_stall=0.1, ready_rate=0.9)
    await bench.reset()
    rng = random.Random(22)
    for offset in range(BEAT):
        for length in (1, 2, BEAT - offset, BEAT - offset + 1, BEAT, 33, 64, rng.randint(1, 70)):
            bench.add_block(0x20000 + 4096 * offset + offset, length)
    await bench.drain()
    bench.check_bursts()


@cocotb.test()
async def test_errors(dut):
    """SLVERR on the first, a middle and the last beat of blocks; flag only with last."""
    bench = Bench(dut, seed=31)
    base = 0x10000
    bench.memory.read_errors = [(base, base + 32), (base + 0x2000 + 640, base + 0x2000 + 672),
                                (base + 0x4000 + 960, base + 0x4000 + 992)]
    await bench.reset()
    bench.add_block(base + 5, 300)
    bench.add_block(base + 0x1000, 300)
    bench.add_block(base + 0x2000, 2000)
    bench.add_block(base + 0x4000 + 3, 990)
    bench.add_block(base + 0x4000 + 993, 10)
    bench.add_block(base + 0x6000, 64)
    await bench.drain()
    assert bench.received, "no beats"


@cocotb.test()
async def test_descriptor_reads(dut):
    """Descriptor reads mixed into heavy soft-bit traffic keep their own path."""
    bench = Bench(dut, seed=41)
    bench.memory.read_errors = [(0x9000 + 32, 0x9000 + 64)]
    await bench.reset()
    rng = random.Random(42)
    for _ in range(12):
        bench.add_block(rng.randrange(0, MEM_SIZE // 2), 16_896)
    for index in range(24):
        bench.add_desc(0x80000 + 64 * rng.randrange(2048))
        for _ in range(rng.randint(50, 400)):
            await RisingEdge(dut.clk)
    bench.add_desc(0x9000)
    await bench.drain()
    worst = max(bench.desc_latency)
    dut._log.info("descriptor read latency: worst %d cycles over %d reads at memory latency %d",
                  worst, len(bench.desc_latency), bench.memory.latency)
    assert len(bench.desc_latency) == 25
    assert worst <= bench.memory.latency + 60, "descriptor read stuck behind soft-bit data"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with bursts and beats in flight, then traffic from the first cycle after it."""
    bench = Bench(dut, seed=51, latency=120)
    await bench.reset()
    rng = random.Random(52)
    for _ in range(20):
        bench.add_block(*random_block(rng))
    bench.add_desc(0x1000)
    for _ in range(700):
        await RisingEdge(dut.clk)
    assert bench.received, "no traffic before the reset"
    await bench.reset(cycles=3)
    bench.add_block(0x3000 + 9, 2000)
    bench.add_desc(0x2000)
    for _ in range(30):
        bench.add_block(*random_block(rng))
    await bench.drain()


async def measure_rate(dut, address, length, blocks):
    bench = Bench(dut, seed=61, latency=300, ar_stall=0.0, r_stall=0.0, ready_rate=1.0)
    await bench.reset()
    for _ in range(blocks):
        bench.add_block(address, length)
        address += length
    await bench.drain()
    cycles = bench.beat_cycles
    beats_per_block = -(-length // BEAT)
    within = []
    for index in range(blocks):
        first = cycles[index * beats_per_block]
        last = cycles[(index + 1) * beats_per_block - 1]
        within.append(length / (last - first + 1))
    total = length * blocks / (cycles[-1] - cycles[0] + 1)
    return min(within), total


@cocotb.test()
async def test_throughput(dut):
    """Sustained LLRs per cycle with 300-cycle latency and no stalls, 12 blocks of 16,896."""
    within, total = await measure_rate(dut, 0x1000 + 7, 16_896, 12)
    dut._log.info("LLRs per cycle, blocks at byte offset 7: within a block %.3f, "
                  "first to last beat %.3f", within, total)
    assert within == 32.0, "a block's stream has gaps at steady state"
    assert total >= 31.9, "rate over a run of blocks below 32 LLRs per cycle"


@cocotb.test()
async def test_throughput_aligned(dut):
    """As test_throughput with blocks that start on a beat boundary."""
    within, total = await measure_rate(dut, 0x1000, 16_896, 12)
    dut._log.info("LLRs per cycle, aligned blocks: within a block %.3f, first to last beat %.3f",
                  within, total)
    assert within == 32.0, "a block's stream has gaps at steady state"
    assert total == 32.0, "aligned blocks do not stream back to back"


# tests of the encoder's build: bytes pass unchanged and the receive buffer has 128 beats

@cocotb.test()
async def test_encoder_bytes(dut):
    """Transport-block reads pass every byte, -128 included, at random lengths and alignments."""
    bench = Bench(dut, seed=81, map_llr=False)
    bench.memory.read_errors = [(0x50000, 0x50020)]
    await bench.reset()
    rng = random.Random(82)
    for _ in range(60):
        bench.add_block(*random_block(rng))
    bench.add_block(0x50000 - 40, 3)
    bench.add_block(0x50000 + 7, 6318)
    await bench.drain()
    assert any(value == 0x80 for value in bench.memory.read(0, 4096)), "no -128 byte to pass"
    bench.check_bursts()


@cocotb.test()
async def test_encoder_rate(dut):
    """Bytes per cycle at 300-cycle latency and 10% stalls on AR and R, 128 beats of buffer."""
    bench = Bench(dut, seed=91, latency=300, ar_stall=0.1, r_stall=0.1, ready_rate=1.0,
                  map_llr=False)
    await bench.reset()
    rng = random.Random(92)
    address = 0x2000
    total = 0
    for _ in range(8):
        length = 6318
        address += rng.randint(0, 31)
        bench.add_block(address, length)
        address += length
        total += length
    await bench.drain()
    cycles = bench.beat_cycles[-1] - bench.beat_cycles[0] + 1
    rate = total / cycles
    worst = bench.check_bursts()
    dut._log.info("encoder build: %.2f bytes (%.1f bits) per cycle over %d bytes, "
                  "most bursts outstanding %d", rate, 8 * rate, total, worst)
    assert rate * 8 >= 64, f"{8 * rate:.1f} bits per cycle, below 64"
