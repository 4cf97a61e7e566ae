import numpy as np
import pytest
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

import btmodel
from btmodel import transmit

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

# (A, base graph 2, G, Qm, NL, rv); G values avoid E being a multiple of the
# non-filler buffer size, which nrRateRecoverLDPC cannot handle
FULL_BUFFER = [
    (24, True, 88, 2, 1, 3),
    (24, True, 728, 2, 1, 3),
    (200, True, 1200, 4, 1, 1),
    (1000, True, 3000, 6, 1, 2),
    (1000, True, 30000, 8, 2, 0),
    (3000, True, 9000, 1, 1, 3),
    (4000, False, 6000, 2, 1, 0),
    (8000, False, 20000, 4, 1, 1),
    (8000, False, 16800, 8, 3, 3),
    (30000, False, 48000, 6, 2, 2),
    (30000, False, 400008, 2, 4, 1),
]


def _soft(length, seed):
    return np.random.default_rng(seed).integers(-128, 128, length).astype(np.int8)


@pytest.mark.parametrize("a, bg2, g, qm, nl, rv", FULL_BUFFER)
def test_matches_py3gpp(a, bg2, g, qm, nl, rv):
    seg = btmodel.segment(a, bg2, g, qm, nl, rv, 0)
    assert not seg.desc_error, seg.errors
    soft = _soft(g, a + g)
    reference = nrRateRecoverLDPC(np.maximum(soft, -127).astype(float), a, 0.2 if bg2 else 0.9, rv, MODULATION[qm], nl)
    assert reference.shape == (seg.n, seg.c)
    keep = np.ones(seg.ncb, dtype=bool)
    keep[seg.filler_start : seg.filler_end] = False
    for r, part in enumerate(transmit.split_blocks(soft, seg)):
        s = btmodel.rate_recover(part, seg, r)
        assert s.shape == (seg.ncb,)
        assert np.array_equal(s[keep], reference[keep, r])
        assert not s[~keep].any()


def _direct_recover(soft, seg, r):
    e_len = seg.e[r]
    f = np.maximum(soft.astype(int), -127)
    e = np.empty(e_len, dtype=int)
    for i in range(seg.qm):
        for j in range(e_len // seg.qm):
            e[i * e_len // seg.qm + j] = f[i + j * seg.qm]
    s = np.zeros(seg.ncb, dtype=int)
    k = j = 0
    while k < e_len:
        position = (seg.k0 + j) % seg.ncb
        if not seg.filler_start <= position < seg.filler_end:
            s[position] += e[k]
            k += 1
        j += 1
    return s


@pytest.mark.parametrize(
    "a, bg2, g, qm, nl, rv, lbrm",
    [
        (8000, False, 20000, 2, 1, 3, 10000),
        (8000, False, 60000, 6, 1, 2, 6000),
        (24, True, 88, 2, 1, 3, 40),
        (1000, True, 16000, 4, 2, 3, 1000),
        (30000, False, 90000, 8, 1, 1, 30000),
    ],
)
def test_limited_buffer_against_direct_reading(a, bg2, g, qm, nl, rv, lbrm):
    seg = btmodel.segment(a, bg2, g, qm, nl, rv, lbrm)
    assert not seg.desc_error, seg.errors
    assert seg.ncb < seg.n
    soft = _soft(g, g)
    for r, part in enumerate(transmit.split_blocks(soft, seg)):
        assert np.array_equal(btmodel.rate_recover(part, seg, r), _direct_recover(part, seg, r))


@pytest.mark.parametrize(
    "a, bg2, g, qm, nl, rv, lbrm", [(1000, True, 6000, 4, 1, 2, 0), (8000, False, 40000, 2, 2, 3, 9000)]
)
def test_recovers_rate_matched_codeword(a, bg2, g, qm, nl, rv, lbrm):
    seg = btmodel.segment(a, bg2, g, qm, nl, rv, lbrm)
    bits = np.random.default_rng(5).integers(0, 2, a)
    f, coded = transmit.transport_block(bits, seg)
    for r, part in enumerate(transmit.split_blocks(f, seg)):
        s = btmodel.rate_recover(np.where(part == 1, -1, 1).astype(np.int8), seg, r)
        word = coded[: seg.ncb, r]
        hit = s != 0
        assert np.array_equal(s[hit] < 0, word[hit] == 1)
        assert hit.sum() == min(seg.e[r], seg.ncb - seg.f)


def test_minus_128_and_accumulation_limit():
    seg = btmodel.segment(24, True, 16 * 320, 2, 1, 0, 0)
    s = btmodel.rate_recover(np.full(seg.e[0], -128, dtype=np.int8), seg, 0)
    keep = np.ones(seg.ncb, dtype=bool)
    keep[seg.filler_start : seg.filler_end] = False
    assert np.all(s[keep] == -16 * 127)
    h = btmodel.combine(None, s, seg)
    assert np.all(h[keep] == -127) and np.all(h[~keep] == 127)


def test_combine_saturates_once_and_forces_filler():
    seg = btmodel.segment(24, True, 88, 2, 1, 0, 0)
    s = np.zeros(seg.ncb, dtype=int)
    s[:4] = [200, -300, 5, -5]
    prev = np.zeros(seg.harq_bytes, dtype=np.int8)
    prev[:4] = [-128, 100, 127, -128]
    prev[seg.filler_start] = -3
    h = btmodel.combine(prev, s, seg)
    assert list(h[:4]) == [73, -127, 127, -127]
    assert np.all(h[seg.filler_start : seg.filler_end] == 127)
    assert np.array_equal(btmodel.combine(None, s, seg)[:4], [127, -127, 5, -5])
    region = btmodel.harq_region(h, seg)
    assert region.size == 384 and not region[seg.ncb :].any() and np.array_equal(region[: seg.ncb], h)


def test_decoder_input_layout():
    seg = btmodel.segment(8000, False, 20000, 2, 1, 0, 20000)
    h = (np.arange(seg.ncb) % 200 - 100).astype(np.int16)
    app = btmodel.decoder_input(h, seg)
    assert app.shape == (68, seg.zc)
    assert not app[:2].any()
    flat = app.ravel()
    assert np.array_equal(flat[2 * seg.zc : 2 * seg.zc + seg.ncb], h)
    assert not flat[2 * seg.zc + seg.ncb :].any()
    assert app[2 + 5, 7] == h[5 * seg.zc + 7]
    assert btmodel.decoder_input(np.zeros(350), btmodel.segment(24, True, 88, 2, 1, 0, 0)).shape == (52, 7)


def test_wrong_length_rejected():
    seg = btmodel.segment(24, True, 88, 2, 1, 0, 0)
    with pytest.raises(ValueError):
        btmodel.rate_recover(np.zeros(86, dtype=np.int8), seg, 0)
