import random
from collections import deque

import cocotb

from btmodel.segment import segment
from jobq_bench import FormatDescriptor, JobqBench, random_descriptor
from jobq_model import buffer_bytes


def valid_descriptor(**fields):
    desc = FormatDescriptor(tbs=1000, g=3000, qm=2, layers=1, rv=0, iter_limit=8, tbs_lbrm=0,
                      soft_addr=0x12345, out_addr=0x2000, status_addr=0x3000, harq_addr=0x4000)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


async def run_sweep(dut, seed, count):
    bench = JobqBench(dut, seed=seed, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(1, 4), sizes=(1024, 8, 8, 8))
    await bench.reset()
    bench.enable_ring(0)
    rng = random.Random(seed + 1)
    posted = 0
    while posted < count:
        if bench.rings[0].space() > 0 and bench.outstanding() < 40:
            bench.post(0, random_descriptor(rng, posted))
            posted += 1
        else:
            await bench.cycles(1)
    await bench.drain(limit=2_000_000)
    assert len(bench.emitted) == count
    return bench


@cocotb.test()
async def test_segmentation_sweep(dut):
    """Seeded sweep of A, base graph, G, Qm, layers, rv and TBS_LBRM against the model."""
    bench = await run_sweep(dut, seed=101, count=700)
    errors = sum(bench.error_reasons.values())
    dut._log.info("%d jobs, %d checked against py3gpp as well, %d descriptor errors: %s",
                  len(bench.emitted), bench.py3gpp_checked, errors, bench.error_reasons)
    assert bench.py3gpp_checked >= 400, "too few valid jobs in the sweep"


def edge_sizes():
    """Transport-block sizes at every lifting size and every Kb and CRC threshold."""
    sizes = set()
    for bg2 in (0, 1):
        first = {}
        last = {}
        for a in range(24, 8425, 8):
            seg = segment(a, bg2, 1000, 2, 1, 0, 0)
            if seg.c != 1:
                continue
            first.setdefault(seg.zc, a)
            last[seg.zc] = a
        for zc in first:
            sizes.add((bg2, first[zc]))
            sizes.add((bg2, last[zc]))
    for b in (192, 200, 560, 568, 640, 648, 3840, 3848):
        sizes.add((1, b - 16 if b - 16 <= 3824 else b - 24))
    for a in (3816, 3824, 3832, 8424, 8432, 3816 * 2 - 24, 2 * 8424 - 24):
        sizes.add((0, a))
        sizes.add((1, a))
    return sorted(sizes)


@cocotb.test()
async def test_segmentation_edges(dut):
    """Every lifting size of both base graphs at its ends, and the Kb, CRC and C thresholds."""
    bench = JobqBench(dut, seed=151, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(1, 4), sizes=(512, 8, 8, 8))
    await bench.reset()
    bench.enable_ring(0)
    rng = random.Random(152)
    sizes = edge_sizes()
    for count, (bg2, a) in enumerate(sizes):
        seg = segment(a, bg2, 1000, 2, 1, 0, 0)
        step = rng.choice([(2, 1), (6, 3), (8, 4), (1, 1), (4, 2)])
        g = step[0] * step[1] * max(seg.c, (seg.c * seg.kp * 2) // (step[0] * step[1]))
        lbrm = rng.choice([0, 0, -(-seg.n * 2 * seg.c // 3), -(-seg.n * 2 * seg.c // 3) - 1])
        desc = valid_descriptor(tag=count, bg2=bg2, tbs=a, g=g, qm=step[0], layers=step[1],
                                rv=rng.randrange(4), tbs_lbrm=lbrm)
        while bench.rings[0].space() == 0 or bench.outstanding() > 40:
            await bench.cycles(1)
        bench.post(0, desc)
    await bench.drain(limit=1_000_000)
    zcs = {(job["bg2"], job["zc"]) for job in (entry[4] for entry in bench.completed)
           if not job["desc_err"]}
    dut._log.info("%d edge cases, %d base-graph and lifting-size pairs, %d checked against "
                  "py3gpp, errors %s", len(sizes), len(zcs), bench.py3gpp_checked,
                  bench.error_reasons)
    assert len(bench.emitted) == len(sizes)
    reachable = {(bg2, seg.zc) for seg, bg2 in ((segment(a, bg2, 1000, 2, 1, 0, 0), bg2)
                                                 for bg2, a in sizes) if not seg.errors}
    assert zcs == reachable, "lifting sizes missed"


@cocotb.test()
async def test_range_errors(dut):
    """Every descriptor range rule, on both sides of its limit where it has one."""
    cases = []

    def add(reason, desc):
        seg = segment(desc.tbs, desc.bg2, desc.g, desc.qm, desc.layers, desc.rv,
                      desc.tbs_lbrm, desc.iter_limit)
        if reason is not None:
            assert reason in " ".join(seg.errors) or reason == "alignment", \
                f"case for '{reason}' does not break that rule: {seg.errors}"
        cases.append((reason, desc))

    add(None, valid_descriptor(tbs=24, g=200))
    add("A below 24", valid_descriptor(tbs=16))
    add("A not a multiple of 8", valid_descriptor(tbs=1004))
    big = 152 * (8448 - 24) - 24
    add(None, valid_descriptor(tbs=big, g=152 * 2 * 9000))
    add("C above", valid_descriptor(tbs=big + 8, g=153 * 2 * 9000))
    add("C above", valid_descriptor(tbs=(1 << 24) - 8, g=2 * 1000))
    add("C above", valid_descriptor(bg2=1, tbs=152 * (3840 - 24) - 16, g=160 * 2 * 4000))
    add(None, valid_descriptor(bg2=1, tbs=152 * (3840 - 24) - 24, g=152 * 2 * 4000))
    add("B not a multiple of C", valid_descriptor(tbs=16880, g=3 * 2 * 9000))
    for qm in (0, 3, 5, 7, 9, 15):
        add("Qm", valid_descriptor(qm=qm))
    for layers in (0, 5, 7):
        add("layers", valid_descriptor(layers=layers))
    add("iteration limit", valid_descriptor(iter_limit=0))
    add(None, valid_descriptor(iter_limit=31))
    add("G not a multiple", valid_descriptor(qm=6, layers=3, g=18 * 200 + 6))
    add(None, valid_descriptor(qm=6, layers=3, g=18 * 200))
    add(None, valid_descriptor(qm=6, layers=1, g=6 * 1001))
    add("G not a multiple", valid_descriptor(qm=6, layers=1, g=6 * 1001 + 2))
    add("G' below C", valid_descriptor(tbs=40000, g=2 * 4))
    add(None, valid_descriptor(tbs=40000, g=2 * 5))
    add("G' below C", valid_descriptor(g=0))
    add("Ncb below", valid_descriptor(tbs_lbrm=1))
    seg = segment(1000, 0, 3000, 2, 1, 0, 0)
    lbrm_edge = -(-(seg.k - 2 * seg.zc) * 2 // 3)
    add(None, valid_descriptor(tbs_lbrm=lbrm_edge))
    add("Ncb below", valid_descriptor(tbs_lbrm=lbrm_edge - 1))
    add(None, valid_descriptor(tbs_lbrm=1 << 24, rv=3))
    add(None, valid_descriptor(tbs_lbrm=(1 << 32) - 1, rv=2))
    add(None, valid_descriptor(tbs_lbrm=(1 << 24) - 1, rv=1))
    limit = 16 * (seg.ncb - seg.f)
    add(None, valid_descriptor(g=limit))
    add("E above", valid_descriptor(g=limit + 2))
    add("E above", valid_descriptor(g=1 << 26))
    add("E above", valid_descriptor(g=(1 << 32) - 2))
    add(None, valid_descriptor(tbs=big, g=152 * 16 * 25344))
    add("E above", valid_descriptor(tbs=big, g=152 * (16 * 25344 + 2)))
    add("alignment", valid_descriptor(out_addr=0x2010))
    add("alignment", valid_descriptor(status_addr=0x3008))
    add("alignment", valid_descriptor(harq_addr=0x4020))
    add(None, valid_descriptor(out_addr=0xABC_0000002000, status_addr=0xFF_FFFF_0000003000,
                               harq_addr=0x1_0000_0000_4000))
    add(None, valid_descriptor(soft_addr=(1 << 40) - 3, g=3000, tbs=20000))

    bench = JobqBench(dut, seed=201, latency=40, ready_rate=0.8, sizes=(64, 64, 64, 64))
    await bench.reset()
    bench.enable_ring(1)
    for _, desc in cases:
        while bench.rings[1].space() == 0:
            await bench.cycles(1)
        bench.post(1, desc)
    await bench.drain()
    assert len(bench.emitted) == len(cases)
    dut._log.info("%d range cases, reasons %s", len(cases), bench.error_reasons)


@cocotb.test()
async def test_fetch_four_rings(dut):
    """Doorbells on four small rings with wrap, 300-cycle latency, stalls and backpressure."""
    bench = JobqBench(dut, seed=301, latency=300, ar_stall=0.1, r_stall=0.1, ready_rate=0.6,
                      free_delay=(20, 300), age_limit=2000, sizes=(5, 7, 16, 3))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(302)
    posted = 0
    target = 160
    while posted < target:
        number = rng.randrange(4)
        burst = rng.randint(1, 4)
        for _ in range(burst):
            if bench.rings[number].space() > 0 and posted < target:
                bench.post(number, random_descriptor(rng, posted))
                posted += 1
        await bench.cycles(rng.randint(1, 150))
    await bench.drain()
    assert len(bench.emitted) == target
    assert bench.max_reads <= 4, f"{bench.max_reads} descriptor reads in flight"
    dut._log.info("%d jobs over four rings, at most %d descriptor reads in flight",
                  len(bench.emitted), bench.max_reads)


@cocotb.test()
async def test_descriptor_read_error(dut):
    """An error response halts its ring and drops the job; other rings go on; restart."""
    bench = JobqBench(dut, seed=401, latency=300, ar_stall=0.1, r_stall=0.1, ready_rate=0.9,
                      sizes=(32, 32, 32, 32))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(402)
    failing = 5
    ring = bench.rings[2]
    bench.memory.read_errors = [(ring.base + 64 * failing + 32, ring.base + 64 * failing + 64)]
    for index in range(12):
        for number in range(4):
            bench.post(number, random_descriptor(rng, 16 * number + index))
    await bench.wait_for(lambda: bench.rd_errors, 20_000, "no descriptor read error")
    await bench.drain()
    assert bench.rd_errors == [(bench.rd_errors[0][0], 2)], f"errors {bench.rd_errors}"
    done = {number: [index for _, ring_number, index, _ in bench.emitted if ring_number == number]
            for number in range(4)}
    assert done[2] == list(range(failing)), f"ring 2 emitted {done[2]}"
    for number in (0, 1, 3):
        assert done[number] == list(range(12)), f"ring {number} emitted {done[number]}"
    await bench.cycles(2000)
    assert len(bench.emitted) == 36 + failing, "a halted ring kept fetching"
    assert bench.reads_in_flight() == 0

    # software clears the error by disabling and enabling the ring
    bench.memory.read_errors = []
    bench.disable_ring(2)
    await bench.cycles(5)
    bench.enable_ring(2)
    await bench.cycles(2)
    for index in range(6):
        bench.post(2, random_descriptor(rng, 100 + index))
    await bench.drain()
    done = [index for _, ring_number, index, _ in bench.emitted if ring_number == 2]
    assert done == list(range(failing)) + list(range(6)), f"ring 2 after restart {done}"


@cocotb.test()
async def test_error_on_first_beat(dut):
    """Error on the first beat of a descriptor, with younger reads of the ring in flight."""
    bench = JobqBench(dut, seed=451, latency=200, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      sizes=(16, 16, 16, 16))
    await bench.reset()
    bench.enable_ring(0)
    rng = random.Random(452)
    ring = bench.rings[0]
    bench.memory.read_errors = [(ring.base + 64 * 2, ring.base + 64 * 2 + 32)]
    for index in range(8):
        bench.post(0, random_descriptor(rng, index))
    await bench.drain()
    done = [index for _, _, index, _ in bench.emitted]
    assert done == [0, 1], f"ring 0 emitted {done}"
    assert [number for _, number in bench.rd_errors] == [0]
    await bench.cycles(500)
    assert bench.reads_in_flight() == 0
    await bench.wait_for(lambda: int(dut.idle.value), 2000, "identifiers not all returned")


@cocotb.test()
async def test_error_behind_waiting_jobs(dut):
    """A read error while older descriptors of its ring wait for the parser drops only itself."""
    bench = JobqBench(dut, seed=471, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      sizes=(16, 16, 16, 16))
    await bench.reset()
    bench.enable_ring(0)
    ring = bench.rings[0]
    bench.memory.read_errors = [(ring.base + 64 * 3, ring.base + 64 * 3 + 64)]
    for index in range(6):
        # six divisions each, so the parser falls behind the responses
        bench.post(0, valid_descriptor(tag=index, tbs=100_008, g=6 * 3 * 12 * 1000, qm=6,
                                       layers=3, rv=2, tbs_lbrm=200_000))
    await bench.drain()
    done = [index for _, _, index, _ in bench.emitted]
    assert done == [0, 1, 2], f"ring 0 emitted {done}"
    assert [number for _, number in bench.rd_errors] == [0]


@cocotb.test()
async def test_priority(dut):
    """Queued jobs leave highest ring first when no head has aged."""
    bench = JobqBench(dut, seed=501, latency=50, ar_stall=0.0, r_stall=0.0, ready_rate=0.0,
                      free_delay=(1, 3), age_limit=1 << 30, sizes=(8, 8, 8, 8))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(502)
    for index in range(3):
        for number in range(4):
            bench.post(number, random_descriptor(rng, 8 * number + index))
    await bench.wait_for(lambda: len([1 for queue in bench.sched.queues for _ in queue]) >= 11,
                         20_000, "jobs not queued")
    await bench.cycles(100)
    bench.ready_rate = 1.0
    await bench.drain()
    order = [number for _, number, _, _ in bench.emitted]
    dut._log.info("ring order %s", order)
    assert order[1:] == sorted(order[1:], reverse=True), f"priority order {order}"


@cocotb.test()
async def test_aging(dut):
    """A lower ring's head that has waited past AGE_LIMIT goes first, the oldest first."""
    bench = JobqBench(dut, seed=601, latency=50, ar_stall=0.0, r_stall=0.0, ready_rate=0.0,
                      free_delay=(1, 3), age_limit=1500, sizes=(8, 8, 8, 8))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(602)
    bench.post(3, random_descriptor(rng, 0))
    await bench.cycles(400)
    bench.post(1, random_descriptor(rng, 1))
    bench.post(1, random_descriptor(rng, 2))
    await bench.cycles(300)
    bench.post(0, random_descriptor(rng, 3))
    await bench.cycles(300)
    for index in range(3):
        bench.post(3, random_descriptor(rng, 4 + index))
        bench.post(2, random_descriptor(rng, 8 + index))
    await bench.cycles(1800)
    bench.ready_rate = 0.3
    await bench.drain()
    order = [(number, index) for _, number, index, _ in bench.emitted]
    dut._log.info("aging order %s", order)
    assert order[1][0] == 1 and order[2][0] == 1 and order[3][0] == 0, f"aged heads {order}"


@cocotb.test()
async def test_aging_boundary(dut):
    """A head whose wait equals AGE_LIMIT has not aged; one cycle more and it has."""
    limit = 700
    bench = JobqBench(dut, seed=611, latency=30, ar_stall=0.0, r_stall=0.0,
                      free_delay=(1, 3), age_limit=limit, sizes=(8, 8, 8, 8))
    await bench.reset()
    for number in (0, 3):
        bench.enable_ring(number)
    rng = random.Random(612)
    order = []
    for extra in (0, 1, 0, 1):
        # the emitter holds a one-task job of ring 3 until the chosen cycle
        bench.ready_plan = lambda cycle: False
        bench.post(3, valid_descriptor(tag=1))
        await bench.wait_for(lambda: bench.current is None and int(dut.task_valid.value),
                             5000, "blocking job not shown")
        lower = bench.post(0, valid_descriptor(tag=2))
        await bench.wait_for(lambda: (0, lower) in bench.entered, 5000, "lower job not queued")
        bench.post(3, valid_descriptor(tag=3))
        await bench.wait_for(lambda: len(bench.sched.queues[3]) == 1, 5000, "top job not queued")
        entered = bench.entered[(0, lower)]
        # the last task leaves in cycle h, the snapshot is taken in h + 1 and the head's wait
        # is counted to h + 2
        release = entered + limit - 2 + extra
        assert bench.cycle < release - 2, "setup too slow for the boundary"
        bench.ready_plan = lambda cycle: cycle >= release
        await bench.drain()
        order.append([number for _, number, _, _ in bench.emitted[-3:]])
    dut._log.info("orders at wait = limit and limit + 1: %s", order)
    assert order == [[3, 3, 0], [3, 0, 3], [3, 3, 0], [3, 0, 3]], f"orders {order}"


@cocotb.test()
async def test_random_scheduling(dut):
    """Random traffic on four rings with a short AGE_LIMIT; every choice checked."""
    bench = JobqBench(dut, seed=651, latency=100, ar_stall=0.1, r_stall=0.1, ready_rate=0.15,
                      free_delay=(1, 40), age_limit=300, sizes=(12, 12, 12, 12))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(652)
    for index in range(120):
        number = rng.choice([0, 0, 1, 2, 3, 3])
        while bench.rings[number].space() == 0:
            await bench.cycles(5)
        bench.post(number, random_descriptor(rng, index))
        await bench.cycles(rng.randint(1, 60))
    await bench.drain()
    assert len(bench.emitted) == 120


@cocotb.test()
async def test_abort_lookup(dut):
    """Abort lookup for queued, emitting, emitted, returned and unfetched jobs."""
    bench = JobqBench(dut, seed=701, latency=60, ar_stall=0.0, r_stall=0.0, ready_rate=0.02,
                      free_delay=(1500, 3000), sizes=(16, 16, 16, 16))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(702)
    for index in range(6):
        bench.post(1, random_descriptor(rng, index))
    bench.post(3, valid_descriptor(tbs=100_008, g=2 * 30_000))
    bench.abort(1, 3)
    bench.abort(2, 0)
    for _ in range(250):
        bench.abort(rng.choice([0, 1, 2, 3, 3]), rng.randrange(8))
        await bench.cycles(rng.randint(0, 12))
    bench.ready_rate = 0.8
    while bench.outstanding():
        bench.abort(rng.choice([1, 3]), rng.randrange(7))
        await bench.cycles(rng.randint(0, 3))
    await bench.drain()

    # lookups answered in the cycle a job returns its identifier, and one cycle earlier
    bench.abort_before_free = deque([0, 1])
    bench.free_delay = (30, 60)
    for index in range(12):
        bench.post(2, random_descriptor(rng, 40 + index))
        await bench.cycles(rng.randint(20, 80))
    await bench.drain()
    found = sum(answer[3] for answer in bench.abort_answers)
    dut._log.info("%d abort lookups, %d found", len(bench.abort_answers), found)
    assert found > 50 and len(bench.abort_answers) - found > 50


@cocotb.test()
async def test_first_task_latency(dut):
    """The first task leaves a few cycles after its job is queued when the emitter is idle."""
    bench = JobqBench(dut, seed=801, latency=30, ar_stall=0.0, r_stall=0.0, ready_rate=1.0)
    await bench.reset()
    bench.enable_ring(0)
    enqueued = {}
    original = bench.sched.enqueue

    def record(ring, job, cycle):
        enqueued[job] = cycle
        original(ring, job, cycle)

    bench.sched.enqueue = record
    for index in range(5):
        bench.post(0, valid_descriptor(tag=index))
        await bench.drain()
    gaps = [bench.first_task_cycles[job] - cycle for job, cycle in enqueued.items()]
    dut._log.info("queue entry to first task: %s cycles", gaps)
    assert max(gaps) <= 6


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with reads in flight and a job half emitted, then new traffic right after."""
    bench = JobqBench(dut, seed=901, latency=150, ar_stall=0.1, r_stall=0.1, ready_rate=0.3)
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(902)
    for index in range(10):
        for number in range(4):
            bench.post(number, random_descriptor(rng, index))
    await bench.wait_for(lambda: len(bench.emitted) >= 5, 50_000, "no jobs before reset")
    await bench.reset(cycles=2)
    for number in range(4):
        bench.enable_ring(number)
    for index in range(6):
        for number in range(4):
            bench.post(number, random_descriptor(rng, 50 + index))
    await bench.drain()
    later = [entry for entry in bench.emitted if entry[0] > bench.released]
    assert len(later) == 24


JOB_SLOTS = 64


@cocotb.test()
async def test_sixty_four_jobs(dut):
    """Every job identifier in flight at once: the 65th fetch waits for a return, lookups find any job."""
    bench = JobqBench(dut, seed=901, latency=40, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(8000, 8000), sizes=(32, 32, 32, 32))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(902)
    for index in range(24):
        for number in range(4):
            bench.post(number, valid_descriptor(tag=32 * number + index, tbs=rng.choice([200, 400, 1000]),
                                                g=rng.choice([600, 1200, 2400]), harq_slot=rng.randrange(256)))

    # identifiers in flight, from the bench's fetch and return records
    most = 0
    seen = set()
    asked = False
    start = bench.cycle
    while bench.outstanding():
        await bench.cycles(1)
        live = set(bench.by_id)
        assert all(0 <= job_id < JOB_SLOTS for job_id in live), f"identifier out of range in {sorted(live)}"
        seen |= live
        most = max(most, len(live))
        if len(live) == JOB_SLOTS and not asked:
            # every job answers a lookup while the table is full, the highest identifier last
            for job_id in sorted(live, key=lambda job: (job == JOB_SLOTS - 1, job)):
                bench.abort(*bench.by_id[job_id])
            asked = True
        assert bench.cycle - start < 200_000, "watchdog: jobs not returned"
    await bench.drain()
    found = [answer for answer in bench.abort_answers if answer[3]]
    dut._log.info("most in flight %d, identifiers used %d, lookups found %d", most, len(seen), len(found))
    assert most == JOB_SLOTS, f"at most {most} jobs in flight, expected {JOB_SLOTS}"
    assert seen == set(range(JOB_SLOTS)), "not every identifier was used"
    assert len(bench.emitted) == 96
    assert asked and len(found) >= JOB_SLOTS - 4, f"only {len(found)} of the lookups found their job"


@cocotb.test()
async def test_multi_block_jobs(dut):
    """Jobs of two code blocks on both base graphs, drained under a cycle limit."""
    bench = JobqBench(dut, seed=1001, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(1, 4), sizes=(64, 8, 8, 8))
    await bench.reset()
    bench.enable_ring(0)
    jobs = [(0, 2 * 8424 - 24), (1, 2 * 3816 - 24), (0, 3 * 8424 - 24)]
    for tag, (bg2, a) in enumerate(jobs):
        seg = segment(a, bg2, 1000, 2, 1, 0, 0)
        assert seg.c > 1 and not seg.errors
        g = 2 * max(seg.c, seg.c * seg.kp)
        bench.post(0, valid_descriptor(tag=tag, bg2=bg2, tbs=a, g=g))

    # a stalled segmentation ends at the watchdog instead of the wall-clock limit
    await bench.drain(limit=50_000)
    assert len(bench.emitted) == len(jobs)
    assert sum(bench.error_reasons.values()) == 0, bench.error_reasons


# soft-buffer formats and their limits
FORMATS = (0, 1, 2)
SCALES = range(8)


def posted_job(bench, tag):
    """The job record that the queue emitted for the descriptor with this tag."""
    jobs = [entry[4] for entry in bench.completed if entry[4]["tag"] == tag]
    assert len(jobs) == 1, f"tag {tag} emitted {len(jobs)} times"
    return jobs[0]


@cocotb.test()
async def test_soft_buffer_formats(dut):
    """Every format and scale: storage beats, position groups, buffer size and block addresses."""
    bench = JobqBench(dut, seed=1101, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=0.8,
                      free_delay=(1, 4), sizes=(64, 8, 8, 8))
    await bench.reset()
    bench.enable_ring(0)

    # Ncb of 1,400 (BG2, Zc 28), limited Ncb of 25,000 with one block and with three, and a
    # two-block job at full Ncb
    shapes = {
        "ncb_1400": dict(bg2=1, tbs=144, g=2 * 1000),
        "ncb_25000": dict(tbs=8000, g=2 * 12_000, tbs_lbrm=16_667),
        "limited_three": dict(tbs=3 * 8000, g=2 * 3 * 12_000, tbs_lbrm=3 * 16_667, rv=3),
        "two_blocks": dict(tbs=2 * 8424 - 24, g=2 * 2 * 9000, rv=2),
    }
    cases = []
    for name, fields in shapes.items():
        for fmt in FORMATS:
            for scale in SCALES:
                if fmt and scale > 4:
                    continue
                cases.append((name, fmt, scale))
    tags = {}
    for tag, (name, fmt, scale) in enumerate(cases):
        desc = valid_descriptor(tag=tag, harq_fmt=fmt, harq_scale=scale, harq_en=tag % 2,
                                reserved_junk=bool(tag % 3), **shapes[name])
        while bench.rings[0].space() == 0 or bench.outstanding() > 40:
            await bench.cycles(1)
        bench.post(0, desc)
        tags[tag] = (name, fmt, scale)
    await bench.drain()
    assert len(bench.emitted) == len(cases)
    assert sum(bench.error_reasons.values()) == 0, bench.error_reasons

    # the figures of the specification, beside the model's own
    want = {("ncb_1400", 0): (1400, 22, 22), ("ncb_1400", 1): (1400, 18, 22),
            ("ncb_1400", 2): (1400, 11, 22), ("ncb_25000", 0): (25_000, 391, 391),
            ("ncb_25000", 1): (25_000, 294, 391), ("ncb_25000", 2): (25_000, 196, 391)}
    sizes = set()
    for tag, (name, fmt, scale) in tags.items():
        job = posted_job(bench, tag)
        assert job["harq_fmt"] == fmt and job["harq_scale"] == (scale if fmt else 0), \
            f"{name} format {fmt} scale {scale}: record {job['harq_fmt']} {job['harq_scale']}"
        assert 64 * job["harq_beats"] == buffer_bytes(fmt, job["ncb"])
        if (name, fmt) in want:
            assert (job["ncb"], job["harq_beats"], job["harq_groups"]) == want[(name, fmt)], \
                f"{name} format {fmt}: {job['ncb']} {job['harq_beats']} {job['harq_groups']}"
        if name == "limited_three":
            assert job["c"] == 3 and job["ncb"] == 25_000
        sizes.add((fmt, job["harq_beats"]))
    dut._log.info("%d jobs over three formats and their scales, storage beats %s", len(cases),
                  sorted(sizes))


@cocotb.test()
async def test_format_errors(dut):
    """Format 3 and a scale above 4 with format 1 or 2 are descriptor errors, with HARQ on or off."""
    bench = JobqBench(dut, seed=1201, latency=30, ready_rate=0.8, sizes=(8, 64, 8, 8))
    await bench.reset()
    bench.enable_ring(1)
    cases = []
    for harq_en in (0, 1):
        for scale in SCALES:
            cases.append((3, scale, harq_en, True))
        for fmt in (1, 2):
            for scale in (4, 5, 6, 7):
                cases.append((fmt, scale, harq_en, scale > 4))
        for scale in SCALES:
            cases.append((0, scale, harq_en, False))
    for tag, (fmt, scale, harq_en, _) in enumerate(cases):
        desc = valid_descriptor(tag=tag, harq_fmt=fmt, harq_scale=scale, harq_en=harq_en,
                                new_data=tag % 2, tbs=3 * 8000, g=2 * 3 * 12_000)
        while bench.rings[1].space() == 0:
            await bench.cycles(1)
        bench.post(1, desc)

    # an error job beside other errors keeps one status
    bench.post(1, valid_descriptor(tag=len(cases), harq_fmt=3, iter_limit=0))
    bench.post(1, valid_descriptor(tag=len(cases) + 1, harq_fmt=2, harq_scale=7, tbs=16))
    await bench.drain()
    assert len(bench.emitted) == len(cases) + 2
    for tag, (fmt, scale, harq_en, error) in enumerate(cases):
        job = posted_job(bench, tag)
        assert job["desc_err"] == int(error), f"format {fmt} scale {scale} harq_en {harq_en}"
        if error:
            assert job["harq_beats"] == job["harq_groups"] == job["harq_fmt"] == 0
        elif fmt == 0:
            assert job["harq_scale"] == 0 and job["harq_beats"] == job["harq_groups"]
    dut._log.info("%d format cases, reasons %s", len(cases) + 2, bench.error_reasons)
    assert bench.error_reasons.get("format") == 2 * (8 + 6)


@cocotb.test()
async def test_format_sweep(dut):
    """Seeded descriptors of every shape with random formats, scales and reserved bits."""
    bench = JobqBench(dut, seed=1301, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(1, 4), sizes=(512, 8, 8, 8))
    await bench.reset()
    bench.enable_ring(0)
    rng = random.Random(1302)
    formats = random.Random(1303)
    count = 300
    posted = 0
    while posted < count:
        if bench.rings[0].space() > 0 and bench.outstanding() < 40:
            bench.post(0, random_descriptor(rng, posted, formats))
            posted += 1
        else:
            await bench.cycles(1)
    await bench.drain(limit=1_000_000)
    assert len(bench.emitted) == count
    kinds = {(job["harq_fmt"], job["harq_scale"]) for job in (entry[4] for entry in bench.completed)
             if not job["desc_err"]}
    dut._log.info("%d jobs, formats and scales decoded %s, errors %s", count, sorted(kinds),
                  bench.error_reasons)
    assert {fmt for fmt, _ in kinds} == set(FORMATS)
    assert bench.error_reasons.get("format", 0) >= 30


@cocotb.test()
async def test_abort_headers(dut):
    """Lookups around header issues: a job whose header is issued by the answer cycle is not found."""
    bench = JobqBench(dut, seed=1401, latency=40, ar_stall=0.0, r_stall=0.0, ready_rate=0.5,
                      free_delay=(20, 80), sizes=(16, 16, 16, 16))
    bench.header_lead = (0, 12)
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    rng = random.Random(1402)
    posted = 0
    while posted < 120:
        number = rng.randrange(4)
        if bench.rings[number].space() > 0:
            bench.post(number, random_descriptor(rng, posted))
            posted += 1
        # lookups aimed at a header now and then
        if bench.headers and rng.random() < 0.5:
            issue, job_id = bench.headers[0]
            when = issue - 1 - rng.randrange(2)
            if when > bench.cycle + 1 and job_id in bench.by_id:
                bench.timed_aborts.setdefault(when, bench.by_id[job_id])
        else:
            bench.abort(rng.randrange(4), rng.randrange(16))
        await bench.cycles(rng.randint(1, 12))
    await bench.drain()
    found = sum(answer[3] for answer in bench.abort_answers)
    dut._log.info("%d abort lookups, %d found", len(bench.abort_answers), found)
    assert found > 20 and len(bench.abort_answers) - found > 20


async def emitted(bench, tag):
    """Waits until the job of that tag has left the queue, and gives its identifier."""
    def done():
        return any(entry[4]["tag"] == tag for entry in bench.completed)
    await bench.wait_for(done, 5000, f"job {tag} not emitted")
    return next(entry[3] for entry in bench.completed if entry[4]["tag"] == tag)


async def give_back(bench, job_id):
    """Returns one identifier a few cycles from now."""
    number = bench.by_id[job_id][0]
    kept = [entry for entry in bench.frees if entry[1] != job_id]
    bench.frees = deque(sorted(kept + [(bench.cycle + 3, job_id, number)]))
    await bench.wait_for(lambda: job_id not in bench.by_id, 100, f"job {job_id} not returned")


async def release(bench):
    """Issues the headers left, then returns every identifier, and drains."""
    bench.headers.extend((bench.cycle + 5 + step, job_id)
                         for step, job_id in enumerate(sorted(set(bench.by_id) - bench.issued)))
    last = bench.headers[-1][0] if bench.headers else bench.cycle
    bench.frees = deque((last + 1 + step, job_id, bench.by_id[job_id][0])
                        for step, job_id in enumerate(sorted(bench.by_id)))
    await bench.drain()


@cocotb.test()
async def test_abort_duplicates(dut):
    """Three jobs in flight at one ring index in one period: the lowest identifier left is named.

    Ring 0 has two entries and its tail is moved past jobs still in flight, against the ring
    rules, so that index 0 holds three jobs at once.
    """
    bench = JobqBench(dut, seed=1501, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(1 << 30, 1 << 30), sizes=(2, 4, 4, 4))
    await bench.reset()
    bench.enable_ring(0)

    async def post(tag, back=False):
        bench.post(0, valid_descriptor(tag=tag), overrun=True)
        job_id = await emitted(bench, tag)
        if back:
            await give_back(bench, job_id)

    def plan(frees=(), headers=(), abort=None):
        """Returns and headers at cycle offsets, and a lookup whose answer comes at offset 0."""
        start = bench.cycle + 10
        moved = {job_id for _, job_id in frees}
        kept = [entry for entry in bench.frees if entry[1] not in moved]
        bench.frees = deque(sorted(kept + [(start + offset, job_id, 0) for offset, job_id in frees]))
        for offset, job_id in headers:
            bench.headers.append((start + offset, job_id))
        bench.timed_aborts[start - 1] = abort
        return start

    # index 0 takes identifiers 0, 1 and 2, those of index 1 being returned in between
    for tag in range(5):
        await post(tag, back=tag % 2 == 1)
    ids = sorted(job_id for job_id, key in bench.by_id.items() if key == (0, 0))
    assert ids == [0, 1, 2], f"jobs at ring 0 index 0: {ids}"

    steps = [
        # all three are found, and the lowest is named
        dict(abort=(0, 0)),
        # the lowest returns and the next has its header issued in the answer cycle
        dict(frees=[(0, 0)], headers=[(0, 1)], abort=(0, 0)),
    ]
    for step in steps:
        start = plan(**step)
        await bench.wait_for(lambda: bench.cycle > start + 3, 100, "plan not run")

    # a fourth job at index 0 takes the returned identifier 0
    await post(5, back=True)
    await post(6)
    more = [
        dict(abort=(0, 0)),
        # the lowest has its header issued in the answer cycle
        dict(headers=[(0, 0)], abort=(0, 0)),
        # a return and a header in the request cycle
        dict(frees=[(-1, 2)], abort=(0, 0)),
    ]
    for step in more:
        start = plan(**step)
        await bench.wait_for(lambda: bench.cycle > start + 3, 100, "plan not run")

    named = [answer[4] for answer in bench.abort_answers]
    dut._log.info("lookups named %s", named)
    assert named == [0, 2, 0, 2, None], f"lookups named {named}"
    await release(bench)


@cocotb.test()
async def test_abort_after_enable(dut):
    """Aborts after a ring is enabled again while a job of the earlier period holds the index.

    Only a job fetched since the last enable is named, whether its identifier is above or
    below the earlier job's. An index that only an earlier job holds finds nothing, also for
    a request in the restart cycle or the one after it, and a lookup answered in the restart
    cycle still names the job of the period that ends.
    """
    bench = JobqBench(dut, seed=1701, latency=20, ar_stall=0.0, r_stall=0.0, ready_rate=1.0,
                      free_delay=(1 << 30, 1 << 30), sizes=(8, 8, 8, 8))
    await bench.reset()
    for number in range(4):
        bench.enable_ring(number)
    tag = 0

    async def post(number):
        nonlocal tag
        tag += 1
        bench.post(number, valid_descriptor(tag=tag))
        return await emitted(bench, tag)

    async def enable_again(number):
        bench.disable_ring(number)
        await bench.cycles(3)
        bench.enable_ring(number)
        await bench.cycles(2)

    async def lookup(number, index):
        count = len(bench.abort_answers)
        bench.abort(number, index)
        await bench.wait_for(lambda: len(bench.abort_answers) > count, 50, "lookup not answered")
        return bench.abort_answers[-1][4]

    # the earlier job has the lower identifier
    early = await post(0)
    await enable_again(0)
    present = await post(0)
    assert early < present, f"identifiers {early} and {present}"
    assert await lookup(0, 0) == present

    # the earlier job has the higher one, as identifiers taken by ring 2 come back
    held = [await post(2), await post(2)]
    early = await post(1)
    for job_id in held:
        await give_back(bench, job_id)
    await enable_again(1)
    new = await post(1)
    assert new < early, f"identifiers {new} and {early}"
    assert await lookup(1, 0) == new

    # an index that only the earlier period holds
    await post(3)
    await post(3)
    await enable_again(3)
    new = await post(3)
    assert await lookup(3, 1) is None
    assert await lookup(3, 0) == new

    # lookups around the restart cycle of ring 0, whose index 0 holds jobs of both periods
    first = present
    outcomes = []
    for offset in (-1, 0, 1):
        bench.disable_ring(0)
        enable = bench.cycle + 10
        bench.timed_enables[enable] = 0
        bench.timed_aborts[enable + offset] = (0, 0)
        await bench.wait_for(lambda: bench.cycle > enable + 5, 100, "restart not run")
        outcomes.append((bench.abort_answers[-1][0] - enable, bench.abort_answers[-1][4]))
        present = await post(0)
    dut._log.info("lookups named %s", [answer[4] for answer in bench.abort_answers])
    assert outcomes == [(-1, first), (0, None), (1, None)], f"lookups around the restart {outcomes}"
    assert await lookup(0, 0) == present
    await release(bench)


@cocotb.test()
async def test_read_reports(dut):
    """Read reports of every descriptor read: restarts swept across reads in flight, a read error beside them.

    Ring 0 is restarted 16 times, 0 to 700 cycles after eight descriptors are posted,
    with 300-cycle reads, so that reads are in flight, answered but not parsed, or done when
    it restarts, and once more while tasks are held, so that answered reads wait in the fetch
    unit. Ring 1 keeps fetching and ring 2 fails one read behind others. The bench's
    read model checks every report (dv/env/desc_reads.py), and the jobs of each ring against
    the descriptors posted in its periods.
    """
    bench = JobqBench(dut, seed=1601, latency=300, ar_stall=0.2, r_stall=0.2, ready_rate=0.8,
                      free_delay=(5, 40), sizes=(16, 16, 16, 16))
    await bench.reset()
    for number in range(3):
        bench.enable_ring(number)
    rng = random.Random(1602)
    tag = 0

    def post(number, count):
        nonlocal tag
        for _ in range(count):
            bench.post(number, valid_descriptor(tag=tag, tbs=rng.choice([200, 1000, 3000]), g=6000))
            tag += 1

    delays = [0, 1, 2, 3, 5, 8, 40, 150, 290, 300, 305, 310, 320, 340, 450, 700]
    for delay in delays:
        post(0, 8)
        post(1, 2)
        await bench.cycles(delay)
        bench.disable_ring(0)
        await bench.cycles(2)
        bench.enable_ring(0)
        await bench.cycles(2)
        first = len(bench.emitted)
        post(0, 3)
        await bench.drain()
        new = [index for _, number, index, _ in bench.emitted[first:] if number == 0]
        assert new[-3:] == [0, 1, 2], f"restart after {delay} cycles: ring 0 emitted {new}"

    # tasks held, so that answered reads wait in the fetch unit when the ring restarts and
    # become jobs of the earlier period after it
    bench.ready_rate = 0.0
    post(0, 10)
    await bench.cycles(1500)
    bench.disable_ring(0)
    await bench.cycles(2)
    bench.enable_ring(0)
    await bench.cycles(2)
    post(0, 2)
    bench.ready_rate = 0.8
    await bench.drain()

    # a read error on ring 2 with reads of the ring behind it
    ring = bench.rings[2]
    failing = ring.tail + 1
    bench.memory.read_errors = [(ring.base + 64 * failing, ring.base + 64 * failing + 64)]
    post(2, 6)
    await bench.drain()
    bench.memory.read_errors = []

    bench.desc_reads.check_restarts(dut._log, failing)
    assert [index for _, number, index, _ in bench.emitted if number == 1] == \
        [index % 16 for index in range(2 * len(delays))]
