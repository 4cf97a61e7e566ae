import numpy as np
import pytest

import btmodel
from btmodel import softbuf

# format, scale, combined value, code, worked by hand from the compression rules
COMPRESS_CASES = (
    (0, 0, 127, 127), (0, 0, -127, -127), (0, 0, 1, 1), (0, 4, 100, 100), (0, 7, -3, -3),
    (1, 0, 31, 31), (1, 0, 32, 31), (1, 0, -100, -31), (1, 0, 127, 31),
    (1, 1, 1, 1), (1, 1, -1, -1), (1, 1, 2, 1), (1, 1, 3, 2), (1, 1, -3, -2), (1, 1, 62, 31), (1, 1, 63, 31),
    (1, 1, 127, 31), (1, 1, -127, -31),
    (1, 2, 1, 0), (1, 2, 2, 1), (1, 2, -2, -1), (1, 2, 6, 2), (1, 2, 122, 31), (1, 2, 126, 31), (1, 2, 127, 31),
    (1, 3, 3, 0), (1, 3, 4, 1), (1, 3, -4, -1), (1, 3, 11, 1), (1, 3, 12, 2), (1, 3, 127, 16), (1, 3, -127, -16),
    (1, 4, 7, 0), (1, 4, 8, 1), (1, 4, 24, 2), (1, 4, 127, 8),
    (2, 0, 7, 7), (2, 0, 8, 7), (2, 0, -5, -5), (2, 0, 127, 7), (2, 0, -127, -7),
    (2, 1, 1, 1), (2, 1, 13, 7), (2, 1, 12, 6), (2, 1, 14, 7), (2, 1, -14, -7),
    (2, 2, 1, 0), (2, 2, 2, 1), (2, 2, -2, -1), (2, 2, 25, 6), (2, 2, 26, 7), (2, 2, -30, -7), (2, 2, 127, 7),
    (2, 3, 4, 1), (2, 3, 3, 0), (2, 3, 52, 7), (2, 3, 51, 6),
    (2, 4, 103, 6), (2, 4, 104, 7), (2, 4, 127, 7), (2, 4, -127, -7),
)

# format, scale, code, stored value
DECOMPRESS_CASES = (
    (0, 0, 127, 127), (0, 0, -128, -127), (0, 3, 5, 5), (0, 0, 0, 0),
    (1, 0, -32, -32), (1, 0, 31, 31), (1, 1, 31, 62), (1, 1, -32, -64), (1, 2, 31, 124), (1, 2, -32, -127),
    (1, 3, 1, 8), (1, 3, 15, 120), (1, 3, 16, 127), (1, 3, -16, -127), (1, 3, -31, -127), (1, 4, 7, 112),
    (1, 4, 8, 127),
    (2, 0, -8, -8), (2, 0, 7, 7), (2, 2, 7, 28), (2, 2, -8, -32), (2, 3, 7, 56), (2, 4, 7, 112),
    (2, 4, -8, -127), (2, 4, -7, -112),
)

SCALES = ((0, 0),) + tuple((fmt, k) for fmt in (1, 2) for k in range(5))


def reference_compress(x, bits, k):
    limit = 2 ** (bits - 1) - 1
    half = 2 ** (k - 1) if k > 0 else 0
    magnitude = min(limit, (abs(x) + half) // 2**k)
    return -magnitude if x < 0 else magnitude


def reference_pack(codes, bits, unit_bytes):
    length = -(-len(codes) * bits // (8 * unit_bytes)) * unit_bytes
    out = bytearray(length)
    for position, code in enumerate(codes):
        raw = code % 2**bits
        for bit in range(bits):
            if raw >> bit & 1:
                n = bits * position + bit
                out[n // 8] |= 1 << (n % 8)
    return bytes(out)


@pytest.mark.parametrize("fmt, scale, value, code", COMPRESS_CASES)
def test_compress_by_hand(fmt, scale, value, code):
    assert int(btmodel.compress(value, fmt, scale)) == code


@pytest.mark.parametrize("fmt, scale, code, value", DECOMPRESS_CASES)
def test_decompress_by_hand(fmt, scale, code, value):
    assert int(btmodel.decompress(code, fmt, scale)) == value


@pytest.mark.parametrize("fmt, scale", SCALES)
def test_compress_tables(fmt, scale):
    bits = softbuf.code_bits(fmt)
    values = np.arange(-127, 128)
    codes = btmodel.compress(values, fmt, scale)
    assert list(codes) == [reference_compress(int(x), bits, scale) for x in values]
    assert np.array_equal(codes, -codes[::-1])
    assert codes.max() <= softbuf.code_max(fmt) and codes.min() == -codes.max()
    assert np.all(np.diff(codes) >= 0)

    # round trip error is at most half a step, except where the code saturates
    back = btmodel.decompress(codes, fmt, scale)
    inside = np.abs(codes) < softbuf.code_max(fmt)
    assert np.all(np.abs(back - values)[inside] <= (1 << scale) // 2)


def test_format_zero_is_identity_whatever_the_scale():
    values = np.arange(-127, 128)
    for scale in range(8):
        assert np.array_equal(btmodel.compress(values, 0, scale), values)
        assert np.array_equal(btmodel.decompress(values, 0, scale), values)


def test_range_checks():
    with pytest.raises(ValueError):
        btmodel.compress(128, 1, 1)
    with pytest.raises(ValueError):
        btmodel.compress(-128, 0, 0)
    with pytest.raises(ValueError):
        btmodel.decompress(32, 1, 1)
    with pytest.raises(ValueError):
        btmodel.decompress(-9, 2, 0)
    with pytest.raises(ValueError):
        btmodel.pack_codes([8], 2)


@pytest.mark.parametrize("fmt", (0, 1, 2))
def test_pack_matches_bit_by_bit_reference(fmt):
    bits, positions, beats = softbuf.FORMATS[fmt]
    rng = np.random.default_rng(fmt)
    limit = 2 ** (bits - 1)
    for count in (1, positions - 1, positions, positions + 1, 3 * positions + 17):
        codes = rng.integers(-limit, limit, count)
        packed = btmodel.pack_codes(codes, fmt)
        assert packed == reference_pack([int(c) for c in codes], bits, 64 * beats)
        assert len(packed) == -(-count // positions) * beats * 64
        unpacked = btmodel.unpack_codes(packed, fmt)
        assert np.array_equal(unpacked[:count], codes) and not unpacked[count:].any()
        assert np.array_equal(btmodel.unpack_codes(packed, fmt, count), codes)


def test_bit_order_by_hand():
    # format 2: position 0 in the low nibble
    assert btmodel.pack_codes([3, -1], 2)[:2] == bytes([0xF3, 0])
    # format 1: position 0 in bits 0 to 5, position 1 in bits 6 to 11
    assert btmodel.pack_codes([1, -1], 1)[:2] == bytes([0xC1, 0x0F])
    # format 0: byte k is position k
    assert btmodel.pack_codes([-128, 5], 0)[:2] == bytes([0x80, 0x05])


def test_straddling_positions_of_format_1():
    assert softbuf.code_bit_range(85, 1) == (510, 515)
    assert softbuf.code_bit_range(170, 1) == (1020, 1025)
    assert softbuf.code_bit_range(256 + 85, 1) == (1536 + 510, 1536 + 515)

    # -21 is 101011 in six bits, so bits 510 to 515 are 1, 1, 0, 1, 0, 1
    codes = np.zeros(512, dtype=int)
    codes[85] = -21
    codes[170] = 31
    codes[256 + 85] = 1
    packed = btmodel.pack_codes(codes, 1)
    assert len(packed) == 384
    assert packed[63] == 0xC0 and packed[64] == 0x0A
    assert packed[127] == 0xF0 and packed[128] == 0x01
    assert packed[192 + 63] == 0x40 and packed[192 + 64] == 0x00
    others = set(range(384)) - {63, 64, 127, 128, 255}
    assert not any(packed[i] for i in others)


def test_beat_positions():
    assert list(softbuf.beat_positions(0, 0)) == list(range(64))
    assert list(softbuf.beat_positions(5, 0)) == list(range(320, 384))
    assert list(softbuf.beat_positions(1, 2)) == list(range(128, 256))
    assert list(softbuf.beat_positions(0, 1)) == list(range(0, 86))
    assert list(softbuf.beat_positions(1, 1)) == list(range(85, 171))
    assert list(softbuf.beat_positions(2, 1)) == list(range(170, 256))
    assert list(softbuf.beat_positions(4, 1)) == list(range(256 + 85, 256 + 171))

    # every position of a failing beat is zeroed, and only those
    codes = np.arange(1, 513) % 31 + 1
    data = btmodel.pack_codes(codes, 1)
    stored = softbuf.read_buffer(data, 1, 0, 512, error_beats=(1, 3))
    zero = set(range(85, 171)) | set(range(256, 342))
    assert [k for k in range(512) if stored[k] == 0] == sorted(zero)
    assert all(stored[k] == codes[k] for k in range(512) if k not in zero)


@pytest.mark.parametrize("ncb, fmt, beats, size", (
    (1400, 0, 22, 1408), (1400, 1, 18, 1152), (1400, 2, 11, 704),
    (25000, 0, 391, 25024), (25000, 1, 294, 18816), (25000, 2, 196, 12544),
    (25344, 0, 396, 25344), (25344, 1, 297, 19008), (25344, 2, 198, 12672),
    (256, 1, 3, 192), (257, 1, 6, 384), (128, 2, 1, 64), (129, 2, 2, 128),
))
def test_footprint(ncb, fmt, beats, size):
    assert btmodel.footprint(ncb, fmt) == (beats, size)
    assert softbuf.position_groups(ncb) == -(-ncb // 64)


def test_footprint_ratios_within_one_unit():
    for ncb in range(64, 25345, 97):
        full = softbuf.storage_beats(ncb, 0)
        assert abs(softbuf.storage_beats(ncb, 1) - 0.75 * full) <= 3
        assert abs(softbuf.storage_beats(ncb, 2) - 0.5 * full) <= 1


def test_write_and_read_buffer():
    ncb = 1400
    rng = np.random.default_rng(7)
    h = rng.integers(-127, 128, ncb)
    for fmt, scale in SCALES:
        data = softbuf.write_buffer(h, fmt, scale, ncb)
        assert len(data) == softbuf.buffer_bytes(ncb, fmt)
        codes = btmodel.unpack_codes(data, fmt)
        assert np.array_equal(codes[:ncb], btmodel.compress(h, fmt, scale)) and not codes[ncb:].any()
        stored = softbuf.read_buffer(data, fmt, scale, ncb)
        assert np.array_equal(stored, btmodel.decompress(btmodel.compress(h, fmt, scale), fmt, scale))
