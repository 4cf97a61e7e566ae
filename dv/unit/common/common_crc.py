"""bt_crc against a bit-serial CRC, and chained over whole blocks against py3gpp's CRC attachment."""

import random

import cocotb
import numpy as np
from cocotb.triggers import Timer
from py3gpp import nrCRCEncode

WATCHDOG_NS = 1_000_000
DATA_WIDTHS = [1, 8, 13, 32, 256]
CODES = {
    "24a": (24, 0x864CFB, "24A"),
    "24b": (24, 0x800063, "24B"),
    "16": (16, 0x1021, "16"),
}


def serial_crc(crc, data, data_w, crc_w, poly):
    """Shift data in from its top bit, one bit a step."""
    mask = (1 << crc_w) - 1
    for position in reversed(range(data_w)):
        feedback = (crc >> (crc_w - 1) & 1) ^ (data >> position & 1)
        crc = (crc << 1) & mask
        if feedback:
            crc ^= poly
    return crc


def field(value, index, bits):
    return value >> (index * bits) & ((1 << bits) - 1)


async def evaluate(dut, crcs, data):
    """Drive the three running CRCs and the data, and return each output per data width."""
    for name, value in crcs.items():
        getattr(dut, f"i_crc{name}").value = value
    dut.i_data.value = data
    await Timer(1, unit="ns")
    out = {}
    for name, (crc_w, _, _) in CODES.items():
        packed = int(getattr(dut, f"o_crc{name}").value)
        out[name] = [field(packed, k, crc_w) for k in range(len(DATA_WIDTHS))]
    return out


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_updates(dut):
    """Random start values and data, plus all-zero and all-one words, at every data width."""
    rng = random.Random(41)
    vectors = [(0, 0), (0, (1 << 256) - 1), (1, 0)]
    vectors += [(rng.getrandbits(24), rng.getrandbits(256)) for _ in range(400)]
    for seed_value, data in vectors:
        crcs = {name: seed_value & ((1 << crc_w) - 1) for name, (crc_w, _, _) in CODES.items()}
        out = await evaluate(dut, crcs, data)
        for name, (crc_w, poly, _) in CODES.items():
            for k, data_w in enumerate(DATA_WIDTHS):
                expected = serial_crc(crcs[name], data & ((1 << data_w) - 1), data_w, crc_w, poly)
                assert out[name][k] == expected, (
                    f"CRC{name} DATA_W={data_w} crc={crcs[name]:#x}: got {out[name][k]:#x}, expected {expected:#x}"
                )


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def chained_blocks(dut):
    """A block fed word by word from a zero start gives the parity bits that py3gpp attaches."""
    rng = np.random.default_rng(42)
    for k, data_w in enumerate(DATA_WIDTHS):
        for words in (1, 3, 40 if data_w < 32 else 9):
            bits = rng.integers(0, 2, words * data_w)
            crcs = {name: 0 for name in CODES}
            for word in range(words):
                chunk = bits[word * data_w:(word + 1) * data_w]
                data = int("".join(str(bit) for bit in chunk), 2)
                out = await evaluate(dut, crcs, data)
                crcs = {name: out[name][k] for name in CODES}
            for name, (crc_w, _, label) in CODES.items():
                parity = nrCRCEncode(bits.astype(int), label)[-crc_w:, 0]
                expected = int("".join(str(int(bit)) for bit in parity), 2)
                assert crcs[name] == expected, (
                    f"CRC{label} over {words * data_w} bits at DATA_W={data_w}: "
                    f"got {crcs[name]:#x}, expected {expected:#x}"
                )
