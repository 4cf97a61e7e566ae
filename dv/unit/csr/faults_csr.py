"""Tests of the csr bench that fail on a known RTL fault, run apart so that the bench's own run stays green."""

import cocotb

from bench_csr import GLOBAL, start
from env.csr_bench import check_head_write_at_enable, finish


@cocotb.test()
async def test_head_write_at_enable(dut):
    """A completion before the enable whose head write is taken in the enable's cycle is not counted after it."""
    apb, peer = await start(dut)
    errors = []
    await check_head_write_at_enable(dut, apb, peer, GLOBAL, 1, errors)
    finish(peer, errors)
