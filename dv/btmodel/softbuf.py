import numpy as np

LLR_MAX = 127
SCALE_MAX = 4
BEAT_BYTES = 64
BEAT_BITS = 8 * BEAT_BYTES
GROUP = 64

# format: code bits b, positions P of a unit, beats B of a unit
FORMATS = {0: (8, 64, 1), 1: (6, 256, 3), 2: (4, 128, 1)}
RESERVED_FORMAT = 3


def format_errors(fmt, scale):
    """Descriptor errors of a harq_fmt and harq_scale pair, which apply whether or not HARQ is enabled."""
    if fmt not in FORMATS:
        return ["reserved soft-buffer format"]
    if fmt != 0 and not 0 <= scale <= SCALE_MAX:
        return ["soft-buffer scale above 4"]
    return []


def effective_scale(fmt, scale):
    """The scale a job uses and records: format 0 takes 0 whatever the field holds."""
    return 0 if fmt == 0 else int(scale)


def code_bits(fmt):
    return FORMATS[fmt][0]


def code_max(fmt):
    """Largest code magnitude M that compression writes (127, 31 or 7)."""
    return (1 << (code_bits(fmt) - 1)) - 1


def compress(x, fmt, scale):
    """Codes of combined values x (-127 to 127): round half away from zero, symmetric saturation."""
    x = np.asarray(x, dtype=np.int64)
    if x.size and (x.min() < -LLR_MAX or x.max() > LLR_MAX):
        raise ValueError("combined value outside -127 to 127")
    k = effective_scale(fmt, scale)
    half = 1 << (k - 1) if k else 0
    magnitude = np.minimum(code_max(fmt), (np.abs(x) + half) >> k)
    return np.where(x < 0, -magnitude, magnitude)


def decompress(codes, fmt, scale):
    """Stored values of codes: magnitude shifted up by the scale, saturated to 127.

    The code -M - 1, which compression never writes, reads with magnitude M + 1, so a stored
    -128 in format 0 reads as -127.
    """
    codes = np.asarray(codes, dtype=np.int64)
    limit = code_max(fmt) + 1
    if codes.size and (codes.min() < -limit or codes.max() >= limit):
        raise ValueError(f"code outside the {code_bits(fmt)}-bit range")
    magnitude = np.minimum(LLR_MAX, np.abs(codes) << effective_scale(fmt, scale))
    return np.where(codes < 0, -magnitude, magnitude)


def units(ncb, fmt):
    return -(-int(ncb) // FORMATS[fmt][1])


def storage_beats(ncb, fmt):
    """Beats that a block's read and write-back move, ceil(Ncb / P) * B."""
    return units(ncb, fmt) * FORMATS[fmt][2]


def buffer_bytes(ncb, fmt):
    """S, the bytes of one block's soft buffer; block r starts at harq_addr + r * S."""
    return storage_beats(ncb, fmt) * BEAT_BYTES


def position_groups(ncb):
    """64-position groups of the combine stream and of the write-back's read-out, ceil(Ncb / 64)."""
    return -(-int(ncb) // GROUP)


def footprint(ncb, fmt):
    """(storage beats, S in bytes) of one block of Ncb positions in a format."""
    return storage_beats(ncb, fmt), buffer_bytes(ncb, fmt)


def pack_codes(codes, fmt):
    """Bytes of codes in a format, padded with zero codes to the end of the last unit.

    Position i of the buffer occupies bits b * i to b * i + b - 1, and bit n is bit n mod 8 of
    byte n // 8, so a code's least significant bit comes first.
    """
    bits, positions, _ = FORMATS[fmt]
    codes = np.asarray(codes, dtype=np.int64)
    limit = code_max(fmt) + 1
    if codes.size and (codes.min() < -limit or codes.max() >= limit):
        raise ValueError(f"code outside the {bits}-bit range")
    padded = np.zeros(units(codes.size, fmt) * positions, dtype=np.int64)
    padded[: codes.size] = codes
    raw = padded & ((1 << bits) - 1)
    stream = (raw[:, None] >> np.arange(bits)) & 1
    return np.packbits(stream.astype(np.uint8).ravel(), bitorder="little").tobytes()


def unpack_codes(data, fmt, count=None):
    """Signed codes of a buffer in a format; the first count of them, or every whole unit's."""
    bits, positions, beats = FORMATS[fmt]
    data = np.frombuffer(bytes(data), dtype=np.uint8)
    unit_bytes = beats * BEAT_BYTES
    whole = data.size // unit_bytes * unit_bytes
    stream = np.unpackbits(data[:whole], bitorder="little").reshape(-1, bits).astype(np.int64)
    raw = (stream << np.arange(bits)).sum(axis=1)
    codes = np.where(raw >= 1 << (bits - 1), raw - (1 << bits), raw)
    if count is not None:
        if count > codes.size:
            raise ValueError(f"{count} codes asked of a buffer that holds {codes.size}")
        codes = codes[:count]
    return codes


def code_bit_range(position, fmt):
    """First and last bit of a position's code, counted from the start of the buffer."""
    bits = code_bits(fmt)
    return bits * position, bits * position + bits - 1


def beat_positions(beat, fmt):
    """Positions with any bit in one beat of a buffer, counted from the buffer's first beat.

    In format 1 the first and last of them are shared with the neighbouring beats of the unit
    (positions 85 and 170 of each unit).
    """
    bits = code_bits(fmt)
    first = beat * BEAT_BITS // bits
    last = (beat * BEAT_BITS + BEAT_BITS - 1) // bits
    return np.arange(first, last + 1)


def write_buffer(h, fmt, scale, ncb):
    """The S bytes that a write-back stores: compress(h_k) for k < Ncb, zero codes after."""
    return pack_codes(compress(np.asarray(h)[:ncb], fmt, scale), fmt)


def read_buffer(data, fmt, scale, ncb, error_beats=()):
    """Stored values p_k (k < Ncb) of a buffer, with every position of a failing beat read as 0."""
    codes = unpack_codes(bytes(data)[: buffer_bytes(ncb, fmt)], fmt).copy()
    for beat in error_beats:
        positions = beat_positions(beat, fmt)
        codes[positions[positions < codes.size]] = 0
    if codes.size < ncb:
        raise ValueError(f"buffer of {codes.size} positions for Ncb = {ncb}")
    return decompress(codes[:ncb], fmt, scale)
