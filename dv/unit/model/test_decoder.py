import time

import numpy as np
import pytest
from py3gpp.nrLDPCDecode import nrLDPCDecode

import btmodel
from btmodel import tables, transmit

NORM = [12] * 16


def _natural_order(tmp_path):
    path = tmp_path / "layer_order.csv"
    lines = ["bg,step,layer"]
    lines += [f"1,{i},{i}" for i in range(46)]
    lines += [f"2,{i},{i}" for i in range(42)]
    path.write_text("\n".join(lines) + "\n")
    return str(path)


def _scalar_decode(app, bg2, zc, ils, limit, et_en, adapt_en, norm, crc_kind, kp):
    """Lane-by-lane transcription of the decoder arithmetic."""
    shifts = tables.base_graph(bg2)[ils]
    order = tables.layer_order(bg2)
    values = [[int(v) for v in column] for column in app]
    rows = {l: [j for j in range(shifts.shape[1]) if shifts[l, j] >= 0] for l in order}
    messages = {(l, j, z): 0 for l in order for j in rows[l] for z in range(zc)}
    sat = lambda v: max(-127, min(127, v))
    alpha = norm[0]
    unsat_log, alpha_log = [], []

    def hard():
        return [[1 if v < 0 else 0 for v in column] for column in values]

    def crc_ok():
        bits = [hard()[k // zc][k % zc] for k in range(kp)]
        return btmodel.crc_remainder(bits, crc_kind) == 0

    for iteration in range(limit):
        if not adapt_en:
            alpha = norm[min(iteration, 15)]
        unsat, changed = 0, False
        for l in order:
            for z in range(zc):
                lanes = {j: (z + shifts[l, j] % zc) % zc for j in rows[l]}
                read = {j: values[j][lanes[j]] for j in rows[l]}
                q = {j: sat(read[j] - messages[(l, j, z)]) for j in rows[l]}
                sign = {j: 1 if q[j] < 0 else 0 for j in rows[l]}
                parity = 0
                check = 0
                for j in rows[l]:
                    parity ^= sign[j]
                    check ^= 1 if read[j] < 0 else 0
                unsat += check
                ranked = sorted(rows[l], key=lambda j: abs(q[j]))
                m1, m2 = abs(q[ranked[0]]), abs(q[ranked[1]])
                n1, n2 = min(31, alpha * m1 // 16), min(31, alpha * m2 // 16)
                for j in rows[l]:
                    magnitude = n2 if j == ranked[0] else n1
                    message = -magnitude if parity ^ sign[j] else magnitude
                    new = sat(q[j] + message)
                    changed |= (new < 0) != (read[j] < 0)
                    values[j][lanes[j]] = new
                    messages[(l, j, z)] = message
        alpha_log.append(alpha)
        unsat_log.append(unsat)
        clean = unsat == 0 and not changed
        if et_en and clean and crc_ok():
            return hard(), iteration + 1, True, alpha_log, unsat_log
        if iteration == limit - 1:
            if clean:
                return hard(), limit, crc_ok(), alpha_log, unsat_log
            syndrome = all(
                sum(hard()[j][(z + shifts[l, j] % zc) % zc] for j in rows[l]) % 2 == 0
                for l in order
                for z in range(zc)
            )
            return hard(), limit, syndrome and crc_ok(), alpha_log, unsat_log
        if adapt_en and iteration >= 1 and unsat_log[-1] >= unsat_log[-2]:
            alpha = max(1, alpha - 1)


def _noisy_block(a, bg2, sigma, seed, g=None, scale=8.0):
    seg = btmodel.segment(a, bg2, g or 3 * a, 2, 1, 0, 0)
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, a)
    f, coded = transmit.transport_block(bits, seg)
    received = 1.0 - 2.0 * f + rng.normal(0.0, sigma, f.size)
    soft = np.clip(np.round(received * scale), -128, 127).astype(np.int8)
    h = btmodel.combine(None, btmodel.rate_recover(soft, seg, 0), seg)
    return seg, bits, coded[:, 0], btmodel.decoder_input(h, seg)


@pytest.mark.parametrize(
    "a, bg2, limit, et_en, adapt_en, norm",
    [
        (24, True, 4, False, False, [16, 12, 10, 9] + [8] * 12),
        (24, True, 6, True, True, [14] * 16),
        (104, False, 3, False, True, [13] * 16),
        (104, False, 3, True, False, [1, 16, 11] + [12] * 13),
    ],
)
def test_matches_lane_by_lane_transcription(a, bg2, limit, et_en, adapt_en, norm):
    for seed in range(3):
        seg, _, _, app = _noisy_block(a, bg2, 1.0, seed)
        result = btmodel.decode_block(app, bg2, seg.zc, seg.ils, limit, et_en, adapt_en, norm, seg.cb_crc, seg.kp)
        hard, iterations, passed, alpha, unsat = _scalar_decode(
            app, bg2, seg.zc, seg.ils, limit, et_en, adapt_en, norm, seg.cb_crc, seg.kp
        )
        assert np.array_equal(result.hard, np.array(hard))
        assert (result.iterations, result.passed) == (iterations, passed)
        assert result.alpha == alpha and result.unsat == unsat


@pytest.mark.parametrize("a, bg2, sigma", [(24, True, 0.7), (1000, True, 0.8), (3000, False, 0.7), (8000, False, 0.75)])
def test_decodes_py3gpp_codewords(a, bg2, sigma):
    for seed in range(4):
        seg, bits, coded, app = _noisy_block(a, bg2, sigma, seed)
        result = btmodel.decode_block(app, bg2, seg.zc, seg.ils, 20, True, False, NORM, seg.cb_crc, seg.kp)
        assert result.passed and result.syndrome_ok and result.crc_ok
        assert np.array_equal(result.hard.ravel()[: seg.kp], btmodel.crc_attach(bits, seg.crc))
        assert np.array_equal(result.hard.ravel()[2 * seg.zc : 2 * seg.zc + seg.n][coded >= 0], coded[coded >= 0])
        assert btmodel.syndrome_zero(result.hard, bg2, seg.zc, seg.ils)
        broken = result.hard.copy()
        broken[5, 0] ^= 1
        assert not btmodel.syndrome_zero(broken, bg2, seg.zc, seg.ils)


@pytest.mark.parametrize("zc, bg2", [(2, True), (3, False), (6, True), (384, False), (384, True)])
def test_zero_codeword_any_lifting_size(zc, bg2):
    columns = 52 if bg2 else 68
    app = np.full((columns, zc), 40)
    app[:2] = 0
    result = btmodel.decode_block(app, bg2, zc, tables.set_index(zc), 5, True, False, NORM, "16", 10 * zc)
    assert result.passed and result.iterations == 1 and not result.hard.any()
    assert result.unsat == [0]


@pytest.mark.parametrize("a, bg2, limit", [(1000, True, 5), (8000, False, 3), (600, False, 8)])
def test_float_decoder_matches_py3gpp_min_sum(a, bg2, limit, tmp_path, monkeypatch):
    monkeypatch.setattr(tables, "LAYER_ORDER_PATH", _natural_order(tmp_path))
    seg = btmodel.segment(a, bg2, 3 * a, 2, 1, 0, 0)
    rng = np.random.default_rng(a)
    f, coded = transmit.transport_block(rng.integers(0, 2, a), seg)
    llr = np.zeros(seg.nc * seg.zc)
    word = coded[:, 0]
    llr[2 * seg.zc :] = np.where(word < 0, 30.0, (1.0 - 2.0 * word) * 2.0 + rng.normal(0, 1.6, word.size))
    llr[2 * seg.zc + seg.n // 2 :] = 0.0
    result = btmodel.float_decode(llr.reshape(seg.nc, seg.zc), bg2, seg.zc, seg.ils, limit, NORM)
    reference, iterations = nrLDPCDecode(
        llr[2 * seg.zc :, None].copy(), 2 if bg2 else 1, limit, Algorithm="Normalized min-sum", ScalingFactor=0.75
    )
    assert iterations == result.iterations == limit
    assert np.array_equal(result.hard.ravel()[: reference.shape[0]], reference[:, 0])


def test_reported_pass_implies_zero_syndrome_and_crc():
    outcomes = set()
    for seed in range(16):
        seg, bits, _, app = _noisy_block(1000, True, 0.8 + 0.1 * (seed % 4), seed, g=2400)
        for et_en in (False, True):
            result = btmodel.decode_block(app, True, seg.zc, seg.ils, 6, et_en, seed % 2 == 1, NORM, seg.cb_crc, seg.kp)
            hard = result.hard.ravel()
            assert result.syndrome_ok == btmodel.syndrome_zero(result.hard, True, seg.zc, seg.ils)
            assert result.crc_ok == (btmodel.crc_remainder(hard[: seg.kp], seg.cb_crc) == 0)
            assert result.passed == (result.syndrome_ok and result.crc_ok)
            assert np.array_equal(result.hard, (result.app < 0).astype(result.hard.dtype))
            assert np.abs(result.app).max() <= 127
            outcomes.add(result.passed)
            if not et_en:
                assert result.iterations == 6
    assert outcomes == {False, True}


def test_check_pass_runs_only_after_unclean_last_iteration():
    seg, _, _, app = _noisy_block(1000, True, 0.6, 1)
    result = btmodel.decode_block(app, True, seg.zc, seg.ils, 1, False, False, NORM, seg.cb_crc, seg.kp)
    assert result.check_pass and result.iterations == 1
    result = btmodel.decode_block(app, True, seg.zc, seg.ils, 10, False, False, NORM, seg.cb_crc, seg.kp)
    assert not result.check_pass and result.passed and result.iterations == 10
    result = btmodel.decode_block(app, True, seg.zc, seg.ils, 10, True, False, NORM, seg.cb_crc, seg.kp)
    assert not result.check_pass and result.passed and result.iterations < 10


def test_adaptive_factor_follows_unsatisfied_counts():
    seg, _, _, app = _noisy_block(1000, True, 1.1, 3, g=2400)
    result = btmodel.decode_block(app, True, seg.zc, seg.ils, 12, False, True, [9] + [16] * 15, seg.cb_crc, seg.kp)
    alpha, unsat = result.alpha, result.unsat
    assert alpha[0] == alpha[1] == 9
    for i in range(1, len(alpha) - 1):
        expected = max(1, alpha[i] - 1) if unsat[i] >= unsat[i - 1] else alpha[i]
        assert alpha[i + 1] == expected


def test_fixed_table_follows_iteration_index():
    seg, _, _, app = _noisy_block(1000, True, 1.3, 4, g=2400)
    table = list(range(1, 17))
    result = btmodel.decode_block(app, True, seg.zc, seg.ils, 20, False, False, table, seg.cb_crc, seg.kp)
    assert result.alpha == [table[min(i, 15)] for i in range(20)]


def test_largest_block_decodes_in_seconds():
    seg, bits, _, app = _noisy_block(8000, False, 0.9, 0, g=12000)
    # processor time, so that a loaded machine does not fail the budget
    start = time.process_time()
    result = btmodel.decode_block(app, False, seg.zc, seg.ils, 20, False, False, NORM, seg.cb_crc, seg.kp)
    assert result.iterations == 20
    assert time.process_time() - start < 5.0


@pytest.mark.parametrize(
    "text",
    [
        "",
        "bg,layer,step\n",
        "bg,step,layer\n1,0,0\n",
        "bg,step,layer\n"
        + "".join(f"1,{i},{i % 45}\n" for i in range(46))
        + "".join(f"2,{i},{i}\n" for i in range(42)),
        "bg,step,layer\n" + "".join(f"1,{i},{i}\n" for i in range(46)) + "".join(f"2,{i},x\n" for i in range(42)),
    ],
)
def test_malformed_layer_order_is_an_error(text, tmp_path, monkeypatch):
    path = tmp_path / "layer_order.csv"
    path.write_text(text)
    monkeypatch.setattr(tables, "LAYER_ORDER_PATH", str(path))
    app = np.zeros((52, 7))
    with pytest.raises(ValueError):
        btmodel.decode_block(app, True, 7, 3, 2, False, False, NORM, "16", 40)


def test_missing_layer_order_is_an_error(tmp_path, monkeypatch):
    monkeypatch.setattr(tables, "LAYER_ORDER_PATH", str(tmp_path / "missing.csv"))
    with pytest.raises(FileNotFoundError):
        btmodel.decode_block(np.zeros((52, 7)), True, 7, 3, 2, False, False, NORM, "16", 40)


def test_layer_order_changes_result(tmp_path, monkeypatch):
    seg, _, _, app = _noisy_block(1000, True, 1.1, 5, g=2400)
    natural = btmodel.decode_block(app, True, seg.zc, seg.ils, 3, False, False, NORM, seg.cb_crc, seg.kp)
    path = tmp_path / "reversed.csv"
    lines = ["bg,step,layer"] + [f"1,{i},{45 - i}" for i in range(46)] + [f"2,{i},{41 - i}" for i in range(42)]
    path.write_text("\n".join(lines) + "\n")
    monkeypatch.setattr(tables, "LAYER_ORDER_PATH", str(path))
    reversed_order = btmodel.decode_block(app, True, seg.zc, seg.ils, 3, False, False, NORM, seg.cb_crc, seg.kp)
    assert natural.unsat != reversed_order.unsat or not np.array_equal(natural.app, reversed_order.app)


def test_argument_checks():
    app = np.zeros((52, 7))
    for limit in (0, 32):
        with pytest.raises(ValueError):
            btmodel.decode_block(app, True, 7, 3, limit, False, False, NORM, "16", 40)
    with pytest.raises(ValueError):
        btmodel.decode_block(app, True, 7, 3, 2, False, False, [0] + [12] * 15, "16", 40)
    with pytest.raises(ValueError):
        btmodel.decode_block(np.full((52, 7), 128), True, 7, 3, 2, False, False, NORM, "16", 40)


@pytest.mark.parametrize("adapt_en", [False, True])
def test_batch_equals_single_blocks(adapt_en):
    blocks = [_noisy_block(1000, True, 0.75 + 0.1 * (seed % 5), seed, g=2400) for seed in range(10)]
    seg = blocks[0][0]
    apps = np.array([block[3] for block in blocks])
    batch = btmodel.decode_batch(apps, True, seg.zc, seg.ils, 12, True, adapt_en, NORM, seg.cb_crc, seg.kp)
    assert len({r.iterations for r in batch}) > 1
    for app, together in zip(apps, batch):
        alone = btmodel.decode_block(app, True, seg.zc, seg.ils, 12, True, adapt_en, NORM, seg.cb_crc, seg.kp)
        assert np.array_equal(alone.app, together.app)
        assert (alone.iterations, alone.passed, alone.alpha, alone.unsat) == (
            together.iterations,
            together.passed,
            together.alpha,
            together.unsat,
        )
