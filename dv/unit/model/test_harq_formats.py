import numpy as np
import pytest
from test_softbuf import reference_compress, reference_pack

import btmodel
from btmodel import transmit

NORM = [12] * 16
BITS = {0: 8, 1: 6, 2: 4}
UNIT_BYTES = {0: 64, 1: 192, 2: 64}

# base graph 2 with Zc = 28: Ncb = N = 1400 and 112 filler positions
SMALL = dict(bg2=1, tbs=152, tbs_lbrm=0)
# base graph 1 with Zc = 384, one block, limited buffer: Ncb = floor(3 * 16667 / 2) = 25000
LIMITED = dict(bg2=0, tbs=8424, tbs_lbrm=16667)


def reference_decompress(code, bits, k):
    magnitude = min(127, abs(code) << k)
    return -magnitude if code < 0 else magnitude


def _descriptor(**fields):
    desc = dict(
        tag=0x77, harq_slot=9, bg2=1, new_data=1, harq_en=1, et_en=1, adapt_en=0, tbs=152, g=3000, qm=2,
        layers=1, rv=0, iter_limit=8, tbs_lbrm=0, soft_addr=0x10000, out_addr=0x80000, status_addr=0x90000,
        harq_addr=0x400000, norm=NORM, harq_fmt=0, harq_scale=0,
    )
    desc.update(fields)
    return desc


def _segment(desc):
    return btmodel.segment(desc["tbs"], desc["bg2"], desc["g"], desc["qm"], desc["layers"], desc["rv"],
                           desc["tbs_lbrm"], harq_fmt=desc["harq_fmt"], harq_scale=desc["harq_scale"])


def _send(memory, desc, bits, seed, amplitude=5.0, sigma=2.0):
    """Noisy soft bits of one transmission, placed at the descriptor's soft address."""
    seg = _segment(desc)
    rng = np.random.default_rng(seed)
    f, _ = transmit.transport_block(bits, seg)
    values = (1.0 - 2.0 * f + rng.normal(0.0, sigma, f.size)) * amplitude
    soft = np.clip(np.round(values), -128, 127).astype(np.int8)
    memory.write(desc["soft_addr"], soft.tobytes())
    return seg, soft


def _reference_transmission(codes, s, seg, combining):
    """Combined values and new codes of one transmission, position by position from the chapter's rules."""
    bits, k = BITS[seg.harq_fmt], seg.harq_scale
    h = []
    new_codes = []
    for position in range(seg.ncb):
        stored = reference_decompress(int(codes[position]), bits, k) if combining else 0
        value = max(-127, min(127, stored + int(s[position])))
        if seg.filler_start <= position < seg.filler_end:
            value = 127
        h.append(value)
        new_codes.append(reference_compress(value, bits, k))
    return np.array(h), new_codes


def _three_transmissions(fmt, scale, case, rvs, g, seeds):
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    bits = np.random.default_rng(seeds[0]).integers(0, 2, case["tbs"])
    codes = None
    results = []
    for step, (rv, seed) in enumerate(zip(rvs, seeds)):
        desc = _descriptor(new_data=int(step == 0), rv=rv, g=g, harq_fmt=fmt, harq_scale=scale, **case)
        seg, soft = _send(soft_memory, desc, bits, seed)
        result = model.run_job(desc)
        block = result.blocks[0]
        s = btmodel.rate_recover(soft, seg, 0)
        h, new_codes = _reference_transmission(codes, s, seg, step > 0)

        # combined values feed the decoder, and the buffer holds their codes in the format
        assert block.status["combined"] == int(step > 0) and not block.status["restarted"]
        assert np.array_equal(block.h, h)
        decoded = btmodel.decode_block(btmodel.decoder_input(h, seg), seg.bg2, seg.zc, seg.ils, 8, True, False, NORM,
                                       seg.cb_crc, seg.kp)
        assert block.status["iterations"] == decoded.iterations and block.status["pass"] == decoded.passed
        assert np.array_equal(block.decode.hard, decoded.hard)
        if step < len(rvs) - 1:
            assert not block.status["pass"], "the premise needs every transmission but the last to fail"
        if block.harq_write is not None:
            address, data = block.harq_write
            assert address == desc["harq_addr"] and len(data) == seg.harq_bytes
            assert data == reference_pack(new_codes, BITS[fmt], UNIT_BYTES[fmt])
            assert model.harq_memory.read(address, seg.harq_bytes) == data
            codes = new_codes
        results.append((seg, result))
    return results


@pytest.mark.parametrize("fmt, scale", [(0, 0)] + [(fmt, k) for fmt in (1, 2) for k in range(5)])
def test_repetition_and_rv3_wrap_three_deep(fmt, scale):
    # E = 3000 > Ncb = 1400, and RV3 starts at position 1204, so each transmission wraps the buffer
    results = _three_transmissions(fmt, scale, SMALL, (0, 3, 1), 3000, (21, 22, 23))
    seg = results[0][0]
    assert seg.ncb == 1400 and seg.e == [3000] and seg.f == 112
    assert _segment(_descriptor(rv=3, harq_fmt=fmt, harq_scale=scale)).k0 == 1204
    assert seg.harq_bytes == {0: 1408, 1: 1152, 2: 704}[fmt]


@pytest.mark.parametrize("fmt, scale", ((1, 1), (2, 2)))
def test_limited_buffer_rv3_wrap(fmt, scale):
    results = _three_transmissions(fmt, scale, LIMITED, (0, 3, 3), 12000, (31, 32, 33))
    seg = results[1][0]
    assert seg.ncb == 25000 and seg.k0 == 21120 and seg.k0 + seg.e[0] > seg.ncb
    assert seg.harq_beats == {1: 294, 2: 196}[fmt] and seg.harq_groups == 391


def test_filler_holds_the_code_of_127():
    for fmt, scale, code in ((0, 0, 127), (1, 0, 31), (1, 3, 16), (1, 4, 8), (2, 0, 7), (2, 4, 7)):
        soft_memory = btmodel.Memory()
        model = btmodel.SystemModel(soft_memory)
        desc = _descriptor(harq_fmt=fmt, harq_scale=scale)
        seg, _ = _send(soft_memory, desc, np.zeros(152, dtype=int), 3, sigma=3.0)
        result = model.run_job(desc)
        assert not result.blocks[0].status["pass"]
        codes = btmodel.unpack_codes(result.blocks[0].harq_write[1], fmt)
        assert np.all(codes[seg.filler_start:seg.filler_end] == code)
        assert not codes[seg.ncb:].any()


def test_footprint_of_ncb_1400():
    seg = _segment(_descriptor(harq_fmt=1, harq_scale=1))
    assert seg.ncb == 1400 and seg.harq_beats == 18 and seg.harq_groups == 22 and seg.harq_bytes == 1152
    assert btmodel.footprint(1400, 1) == (18, 1152)
    seg = _segment(_descriptor(harq_fmt=2, harq_scale=2))
    assert seg.harq_beats == 11 and seg.harq_groups == 22 and seg.harq_bytes == 704
    seg = _segment(_descriptor())
    assert seg.harq_beats == seg.harq_groups == 22 and seg.harq_bytes == 1408


def test_multi_block_regions_are_s_apart():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    desc = _descriptor(bg2=0, tbs=20016, g=36000, qm=4, harq_fmt=1, harq_scale=2)
    seg, _ = _send(soft_memory, desc, np.random.default_rng(4).integers(0, 2, 20016), 4, sigma=1.5)
    result = model.run_job(desc)
    assert seg.c == 3 and seg.harq_bytes == btmodel.footprint(seg.ncb, 1)[1]
    assert [block.harq_write[0] for block in result.blocks] == [0x400000 + r * seg.harq_bytes for r in range(3)]
    assert all(len(block.harq_write[1]) == seg.harq_bytes for block in result.blocks)


@pytest.mark.parametrize("fields", (
    dict(harq_fmt=3), dict(harq_fmt=3, harq_en=0), dict(harq_fmt=1, harq_scale=5), dict(harq_fmt=2, harq_scale=7),
    dict(harq_fmt=2, harq_scale=5, harq_en=0, new_data=1),
))
def test_format_descriptor_errors(fields):
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    before = model.slot_info(9)
    result = model.run_job(_descriptor(**fields))
    assert result.desc_error and result.header["desc_err"] and not result.harq_writes and not result.blocks
    assert model.slot_info(9) == before


def test_format_0_takes_scale_0():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    bits = np.random.default_rng(5).integers(0, 2, 152)
    first = _descriptor(harq_scale=5)
    _send(soft_memory, first, bits, 6, sigma=3.0)
    result = model.run_job(first)
    assert not result.desc_error and not result.blocks[0].status["pass"]
    assert model.slot_info(9)["record_scale"] == 0 and model.slot_info(9)["record_fmt"] == 0
    retx = _descriptor(new_data=0, rv=2, harq_scale=0)
    _send(soft_memory, retx, bits, 7, sigma=3.0)
    result = model.run_job(retx)
    assert result.blocks[0].status["combined"] and not result.header["restarted"]


@pytest.mark.parametrize("first, second, restarts", (
    ((1, 1), (1, 1), False), ((1, 1), (1, 2), True), ((1, 1), (2, 1), True), ((2, 2), (0, 0), True),
    ((0, 0), (2, 0), True), ((0, 3), (0, 0), False),
))
def test_format_or_scale_change_restarts(first, second, restarts):
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    bits = np.random.default_rng(8).integers(0, 2, 152)
    desc = _descriptor(harq_fmt=first[0], harq_scale=first[1])
    _send(soft_memory, desc, bits, 9, sigma=3.0)
    model.run_job(desc)
    info = model.slot_info(9)
    assert (info["record_fmt"], info["record_scale"]) == (first[0], first[1] if first[0] else 0)
    retx = _descriptor(new_data=0, rv=2, harq_fmt=second[0], harq_scale=second[1])
    _send(soft_memory, retx, bits, 10, sigma=3.0)
    result = model.run_job(retx)
    assert result.header["restarted"] == int(restarts)
    assert result.blocks[0].status["combined"] == int(not restarts)
    assert result.generation == 1 + int(restarts)
    info = model.slot_info(9)
    assert (info["record_fmt"], info["record_scale"]) == (second[0], second[1] if second[0] else 0)


@pytest.mark.parametrize("fmt, scale, zeroed", (
    (0, 0, range(64, 128)), (1, 1, range(85, 171)), (2, 2, range(128, 256)),
))
def test_harq_read_error_zeroes_every_position_of_the_beat(fmt, scale, zeroed):
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    bits = np.random.default_rng(11).integers(0, 2, 152)
    desc = _descriptor(harq_fmt=fmt, harq_scale=scale)
    _send(soft_memory, desc, bits, 12, sigma=3.0)
    model.run_job(desc)
    data = model.harq_memory.read(desc["harq_addr"], 4096)
    retx = _descriptor(new_data=0, rv=2, harq_fmt=fmt, harq_scale=scale)
    seg, soft = _send(soft_memory, retx, bits, 13, sigma=3.0)
    result = model.run_job(btmodel.Job(retx, harq_read_errors={0: (1,)}))
    block = result.blocks[0]
    assert block.status["harq_rd_err"] and block.status["combined"]
    codes = btmodel.unpack_codes(data, fmt, seg.ncb).copy()
    codes[list(zeroed)] = 0
    stored = [reference_decompress(int(c), BITS[fmt], scale) for c in codes]
    assert np.array_equal(block.h, btmodel.combine(np.array(stored), btmodel.rate_recover(soft, seg, 0), seg))
    assert model.slot_info(9)["state"] == btmodel.SLOT_INVALID


def test_descriptor_fields_of_the_format():
    raw = btmodel.pack_descriptor(_descriptor(harq_fmt=2, harq_scale=4, iter_limit=17, rv=2, qm=6, layers=3))
    assert raw[12:16] == bytes([0x36, 0x02, 0x11, 0x42])
    fields = btmodel.unpack_descriptor(raw)
    assert fields["harq_fmt"] == 2 and fields["harq_scale"] == 4
    raw = btmodel.pack_descriptor(_descriptor(harq_fmt=3, harq_scale=7))
    assert raw[15] == 0x73
