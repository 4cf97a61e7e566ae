import numpy as np
import pytest
from py3gpp.nrDLSCHInfo import getBGNInfo, getCBSInfo, nrDLSCHInfo

import btmodel


def _sizes():
    rng = np.random.default_rng(3)
    picks = {24, 32, 200, 288, 560, 568, 640, 648, 3824, 3832, 8424, 8448, 8456, 25344, 100000, 1277992}
    picks |= set(int(v) * 8 for v in rng.integers(3, 40000, 150))
    return sorted(picks)


@pytest.mark.parametrize("bg2", [False, True])
def test_matches_getcbsinfo(bg2):
    compared = 0
    for a in _sizes():
        seg = btmodel.segment(a, bg2, 100000 * 8, 2, 1, 0, 0)
        info = getCBSInfo(a + (24 if a > 3824 else 16), 2 if bg2 else 1)
        assert seg.c == info["C"]
        if seg.b % seg.c:
            assert "B not a multiple of C" in seg.errors
            continue
        assert seg.crc == getBGNInfo(a, 0.2 if bg2 else 0.9)["CRC"]
        assert (seg.zc, seg.k, seg.f) == (info["Zc"], info["K"], info["F"])
        assert seg.kp == info["K"] - info["F"]
        assert seg.n == (50 if bg2 else 66) * seg.zc
        compared += 1
    assert compared > 20


def test_matches_dlschinfo_with_consistent_rate():
    for a, rate in [(24, 0.2), (1000, 0.2), (3000, 0.5), (4000, 0.9), (20000, 0.9), (20000, 0.2)]:
        info = nrDLSCHInfo(a, rate)
        seg = btmodel.segment(a, info["BGN"] == 2, 100000, 2, 1, 0, 0)
        assert (seg.c, seg.zc, seg.k, seg.f, seg.n, seg.l) == (
            info["C"],
            info["Zc"],
            info["K"],
            info["F"],
            info["N"],
            info["L"],
        )


def test_smallest_block():
    seg = btmodel.segment(24, True, 88, 2, 1, 3, 0)
    assert (seg.crc, seg.b, seg.c, seg.kp, seg.kb, seg.zc, seg.ils) == ("16", 40, 1, 40, 6, 7, 3)
    assert (seg.k, seg.f, seg.n, seg.ncb, seg.k0) == (70, 30, 350, 350, 301)
    assert seg.e == [88] and seg.harq_bytes == 384 and not seg.desc_error


def test_k0_and_limited_buffer():
    seg = btmodel.segment(8000, False, 20000, 2, 1, 2, 10000)
    assert seg.n == 25344
    assert seg.ncb == 15000
    assert seg.k0 == (33 * seg.ncb) // (66 * 384) * 384
    assert seg.harq_bytes == 15040
    for rv, start in enumerate((0, 13, 25, 43)):
        seg = btmodel.segment(1000, True, 3000, 2, 1, rv, 0)
        assert seg.k0 == start * seg.zc


@pytest.mark.parametrize("g, qm, nl, c_a", [(20000, 2, 1, 30000), (60000, 6, 2, 100000), (12345 * 8, 8, 1, 60000)])
def test_e_split(g, qm, nl, c_a):
    seg = btmodel.segment(c_a, False, g, qm, nl, 0, 0)
    assert sum(seg.e) == g
    assert all(e % (qm * nl) == 0 for e in seg.e)
    assert seg.e == sorted(seg.e) and max(seg.e) - min(seg.e) in (0, qm * nl)
    gp = g // (qm * nl)
    assert seg.e.count(qm * nl * (gp // seg.c)) == seg.c - gp % seg.c or gp % seg.c == 0


@pytest.mark.parametrize(
    "args, reason",
    [
        ((16, 0, 1000, 2, 1, 0, 0), "A below 24"),
        ((1001, 0, 1000, 2, 1, 0, 0), "A not a multiple of 8"),
        ((1000, 0, 1000, 3, 1, 0, 0), "Qm not 1, 2, 4, 6 or 8"),
        ((1000, 0, 1000, 2, 0, 0, 0), "layers outside 1 to 4"),
        ((1000, 0, 1000, 2, 5, 0, 0), "layers outside 1 to 4"),
        ((1000, 0, 1001, 2, 1, 0, 0), "G not a multiple of NL * Qm"),
        ((100000, 0, 16, 2, 1, 0, 0), "G' below C"),
        ((1000, 0, 1000, 2, 1, 0, 100), "Ncb below K - 2 Zc"),
        ((24, 1, 2 * 16 * 320 + 2, 2, 1, 0, 0), "E above 16 times the circular buffer"),
        ((8 * 180000, 1, 2000000, 2, 1, 0, 0), "C above the specification's maximum"),
    ],
)
def test_descriptor_errors(args, reason):
    seg = btmodel.segment(*args)
    assert seg.desc_error
    assert reason in seg.errors


def test_e_limit_boundary():
    seg = btmodel.segment(24, True, 16 * 320, 2, 1, 0, 0)
    assert seg.ncb - seg.f == 320 and not seg.desc_error


def test_b_not_multiple_of_c():
    seg = btmodel.segment(8440, False, 40000, 2, 1, 0, 0)
    assert seg.c == 2 and seg.b % 2 == 0 and not seg.desc_error
    odd = next(a for a in range(8456, 20000, 8) if btmodel.segment(a, False, 40000, 2, 1, 0, 0).b % 3 and a > 16848)
    assert "B not a multiple of C" in btmodel.segment(odd, False, 40000, 2, 1, 0, 0).errors


def test_iteration_limit_check():
    assert "iteration limit outside 1 to 31" in btmodel.segment(1000, 0, 1000, 2, 1, 0, 0, iter_limit=0).errors
    assert not btmodel.segment(1000, 0, 1000, 2, 1, 0, 0, iter_limit=31).errors
