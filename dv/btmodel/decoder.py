from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from .crc import crc_remainder_bits
from .tables import COLS, base_graph, layer_order

LLR_MAX = 127
MSG_MAX = 31
NORM_ENTRIES = 16


@dataclass
class BlockResult:
    hard: np.ndarray
    app: np.ndarray
    iterations: int
    passed: bool
    crc_ok: bool
    syndrome_ok: bool
    check_pass: bool
    clean: bool
    alpha: list = field(default_factory=list)
    unsat: list = field(default_factory=list)


@lru_cache(maxsize=64)
def _schedule(bg2, zc, ils, order):
    """Per processed layer: flat APP index (degree, Zc) of check (l, z) to each column."""
    shifts = base_graph(bg2)[ils]
    lanes = np.arange(zc)
    layers = []
    for layer in order:
        cols = np.flatnonzero(shifts[layer] >= 0)
        offset = shifts[layer, cols] % zc
        flat = cols[:, None] * zc + (lanes[None, :] + offset[:, None]) % zc
        flat.setflags(write=False)
        layers.append(flat)
    return tuple(layers)


def _check_args(bg2, zc, iter_limit, norm_table, columns):
    if not 1 <= iter_limit <= 31:
        raise ValueError(f"iteration limit {iter_limit} outside 1 to 31")
    table = [int(v) for v in norm_table]
    if len(table) != NORM_ENTRIES:
        raise ValueError("normalization table needs 16 entries")
    if any(not 1 <= v <= 16 for v in table):
        raise ValueError("normalization factor outside 1 to 16")
    if columns != COLS[bool(bg2)]:
        raise ValueError(f"decoder input needs {COLS[bool(bg2)]} columns")
    return table


def _syndrome_zero(hard, layers):
    ok = np.ones(hard.shape[0], dtype=bool)
    for flat in layers:
        ok &= ~np.any(np.bitwise_xor.reduce(hard[:, flat], axis=1), axis=1)
    return ok


def _crc_ok(hard, crc_kind, kp):
    return ~np.any(crc_remainder_bits(hard[:, :kp], crc_kind), axis=1)


def _update_bittrue(values, messages, alpha):
    q = np.clip(values - messages, -LLR_MAX, LLR_MAX)
    negative = q < 0
    parity = np.bitwise_xor.reduce(negative, axis=1)
    magnitude = np.abs(q)
    lowest = np.partition(magnitude, 1, axis=1)
    jmin = np.argmin(magnitude, axis=1)
    scale = alpha[:, None]
    n1 = np.minimum(MSG_MAX, (scale * lowest[:, 0]) >> 4)
    n2 = np.minimum(MSG_MAX, (scale * lowest[:, 1]) >> 4)
    at_min = np.arange(values.shape[1])[None, :, None] == jmin[:, None, :]
    new_magnitude = np.where(at_min, n2[:, None, :], n1[:, None, :])
    new_messages = np.where(negative ^ parity[:, None, :], -new_magnitude, new_magnitude)
    return np.clip(q + new_messages, -LLR_MAX, LLR_MAX), new_messages


def _update_float(values, messages, alpha):
    q = values - messages
    negative = q < 0
    parity = np.bitwise_xor.reduce(negative, axis=1)
    magnitude = np.abs(q)
    lowest = np.partition(magnitude, 1, axis=1)
    jmin = np.argmin(magnitude, axis=1)
    scale = alpha[:, None] / 16.0
    n1 = scale * lowest[:, 0]
    n2 = scale * lowest[:, 1]
    at_min = np.arange(values.shape[1])[None, :, None] == jmin[:, None, :]
    new_magnitude = np.where(at_min, n2[:, None, :], n1[:, None, :])
    new_messages = np.where(negative ^ parity[:, None, :], -new_magnitude, new_magnitude)
    return q + new_messages, new_messages


def decode_batch(
    app,
    bg2,
    zc,
    ils,
    iter_limit,
    et_en,
    adapt_en,
    norm_table,
    crc_kind=None,
    kp=None,
    bittrue=True,
):
    """Layered normalized min-sum on a batch of blocks (blocks, Nc, Zc); one result per block."""
    app = np.asarray(app)
    if app.ndim != 3 or app.shape[2] != zc:
        raise ValueError("decoder input must be (blocks, Nc, Zc)")
    table = _check_args(bg2, zc, iter_limit, norm_table, app.shape[1])
    if et_en and crc_kind is None:
        raise ValueError("early termination needs the block CRC")
    blocks = app.shape[0]
    columns = app.shape[1]
    layers = _schedule(bool(bg2), zc, ils, layer_order(bg2))
    update = _update_bittrue if bittrue else _update_float

    if bittrue:
        if np.abs(app).max(initial=0) > LLR_MAX:
            raise ValueError("decoder input outside -127 to 127")
        values = app.reshape(blocks, columns * zc).astype(np.int16)
        messages = [np.zeros((blocks,) + flat.shape, dtype=np.int16) for flat in layers]
    else:
        values = app.reshape(blocks, columns * zc).astype(np.float64)
        messages = [np.zeros((blocks,) + flat.shape) for flat in layers]

    active = np.arange(blocks)
    alpha = np.full(blocks, table[0], dtype=np.int16)
    previous_unsat = np.zeros(blocks, dtype=np.int64)
    alpha_log = [[] for _ in range(blocks)]
    unsat_log = [[] for _ in range(blocks)]
    results = [None] * blocks

    for iteration in range(iter_limit):
        if not adapt_en:
            alpha[:] = table[min(iteration, NORM_ENTRIES - 1)]
        unsat = np.zeros(active.size, dtype=np.int64)
        changed = np.zeros(active.size, dtype=bool)

        for index, flat in enumerate(layers):
            read = values[:, flat]
            hard_read = read < 0
            unsat += np.count_nonzero(np.bitwise_xor.reduce(hard_read, axis=1), axis=1)
            written, messages[index] = update(read, messages[index], alpha)
            changed |= np.any((written < 0) != hard_read, axis=(1, 2))
            values[:, flat] = written

        for slot, block in enumerate(active):
            alpha_log[block].append(int(alpha[slot]))
            unsat_log[block].append(int(unsat[slot]))
        clean = (unsat == 0) & ~changed
        hard = (values < 0).astype(np.int8)
        last = iteration == iter_limit - 1

        # stop decision
        done = np.zeros(active.size, dtype=bool)
        passed = np.zeros(active.size, dtype=bool)
        crc_ok = np.zeros(active.size, dtype=bool)
        syndrome_ok = clean.copy()
        check_pass = np.zeros(active.size, dtype=bool)
        if crc_kind is not None and (last or (et_en and clean.any())):
            crc_ok = _crc_ok(hard, crc_kind, kp)
        if et_en:
            done |= clean & crc_ok
            passed |= clean & crc_ok
        if last:
            done[:] = True
            passed |= clean & crc_ok
            check_pass = ~clean
            if check_pass.any():
                syndrome_ok[check_pass] = _syndrome_zero(hard[check_pass], layers)
            passed |= check_pass & syndrome_ok & crc_ok

        for slot in np.flatnonzero(done):
            block = active[slot]
            final = values[slot].reshape(columns, zc).copy()
            results[block] = BlockResult(
                hard=hard[slot].reshape(columns, zc).copy(),
                app=final,
                iterations=iteration + 1,
                passed=bool(passed[slot]),
                crc_ok=bool(crc_ok[slot]),
                syndrome_ok=bool(syndrome_ok[slot]),
                check_pass=bool(check_pass[slot]),
                clean=bool(clean[slot]),
                alpha=alpha_log[block],
                unsat=unsat_log[block],
            )
        if last or done.all():
            break

        # adaptive factor for the next iteration
        if adapt_en and iteration >= 1:
            worse = unsat >= previous_unsat
            alpha = np.where(worse, np.maximum(1, alpha - 1), alpha).astype(np.int16)
        previous_unsat = unsat

        if done.any():
            keep = ~done
            active = active[keep]
            values = values[keep]
            messages = [m[keep] for m in messages]
            alpha = alpha[keep]
            previous_unsat = previous_unsat[keep]

    return results


def syndrome_zero(hard, bg2, zc, ils):
    """True when hard decisions (Nc, Zc) satisfy every check of the lifted base graph."""
    hard = np.asarray(hard, dtype=np.int8).reshape(1, -1)
    order = tuple(range(len(layer_order(bg2))))
    return bool(_syndrome_zero(hard, _schedule(bool(bg2), zc, ils, order))[0])


def decode_block(L0, bg2, zc, ils, iter_limit, et_en, adapt_en, norm_table, crc_kind, kp):
    """Bit-true decode of one block from its initial APP values (Nc, Zc)."""
    L0 = np.asarray(L0)
    return decode_batch(L0[None], bg2, zc, ils, iter_limit, et_en, adapt_en, norm_table, crc_kind, kp)[0]


def float_decode(
    llr_float,
    bg2,
    zc,
    ils,
    iter_limit,
    norm_table,
    et_en=False,
    adapt_en=False,
    crc_kind=None,
    kp=None,
):
    """Floating-point layered normalized min-sum with the same schedule; (Nc, Zc) or (blocks, Nc, Zc)."""
    llr = np.asarray(llr_float, dtype=np.float64)
    single = llr.ndim == 2
    results = decode_batch(
        llr[None] if single else llr,
        bg2,
        zc,
        ils,
        iter_limit,
        et_en,
        adapt_en,
        norm_table,
        crc_kind,
        kp,
        bittrue=False,
    )
    return results[0] if single else results
