"""Soft-buffer formats of the interface chapter (Data in memory) and the compression rules of
the arithmetic chapter (Soft-buffer compression), written for this bench."""

import numpy as np

BEAT_BYTES = 64
BEAT_BITS = 8 * BEAT_BYTES
POS_PER_GROUP = 64

# format: code bits b, positions of a unit P, beats of a unit B
FORMATS = {0: (8, 64, 1), 1: (6, 256, 3), 2: (4, 128, 1)}
SCALE_MAX = 4


def scale_of(fmt, scale):
    """Format 0 takes the scale as 0 wherever it is used or recorded."""
    return 0 if fmt == 0 else scale


def code_max(fmt):
    return (1 << (FORMATS[fmt][0] - 1)) - 1


def units(ncb, fmt):
    return -(-ncb // FORMATS[fmt][1])


def storage_beats(ncb, fmt):
    return units(ncb, fmt) * FORMATS[fmt][2]


def buffer_bytes(ncb, fmt):
    return storage_beats(ncb, fmt) * BEAT_BYTES


def groups(ncb):
    return -(-ncb // POS_PER_GROUP)


def compress(x, fmt, scale):
    k = scale_of(fmt, scale)
    x = np.asarray(x, dtype=np.int64)
    half = 1 << (k - 1) if k else 0
    magnitude = np.minimum(code_max(fmt), (np.abs(x) + half) >> k)
    return np.where(x < 0, -magnitude, magnitude)


def decompress(codes, fmt, scale):
    k = scale_of(fmt, scale)
    codes = np.asarray(codes, dtype=np.int64)
    magnitude = np.minimum(127, np.abs(codes) << k)
    return np.where(codes < 0, -magnitude, magnitude)


def pack(codes, fmt, ncb, padding=None):
    """The bytes of a soft buffer: position p in bits b*p to b*p+b-1, least significant bit
    first, and the positions from Ncb to the end of the last unit as given (0 by the rule)."""
    bits, per_unit, _ = FORMATS[fmt]
    count = units(ncb, fmt) * per_unit
    full = np.zeros(count, dtype=np.int64)
    full[:ncb] = np.asarray(codes, dtype=np.int64)[:ncb]
    if padding is not None:
        full[ncb:] = np.asarray(padding, dtype=np.int64)[: count - ncb]
    fields = (full[:, None] & ((1 << bits) - 1)) >> np.arange(bits) & 1
    return np.packbits(fields.reshape(-1).astype(np.uint8), bitorder="little").tobytes()


def failed_positions(fmt, beat):
    """Positions of a buffer with any bit in storage beat `beat` of it."""
    bits = FORMATS[fmt][0]
    return range(BEAT_BITS * beat // bits, (BEAT_BITS * beat + BEAT_BITS - 1) // bits + 1)


def unpack(raw, fmt, ncb, failed_beats=()):
    """The codes of positions 0 to Ncb - 1, 0 at every position with a bit in a failed beat."""
    bits, per_unit, _ = FORMATS[fmt]
    count = units(ncb, fmt) * per_unit
    stream = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    fields = stream[: count * bits].reshape(count, bits).astype(np.int64)
    value = (fields << np.arange(bits)).sum(axis=1)
    codes = np.where(value >= 1 << (bits - 1), value - (1 << bits), value)
    for beat in failed_beats:
        for position in failed_positions(fmt, beat):
            if position < count:
                codes[position] = 0
    return codes[:ncb]


def stored_values(raw, fmt, scale, ncb, failed_beats=()):
    """The value that combining adds for each position of a stored buffer."""
    return decompress(unpack(raw, fmt, ncb, failed_beats), fmt, scale)


def written_buffer(h, fmt, scale, ncb):
    """The bytes a write-back of combined values h leaves in memory."""
    return pack(compress(np.asarray(h)[:ncb], fmt, scale), fmt, ncb)
