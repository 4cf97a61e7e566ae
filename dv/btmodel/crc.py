from functools import lru_cache

import numpy as np

CRC_POLY = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "16": (16, 0x1021),
}


def crc_length(kind):
    return CRC_POLY[kind][0]


@lru_cache(maxsize=64)
def _power_matrix(kind, length):
    """Row i holds D^(length-1-i) mod g, most significant coefficient first."""
    width, poly = CRC_POLY[kind]
    top = 1 << width
    powers = np.zeros((length, width), dtype=np.uint8)
    value = 1
    shifts = np.arange(width - 1, -1, -1)
    for degree in range(length):
        powers[length - 1 - degree] = (value >> shifts) & 1
        value <<= 1
        if value & top:
            value ^= top | poly
    powers.setflags(write=False)
    return powers


def crc_remainder_bits(bits, kind):
    """Remainder of the bit polynomial (first bit highest degree), as L bits, MSB first.

    bits may be one block (n,) or a batch (blocks, n).
    """
    bits = np.asarray(bits)
    matrix = _power_matrix(kind, bits.shape[-1]).astype(np.int32)
    return (bits.astype(np.int32) @ matrix) & 1


def crc_remainder(bits, kind):
    """Remainder of the bit polynomial modulo the generator, as an integer."""
    if kind not in CRC_POLY:
        raise ValueError(f"unknown CRC {kind!r}")
    bits = np.asarray(bits).ravel()
    if bits.size and (bits.min() < 0 or bits.max() > 1):
        raise ValueError("bits must be 0 or 1")
    remainder = crc_remainder_bits(bits, kind)
    value = 0
    for bit in remainder:
        value = (value << 1) | int(bit)
    return value


def crc_attach(bits, kind):
    """bits followed by their CRC parity."""
    bits = np.asarray(bits, dtype=np.int8).ravel()
    width = crc_length(kind)
    padded = np.concatenate([bits, np.zeros(width, dtype=np.int8)])
    parity = crc_remainder_bits(padded, kind).astype(np.int8)
    return np.concatenate([bits, parity])
