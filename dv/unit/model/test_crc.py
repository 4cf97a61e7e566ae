import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode

import btmodel


@pytest.mark.parametrize("kind", ["24A", "24B", "16"])
@pytest.mark.parametrize("length", [1, 24, 100, 3824, 8424])
def test_parity_matches_py3gpp(kind, length):
    rng = np.random.default_rng(length)
    bits = rng.integers(0, 2, length)
    reference = nrCRCEncode(bits, kind)[:, 0]
    width = 16 if kind == "16" else 24
    parity = int("".join(str(b) for b in reference[length:]), 2)
    assert btmodel.crc_remainder(np.r_[bits, np.zeros(width, int)], kind) == parity
    assert btmodel.crc_remainder(reference, kind) == 0
    assert np.array_equal(btmodel.crc_attach(bits, kind), reference)


@pytest.mark.parametrize("kind", ["24A", "24B", "16"])
def test_single_bit_error_detected(kind):
    rng = np.random.default_rng(7)
    word = nrCRCEncode(rng.integers(0, 2, 500), kind)[:, 0]
    for position in range(0, word.size, 37):
        flipped = word.copy()
        flipped[position] ^= 1
        assert btmodel.crc_remainder(flipped, kind) != 0


def test_known_generators():
    assert btmodel.crc_remainder([1] + [0] * 24, "24A") == 0x864CFB
    assert btmodel.crc_remainder([1] + [0] * 24, "24B") == 0x800063
    assert btmodel.crc_remainder([1] + [0] * 16, "16") == 0x1021


def test_rejects_unknown_kind_and_values():
    with pytest.raises(ValueError):
        btmodel.crc_remainder([0, 1], "24C")
    with pytest.raises(ValueError):
        btmodel.crc_remainder([0, 2], "16")
