"""bt_divider against Python integer division over edge values and a seeded random sweep."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import settings, start

WATCHDOG_NS = 2_000_000


def operands(dividend_w, divisor_w, count, rng):
    top_dividend = (1 << dividend_w) - 1
    top_divisor = (1 << divisor_w) - 1
    edge_dividends = sorted({0, 1, 2, top_dividend, top_dividend - 1, 1 << (dividend_w - 1), top_divisor, top_divisor + 1})
    edge_divisors = sorted({1, 2, 3, top_divisor, max(1, top_divisor - 1), 1 << (divisor_w - 1)})
    pairs = [(a, b) for a in edge_dividends for b in edge_divisors if a <= top_dividend]
    for _ in range(count):
        divisor = rng.randint(1, top_divisor) >> rng.randint(0, divisor_w - 1)
        pairs.append((rng.getrandbits(dividend_w) >> rng.randint(0, dividend_w - 1), max(1, divisor)))
    return pairs


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        cfg = settings()
        self.dividend_w = cfg["dividend_w"]
        self.divisor_w = cfg["divisor_w"]
        self.rng = random.Random(seed)
        self.cycle = 0
        self.pending = None
        self.accepted_at = 0
        self.checked = 0

    async def step(self, valid, operand, ready):
        """One cycle: drive, check the handshakes in ReadOnly, and apply them."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        dut.i_valid.value = int(valid)
        dut.i_dividend.value = operand[0]
        dut.i_divisor.value = operand[1]
        dut.i_ready.value = int(ready)
        await ReadOnly()
        accepted = False
        latency = self.dividend_w + 1
        if int(dut.o_valid.value):
            assert self.pending is not None, "result without a request"
            assert self.cycle - self.accepted_at >= latency, f"result after {self.cycle - self.accepted_at} cycles"
            dividend, divisor = self.pending
            expected = divmod(dividend, divisor)
            got = (int(dut.o_quotient.value), int(dut.o_remainder.value))
            assert got == expected, f"{dividend} / {divisor}: got {got}, expected {expected}"
            if ready:
                self.pending = None
                self.checked += 1
        elif self.pending is not None:
            assert self.cycle - self.accepted_at < latency, "no result one cycle per quotient bit after the request"
        if int(dut.o_ready.value) and valid:
            assert self.pending is None, "request accepted while a result is outstanding"
            self.pending = operand
            self.accepted_at = self.cycle
            accepted = True
        return accepted


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_sweep(dut):
    """Edge values and random operands with random request gaps and result backpressure."""
    bench = Bench(dut, seed=31)
    dut.i_valid.value = 0
    dut.i_ready.value = 0
    await start(dut)
    pairs = operands(bench.dividend_w, bench.divisor_w, 600, bench.rng)
    for operand in pairs:
        while not await bench.step(bench.rng.random() < 0.7, operand, bench.rng.random() < 0.6):
            pass
    while bench.pending is not None:
        await bench.step(0, (0, 1), bench.rng.random() < 0.6)
    assert bench.checked == len(pairs), f"{bench.checked} of {len(pairs)} results checked"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_mid_division(dut):
    """A reset during a division or while a result waits leaves the divider idle and usable."""
    bench = Bench(dut, seed=32)
    dut.i_valid.value = 0
    dut.i_ready.value = 0
    await start(dut)
    top = (1 << bench.dividend_w) - 1
    for hold in (1, bench.dividend_w // 2, bench.dividend_w + 3):
        while not await bench.step(1, (top, 3), 0):
            pass
        for _ in range(hold):
            await bench.step(0, (0, 1), 0)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_valid.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_valid.value = 0
        await ReadOnly()
        assert int(dut.o_valid.value) == 0 and int(dut.o_ready.value) == 1, "divider not idle after reset"
        bench.pending = None
        operand = (top - hold, hold + 1)
        while not await bench.step(1, operand, 1):
            pass
        while bench.pending is not None:
            await bench.step(0, (0, 1), 1)
