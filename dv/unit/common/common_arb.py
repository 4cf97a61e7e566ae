"""bt_rr_arb against a pointer model, with fairness and rotation checks."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import settings, start

WATCHDOG_NS = 200_000


class Model:
    def __init__(self, size):
        self.size = size
        self.pointer = 0

    def grant(self, request):
        order = list(range(self.pointer, self.size)) + list(range(self.pointer))
        for index in order:
            if request >> index & 1:
                return index
        return None

    def accept(self, request):
        index = self.grant(request)
        if index is not None:
            self.pointer = (index + 1) % self.size


async def sample(dut, model, request, accept):
    """Drive one cycle, compare the grant with the model and return the granted index."""
    dut.i_req.value = request
    dut.i_accept.value = accept
    await ReadOnly()
    expected = model.grant(request)
    grant = int(dut.o_grant.value)
    index = int(dut.o_grant_index.value)
    if expected is None:
        assert grant == 0, f"grant {grant:#x} without request"
    else:
        assert grant == 1 << expected, f"requests {request:#x}: grant {grant:#x}, expected bit {expected}"
        assert index == expected, f"requests {request:#x}: index {index}, expected {expected}"
    if accept:
        model.accept(request)
    return expected


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_requests(dut):
    """Random request patterns and accepts, with resets in mid-traffic."""
    size = settings()["n"]
    rng = random.Random(21)
    model = Model(size)
    dut.i_req.value = 0
    dut.i_accept.value = 0
    await start(dut)
    for round_index in range(4):
        for density in (0.1, 0.5, 0.9):
            for _ in range(400):
                await FallingEdge(dut.i_clk)
                request = sum(1 << i for i in range(size) if rng.random() < density)
                await sample(dut, model, request, int(rng.random() < 0.7))
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_req.value = rng.getrandbits(size)
        dut.i_accept.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        model = Model(size)
        await sample(dut, model, (1 << size) - 1, 1)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def rotation(dut):
    """With every requester active and every grant accepted, grants rotate in index order."""
    size = settings()["n"]
    model = Model(size)
    dut.i_req.value = 0
    dut.i_accept.value = 0
    await start(dut)
    for step in range(4 * size):
        await FallingEdge(dut.i_clk)
        index = await sample(dut, model, (1 << size) - 1, 1)
        assert index == step % size, f"step {step}: grant {index}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def bounded_wait(dut):
    """A requester that holds its request is served before any other requester is served twice."""
    size = settings()["n"]
    rng = random.Random(23)
    model = Model(size)
    dut.i_req.value = 0
    dut.i_accept.value = 0
    await start(dut)
    request = 0
    served_since = [set() for _ in range(size)]
    grants = [0] * size
    for _ in range(4000):
        await FallingEdge(dut.i_clk)
        for i in range(size):
            if not request >> i & 1 and rng.random() < 0.3:
                request |= 1 << i
                served_since[i] = set()
        accept = int(rng.random() < 0.6)
        index = await sample(dut, model, request, accept)
        if accept and index is not None:
            grants[index] += 1
            request &= ~(1 << index)
            for i in range(size):
                if request >> i & 1:
                    assert index not in served_since[i], f"requester {index} served twice while {i} waited"
                    served_since[i].add(index)
    assert min(grants) > 100, f"grants per requester {grants}"
