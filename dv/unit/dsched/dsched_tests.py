"""Tests of bt_dsched with a stand-in datapath; expected results from dsched_model."""

import os
import random

import cocotb

from dsched_bench import Bench, Pack, random_job, random_pack
from dsched_model import ITER_CYCLES, ITER_TARGET


def label(packs):
    for number, pack in enumerate(packs):
        pack.name = pack.name or str(number)


async def open_bench(dut, seed, **options):
    """A bench out of reset and a generator for the test's packs, both from the seed."""
    bench = Bench(dut, seed=seed, **options)
    await bench.start()
    return bench, random.Random(seed)


async def run_packs(bench, packs, check_work=False):
    """Names the packs by their place, offers them all and runs until the last one ends."""
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()
    if check_work:
        bench.check_work_left()


async def iteration_gaps(bench, pack):
    """Runs one pack on the idle scheduler and returns its iteration pulses and their gaps."""
    bench.submit(pack)
    first = len(bench.iter_pulses)
    await bench.run_until_done(extra_cycles=2)
    pulses = bench.iter_pulses[first:]
    return pulses, [b - a for a, b in zip(pulses, pulses[1:])]


@cocotb.test()
async def single_blocks(dut):
    """One block per pack on both base graphs, as the decoder ran before packing."""
    bench, rng = await open_bench(dut, 11)
    packs = [random_pack(rng, rng.random() < 0.5, 0, next_job=n) for n in range(14)]
    await run_packs(bench, packs, check_work=True)


@cocotb.test()
async def packs_every_size(dut):
    """Full packs of 2, 4 and 8 slots with mixed lifting sizes, limits, factors and options."""
    bench, rng = await open_bench(dut, 12)
    packs = []
    for slots_log in (1, 2, 3, 3, 2, 1):
        for bg2 in (False, True):
            packs.append(random_pack(rng, bg2, slots_log, next_job=len(packs) * 8))
    await run_packs(bench, packs, check_work=True)


@cocotb.test()
async def partial_packs(dut):
    """Packs that closed before they were full, and slots aborted before the pack started."""
    bench, rng = await open_bench(dut, 13)
    packs = []
    for slots_log, count in ((3, 3), (2, 1), (3, 7), (1, 1), (2, 3)):
        pack = random_pack(rng, rng.random() < 0.5, slots_log, count=count, next_job=len(packs) * 8)
        packs.append(pack)
    packs[2].slots[4].aborted = True
    packs[4].slots[0].aborted = True
    everything = random_pack(rng, True, 2, count=2, next_job=3)
    for job in everything.slots.values():
        job.aborted = True
    packs.insert(3, everything)
    await run_packs(bench, packs)


@cocotb.test()
async def all_clean_together(dut):
    """Eight slots clean in the same iteration, a hard decision flipping in the next, one slow crc."""
    bench, rng = await open_bench(dut, 14, crc_delay=(90, 140), crc_stall=0.0)
    packs = []
    for number in range(3):
        pack = random_pack(rng, True, 3, next_job=number * 8, limit=8, converge=3, et_en=True)
        for job in pack.slots.values():
            job.changed[3] = False
            job.changed[4] = True
            job.crc = [False, False, False, number != 1, True, True, True, True, True, True]
        packs.append(pack)
    await run_packs(bench, packs)


@cocotb.test()
async def abort_slot(dut):
    """An abort stops its own slot at a layer boundary and the other slots go on."""
    bench, rng = await open_bench(dut, 15)
    packs = []
    for number, (slots_log, after) in enumerate(((3, 500), (2, 1200), (1, 40), (0, 900))):
        pack = random_pack(rng, number % 2 == 1, slots_log, next_job=number * 4, limit=8, converge=6)
        pack.aborts = [(after, rng.randrange(len(pack.slots)))]
        packs.append(pack)
    await run_packs(bench, packs)


@cocotb.test()
async def abort_waiting(dut):
    """An abort of a block in the pack that waits behind the running one."""
    bench, rng = await open_bench(dut, 16)
    first = random_pack(rng, False, 2, next_job=0, limit=6, converge=9, et_en=False)
    second = random_pack(rng, False, 2, next_job=8, limit=3)
    label([first, second])
    bench.submit(first)
    bench.submit(second)
    while first.start_cycle is None:
        await bench.step()
    bench.aborts.append((bench.cycle + 300, second.slots[2].job))
    second.slots[2].aborted = True
    await bench.run_until_done()


@cocotb.test()
async def iteration_time(dut):
    """Cycles between iteration pulses at every pack size, against the iteration-time target."""
    bench, rng = await open_bench(dut, 17, end_stall=0.0)
    figures = {}
    for bg2 in (False, True):
        for slots_log in range(4):
            pack = random_pack(rng, bg2, slots_log, next_job=slots_log * 4, limit=5, converge=9,
                               et_en=False)
            pack.name = f"bg{2 if bg2 else 1} S={1 << slots_log}"
            _, gaps = await iteration_gaps(bench, pack)
            figures[pack.name] = max(gaps)
            if max(gaps) > ITER_TARGET[bg2]:
                bench.error(f"{pack.name}: {max(gaps)} cycles per iteration, target {ITER_TARGET[bg2]}")
    dut._log.info("cycles per iteration: " + ", ".join(f"{k} {v}" for k, v in figures.items()))
    for name, gap in figures.items():
        bg2 = name.startswith("bg2")
        if gap != ITER_CYCLES[bg2]:
            dut._log.warning(f"{name}: {gap} cycles per iteration, order model {ITER_CYCLES[bg2]}")
    if bench.errors:
        raise AssertionError(bench.errors[0])


@cocotb.test()
async def fill_follow(dut):
    """A pack on an idle core starts before its shift table is complete."""
    bench, rng = await open_bench(dut, 18)
    packs = [random_pack(rng, bg2, 3, next_job=8 * n, limit=2) for n, bg2 in enumerate((False, True))]
    label(packs)
    for pack in packs:
        accepted = bench.cycle
        bench.submit(pack)
        await bench.run_until_done(extra_cycles=5)
        gap = pack.first_read - accepted
        dut._log.info(f"pack {pack.name}: first read {gap} cycles after it was offered")
        if gap > 100:
            raise AssertionError(f"pack {pack.name}: first read {gap} cycles after it was offered")


@cocotb.test()
async def rom_contention(dut):
    """Shift values stay right while another core takes most of the rom's cycles."""
    bench, rng = await open_bench(dut, 19, rom_load=0.75)
    packs = [random_pack(rng, rng.random() < 0.5, rng.randrange(4), next_job=4 * n, limit=2)
             for n in range(6)]
    await run_packs(bench, packs)


@cocotb.test()
async def random_mix(dut):
    """Random packs of every size, options and stalls."""
    seed = int(os.environ.get("BT_DSCHED_SEED", "20"))
    bench, rng = await open_bench(dut, seed, crc_delay=(5, 200), end_stall=0.4, crc_stall=0.4, rom_load=0.3)
    packs = []
    job = 0
    for _ in range(16):
        slots_log = rng.randrange(4)
        count = rng.randint(1, 1 << slots_log)
        pack = random_pack(rng, rng.random() < 0.5, slots_log, count=count, next_job=job)
        job += count
        # Before its first iteration ends no slot can stop, so the abort finds the slot running,
        # and no later pack holds the job yet.
        if rng.random() < 0.3:
            pack.aborts = [(rng.randrange(0, 200), rng.randrange(count))]
        packs.append(pack)
    await run_packs(bench, packs, check_work=True)


@cocotb.test()
async def slow_crc(dut):
    """Limits 1 to 8 in one pack and a crc engine slower than a pass, so crcs span passes."""
    bench, rng = await open_bench(dut, 21, crc_delay=(300, 700), crc_stall=0.5)
    packs = []
    for number in range(4):
        pack = random_pack(rng, number % 2 == 1, 3, next_job=number * 8)
        for g, job in pack.slots.items():
            fresh = random_job(rng, pack.bg2, job.zc, job.job, limit=g + 1)
            fresh.et_en = number >= 2
            pack.slots[g] = fresh
        packs.append(pack)
    await run_packs(bench, packs, check_work=True)


@cocotb.test()
async def abort_at_end_load(dut):
    """An abort in the cycle a stopped slot's end record is loaded still marks the record."""
    bench, rng = await open_bench(dut, 22, end_stall=1.0)
    pack = random_pack(rng, True, 3, next_job=0, limit=4, converge=1, et_en=True)
    for job in pack.slots.values():
        job.crc = [True] * 6
    ctrl = dut.u_dsched.u_ctrl
    state = {"aborted": None}

    # the slot that the end register takes next, once the record ahead of it leaves
    def hook(bench):
        if state["aborted"] is None and int(dut.o_end_valid.value) and int(ctrl.end_any.value):
            slot = int(ctrl.end_slot.value)
            if slot in pack.slots and slot not in pack.records and not int(ctrl.end_last.value):
                state["aborted"] = slot
                pack.aborted_slots.add(slot)
                dut.i_abort_valid.value = 1
                dut.i_abort_job.value = pack.slots[slot].job
                dut.i_end_ready.value = 1
        elif state["aborted"] is not None or bench.cycle > 6000:
            dut.i_end_ready.value = int(bench.rng.random() < 0.7)

    bench.hook = hook
    await run_packs(bench, [pack])
    if state["aborted"] is None:
        raise AssertionError("no end record was loaded behind another")
    record = pack.records[state["aborted"]]
    if not record["aborted"] or record["pass"]:
        raise AssertionError(f"abort in the load cycle missed slot {state['aborted']}: {record}")


@cocotb.test()
async def long_limits(dut):
    """Limits up to 31 with the adaptive factor, where the factor table's last entry repeats."""
    bench, rng = await open_bench(dut, 23)
    packs = []
    for number, slots_log in enumerate((0, 1, 3)):
        pack = random_pack(rng, number == 1, slots_log, next_job=number * 8,
                           limit=rng.randint(20, 31), converge=rng.randint(12, 33))
        for g, job in pack.slots.items():
            job.adapt_en = g % 2 == 0
        packs.append(pack)
    await run_packs(bench, packs, check_work=True)


@cocotb.test()
async def uneven_limits(dut):
    """Slots that reach their limits or wait for slow crcs leave the other slots' passes at one
    block's iteration time."""
    bench, rng = await open_bench(dut, 24, crc_delay=(300, 700), crc_stall=0.0, end_stall=0.0)
    packs = []
    for number, limits in enumerate(((4, 31, 10, 6), (4, 16, 10, 8))):
        pack = random_pack(rng, True, 2, next_job=number * 4)
        for g, limit in enumerate(limits):
            pack.slots[g] = random_job(rng, True, pack.slots[g].zc, pack.slots[g].job, limit=limit,
                                       converge=limit + 2, et_en=False)
        packs.append(pack)
    # clean from its second iteration on with every crc failing, so it waits for a crc each time
    job = packs[1].slots[0]
    job.et_en = True
    job.unsat = [9] + [0] * (job.iter_limit + 1)
    job.changed = [True] + [False] * (job.iter_limit + 1)
    job.crc = [False] * (job.iter_limit + 2)
    label(packs)
    for pack in packs:
        pulses, gaps = await iteration_gaps(bench, pack)
        dut._log.info(f"pack {pack.name}: {len(pulses)} iterations, gaps {sorted(set(gaps))}")
        longest = max(job.iter_limit for job in pack.slots.values())
        if len(pulses) != longest:
            raise AssertionError(f"pack {pack.name}: {len(pulses)} iteration pulses, longest limit {longest}")
        if max(gaps) > ITER_TARGET[True]:
            raise AssertionError(f"pack {pack.name}: {max(gaps)} cycles per iteration, "
                                 f"target {ITER_TARGET[True]}")
