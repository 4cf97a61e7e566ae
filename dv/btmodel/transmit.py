import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

from .ratematch import interleave
from .tables import LIFTING_SETS


def _py3gpp_set_index(k, bg2):
    """Set index that nrLDPCEncode derives from K alone."""
    if bg2:
        kb = 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    else:
        kb = 22
    best, index = None, None
    for ils, sizes in enumerate(LIFTING_SETS):
        for z in sizes:
            if kb * z >= k and (best is None or kb * z < best):
                best, index = kb * z, ils
    return index


def attach_tb_crc(a_bits, seg):
    return nrCRCEncode(np.asarray(a_bits, dtype=int), seg.crc)[:, 0].astype(np.int8)


def code_blocks(a_bits, seg):
    """Code blocks c_0 .. c_(K-1) per block, filler as -1, shape (K, C)."""
    tb = attach_tb_crc(a_bits, seg)
    return nrCodeBlockSegmentLDPC(tb.astype(int), 2 if seg.bg2 else 1)


def ldpc_encode(blocks, seg):
    """Encoded blocks d_0 .. d_(N-1), filler as -1, shape (N, C).

    nrLDPCEncode picks the set index from K with the Kb of K rather than of B, which is
    wrong for base graph 2 with K <= 640, so those blocks go through its row-by-row
    encoder with the set index given explicitly.
    """
    blocks = np.asarray(blocks)
    bgn = 2 if seg.bg2 else 1
    if _py3gpp_set_index(seg.k, seg.bg2) == seg.ils:
        return nrLDPCEncode(blocks.copy(), bgn).astype(np.int8)
    graph = _load_basegraph(seg.ils, bgn)
    coded = np.zeros((seg.n, blocks.shape[1]), dtype=np.int8)
    for r in range(blocks.shape[1]):
        message = np.where(blocks[:, r] < 0, 0, blocks[:, r])
        word = _encode_thangaraj(graph, seg.zc, message).astype(np.int8)
        word[: seg.k][blocks[:, r] < 0] = -1
        coded[:, r] = word[2 * seg.zc :]
    return coded


def _select(d, seg, length):
    selected = np.empty(length, dtype=np.int8)
    k = j = 0
    while k < length:
        bit = d[(seg.k0 + j) % seg.ncb]
        if bit >= 0:
            selected[k] = bit
            k += 1
        j += 1
    return selected


def rate_match(coded, seg):
    """Rate-matched bits f of every block, concatenated in block order (length G)."""
    if seg.nl == 1 and seg.ncb == seg.n:
        return nrRateMatchLDPC(coded.astype(float), seg.g, seg.rv, _modulation(seg.qm), 1).astype(np.int8)
    parts = [interleave(_select(coded[:, r], seg, seg.e[r]), seg.qm) for r in range(seg.c)]
    return np.concatenate(parts)


def split_blocks(f, seg):
    """Per-block slices of a concatenated rate-matched sequence."""
    bounds = np.cumsum([0] + list(seg.e))
    return [f[bounds[r] : bounds[r + 1]] for r in range(seg.c)]


def transport_block(a_bits, seg):
    """Rate-matched bits of a transport block and its encoded blocks."""
    coded = ldpc_encode(code_blocks(a_bits, seg), seg)
    return rate_match(coded, seg), coded


def _modulation(qm):
    return {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}[qm]
