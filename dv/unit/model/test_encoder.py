from functools import lru_cache
from types import SimpleNamespace

import numpy as np
import pytest
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC

import btmodel
from btmodel import encoder
from btmodel.tables import LIFTING_SIZES

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
RV_START = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}


# py3gpp reference chain

def reference_blocks(a_bits, seg):
    """Code blocks of nrCRCEncode and nrCodeBlockSegmentLDPC, shape (K, C), filler as -1."""
    b = nrCRCEncode(np.asarray(a_bits, dtype=int), seg.crc)[:, 0]
    return nrCodeBlockSegmentLDPC(b, 2 if seg.bg2 else 1)


def reference_encode(blocks, seg):
    """nrLDPCEncode output d_0 .. d_(N-1), shape (N, C), filler as -1.

    nrLDPCEncode derives Kb and the shift set from K = 10 Zc, which for base graph 2 at
    K <= 640 gives a Kb below 10 and can give the wrong set. Those blocks go through
    py3gpp's own row-by-row encoder with the set of 38.212 Table 5.3.2-1. That encoder is
    not used for base graph 1: it takes a shift of Zc - 105 = -1 (Zc = 104) as an empty
    circulant and leaves row 3 unsatisfied.
    """
    if not seg.bg2 or seg.k > 640:
        return nrLDPCEncode(blocks.copy(), 2 if seg.bg2 else 1).astype(np.int8)
    graph = _load_basegraph(seg.ils, 2)
    coded = np.zeros((seg.n, blocks.shape[1]), dtype=np.int8)
    for r in range(blocks.shape[1]):
        word = _encode_thangaraj(graph, seg.zc, np.where(blocks[:, r] < 0, 0, blocks[:, r])).astype(np.int8)
        word[: seg.k][blocks[:, r] < 0] = -1
        coded[:, r] = word[2 * seg.zc :]
    return coded


def reference_lengths(seg):
    """E_r of 38.212 section 5.4.2.1, written out here."""
    step = seg.nl * seg.qm
    share = seg.g // step
    return [step * (share // seg.c) if r <= seg.c - share % seg.c - 1 else step * -(-share // seg.c)
            for r in range(seg.c)]


def reference_rate_match(coded, seg):
    """nrRateMatchLDPC, or its per-block core where the public call cannot take the job.

    nrRateMatchLDPC asserts one layer and always uses Ncb = N. For more layers or a limited
    buffer each block goes through its _rateMatch with E_r, Ncb and k0 computed in this test,
    and the buffer cut to Ncb positions.
    """
    if seg.nl == 1 and seg.ncb == seg.n:
        return nrRateMatchLDPC(coded.astype(float), seg.g, seg.rv, MODULATION[seg.qm], 1).astype(np.int8)
    if seg.tbs_lbrm:
        ncb = min(seg.n, 3 * seg.tbs_lbrm // (2 * seg.c))
    else:
        ncb = seg.n
    k0 = RV_START[seg.bg2][seg.rv] * ncb // ((50 if seg.bg2 else 66) * seg.zc) * seg.zc
    parts = [_rateMatch(coded[:ncb, r].astype(float), e, k0, ncb, seg.qm)
             for r, e in enumerate(reference_lengths(seg))]
    return np.concatenate(parts).astype(np.int8)


def check_against_reference(a, bg2, g, qm, nl, rv, tbs_lbrm, seed):
    seg = btmodel.segment(a, bg2, g, qm, nl, rv, tbs_lbrm)
    assert not seg.errors, seg.errors
    bits = np.random.default_rng(seed).integers(0, 2, a).astype(np.int8)

    blocks, filler = encoder.code_blocks(bits, seg)
    expected_blocks = reference_blocks(bits, seg)
    assert np.array_equal(expected_blocks[:, 0] < 0, filler)
    assert np.array_equal(np.where(expected_blocks < 0, 0, expected_blocks).T, blocks)

    codewords = encoder.ldpc_encode(blocks, seg)
    assert not encoder.syndrome(codewords, seg).any()
    coded = reference_encode(expected_blocks, seg)
    d = codewords[:, 2 * seg.zc :]
    assert np.array_equal(np.where(coded < 0, 0, coded).T, d)

    assert seg.e == reference_lengths(seg)
    g_bits, starts = encoder.encode_bits(bits, seg)
    assert np.array_equal(g_bits, reference_rate_match(coded, seg))
    assert list(starts) == list(np.cumsum([0] + seg.e))
    return seg


@lru_cache(maxsize=None)
def sizes_by_lifting(bg2):
    """Transport block sizes with C = 1 for every lifting size the segmentation reaches."""
    found = {}
    for a in range(24, (8424 if not bg2 else 3824) + 1, 8):
        seg = btmodel.segment(a, bg2, 2, 2, 1, 0, 0)
        if seg.c == 1 and not seg.errors:
            found.setdefault(seg.zc, []).append(a)
    return found


def lifting_cases(bg2):
    found = sizes_by_lifting(bg2)
    return [pytest.param(zc, id=f"zc{zc}") for zc in LIFTING_SIZES if zc in found]


def test_lifting_sizes_reached():
    assert sorted(sizes_by_lifting(False)) == list(LIFTING_SIZES)
    # base graph 2 never segments to Zc below 7, 9 or 13, because A >= 24 and K' is a multiple of 8
    assert sorted(sizes_by_lifting(True)) == [z for z in LIFTING_SIZES if z >= 7 and z not in (9, 13)]


@pytest.mark.parametrize("bg2", [False, True], ids=["bg1", "bg2"])
def test_ldpc_every_lifting_size_direct(bg2):
    # the encoder alone at every lifting size, including those no job reaches
    rng = np.random.default_rng(17 + bg2)
    for zc in LIFTING_SIZES:
        seg = SimpleNamespace(bg2=bg2, zc=zc, ils=btmodel.set_index(zc), k=(10 if bg2 else 22) * zc,
                              n=(50 if bg2 else 66) * zc)
        blocks = rng.integers(0, 2, (2, seg.k)).astype(np.int8)
        codewords = encoder.ldpc_encode(blocks, seg)
        assert not encoder.syndrome(codewords, seg).any(), zc
        expected = reference_encode(blocks.T.astype(int), seg)
        assert np.array_equal(codewords[:, 2 * zc :], expected.T), zc


@pytest.mark.parametrize("bg2", [False, True], ids=["bg1", "bg2"])
def test_every_lifting_size(bg2):
    rng = np.random.default_rng(11 + bg2)
    for zc, sizes in sorted(sizes_by_lifting(bg2).items()):
        a = int(sizes[-1]) if rng.random() < 0.5 else int(rng.choice(sizes))
        seg = btmodel.segment(a, bg2, 1, 1, 1, 0, 0)
        g = max(seg.c, int(a * rng.uniform(1.2, 3.0)))
        check_against_reference(a, bg2, g, 1, 1, int(rng.integers(0, 4)), 0, seed=a)


MATRIX = [
    # A, base graph 2, G, Qm, NL, rv, TBS_LBRM
    (24, False, 144, 2, 1, 3, 0),
    (24, True, 88, 2, 1, 3, 0),
    (24, True, 730, 1, 1, 3, 0),
    (200, True, 1200, 4, 1, 1, 0),
    (640, True, 1800, 6, 3, 2, 0),
    (1000, True, 3000, 2, 1, 0, 0),
    (1000, True, 3008, 8, 2, 3, 1400),
    (3000, True, 9000, 1, 1, 3, 0),
    (3824, False, 7680, 2, 2, 1, 0),
    (3832, False, 7680, 4, 4, 2, 0),
    (4000, True, 12000, 6, 1, 1, 0),
    (4000, False, 6000, 2, 1, 0, 3000),
    (8000, False, 16800, 8, 3, 3, 0),
    (8424, False, 25344, 2, 1, 0, 0),
    (8456, False, 24000, 4, 2, 1, 0),
    (20016, False, 48000, 6, 2, 2, 0),
    (20016, False, 40000, 2, 4, 3, 16000),
    (30000, False, 400008, 2, 4, 1, 0),
    (12000, True, 30000, 8, 1, 2, 0),
    (12000, True, 60000, 1, 3, 3, 9000),
]


@pytest.mark.parametrize("a, bg2, g, qm, nl, rv, tbs_lbrm", MATRIX)
def test_parameter_matrix(a, bg2, g, qm, nl, rv, tbs_lbrm):
    seg = check_against_reference(a, bg2, g, qm, nl, rv, tbs_lbrm, seed=a + g)
    if tbs_lbrm:
        assert seg.ncb < seg.n


def test_every_qm_layers_and_rv():
    rng = np.random.default_rng(5)
    for qm in MODULATION:
        for nl in range(1, 5):
            for rv in range(4):
                bg2 = bool(rng.integers(0, 2))
                a = int(rng.integers(3, 200)) * 8
                step = qm * nl
                g = step * int(rng.integers(a // step // 2 + 1, 3 * a // step + 2))
                tbs_lbrm = 0
                if rng.random() < 0.4:
                    seg = btmodel.segment(a, bg2, g, qm, nl, rv, 0)
                    ncb = int(rng.integers(seg.k - 2 * seg.zc, seg.n + 1))
                    tbs_lbrm = -(-2 * seg.c * ncb // 3)
                if btmodel.segment(a, bg2, g, qm, nl, rv, tbs_lbrm).errors:
                    continue
                check_against_reference(a, bg2, g, qm, nl, rv, tbs_lbrm, seed=a * 7 + g)


def test_repetition_past_buffer():
    # E far above Ncb - F, with the filler range inside the wrap
    seg = check_against_reference(24, True, 4000, 2, 1, 3, 0, seed=3)
    assert seg.e[0] > 3 * (seg.ncb - seg.f)
    seg = check_against_reference(200, False, 2 * 16 * 300, 2, 1, 2, 0, seed=4)
    assert seg.e[0] > seg.ncb - seg.f


def test_limited_buffer_rv3_wraps():
    seg = btmodel.segment(24, False, 200, 2, 1, 3, 64)
    assert not seg.errors and seg.ncb == 96 and seg.k0 == 80
    check_against_reference(24, False, 200, 2, 1, 3, 64, seed=5)


def test_selection_order_by_definition():
    seg = btmodel.segment(24, True, 728, 2, 1, 3, 0)
    order = encoder.selection_order(seg, seg.e[0])
    position, expected = seg.k0, []
    while len(expected) < seg.e[0]:
        if not seg.filler_start <= position < seg.filler_end:
            expected.append(position)
        position = (position + 1) % seg.ncb
    assert list(order) == expected


def test_output_bytes_and_padding():
    seg = btmodel.segment(24, True, 90, 1, 1, 0, 0)
    bits = np.random.default_rng(2).integers(0, 2, 24).astype(np.int8)
    g_bits, _ = encoder.encode_bits(bits, seg)
    data = encoder.pack_output(g_bits)
    assert len(data) == 12
    assert data[-1] & 0x3F == 0
    assert np.array_equal(np.unpackbits(np.frombuffer(data, dtype=np.uint8))[:90], g_bits)


def _desc(**fields):
    base = dict(tag=0x1234, bg2=1, tbs=1000, g=3000, qm=2, layers=1, rv=0, tbs_lbrm=0, in_addr=0x1003,
                out_addr=0x2000, status_addr=0x3000)
    base.update(fields)
    return encoder.EncDescriptor(**base)


def test_descriptor_round_trip():
    desc = _desc(tbs=0xABCDE8, g=0x01234567, qm=6, layers=3, rv=2, tbs_lbrm=0x89ABCDEF, in_addr=0xFF_1234_5671)
    fields = encoder.unpack_enc_descriptor(desc.pack())
    for name in ("tag", "bg2", "tbs", "g", "qm", "layers", "rv", "tbs_lbrm", "in_addr", "out_addr", "status_addr"):
        assert fields[name] == getattr(desc, name), name
    raw = desc.pack()
    assert raw[0:4] == (0x1234 | 1 << 24).to_bytes(4, "little")
    assert raw[0x0C:0x10] == (6 | 3 << 4 | 2 << 8).to_bytes(4, "little")


@pytest.mark.parametrize("fields, reason", [
    (dict(tbs=16), "A below 24"),
    (dict(tbs=1004), "A not a multiple of 8"),
    (dict(qm=3), "Qm not 1, 2, 4, 6 or 8"),
    (dict(layers=0), "layers outside 1 to 4"),
    (dict(layers=5), "layers outside 1 to 4"),
    (dict(g=3001), "G not a multiple of NL * Qm"),
    (dict(g=1 << 26), "G at or above 2^26"),
    (dict(bg2=0, tbs=20000, g=60000), "B not a multiple of C"),
    (dict(bg2=0, tbs=50520, g=10), "G' below C"),
    (dict(tbs_lbrm=100), "Ncb below K - 2 Zc"),
    (dict(g=16 * 5176 + 2), "E above 16 times the circular buffer"),
    (dict(out_addr=0x2010), "output address not 32-byte aligned"),
    (dict(status_addr=0x3008), "status address not 32-byte aligned"),
    (dict(bg2=0, tbs=152 * 8424 + 8, g=10**6), "C above the specification's maximum"),
])
def test_descriptor_errors(fields, reason):
    prediction = encoder.predict_job(_desc(**fields).pack(), b"", ring=2, ring_index=7)
    assert prediction.desc_error and reason in prediction.errors
    assert prediction.output == b"" and prediction.header["c"] == 0
    header = encoder.unpack_enc_header(prediction.header_bytes)
    assert header == dict(tag=0x1234, done=1, desc_err=1, aborted=0, bus_err=0, c=0, ring_index=7, ring=2)


def test_in_address_alignment_is_free():
    assert not encoder.predict_job(_desc(in_addr=0x1001).pack(), bytes(125)).desc_error


def test_job_prediction_and_abort():
    rng = np.random.default_rng(9)
    desc = _desc(bg2=0, tbs=20016, g=3 * 4998, qm=6, layers=1)
    data = rng.integers(0, 256, 20016 // 8, dtype=np.uint8).tobytes()
    whole = encoder.predict_job(desc.pack(), data, ring=1, ring_index=3)
    assert whole.seg.c == 3 and len(whole.output) == -(-desc.g // 8)
    assert whole.exact_bytes == len(whole.output) and whole.loose_byte is None
    header = encoder.unpack_enc_header(whole.header_bytes)
    assert header == dict(tag=0x1234, done=1, desc_err=0, aborted=0, bus_err=0, c=3, ring_index=3, ring=1)

    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8)).astype(np.int8)
    g_bits, starts = encoder.encode_bits(bits, whole.seg)
    assert whole.output == encoder.pack_output(g_bits)

    cut = encoder.predict_job(desc.pack(), data, dropped_from=2)
    assert cut.header["aborted"] == 1 and cut.loose_byte == starts[2] // 8 == cut.exact_bytes
    assert cut.output == whole.output
    none_dropped = encoder.predict_job(desc.pack(), data, dropped_from=3)
    assert none_dropped.header["aborted"] == 1 and none_dropped.exact_bytes == len(whole.output)


@pytest.mark.parametrize("a, bg2, g, qm, nl, rv, tbs_lbrm", [
    (1000, True, 3000, 2, 1, 0, 0),
    (4400, True, 18000, 6, 2, 0, 0),
    (200, True, 800, 1, 1, 2, 0),
    (8424, False, 12000, 8, 1, 0, 0),
    (20016, False, 72000, 2, 2, 0, 0),
    (4000, False, 16000, 4, 1, 3, 4000),
])
def test_decoder_model_round_trip(a, bg2, g, qm, nl, rv, tbs_lbrm):
    # noiseless soft bits of the encoder model decode in the decoder model with every CRC passing
    seg = btmodel.segment(a, bg2, g, qm, nl, rv, tbs_lbrm)
    bits = np.random.default_rng(a).integers(0, 2, a).astype(np.int8)
    g_bits, _ = encoder.encode_bits(bits, seg)
    memory = btmodel.Memory()
    memory.write(0x1000, (12 * (1 - 2 * g_bits.astype(np.int16))).astype(np.int8).tobytes())
    desc = dict(tag=1, harq_slot=0, bg2=int(bg2), new_data=1, harq_en=0, et_en=1, adapt_en=0, tbs=a, g=g, qm=qm,
                layers=nl, rv=rv, iter_limit=8, tbs_lbrm=tbs_lbrm, soft_addr=0x1000, out_addr=0, status_addr=0,
                harq_addr=0, norm=[12] * 16)
    prediction = btmodel.SystemModel(memory).run_job(btmodel.Job(desc=desc))
    assert prediction.header["tb_pass"] == 1 and prediction.header["passed"] == seg.c
    assert np.array_equal(prediction.tb_bits, bits)


def test_misaligned_status_header_address():
    prediction = encoder.predict_job(_desc(status_addr=0x3008).pack(), b"")
    assert prediction.desc_error and prediction.header_address == 0x3000
    assert encoder.predict_job(_desc().pack(), bytes(125)).header_address == 0x3000
