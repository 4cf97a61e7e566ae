import logging

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import btmodel
from btmodel import softbuf
from env import regs
from env.apb_pins import apb_access_after_reset
from pack_tests import check_counters, counters, primers, singles
from top_tests import abort_job, bring_up, busy_window, sample_busy, wait_until

LOG = logging.getLogger("cocotb.harq_fmt")

# formats 1 and 2 at every scale, and format 0 with scale fields that it must ignore
SCALES = [(0, 0), (0, 5), (0, 7)] + [(fmt, scale) for fmt in (1, 2) for scale in range(5)]

# the scales that the arithmetic chapter recommends for the testbench's soft bits
RECOMMENDED = {0: 0, 1: 1, 2: 2}

# a block that fails, so that its write-back is issued
FAILING = dict(snr_db=-3.0, iter_limit=3, et_en=0)

# base graph 2, A = 200: Zc = 28, 64 filler bits, Ncb = 1,400, eight to a pack
SMALL = dict(a=200, bg2=1, g=500)

# base graph 2, A = 3,832: C = 2 at Zc = 208, Ncb = 2,000 with this TBS_LBRM
TWO_BLOCKS = dict(a=3832, bg2=1, g=1200, tbs_lbrm=2667)

# base graph 1, A = 8,424 at Zc = 384, Ncb = 25,000 with this TBS_LBRM
LARGE_LIMITED = dict(a=8424, bg2=0, g=12672, tbs_lbrm=16667)


def prepare(bench, a, bg2, fmt=0, scale=0, harq_addr=None, **fields):
    """A job in a soft-buffer format, given C x S bytes of HARQ memory of its own unless harq_addr is set."""
    desc, transport = bench.prepare(a, bg2, harq_addr=0 if harq_addr is None else harq_addr, harq_fmt=fmt,
                                    harq_scale=scale, **fields)
    if fields.get("harq_en") and harq_addr is None:
        seg = desc.segment()
        desc.harq_addr = bench.tb.alloc_harq(max(seg.c * seg.harq_bytes, softbuf.BEAT_BYTES))
    return desc, transport


def again(job, rv, **fields):
    """A retransmission of a job's transport block on its process, in the job's format unless fields say otherwise.

    Its soft bits are as noisy as FAILING's unless snr_db is given.
    """
    desc = job.desc
    spec = dict(a=desc.tbs, bg2=desc.bg2, g=desc.g, qm=desc.qm, layers=desc.layers, rv=rv, bits=job.transport.a,
                snr_db=FAILING["snr_db"], fmt=desc.harq_fmt, scale=desc.harq_scale, tbs_lbrm=desc.tbs_lbrm,
                iter_limit=desc.iter_limit, et_en=desc.et_en, harq_en=1, new_data=0, harq_slot=desc.harq_slot,
                harq_addr=desc.harq_addr)
    spec.update(fields)
    return spec


async def post(bench, ring, specs, doorbell=True):
    jobs = []
    for spec in specs:
        spec = dict(spec)
        a, bg2 = spec.pop("a"), spec.pop("bg2")
        desc, transport = prepare(bench, a, bg2, **spec)
        jobs.append(await bench.submit(ring, desc, transport, doorbell=False))
    if doorbell:
        await bench.tb.doorbell(ring)
    return jobs


async def run_wave(bench, ring, specs, limit=500_000):
    """Jobs of distinct HARQ areas, checked against the model, with the extent and padding of each write-back."""
    since = len(bench.tb.harq.aw_log)
    jobs = await post(bench, ring, specs)
    await bench.tb.wait_jobs(jobs, limit=limit)
    await bench.sb.check(jobs)
    for job in jobs:
        check_extent(bench.tb, job, since)
        check_layout(bench.tb, job)
    return jobs


def predicted(jobs, field, r=0):
    return [job.expected["prediction"].blocks[r].status.get(field, 0) for job in jobs]


def span(desc, r=None):
    """HARQ bytes of block r, or of the whole job."""
    seg = desc.segment()
    if r is None:
        return desc.harq_addr, desc.harq_addr + seg.c * seg.harq_bytes
    return desc.harq_addr + r * seg.harq_bytes, desc.harq_addr + (r + 1) * seg.harq_bytes


def bursts(log, start, end, since=0):
    """(log index, cycle, address, beats) of the bursts of a log from entry since on that start inside [start, end)."""
    return [(index, entry[0], entry[2], entry[3]) for index, entry in enumerate(log)
            if index >= since and start <= entry[2] < end]


def beats(log, start, end, since=0):
    return sum(entry[3] for entry in bursts(log, start, end, since))


def by_job(log, start, end, since, counts):
    """The bursts to one area split into consecutive groups of the given beat counts, one per job in dispatch order."""
    entries = bursts(log, start, end, since)
    groups, position = [], 0
    for count in counts:
        group, total = [], 0
        while total < count and position < len(entries):
            group.append(entries[position])
            total += entries[position][3]
            position += 1
        assert total == count, f"bursts of {[entry[3] for entry in group]} beats where a job moves {count}"
        groups.append(group)
    return groups


def after_response(tb, writes, later):
    """Whether every burst of later was issued after the response of every write burst."""
    responses = {entry[4]: entry[0] for entry in tb.harq.b_log}
    return min(entry[1] for entry in later) > max(responses[entry[0]] for entry in writes)


def check_extent(tb, job, since):
    """Every write-back of the job covers its blocks' S bytes exactly once, and no byte beyond them."""
    if job.expected["prediction"].desc_error:
        return
    seg = job.desc.segment()
    for block in job.expected["prediction"].blocks:
        if block.harq_write is None:
            continue
        start, end = span(job.desc, block.r)
        covered = np.zeros(end - start, dtype=int)
        for _, _, address, count in bursts(tb.harq.aw_log, start, end, since):
            last = address + count * softbuf.BEAT_BYTES
            assert last <= end, f"write-back of block {block.r} runs {last - end} bytes past its S = {seg.harq_bytes}"
            covered[address - start:last - start] += 1
        assert (covered == 1).all(), \
            f"block {block.r}: bytes of its S = {seg.harq_bytes} written {sorted(set(covered.tolist()))} times"


def check_layout(tb, job):
    """The codes that the block left at filler positions and from Ncb to the end of the last unit."""
    if job.expected["prediction"].desc_error:
        return
    seg = job.desc.segment()
    filler = softbuf.compress([127], seg.harq_fmt, seg.harq_scale)[0]
    for block in job.expected["prediction"].blocks:
        if block.harq_write is None:
            continue
        start, end = span(job.desc, block.r)
        codes = btmodel.unpack_codes(tb.harq_region(start, end - start), seg.harq_fmt)
        assert codes.size == softbuf.units(seg.ncb, seg.harq_fmt) * softbuf.FORMATS[seg.harq_fmt][1]
        held = codes[seg.filler_start:seg.filler_end]
        assert (held == filler).all(), (f"format {seg.harq_fmt} scale {seg.harq_scale}: filler codes "
                                        f"{sorted(set(held.tolist()))}, expected {filler}")
        assert not codes[seg.ncb:].any(), f"format {seg.harq_fmt}: nonzero codes past Ncb = {seg.ncb}"


@cocotb.test()
async def test_harq_fmt_every_scale(dut):
    """Every format and scale, three transmissions deep, on packed blocks with filler and Ncb = 1,400."""
    bench = await bring_up(dut, seed=401, watchdog=600_000)
    tb = bench.tb
    await tb.start_ring(0)

    # soft bits of two amplitudes, so that codes both saturate and stay small
    specs = [dict(SMALL, fmt=fmt, scale=scale, amplitude=40 if index % 2 else 12, harq_en=1, harq_slot=10 + index,
                  **FAILING) for index, (fmt, scale) in enumerate(SCALES)]
    firsts = await run_wave(bench, 0, specs)
    seconds = await run_wave(bench, 0, [again(job, 2, amplitude=spec["amplitude"])
                                        for job, spec in zip(firsts, specs)])

    thirds = await run_wave(bench, 0, [again(job, 3, amplitude=spec["amplitude"], snr_db=-6.0)
                                       for job, spec in zip(seconds, specs)])

    assert not any(predicted(firsts + seconds + thirds, "pass")), "a block passed, so its write-back was cancelled"
    assert all(predicted(seconds + thirds, "combined")), "a retransmission did not combine"
    assert all(tb.block_status(job, 0)["combined"] for job in seconds + thirds)
    assert all(job.desc.segment().f > 0 and job.desc.segment().ncb == 1400 for job in firsts)
    for job, (fmt, scale) in zip(thirds, SCALES):
        info = await tb.slot_info(job.desc.harq_slot)
        assert (info["record_fmt"], info["record_scale"]) == (fmt, softbuf.effective_scale(fmt, scale)), \
            f"slot {job.desc.harq_slot}: {info}"


@cocotb.test()
async def test_harq_fmt_repetition(dut):
    """Repetition (E > Ncb) and limited-buffer recovery at RV 3 across the buffer's end, combined twice in a row."""
    bench = await bring_up(dut, seed=411, watchdog=600_000)
    tb = bench.tb
    await tb.start_ring(0)

    # Ncb = 300 limited, E = 1,200 (four soft bits a position), and the full Ncb = 1,400 with E = 1,600
    cases = [dict(a=200, bg2=1, g=1200, tbs_lbrm=200), dict(a=200, bg2=1, g=1600)]
    formats = [(1, 0), (1, 1), (1, 3), (2, 0), (2, 2), (2, 4), (0, 0)]
    specs = [dict(case, fmt=fmt, scale=scale, amplitude=24, harq_en=1, harq_slot=30 + index, **FAILING)
             for index, (case, (fmt, scale)) in enumerate((case, entry) for case in cases for entry in formats)]
    firsts = await run_wave(bench, 0, specs)

    # RV 3 then RV 1 on every process, the second posted a few cycles after the first, so
    # that its read waits for the first's write-back
    since_write, since_read = len(tb.harq.aw_log), len(tb.harq.ar_log)
    rv3 = await post(bench, 0, [again(job, 3) for job in firsts])
    await ClockCycles(tb.dut.clk, 4)
    rv1 = await post(bench, 0, [again(job, 1) for job in firsts])
    await tb.wait_jobs(rv3 + rv1)
    await bench.sb.check(rv3 + rv1)

    limited = [job.expected["prediction"].seg for job in rv3[:len(formats)]]
    assert all(seg.ncb == 300 and seg.e[0] > seg.ncb and seg.k0 + seg.e[0] > seg.ncb for seg in limited)
    assert all(job.expected["prediction"].seg.e[0] > job.expected["prediction"].seg.ncb for job in rv3)
    assert not any(predicted(firsts + rv3, "pass")), "a transmission before the last passed"
    assert all(predicted(rv3 + rv1, "combined")), "a retransmission did not combine"
    for job in firsts:
        count = job.desc.segment().harq_beats
        writes = by_job(tb.harq.aw_log, *span(job.desc), since_write, [count])
        reads = by_job(tb.harq.ar_log, *span(job.desc), since_read, [count] * 2)
        assert after_response(tb, writes[0], reads[1]), "RV 1 read its buffer before RV 3's write-back was answered"


@cocotb.test()
async def test_harq_fmt_unaligned_ncb(dut):
    """Back-to-back combining blocks in formats 1 and 2 whose Ncb ends inside a unit, up to Ncb = 25,000."""
    bench = await bring_up(dut, seed=421, watchdog=800_000)
    tb = bench.tb
    await tb.start_ring(0)
    specs = []
    for fmt in (1, 2):
        scale = RECOMMENDED[fmt]
        specs += [dict(SMALL, fmt=fmt, scale=scale, harq_en=1, harq_slot=50 + 10 * fmt + index, **FAILING)
                  for index in range(6)]
        specs.append(dict(TWO_BLOCKS, fmt=fmt, scale=scale, harq_en=1, harq_slot=57 + 10 * fmt, **FAILING))
        specs.append(dict(LARGE_LIMITED, fmt=fmt, scale=scale, harq_en=1, harq_slot=58 + 10 * fmt, **FAILING))
    firsts = await run_wave(bench, 0, specs)
    seconds = await run_wave(bench, 0, [again(job, 3, snr_db=-1.0) for job in firsts])

    segs = [job.expected["prediction"].seg for job in firsts]
    units = {seg.ncb % softbuf.FORMATS[seg.harq_fmt][1] for seg in segs}
    assert 0 not in units and {seg.ncb for seg in segs} == {1400, 2000, 25000}
    assert not any(predicted(firsts, "pass"))
    blocks = [block for job in seconds for block in job.expected["prediction"].blocks]
    assert all(block.status["combined"] for block in blocks), "a block of a retransmission did not combine"


@cocotb.test()
async def test_harq_fmt_change(dut):
    """A format or scale change restarts the process, format 0 ignores its scale field, and a change
    while the older write-back is in flight leaves the buffer in the new format."""
    bench = await bring_up(dut, seed=431, watchdog=600_000)
    tb = bench.tb
    await tb.start_ring(0)

    # processes: 80 changes scale then format, 81 is format 0 with scale fields, 82 leaves format 0
    firsts = await run_wave(bench, 0, [
        dict(SMALL, fmt=1, scale=1, harq_en=1, harq_slot=80, **FAILING),
        dict(SMALL, fmt=0, scale=5, harq_en=1, harq_slot=81, **FAILING),
        dict(SMALL, fmt=0, scale=0, harq_en=1, harq_slot=82, **FAILING),
    ])
    scale_changed = await run_wave(bench, 0, [again(firsts[0], 2, scale=2), again(firsts[1], 2, scale=0),
                                              again(firsts[2], 2, fmt=1, scale=0)])
    format_changed = await run_wave(bench, 0, [again(scale_changed[0], 3, fmt=2), again(scale_changed[1], 3, scale=3)])
    settled = await run_wave(bench, 0, [again(format_changed[0], 1)])

    restarts = predicted(scale_changed + format_changed + settled, "restarted")
    combines = predicted(scale_changed + format_changed + settled, "combined")
    assert restarts == [1, 0, 1, 1, 0, 0] and combines == [0, 1, 0, 0, 1, 1], (restarts, combines)
    for job in scale_changed + format_changed + settled:
        header, status = tb.header(job), tb.block_status(job, 0)
        assert header["restarted"] == status["restarted"] and status["combined"] != status["restarted"]
    assert not any(predicted(firsts + scale_changed + format_changed, "pass"))

    # the younger job changes format while the older write-back waits for its response
    older = (await post(bench, 0, [dict(SMALL, fmt=1, scale=1, harq_en=1, harq_slot=83, **FAILING)]))[0]
    start, end = span(older.desc)
    since = len(tb.harq.aw_log)
    tb.harq.extra_b_delay.append((start, end, 4000))
    older_beats = older.desc.segment().harq_beats
    await wait_until(tb, lambda: beats(tb.harq.aw_log, start, end, since) >= older_beats, "the older write-back")
    tb.harq.extra_b_delay.clear()
    younger = (await post(bench, 0, [again(older, 2, fmt=2, scale=2)]))[0]
    await tb.wait_jobs([older, younger])
    await bench.sb.check([older, younger])
    writes = by_job(tb.harq.aw_log, start, end, since, [older_beats, younger.desc.segment().harq_beats])
    assert after_response(tb, writes[0], writes[1]), "the younger write-back was issued before the older one's response"
    assert not bursts(tb.harq.ar_log, start, end, since), "the restarted job read the older buffer"
    assert predicted([younger], "restarted") == [1] and tb.header(younger)["generation"] == 2
    last = await run_wave(bench, 0, [again(younger, 3)])
    assert predicted(last, "combined") == [1], "the buffer is not the younger job's"


async def slot_registers(tb, slot):
    await tb.write(regs.SLOT_SEL, slot)
    return await tb.read(regs.SLOT_INFO), await tb.read(regs.SLOT_RECORD)


@cocotb.test()
async def test_harq_fmt_descriptor_errors(dut):
    """VERSION, SLOT_RECORD with format and scale, and reserved formats and scales that leave the slot untouched."""
    bench = await bring_up(dut, seed=441, watchdog=600_000)
    tb = bench.tb
    await tb.start_ring(0)
    assert await tb.read(regs.VERSION) == 0x0001_0001

    stored = await run_wave(bench, 0, [
        dict(SMALL, fmt=2, scale=3, harq_en=1, harq_slot=90, **FAILING),
        dict(SMALL, fmt=1, scale=4, harq_en=1, harq_slot=91, **FAILING),
        dict(SMALL, fmt=0, scale=6, harq_en=1, harq_slot=92, **FAILING),
        dict(TWO_BLOCKS, fmt=1, scale=0, harq_en=1, harq_slot=93, **FAILING),
    ])
    before = {}
    for job in stored:
        seg = job.desc.segment()
        info, record = await slot_registers(tb, job.desc.harq_slot)
        expected = seg.c | seg.harq_fmt << 8 | seg.harq_scale << 12 | seg.ncb << 16
        assert record == expected, f"slot {job.desc.harq_slot}: SLOT_RECORD {record:#x}, expected {expected:#x}"
        assert info >> 16 & 1 and info & 3 == regs.SLOT_HELD, f"slot {job.desc.harq_slot}: SLOT_INFO {info:#x}"
        before[job.desc.harq_slot] = info, record
    before[94] = await slot_registers(tb, 94)

    # reserved format and scales above 4, with and without HARQ, new data and combining
    errors = await run_wave(bench, 0, [
        again(stored[0], 2, fmt=3, scale=3),
        again(stored[0], 2, fmt=3, scale=0, harq_en=0),
        again(stored[1], 2, fmt=1, scale=5),
        again(stored[1], 0, fmt=2, scale=7, new_data=1),
        again(stored[2], 2, fmt=2, scale=5),
        again(stored[3], 2, fmt=3, scale=0),
        dict(SMALL, fmt=1, scale=6, harq_en=0),
        dict(SMALL, fmt=3, scale=1, harq_en=1, harq_slot=94),
    ])
    for job in errors:
        header = tb.header(job)
        assert header["desc_err"] == 1 and header["c"] == 0 and header["generation"] == 0, header
    for slot, registers in before.items():
        assert await slot_registers(tb, slot) == registers, f"slot {slot} changed after a descriptor error"

    # every process combines what it held
    retx = await run_wave(bench, 0, [again(job, 2, snr_db=0.0) for job in stored])
    assert all(block.status["combined"] for job in retx for block in job.expected["prediction"].blocks)


def zeroing_visible(sb, desc, transport, beat):
    """Positions at both ends of a failing beat and just outside it whose write-back differs when their stored
    value is read as 0, so that the byte compare sees a position zeroed in the wrong beat or left as stored."""
    seg = desc.segment()
    stored = btmodel.stored_values(sb.harq_model.read(desc.harq_addr, seg.harq_bytes), seg)
    s = btmodel.rate_recover(transport.soft[0], seg, 0)
    kept = btmodel.compress(btmodel.combine(stored, s, seg), seg.harq_fmt, seg.harq_scale)
    zeroed = btmodel.compress(btmodel.combine(np.zeros(seg.ncb, dtype=np.int64), s, seg), seg.harq_fmt,
                              seg.harq_scale)
    positions = softbuf.beat_positions(beat, seg.harq_fmt)
    probes = [positions[0], positions[-1], positions[0] - 1, positions[-1] + 1]
    return {int(position): bool(kept[position] != zeroed[position]) for position in probes
            if 0 <= position < seg.ncb and not seg.filler_start <= position < seg.filler_end}


@cocotb.test()
async def test_harq_fmt_read_error(dut):
    """An error response on a beat that 6-bit positions straddle, and on a 4-bit beat, against the model."""
    bench = await bring_up(dut, seed=451, watchdog=600_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)

    # Beats 3, 4 and 5 are unit 1's, whose positions 341 and 426 straddle beat boundaries.
    # Unit 0's position 170 is a filler position here, which reads 127 whatever is stored.
    cases = [(1, 1, 1), (1, 1, 3), (1, 3, 4), (1, 2, 5), (2, 2, 3)]
    firsts = await run_wave(bench, 0, [dict(SMALL, fmt=fmt, scale=scale, amplitude=40, harq_en=1,
                                            harq_slot=100 + index, **FAILING)
                                       for index, (fmt, scale, _) in enumerate(cases)])
    retx = []
    for job, (fmt, _, beat) in zip(firsts, cases):
        desc, transport = prepare(bench, **again(job, 2))
        visible = zeroing_visible(sb, desc, transport, beat)
        assert all(visible.values()), f"format {fmt} beat {beat}: positions whose zeroing cannot be seen {visible}"
        LOG.info("format %d beat %d: probes %s", fmt, beat, sorted(visible))
        tb.harq.read_errors.append((desc.harq_addr + 64 * beat, desc.harq_addr + 64 * beat + 64))
        retx.append(await bench.submit(0, desc, transport, doorbell=False, harq_read_errors={0: (beat,)}))
    await tb.doorbell(0)
    await tb.wait_jobs(retx)
    await sb.check(retx)
    tb.harq.read_errors.clear()

    assert not any(predicted(firsts + retx, "pass")), "a block passed, so its write-back was cancelled"
    for job in retx:
        header, status = tb.header(job), tb.block_status(job, 0)
        assert header["harq_rd_err"] == 1 and status["harq_rd_err"] == 1 and status["combined"] == 1, status
        info = await tb.slot_info(job.desc.harq_slot)
        assert info["state"] == regs.SLOT_INVALID and not info["record_valid"], info
    assert (await tb.read(regs.HARQ_ERR)) & 1 == 0

    # the next retransmissions restart
    restarted = await run_wave(bench, 0, [again(job, 3, snr_db=0.0) for job in firsts])
    assert all(predicted(restarted, "restarted")) and not any(predicted(restarted, "combined"))


@cocotb.test()
async def test_harq_fmt_abort(dut):
    """Aborts while a compressed write-back is in flight: past the header in format 1, and in mid-job in format 2."""
    bench = await bring_up(dut, seed=461, watchdog=600_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)

    # the write-back's responses held past the header
    desc, transport = prepare(bench, **dict(SMALL, fmt=1, scale=3, harq_en=1, harq_slot=110, **FAILING))
    output = desc.out_addr, desc.out_addr + desc.tbs // 8
    held = span(desc)
    tb.sys.b_hold.append(output)
    tb.harq.b_hold.append(held)
    job = await bench.submit(0, desc, transport)
    await wait_until(tb, lambda: tb.sys.held(*output) and tb.harq.held(*held), "the output write and the write-back")
    assert await abort_job(tb, job), "the abort found nothing"
    tb.sys.release(*output)
    await tb.wait_jobs([job])
    assert tb.harq.held(*held), "the write-back was answered before the header"
    info = await tb.slot_info(110)
    assert info["state"] == regs.SLOT_INVALID and info["generation"] == 1, f"slot at job end: {info}"
    tb.harq.release(*held)
    await sb.check([job])
    assert tb.header(job)["aborted"] == 1 and tb.block_status(job, 0)["aborted"] == 0

    # two blocks, aborted once block 0's write-back is under way
    desc, transport = prepare(bench, **dict(TWO_BLOCKS, fmt=2, scale=2, harq_en=1, harq_slot=111, **FAILING))
    multi = await bench.submit(0, desc, transport)
    first = span(desc, 0)
    await wait_until(tb, lambda: bursts(tb.harq.aw_log, *first), "block 0's write-back")
    found = await abort_job(tb, multi)
    await tb.wait_jobs([multi])
    await sb.check([multi])
    LOG.info("abort found %s, blocks aborted %s", found, [tb.block_status(multi, r)["aborted"] for r in range(2)])
    assert found and tb.header(multi)["aborted"] == 1
    assert tb.block_status(multi, 0)["aborted"] == 0, "block 0 issued its write-back, so it cannot be aborted"

    # both processes restart, and a fresh format-2 process combines
    retx = await run_wave(bench, 0, [again(job, 2, snr_db=-3.0), again(multi, 2, snr_db=-3.0),
                                     dict(SMALL, fmt=2, scale=1, harq_en=1, harq_slot=112, **FAILING)])
    assert predicted(retx[:2], "restarted") == [1, 1]
    last = await run_wave(bench, 0, [again(retx[2], 2, snr_db=0.0)])
    assert predicted(last, "combined") == [1]


@cocotb.test()
async def test_harq_fmt_reset(dut):
    """Reset while compressed reads and write-backs stream, the first access after it, then clean combining."""
    bench = await bring_up(dut, seed=471, watchdog=600_000)
    tb, sb = bench.tb, bench.sb
    await tb.start_ring(0)
    await tb.start_ring(1)
    stored = await run_wave(bench, 0, [dict(SMALL, fmt=1, scale=1, harq_en=1, harq_slot=120, **FAILING),
                                       dict(TWO_BLOCKS, fmt=2, scale=2, harq_en=1, harq_slot=121, **FAILING)])

    # retransmissions reading their buffers and new jobs of both formats in flight
    flight = await post(bench, 0, [again(job, 2, snr_db=-3.0) for job in stored])
    flight += await post(bench, 1, [dict(a=a, bg2=1, rate=0.5, fmt=1 + index % 2, scale=index, harq_en=1,
                                         harq_slot=122 + index, **FAILING)
                                    for index, a in enumerate((200, 320, 640, 1000))])
    reading = [span(job.desc) for job in stored]
    await wait_until(tb, lambda: all(bursts(tb.harq.ar_log, *area) for area in reading), "the retransmissions' reads")
    read_at = max(entry[1] for area in reading for entry in bursts(tb.harq.ar_log, *area))
    await wait_until(tb, lambda: tb.cycles > read_at + tb.harq.latency + 4, "read data")
    assert not await tb.read(regs.STATUS) & 1, "no job was in flight at reset"
    for job in flight:
        tb.jobs.remove(job)
    for job in flight + stored:
        start, end = span(job.desc)
        sb.forget_harq(start, end - start)

    dut.rst_n.value = 0
    tb.sys.flush()
    tb.harq.flush()
    await ClockCycles(dut.clk, 8)
    ok, value = await apb_access_after_reset(tb, regs.VERSION)
    assert ok and value == regs.VERSION_VALUE, f"first access after reset: ready/error {ok}, data {value:#x}"
    assert not tb.reset_faults, f"outputs active during reset: {tb.reset_faults}"
    sb.reset()
    tb.ring_tail = [0] * 4
    tb.ring_sequence = [0] * 4
    for slot in range(120, 126):
        info, record = await slot_registers(tb, slot)
        assert info == regs.SLOT_INVALID and record == 0, f"slot {slot}: SLOT_INFO {info:#x}, SLOT_RECORD {record:#x}"

    # a write in the first cycle after a second reset
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    ok, _ = await apb_access_after_reset(tb, regs.SLOT_SEL, write=121)
    assert ok and await tb.read(regs.SLOT_SEL) & 0xFF == 121 and await tb.read(regs.SLOT_RECORD) == 0

    # the stored processes restart, and new processes of both formats combine
    await tb.start_ring(0)
    after = await run_wave(bench, 0, [again(job, 3, snr_db=-3.0) for job in stored]
                           + [dict(SMALL, fmt=2, scale=4, harq_en=1, harq_slot=126, **FAILING),
                              dict(TWO_BLOCKS, fmt=1, scale=2, harq_en=1, harq_slot=127, **FAILING)])
    assert predicted(after[:2], "restarted") == [1, 1]
    assert [tb.header(job)["generation"] for job in after] == [1, 1, 1, 1]
    last = await run_wave(bench, 0, [again(job, 1, snr_db=0.0) for job in after])
    assert all(block.status["combined"] for job in last for block in job.expected["prediction"].blocks)


@cocotb.test()
async def test_harq_fmt_mixed_pack(dut):
    """Packs of eight small blocks of all three formats, first transmissions and then retransmissions."""
    bench = await bring_up(dut, seed=481, watchdog=600_000)
    tb = bench.tb
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)

    # the widest block opens the pack, so that every other block joins it
    sizes = (320, 40, 200, 64, 256, 88, 160, 112)
    formats = [(1, 1), (2, 2), (0, 0), (2, 0), (1, 4), (0, 3), (1, 2), (2, 4)]
    specs = [dict(a=a, bg2=1, rate=0.5, fmt=fmt, scale=scale, harq_en=1, harq_slot=130 + index, **FAILING)
             for index, (a, (fmt, scale)) in enumerate(zip(sizes, formats))]
    before = await counters(tb)
    held = await primers(bench, 0, 8)
    firsts = await post(bench, 0, specs)
    await tb.wait_jobs(held + firsts)
    await bench.sb.check(held + firsts)
    check_counters(before, await counters(tb), held + firsts, packs=singles(held) + [firsts])
    assert not any(predicted(firsts, "pass"))

    before = await counters(tb)
    held = await primers(bench, 0, 8)
    retx = await post(bench, 0, [again(job, 2, snr_db=-1.0) for job in firsts])
    await tb.wait_jobs(held + retx)
    await bench.sb.check(held + retx)
    check_counters(before, await counters(tb), held + retx, packs=singles(held) + [retx])
    assert all(predicted(retx, "combined"))
    assert len({job.desc.harq_fmt for job in retx}) == 3


@cocotb.test()
async def test_harq_fmt_footprint(dut):
    """Beats moved at the HARQ port by the same two-block process in each format, against 3/4 and 1/2 of 8-bit."""
    bench = await bring_up(dut, seed=491, watchdog=600_000)
    tb = bench.tb
    await tb.start_ring(0)
    fields = dict(a=3832, bg2=1, g=2400, harq_en=1, **FAILING)
    since_write, since_read = len(tb.harq.aw_log), len(tb.harq.ar_log)
    firsts = await run_wave(bench, 0, [dict(fields, fmt=fmt, scale=RECOMMENDED[fmt], harq_slot=140 + fmt)
                                       for fmt in (0, 1, 2)])
    retx = await run_wave(bench, 0, [again(job, 2) for job in firsts])
    blocks = [block.status for job in firsts + retx for block in job.expected["prediction"].blocks]
    assert not any(status["pass"] for status in blocks), "a block passed, so its write-back was cancelled"
    assert all(block.status["combined"] for job in retx for block in job.expected["prediction"].blocks)

    moved = {}
    for job in firsts:
        seg = job.desc.segment()
        start, end = span(job.desc)
        written = beats(tb.harq.aw_log, start, end, since_write)
        read = beats(tb.harq.ar_log, start, end, since_read)
        assert (written, read) == (4 * seg.harq_beats, 2 * seg.harq_beats), \
            f"format {seg.harq_fmt}: {written} beats written and {read} read, storage beats {seg.harq_beats} a block"
        moved[seg.harq_fmt] = (seg.ncb, seg.harq_beats, written, read)
    full = moved[0][1]
    for fmt, share in ((1, 0.75), (2, 0.5)):
        unit = softbuf.FORMATS[fmt][2]
        assert abs(moved[fmt][1] - share * full) <= unit, f"format {fmt}: {moved[fmt][1]} beats against {full}"
    summary = ", ".join(f"format {fmt}: Ncb {ncb}, {count} storage beats a block, {written} written and {read} read"
                        for fmt, (ncb, count, written, read) in sorted(moved.items()))
    LOG.info("footprint: %s", summary)
    with open("footprint.txt", "w") as handle:
        handle.write(summary + "\n")


async def sustained_throughput(dut, fmt, scale, seed):
    """The sustained-throughput workload with every soft buffer in one format."""
    bench = await bring_up(dut, seed=seed, watchdog=2_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    await tb.write(regs.CNT_CTRL, 1)

    fields = dict(g=16896, qm=2, iter_limit=8, et_en=0, harq_en=1, fmt=fmt, scale=scale)
    jobs, firsts = [], []
    for slot in range(24):
        desc, transport = prepare(bench, 8424, 0, rv=0, snr_db=-3.0, harq_slot=100 + slot, **fields)
        firsts.append((desc, transport))
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))
    for slot, (first, transport) in enumerate(firsts):
        desc, transport = prepare(bench, 8424, 0, rv=2, snr_db=1.0, bits=transport.a, new_data=0,
                                  harq_slot=100 + slot, harq_addr=first.harq_addr, **fields)
        jobs.append(await bench.submit(0, desc, transport, doorbell=False))

    samples, finished = [], []
    since_write, since_read = len(tb.harq.aw_log), len(tb.harq.ar_log)
    await tb.doorbell(0)
    doorbell = tb.cycles
    sampler = cocotb.start_soon(sample_busy(tb, samples, lambda: finished))
    await tb.wait_jobs(jobs, limit=1_500_000)
    finished.append(True)
    await sampler
    finals = await tb.busy_cycles()
    last_completion = max(entry[0] for entry in tb.sys.b_log if entry[2] == tb.ring_wb_address(0))

    start, end = busy_window(samples, finals)
    sustained = sum(finals) / (4 * (end - start))
    overall = sum(finals) / (4 * (last_completion - doorbell))
    written = sum(entry[3] for entry in tb.harq.aw_log[since_write:])
    read = sum(entry[3] for entry in tb.harq.ar_log[since_read:])
    summary = (f"format {fmt} scale {scale}: sustained {100 * sustained:.1f}% over {end - start} cycles, "
               f"doorbell to completion {100 * overall:.1f}% over {last_completion - doorbell} cycles, "
               f"busy cycles {finals}, HARQ beats {written} written and {read} read")
    LOG.info("throughput: %s", summary)
    with open("throughput.txt", "w") as handle:
        handle.write(summary + "\n")

    await bench.sb.check(jobs)
    predictions = [job.expected["prediction"] for job in jobs]
    assert not any(p.blocks[0].status["pass"] for p in predictions[:24]), "an RV0 block passed"
    assert all(p.blocks[0].status["combined"] for p in predictions[24:])
    assert all(p.blocks[0].status["iterations"] == 8 for p in predictions)
    assert sustained >= 0.90, f"cores busy {100 * sustained:.1f}% of the sustained window, target 90%"


@cocotb.test()
async def test_harq_fmt_throughput_6bit(dut):
    """The sustained-throughput workload with 6-bit soft buffers."""
    await sustained_throughput(dut, 1, RECOMMENDED[1], seed=152)


@cocotb.test()
async def test_harq_fmt_throughput_4bit(dut):
    """The sustained-throughput workload with 4-bit soft buffers."""
    await sustained_throughput(dut, 2, RECOMMENDED[2], seed=153)
