import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from bench_enc_jobq import EncDesc, EncJobqBench, random_descriptor


def good_descriptor(rng, tag, tbs=None):
    desc = EncDesc(tag=tag, bg2=rng.randrange(2), junk=rng.randrange(1 << 30))
    desc.tbs = tbs if tbs is not None else 8 * rng.randint(3, 400)
    desc.qm = 2
    desc.layers = 1
    desc.g = 2 * (3 * desc.tbs // 2 + 200)
    desc.in_addr = rng.randrange(1 << 40)
    desc.out_addr = rng.randrange(1 << 35) * 32
    desc.status_addr = rng.randrange(1 << 35) * 32
    return desc


async def start(dut, seed, **options):
    bench = EncJobqBench(dut, seed, **options)
    await bench.cycles(3)
    await bench.reset()
    return bench


@cocotb.test()
async def test_random_jobs(dut):
    bench = await start(dut, 21)
    rng = random.Random(21)
    for ring in range(4):
        bench.enable_ring(ring)
    posted = 0
    while posted < 160:
        ring = rng.randrange(4)
        if bench.rings[ring].live < bench.rings[ring].size - 1:
            bench.post(ring, random_descriptor(rng, posted))
            posted += 1
        await bench.cycles(rng.randint(0, 40))
    await bench.drain()
    bench.check()
    assert len(bench.emitted) == 160, f"{len(bench.emitted)} jobs emitted"
    errors = sum(1 for entry in bench.emitted if not entry[4])
    assert 5 < errors < 100, f"{errors} jobs without a read, the mix is off"


@cocotb.test()
async def test_range_errors(dut):
    bench = await start(dut, 22)
    rng = random.Random(22)
    bench.enable_ring(2, size=64)
    cases = []

    def case(name, **fields):
        desc = good_descriptor(rng, len(cases), tbs=fields.pop("tbs", 1000))
        for key, value in fields.items():
            setattr(desc, key, value)
        cases.append((name, desc))

    case("A below 24", tbs=16, g=400)
    case("A not a multiple of 8", tbs=1004)
    case("Qm 3", qm=3)
    case("Qm 0", qm=0)
    case("layers 0", layers=0)
    case("layers 5", layers=5)
    case("G not a multiple of NL Qm", g=2001)
    case("G' below C", tbs=50000, bg2=0, g=6)
    case("G at 2^26", g=1 << 26)
    case("Ncb below K - 2 Zc", tbs=8000, bg2=0, tbs_lbrm=100)
    case("E above 16 (Ncb - F)", tbs=24, bg2=1, g=2 * 40000)
    case("C above 152", tbs=(1 << 24) - 8, bg2=0, g=2 * 200 * 152)
    case("B not a multiple of C", tbs=8448 * 2, bg2=0, g=40000)
    case("out_addr not 32-byte aligned", out_addr=0x1000 + 16)
    case("status_addr not 32-byte aligned", status_addr=0x2000 + 4)
    case("address bits 63:40 ignored", in_addr=(0x5A << 56) | 0x12_3456_789A,
         out_addr=(0xFF << 40) | 0x40, status_addr=(1 << 63) | 0x80)
    case("in_addr at any byte", in_addr=0x3_0000_0007)
    case("largest block BG1", tbs=8424, bg2=0, g=2 * 13000)
    case("two blocks BG2", tbs=3840 * 2 - 40, bg2=1, g=4 * 4000, qm=4)
    case("lbrm and rv 3", tbs=20000, bg2=0, g=8 * 9000, qm=8, rv=3, tbs_lbrm=25000)
    for _, desc in cases:
        bench.post(2, desc)
    await bench.drain()
    bench.check()
    assert len(bench.emitted) == len(cases)


@cocotb.test()
async def test_encoder_rules_only(dut):
    """Descriptors that the decoder rejects for its own fields pass here."""
    bench = await start(dut, 23)
    rng = random.Random(23)
    bench.enable_ring(0)
    for tag in range(12):
        desc = good_descriptor(rng, tag)
        desc.junk = rng.randrange(1 << 30)
        bench.post(0, desc)
    await bench.drain()
    bench.check()
    reads = [entry[4] for entry in bench.emitted]
    assert reads == [1] * 12, f"read flags {reads}"


@cocotb.test()
async def test_priority_order(dut):
    bench = await start(dut, 24, tb_ready=1.0, job_ready=1.0)
    rng = random.Random(24)
    bench.hold_tb = True
    for ring in range(4):
        bench.enable_ring(ring)
    for ring in range(4):
        for _ in range(3):
            bench.post(ring, good_descriptor(rng, 16 * ring))
    await bench.cycles(3000)
    assert len(bench.emitted) <= 2, "jobs left the queue while their reads were held"
    held = len(bench.emitted)
    bench.hold_tb = False
    await bench.drain()
    bench.check()
    rings = [entry[1] for entry in bench.emitted[held:]]
    first = rings[0]
    rest = rings[1:]
    assert rest == sorted(rest, reverse=True), f"rings in emission order {rings}"
    assert first in (0, 1, 2, 3)


@cocotb.test()
async def test_abort_before_emission(dut):
    bench = await start(dut, 25)
    rng = random.Random(25)
    bench.hold_tb = True
    bench.enable_ring(1)
    for tag in range(6):
        bench.post(1, good_descriptor(rng, tag))
    await bench.cycles(2500)
    bench.abort(1, 3, 1)
    bench.abort(1, 4, 1)
    bench.abort(1, 20, 0)
    bench.abort(0, 3, 0)
    await bench.cycles(20)
    flags = int(dut.aborted.value)
    assert bin(flags).count("1") == 2, f"aborted flags {flags:#x}"
    bench.hold_tb = False
    await bench.drain()
    bench.check()
    reads = {entry[2]: entry[4] for entry in bench.emitted}
    assert reads == {0: 1, 1: 1, 2: 1, 3: 0, 4: 0, 5: 1}, f"read flags by index {reads}"
    assert len(bench.tb_reads) == 4, f"{len(bench.tb_reads)} transport-block reads"
    assert int(dut.aborted.value) == 0, "aborted flags left after the headers"

    # a job whose header was issued is not found
    bench.abort(1, 3, 0)
    await bench.cycles(10)
    bench.check()


@cocotb.test()
async def test_abort_random(dut):
    bench = await start(dut, 26, hdr_delay=(20, 300))
    rng = random.Random(26)
    for ring in range(4):
        bench.enable_ring(ring)
    posted = []
    for tag in range(60):
        ring = rng.randrange(4)
        posted.append((ring, bench.post(ring, good_descriptor(rng, tag))))
        if rng.random() < 0.6:
            ring, index = rng.choice(posted[-8:])
            bench.abort(ring, index, None)
        await bench.cycles(rng.randint(0, 120))
    await bench.drain()
    bench.check()
    found = sum(answer for _, _, answer, _ in bench.answers)
    assert found > 5, f"only {found} aborts found a job"
    unread = sum(1 for entry in bench.emitted if not entry[4])
    assert unread > 0, "no abort reached a job before its pick"


@cocotb.test()
async def test_descriptor_read_error(dut):
    bench = await start(dut, 27)
    rng = random.Random(27)
    for ring in (0, 2):
        bench.enable_ring(ring)
    bench.bad_reads.add(bench.rings[2].base + 64 * 2)
    for tag in range(6):
        bench.post(2, good_descriptor(rng, tag))
        bench.post(0, good_descriptor(rng, 100 + tag))
    await bench.wait_for(lambda: bench.rd_errors, 20_000, "no descriptor read error")
    for entry in list(bench.rings[2].posted):
        if entry[0] >= 2:
            bench.rings[2].posted.remove(entry)
    await bench.drain()
    bench.check()
    assert [number for _, number in bench.rd_errors] == [2], f"read errors {bench.rd_errors}"
    by_ring = {ring: [entry[2] for entry in bench.emitted if entry[1] == ring] for ring in (0, 2)}
    assert by_ring == {0: list(range(6)), 2: [0, 1]}, f"emitted {by_ring}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await start(dut, 28)
    rng = random.Random(28)
    for ring in range(4):
        bench.enable_ring(ring)
    for tag in range(40):
        ring = rng.randrange(4)
        index = bench.post(ring, random_descriptor(rng, tag))
        if rng.random() < 0.2:
            bench.abort(ring, index, None)
        await bench.cycles(rng.randint(0, 30))
    await bench.reset()

    # first cycle after reset: everything quiet and a ring taken at once
    await RisingEdge(dut.clk)
    assert int(dut.idle.value) and not int(dut.job_valid.value) and not int(dut.tb_req_valid.value)
    assert not int(dut.desc_req_valid.value) and int(dut.aborted.value) == 0
    bench.enable_ring(3)
    for tag in range(10):
        bench.post(3, good_descriptor(rng, tag))
    await bench.drain()
    bench.check()
    after = [entry for entry in bench.emitted if entry[1] == 3 and entry[0] > bench.cycle - 100_000]
    assert [entry[2] for entry in after][-10:] == list(range(10))


@cocotb.test()
async def test_read_reports(dut):
    """Read reports of every descriptor read: restarts swept across reads in flight, a read error beside them.

    Ring 0 is restarted 14 times, 0 to 600 cycles after eight descriptors are posted,
    with reads answered after 250 to 350 cycles, so that reads are in flight, answered but
    not parsed, or done when it restarts, and once more while jobs are held, so that answered
    reads wait in the fetch unit. Ring 1 keeps fetching and ring 2 fails one read behind
    others. The bench's read model checks every report (dv/env/desc_reads.py).
    """
    bench = await start(dut, 29, latency=(250, 350), job_ready=0.8)
    rng = random.Random(29)
    for ring in range(3):
        bench.enable_ring(ring, size=16)
    tag = 0

    def post(ring, count):
        nonlocal tag
        for _ in range(count):
            bench.post(ring, good_descriptor(rng, tag))
            tag += 1

    delays = [0, 1, 2, 4, 7, 30, 120, 240, 260, 280, 300, 330, 400, 600]
    for delay in delays:
        post(0, 8)
        post(1, 2)
        await bench.cycles(delay)
        bench.rings[0].enable = False
        await bench.cycles(2)
        bench.enable_ring(0, size=16)
        await bench.cycles(2)
        first = len(bench.emitted)
        post(0, 3)
        await bench.drain()
        new = [entry[2] for entry in bench.emitted[first:] if entry[1] == 0]
        assert new[-3:] == [0, 1, 2], f"restart after {delay} cycles: ring 0 emitted {new}"

    # jobs held, so that answered reads wait in the fetch unit when the ring restarts and
    # become jobs of the earlier period after it
    bench.hold_job = True
    post(0, 10)
    await bench.cycles(1500)
    bench.rings[0].enable = False
    await bench.cycles(2)
    bench.enable_ring(0, size=16)
    await bench.cycles(2)
    post(0, 2)
    bench.hold_job = False
    await bench.drain()

    # a read error on ring 2 with reads of the ring behind it
    failing = bench.rings[2].tail + 1
    bench.bad_reads.add(bench.rings[2].base + 64 * failing)
    post(2, 6)
    await bench.wait_for(lambda: bench.rd_errors, 20_000, "no descriptor read error")
    for entry in list(bench.rings[2].posted):
        if entry[0] >= failing:
            bench.rings[2].posted.remove(entry)
    await bench.drain()
    bench.check()

    bench.desc_reads.check_restarts(dut._log, failing)
    assert [entry[2] for entry in bench.emitted if entry[1] == 1] == [index % 16 for index in range(2 * len(delays))]


@cocotb.test()
async def test_abort_after_enable(dut):
    """Aborts after a ring is enabled again while a job of the earlier period holds the index.

    Only a job fetched since the last enable is named, whether its identifier is above or
    below the earlier job's, and an index that only an earlier job holds finds nothing. Jobs
    keep their identifiers until the end, when their headers are issued.
    """
    bench = await start(dut, 30, hdr_delay=(1 << 30, 1 << 30), tb_ready=1.0, job_ready=1.0)
    rng = random.Random(30)
    for ring in range(4):
        bench.enable_ring(ring, size=8)
    tag = 0

    async def post(ring):
        nonlocal tag
        tag += 1
        index = bench.post(ring, good_descriptor(rng, tag))
        await bench.wait_for(lambda: any(entry[1:3] == (ring, index) and entry[0] >= since
                                         for entry in bench.emitted), 5000, f"job {tag} not emitted")
        return next(entry[3] for entry in reversed(bench.emitted) if entry[1:3] == (ring, index))

    async def enable_again(ring):
        bench.rings[ring].enable = False
        await bench.cycles(3)
        bench.enable_ring(ring, size=8)
        await bench.cycles(2)

    async def lookup(ring, index, found):
        count = len(bench.answers)
        bench.abort(ring, index, found)
        await bench.wait_for(lambda: len(bench.answers) > count, 50, "lookup not answered")
        return bench.answers[-1][3]

    async def give_back(job_id):
        entry = next(entry for entry in bench.headers if entry[1] == job_id)
        bench.headers.remove(entry)
        bench.headers = deque(sorted(list(bench.headers) + [(bench.cycle + 3,) + entry[1:]]))
        await bench.wait_for(lambda: job_id not in bench.fetched, 100, f"job {job_id} not complete")

    since = bench.cycle

    # the earlier job has the lower identifier
    early = await post(0)
    await enable_again(0)
    since = bench.cycle
    present = await post(0)
    assert early < present, f"identifiers {early} and {present}"
    assert await lookup(0, 0, 1) == present

    # the earlier job has the higher one, as identifiers taken by ring 2 come back
    held = [await post(2), await post(2)]
    early = await post(1)
    for job_id in held:
        await give_back(job_id)
    await enable_again(1)
    since = bench.cycle
    present = await post(1)
    assert present < early, f"identifiers {present} and {early}"
    assert await lookup(1, 0, 1) == present

    # an index that only the earlier period holds
    await post(3)
    await post(3)
    await enable_again(3)
    since = bench.cycle
    present = await post(3)
    assert await lookup(3, 1, 0) is None
    assert await lookup(3, 0, 1) == present
    dut._log.info("lookups named %s", [answer[3] for answer in bench.answers])

    # the headers of the rest, in order
    bench.headers = deque((bench.cycle + 5 + step,) + entry[1:] for step, entry in enumerate(bench.headers))
    await bench.drain()
    bench.check()
