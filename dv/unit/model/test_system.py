import numpy as np

import btmodel
from btmodel import transmit

NORM = [12] * 16


def _descriptor(**fields):
    desc = dict(
        tag=0x1234, harq_slot=5, bg2=1, new_data=1, harq_en=1, et_en=1, adapt_en=0, tbs=1000, g=3000, qm=2,
        layers=1, rv=0, iter_limit=8, tbs_lbrm=0, soft_addr=0x10003, out_addr=0x80000, status_addr=0x90000,
        harq_addr=0x200000, norm=NORM,
    )
    desc.update(fields)
    return desc


def _load_soft(memory, desc, seed, sigma, bits=None, erase=None):
    seg = btmodel.segment(desc["tbs"], desc["bg2"], desc["g"], desc["qm"], desc["layers"], desc["rv"], desc["tbs_lbrm"])
    rng = np.random.default_rng(seed)
    if bits is None:
        bits = rng.integers(0, 2, seg.a)
    f, _ = transmit.transport_block(bits, seg)
    received = (1.0 - 2.0 * f + rng.normal(0, sigma, f.size)) * 8.0
    if erase is not None:
        received[erase] = 0.0
    soft = np.clip(np.round(received), -128, 127).astype(np.int8)
    memory.write(desc["soft_addr"], soft.tobytes())
    return bits, seg, soft


def test_descriptor_layout():
    desc = _descriptor(tag=0xBEEF, harq_slot=0xA5, bg2=1, new_data=0, harq_en=1, et_en=0, adapt_en=1, tbs=0x123456,
                       g=0x89ABCDEF, qm=6, layers=3, rv=2, iter_limit=17, tbs_lbrm=0x01020304,
                       soft_addr=0x12_3456_789A, out_addr=0x20, status_addr=0x40, harq_addr=0xFF_FFFF_FFC0,
                       norm=list(range(1, 17)))
    raw = btmodel.pack_descriptor(desc)
    assert raw[0:4] == bytes([0xEF, 0xBE, 0xA5, 0x15])
    assert raw[4:8] == bytes([0x56, 0x34, 0x12, 0x00])
    assert raw[8:12] == bytes([0xEF, 0xCD, 0xAB, 0x89])
    assert raw[12:16] == bytes([0x36, 0x02, 0x11, 0x00])
    assert raw[16:20] == bytes([4, 3, 2, 1]) and raw[20:24] == bytes(4)
    assert raw[24:32] == bytes([0x9A, 0x78, 0x56, 0x34, 0x12, 0, 0, 0])
    assert raw[56:64] == bytes([0x10, 0x32, 0x54, 0x76, 0x98, 0xBA, 0xDC, 0xFE])
    fields = btmodel.unpack_descriptor(raw)
    assert btmodel.norm_table(fields["norm"]) == list(range(1, 17))
    for name in ("tag", "tbs", "g", "qm", "layers", "rv", "iter_limit", "soft_addr", "harq_addr"):
        assert fields[name] == desc[name]


def test_status_and_header_layout():
    word = btmodel.pack_status(dict(iterations=31, crc_ok=1, combined=1, harq_rd_err=1, r=151))
    assert word == 0x97_01_12_1F
    assert btmodel.unpack_status(word)["r"] == 151
    header = btmodel.pack_header(dict(tag=0xABCD, done=1, tb_pass=1, restarted=1, c=3, passed=2, max_iter=9,
                                      ring_index=0x1234, ring=3, iter_sum=0x01020304, harq_slot=7, generation=17))
    assert len(header) == 32
    assert header[0:4] == bytes([0xCD, 0xAB, 0x83, 0x00])
    assert header[4:8] == bytes([3, 2, 9, 0])
    assert header[8:12] == bytes([0x34, 0x12, 3, 0])
    assert header[12:16] == bytes([4, 3, 2, 1])
    assert header[16:20] == bytes([7, 17, 0, 0]) and header[20:] == bytes(12)
    assert btmodel.unpack_header(header)["generation"] == 17


def test_new_data_then_retransmission_combines_and_marks_done():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    first = _descriptor(g=1500)
    bits, seg, soft0 = _load_soft(soft_memory, first, 1, 1.2)
    result = model.run_job(btmodel.Job(first, ring=1, ring_index=4))
    assert not result.blocks[0].status["pass"] and not result.header["tb_pass"]
    assert result.generation == 1 and result.slot.state == btmodel.SLOT_HELD
    region = result.blocks[0].harq_write
    assert region[0] == 0x200000 and len(region[1]) == seg.harq_bytes
    stored = np.frombuffer(model.harq_memory.read(0x200000, seg.ncb), dtype=np.int8)
    expected = btmodel.combine(None, btmodel.rate_recover(soft0, seg, 0), seg)
    assert np.array_equal(stored, expected)
    assert result.header["ring"] == 1 and result.header["ring_index"] == 4 and result.header["tag"] == 0x1234

    second = _descriptor(new_data=0, rv=2, g=1500, soft_addr=0x30000)
    _, seg2, soft2 = _load_soft(soft_memory, second, 2, 0.6, bits=bits)
    result = model.run_job(second)
    block = result.blocks[0]
    assert block.status["combined"] and not block.status["restarted"]
    assert np.array_equal(block.h, btmodel.combine(stored, btmodel.rate_recover(soft2, seg2, 0), seg2))
    assert block.status["pass"] and result.header["tb_pass"] and result.header["tb_crc_ok"]
    assert block.harq_write is None and result.generation == 1
    assert result.slot.state == btmodel.SLOT_DONE and 0 not in result.slot.bitmap
    assert result.output == btmodel.system.pack_bits(bits)
    assert np.array_equal(np.frombuffer(model.harq_memory.read(0x200000, seg.ncb), dtype=np.int8), stored)
    assert result.writes[0] == (0x80000, result.output)
    assert result.writes[-1] == (0x90000, result.header_bytes)


def test_multi_block_job_writes_back_every_block():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    desc = _descriptor(bg2=0, tbs=20016, g=36000, qm=4)
    bits, seg, _ = _load_soft(soft_memory, desc, 3, 0.5)
    result = model.run_job(desc)
    assert seg.c == 3
    assert all(b.status["pass"] for b in result.blocks)
    assert [b.harq_write[0] for b in result.blocks] == [0x200000 + r * seg.harq_bytes for r in range(3)]
    assert result.slot.bitmap == {0, 1, 2} and result.slot.state == btmodel.SLOT_DONE
    assert result.header["tb_crc_ok"] and result.header["c"] == 3 and result.header["passed"] == 3
    assert result.output == btmodel.system.pack_bits(bits)
    assert result.header["iter_sum"] == sum(b.status["iterations"] for b in result.blocks)
    words = [w for w in result.writes if 0x90020 <= w[0] < 0x90040]
    assert [btmodel.unpack_status(int.from_bytes(w[1], "little"))["r"] for w in words] == [0, 1, 2]


def test_mismatched_retransmission_restarts():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    _load_soft(soft_memory, _descriptor(g=1500), 4, 1.2)
    model.run_job(_descriptor(g=1500))
    retx = _descriptor(new_data=0, tbs=1200, g=1800)
    _load_soft(soft_memory, retx, 5, 0.4)
    result = model.run_job(retx)
    assert result.header["restarted"] and result.blocks[0].status["restarted"]
    assert not result.blocks[0].status["combined"]
    assert result.generation == 2 and result.slot.record_ncb == result.seg.ncb


def test_descriptor_error_touches_nothing():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    before = model.slot_info(5)
    for bad in (dict(tbs=1001), dict(out_addr=0x80010), dict(harq_addr=0x200020), dict(iter_limit=0), dict(qm=3)):
        result = model.run_job(_descriptor(**bad))
        assert result.desc_error and result.header["desc_err"] and not result.harq_writes
        assert result.writes == [(0x90000, result.header_bytes)]
        assert model.slot_info(5) == before


def test_without_harq_the_slot_is_untouched():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    desc = _descriptor(harq_en=0)
    _load_soft(soft_memory, desc, 6, 1.2)
    result = model.run_job(desc)
    assert not result.harq_writes and model.slot_info(5)["state"] == btmodel.SLOT_INVALID
    assert result.header["generation"] == 0


def test_clear_and_reset():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    _load_soft(soft_memory, _descriptor(g=1500), 7, 1.2)
    model.run_job(_descriptor(g=1500))
    model.clear_slot(5)
    assert model.slot_info(5) == dict(state=0, generation=2, record_valid=0, record_c=0, record_ncb=0, record_fmt=0,
                                      record_scale=0)
    result = model.run_job(_descriptor(new_data=0, g=1500))
    assert result.header["restarted"] and result.generation == 3
    model.reset()
    assert model.slot_info(5)["state"] == btmodel.SLOT_INVALID and model.slot_info(5)["generation"] == 0
    result = model.run_job(_descriptor(new_data=0, g=1500))
    assert result.header["restarted"] and result.generation == 1


def test_abort_invalidates_slot_and_truncates_output():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    desc = _descriptor(bg2=0, tbs=20016, g=36000, qm=4)
    _, seg, _ = _load_soft(soft_memory, desc, 8, 0.5)
    result = model.run_job(btmodel.Job(desc, abort_from=1))
    assert [b.status.get("aborted", 0) for b in result.blocks] == [0, 1, 1]
    assert result.header["aborted"] and not result.header["tb_pass"]
    assert result.output_exact_bytes == seg.info_bits // 8 == len(result.output)
    assert model.slot_info(5)["state"] == btmodel.SLOT_INVALID
    assert not result.harq_unknown
    assert [address for address, _ in result.harq_writes] == [desc["harq_addr"]]


def test_soft_read_error_invalidates_slot():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    desc = _descriptor(bg2=0, tbs=20016, g=36000, qm=4)
    _load_soft(soft_memory, desc, 9, 0.5)
    model.run_job(desc)
    retx = _descriptor(bg2=0, tbs=20016, g=36000, qm=4, new_data=0, rv=2)
    _load_soft(soft_memory, retx, 10, 0.5)
    result = model.run_job(btmodel.Job(retx, soft_errors=(0,)))
    assert [b.status["combined"] for b in result.blocks] == [1, 0, 0]
    assert result.blocks[0].status["bus_err"] and result.header["bus_err"]
    assert model.slot_info(5)["state"] == btmodel.SLOT_INVALID


def test_completion_order():
    assert btmodel.completion_order_ok([(0, 1), (1, 1), (0, 2), (1, 2)])
    assert not btmodel.completion_order_ok([(0, 2), (0, 1)])


def test_harq_read_error_zeroes_beats_and_invalidates_slot():
    soft_memory = btmodel.Memory()
    model = btmodel.SystemModel(soft_memory)
    desc = _descriptor(bg2=0, tbs=20016, g=36000, qm=4)
    _load_soft(soft_memory, desc, 11, 0.5)
    model.run_job(desc)
    stored = np.frombuffer(model.harq_memory.read(0x200000, 21120), dtype=np.int8).copy()
    retx = _descriptor(bg2=0, tbs=20016, g=36000, qm=4, new_data=0, rv=2)
    _, seg, soft = _load_soft(soft_memory, retx, 12, 0.5)
    result = model.run_job(btmodel.Job(retx, harq_read_errors={0: (1,)}))
    block = result.blocks[0]
    assert block.status["combined"] and block.status["harq_rd_err"] and result.header["harq_rd_err"]
    s = btmodel.rate_recover(soft[: seg.e[0]], seg, 0)
    assert seg.ncb == 21120
    stored[64:128] = 0
    assert np.array_equal(block.h, btmodel.combine(stored, s, seg))
    assert block.exact and not result.blocks[1].exact and not result.blocks[2].exact
    assert {"tb_pass", "passed", "iter_sum"} <= result.header_unknown
    assert model.slot_info(5)["state"] == btmodel.SLOT_INVALID
