"""Bit selection and bit interleaving of one code block, written from the encoder specification."""

from dataclasses import dataclass

import numpy as np

LIFTING_SIZES = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a * 2**j <= 384})
RV_START = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}
INFO_COLS = {False: 22, True: 10}
BUFFER_COLS = {False: 66, True: 50}
WORD_BITS = 256


@dataclass
class BlockParams:
    bg2: bool
    zc: int
    kp: int
    ncb: int
    rv: int
    qm: int
    e: int

    @property
    def k(self):
        return INFO_COLS[self.bg2] * self.zc

    @property
    def n(self):
        return BUFFER_COLS[self.bg2] * self.zc

    @property
    def f(self):
        return self.k - self.kp

    @property
    def k0(self):
        return RV_START[self.bg2][self.rv] * self.ncb // self.n * self.zc

    @property
    def filler(self):
        return range(self.kp - 2 * self.zc, self.k - 2 * self.zc)

    def check(self):
        assert self.zc in LIFTING_SIZES
        assert 2 * self.zc < self.kp <= self.k
        assert self.k - 2 * self.zc <= self.ncb <= self.n
        assert self.qm in (1, 2, 4, 6, 8)
        assert self.e % self.qm == 0 and 0 < self.e <= 16 * (self.ncb - self.f)


def random_buffer(params, rng):
    """Circular buffer d_0 .. d_(N-1) with the filler positions at 0."""
    d = rng.integers(0, 2, size=params.n, dtype=np.uint8)
    d[params.filler.start : params.filler.stop] = 0
    return d


def buffer_words(d):
    """256-bit words, position 256 w + b in bit b of word w, past N as 0."""
    words = []
    for start in range(0, d.size, WORD_BITS):
        chunk = d[start : start + WORD_BITS]
        words.append(int.from_bytes(np.packbits(chunk, bitorder="little").tobytes(), "little"))
    return words


def select(d, params):
    """e_0 .. e_(E-1): positions from k0 on, modulo Ncb, filler skipped, repeated as needed."""
    filler = params.filler
    e = []
    k = params.k0
    while len(e) < params.e:
        position = k % params.ncb
        if position not in filler:
            e.append(d[position])
        k += 1
    return np.array(e, dtype=np.uint8)


def interleave(e, qm):
    """f_(i + j Qm) = e_(i R + j)."""
    rows = e.size // qm
    return e.reshape(qm, rows).T.ravel()


def rate_match(d, params):
    return interleave(select(d, params), params.qm)


def py3gpp_rate_match(d, params):
    """py3gpp's rate matching of a full circular buffer, with the filler marked as it expects."""
    from py3gpp import nrRateMatchLDPC

    assert params.ncb == params.n
    marked = d.astype(np.int64)
    marked[params.filler.start : params.filler.stop] = -1
    modulation = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}[params.qm]
    return nrRateMatchLDPC(marked.reshape(-1, 1), params.e, params.rv, modulation, 1).astype(np.uint8)
