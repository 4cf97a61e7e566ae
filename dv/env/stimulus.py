from dataclasses import dataclass

import numpy as np

import btmodel
from btmodel import transmit


@dataclass
class TransportBlock:
    a: np.ndarray
    seg: object
    blocks: list
    codewords: list
    rate_matched: list
    soft: list
    e: list
    zc: int
    ncb: int
    k0: int

    @property
    def soft_bytes(self):
        return b"".join(block.astype(np.int8).tobytes() for block in self.soft)


def block_sizes(a, bg2):
    seg = btmodel.segment(a, bg2, 0, 2, 1, 0, 0)
    return seg.crc, seg.b, seg.c, seg.kp, seg.zc


def quantize(f, rng, amplitude, snr_db=None):
    """Soft bits of rate-matched bits f: amplitude times (1 - 2f), Gaussian noise at snr_db."""
    values = amplitude * (1.0 - 2.0 * np.asarray(f, dtype=float))
    if snr_db is not None:
        sigma = amplitude / (10.0 ** (snr_db / 20.0))
        values = values + rng.normal(0.0, sigma, len(values))
    return np.clip(np.rint(values), -128, 127).astype(np.int8)


def build(a, bg2, g, qm, layers, rv, tbs_lbrm, rng, snr_db=None, amplitude=24, bits=None):
    """Transport block encoded and rate matched by the model's py3gpp-based builder, then soft bits."""
    seg = btmodel.segment(a, bg2, g, qm, layers, rv, tbs_lbrm)
    if seg.desc_error:
        raise ValueError(f"no transport block for a descriptor error: {seg.errors}")
    if bits is None:
        bits = rng.integers(0, 2, a)
    bits = np.asarray(bits, dtype=np.int8)
    f, coded = transmit.transport_block(bits, seg)
    blocks = transmit.code_blocks(bits, seg)
    matched = transmit.split_blocks(f, seg)
    soft = [quantize(part, rng, amplitude, snr_db) for part in matched]
    return TransportBlock(bits, seg, [blocks[:, r] for r in range(seg.c)], [coded[:, r] for r in range(seg.c)],
                          matched, soft, list(seg.e), seg.zc, seg.ncb, seg.k0)


def harq_buffer(seg, values=None, codes=None):
    """S bytes of a block's soft buffer in the job's format, for preloading HARQ memory.

    Give either combined values (-127 to 127, compressed with the job's scale) or codes as
    stored, one per position below Ncb; positions from Ncb to the end of the last unit are 0.
    """
    if (values is None) == (codes is None):
        raise ValueError("give either values or codes")
    if codes is None:
        codes = btmodel.compress(np.asarray(values)[:seg.ncb], seg.harq_fmt, seg.harq_scale)
    codes = np.asarray(codes)
    if codes.size != seg.ncb:
        raise ValueError(f"{codes.size} codes for Ncb = {seg.ncb}")
    return btmodel.pack_codes(codes, seg.harq_fmt)
