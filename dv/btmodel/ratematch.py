import numpy as np

from . import softbuf

LLR_MAX = 127
ACC_MAX = 2047


def read_llr(values):
    """Soft bytes as stored, with -128 read as -127."""
    values = np.asarray(values).astype(np.int16)
    if values.size and (values.min() < -128 or values.max() > 127):
        raise ValueError("soft value outside int8")
    return np.maximum(values, -LLR_MAX)


def sat(values):
    return np.clip(values, -LLR_MAX, LLR_MAX)


def buffer_positions(seg):
    """Non-filler circular-buffer positions in bit-selection order, starting at k0."""
    valid = np.concatenate([np.arange(0, seg.filler_start), np.arange(seg.filler_end, seg.ncb)])
    start = int(np.searchsorted(valid, seg.k0)) % valid.size
    return np.roll(valid, -start)


def deinterleave(f, qm):
    f = np.asarray(f)
    if f.size % qm:
        raise ValueError("E is not a multiple of Qm")
    return f.reshape(f.size // qm, qm).T.ravel()


def interleave(e, qm):
    e = np.asarray(e)
    return e.reshape(qm, e.size // qm).T.ravel()


def rate_recover(soft, seg, r):
    """Exact per-position sums s_k (k < Ncb) of block r's soft bits."""
    length = seg.e[r]
    soft = read_llr(soft)
    if soft.size != length:
        raise ValueError(f"block {r} needs {length} soft bits, got {soft.size}")
    e = deinterleave(soft, seg.qm).astype(np.int64)
    order = buffer_positions(seg)
    positions = order[np.arange(length) % order.size]
    s = np.zeros(seg.ncb, dtype=np.int64)
    np.add.at(s, positions, e)
    if s.size and np.abs(s).max() > ACC_MAX:
        raise OverflowError("recovered sum exceeds 12 bits")
    return s


def combine(prev, s, seg):
    """Combined soft buffer h (length Ncb).

    prev holds the stored values p_k, from stored_values, or None when the block combines
    nothing. A format-0 buffer's bytes may be passed as they are.
    """
    s = np.asarray(s, dtype=np.int64)[: seg.ncb]
    if prev is None:
        h = sat(s)
    else:
        stored = read_llr(np.asarray(prev)[: seg.ncb]).astype(np.int64)
        h = sat(stored + s)
    h[seg.filler_start : seg.filler_end] = LLR_MAX
    return h.astype(np.int16)


def harq_region(h, seg):
    """The S bytes written back for one block, as int8: compress(h) in the job's format, then zero codes."""
    data = softbuf.write_buffer(h, seg.harq_fmt, seg.harq_scale, seg.ncb)
    return np.frombuffer(data, dtype=np.int8).copy()


def stored_values(region, seg, error_beats=()):
    """Stored values p_k (k < Ncb) of a block's soft buffer in the job's format.

    Every position with a bit in one of error_beats (beat indices from the buffer's start)
    reads as 0, as after an error response on that beat.
    """
    if not isinstance(region, (bytes, bytearray)):
        region = np.asarray(region).astype(np.int8).tobytes()
    return softbuf.read_buffer(region, seg.harq_fmt, seg.harq_scale, seg.ncb, error_beats)


def decoder_input(h, seg):
    """Initial APP values, (Nc, Zc)."""
    columns = seg.nc
    flat = np.zeros(columns * seg.zc, dtype=np.int16)
    flat[2 * seg.zc : 2 * seg.zc + seg.ncb] = np.asarray(h)[: seg.ncb]
    return flat.reshape(columns, seg.zc)
