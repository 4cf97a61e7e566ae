"""Cocotb tests of the segmented shifter against a lane-by-lane model."""

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

SLOTS = 8
SHIFT_W = 9
WIDTH = 8
LATENCY = 2


def settings():
    return json.loads(os.environ.get("BT_SETTINGS", "{}"))


def expected(data, down, zc, slots, lanes):
    """Lane z of slot g is lane (z + down_g) mod zc_g of the slot below zc_g, else zero."""
    width = lanes // slots
    out = [0] * lanes
    for g in range(slots):
        for z in range(zc[g]):
            out[g * width + z] = data[g * width + (z + down[g]) % zc[g]]
    return out


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (bits * index)
    return word


def unpack(word, count, bits):
    return [(word >> (bits * index)) & ((1 << bits) - 1) for index in range(count)]


def vectors(rng, lanes):
    """Every slot count, every lifting size 2 to W in every slot position, shifts 0, zc - 1 and random."""
    for slots_log in range(4):
        slots = 1 << slots_log
        width = lanes // slots
        for size in range(2, width + 1):
            for kind in ("zero", "top", "random", "random"):
                zc = [0] * SLOTS
                down = [0] * SLOTS
                tested = size % slots
                for g in range(slots):
                    if g == tested:
                        zc[g] = size
                    elif rng.random() < 0.15:
                        zc[g] = 0
                    else:
                        zc[g] = rng.randint(min(2, width), width)
                for g in range(slots):
                    if zc[g] == 0:
                        continue
                    if g == tested and kind == "zero":
                        down[g] = 0
                    elif g == tested and kind == "top":
                        down[g] = zc[g] - 1
                    else:
                        down[g] = rng.randrange(zc[g])
                up = [zc[g] - down[g] for g in range(SLOTS)]
                data = [rng.randrange(256) for _ in range(lanes)]
                yield slots_log, zc, down, up, data


@cocotb.test()
async def every_size(dut):
    """Random data through every slot count and lifting size, one vector a cycle."""
    lanes = settings()["lanes"]
    rng = random.Random(settings().get("seed", 5))
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    await FallingEdge(dut.i_clk)
    queue = []
    checked = 0
    errors = []
    stream = list(vectors(rng, lanes))
    for index in range(len(stream) + LATENCY):
        if index < len(stream):
            slots_log, zc, down, up, data = stream[index]
            dut.i_slots_log.value = slots_log
            dut.i_zc.value = pack(zc, SHIFT_W)
            dut.i_down.value = pack(down, SHIFT_W)
            dut.i_up.value = pack(up, SHIFT_W)
            dut.i_data.value = pack(data, WIDTH)
            queue.append((expected(data, down, zc, 1 << slots_log, lanes), slots_log, zc, down))
        await FallingEdge(dut.i_clk)
        if index >= LATENCY - 1 and queue:
            want, slots_log, zc, down = queue.pop(0)
            got = unpack(int(dut.o_data.value), lanes, WIDTH)
            checked += 1
            if got != want and len(errors) < 5:
                lane = next(z for z in range(lanes) if got[z] != want[z])
                errors.append(f"S {1 << slots_log}, zc {zc}, down {down}: lane {lane} is {got[lane]}, "
                              f"model {want[lane]}")
    dut._log.info(f"{checked} vectors checked on {lanes} lanes")
    if checked != len(stream):
        raise AssertionError(f"{checked} of {len(stream)} vectors checked")
    if errors:
        raise AssertionError("; ".join(errors))
