"""Tests of bt_dsched with a stand-in datapath; expected results from dsched_model."""

import os
import random

import cocotb

from dsched_bench import Bench, Pack, random_job, random_pack
from dsched_model import ITER_CYCLES, ITER_TARGET


def label(packs):
    for number, pack in enumerate(packs):
        pack.name = pack.name or str(number)


@cocotb.test()
async def single_blocks(dut):
    """One block per pack on both base graphs, as the decoder ran before packing."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = random.Random(11)
    packs = [random_pack(rng, rng.random() < 0.5, 0, next_job=n) for n in range(14)]
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()
    bench.check_work_left()


@cocotb.test()
async def packs_every_size(dut):
    """Full packs of 2, 4 and 8 slots with mixed lifting sizes, limits, factors and options."""
    bench = Bench(dut, seed=12)
    await bench.start()
    rng = random.Random(12)
    packs = []
    for slots_log in (1, 2, 3, 3, 2, 1):
        for bg2 in (False, True):
            packs.append(random_pack(rng, bg2, slots_log, next_job=len(packs) * 8))
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()
    bench.check_work_left()


@cocotb.test()
async def partial_packs(dut):
    """Packs that closed before they were full, and slots aborted before the pack started."""
    bench = Bench(dut, seed=13)
    await bench.start()
    rng = random.Random(13)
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
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()


@cocotb.test()
async def all_clean_together(dut):
    """Eight slots clean in the same iteration, a hard decision flipping in the next, one slow crc."""
    bench = Bench(dut, seed=14, crc_delay=(90, 140), crc_stall=0.0)
    await bench.start()
    rng = random.Random(14)
    packs = []
    for number in range(3):
        pack = random_pack(rng, True, 3, next_job=number * 8, limit=8, converge=3, et_en=True)
        for job in pack.slots.values():
            job.changed[3] = False
            job.changed[4] = True
            job.crc = [False, False, False, number != 1, True, True, True, True, True, True]
        packs.append(pack)
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()


@cocotb.test()
async def abort_slot(dut):
    """An abort stops its own slot at a layer boundary and the other slots go on."""
    bench = Bench(dut, seed=15)
    await bench.start()
    rng = random.Random(15)
    packs = []
    for number, (slots_log, after) in enumerate(((3, 500), (2, 1200), (1, 40), (0, 900))):
        pack = random_pack(rng, number % 2 == 1, slots_log, next_job=number * 4, limit=8, converge=6)
        pack.aborts = [(after, rng.randrange(len(pack.slots)))]
        packs.append(pack)
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()


@cocotb.test()
async def abort_waiting(dut):
    """An abort of a block in the pack that waits behind the running one."""
    bench = Bench(dut, seed=16)
    await bench.start()
    rng = random.Random(16)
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
    bench = Bench(dut, seed=17, end_stall=0.0)
    await bench.start()
    rng = random.Random(17)
    figures = {}
    for bg2 in (False, True):
        for slots_log in range(4):
            pack = random_pack(rng, bg2, slots_log, next_job=slots_log * 4, limit=5, converge=9,
                               et_en=False)
            pack.name = f"bg{2 if bg2 else 1} S={1 << slots_log}"
            bench.submit(pack)
            first = len(bench.iter_pulses)
            await bench.run_until_done(extra_cycles=2)
            gaps = [b - a for a, b in zip(bench.iter_pulses[first:], bench.iter_pulses[first + 1:])]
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
    bench = Bench(dut, seed=18)
    await bench.start()
    rng = random.Random(18)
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
    bench = Bench(dut, seed=19, rom_load=0.75)
    await bench.start()
    rng = random.Random(19)
    packs = [random_pack(rng, rng.random() < 0.5, rng.randrange(4), next_job=4 * n, limit=2)
             for n in range(6)]
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()


@cocotb.test()
async def random_mix(dut):
    """Random packs of every size, options and stalls."""
    seed = int(os.environ.get("BT_DSCHED_SEED", "20"))
    bench = Bench(dut, seed=seed, crc_delay=(5, 200), end_stall=0.4, crc_stall=0.4, rom_load=0.3)
    await bench.start()
    rng = random.Random(seed)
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
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()
    bench.check_work_left()


@cocotb.test()
async def slow_crc(dut):
    """Limits 1 to 8 in one pack and a crc engine slower than a pass, so crcs span passes."""
    bench = Bench(dut, seed=21, crc_delay=(300, 700), crc_stall=0.5)
    await bench.start()
    rng = random.Random(21)
    packs = []
    for number in range(4):
        pack = random_pack(rng, number % 2 == 1, 3, next_job=number * 8)
        for g, job in pack.slots.items():
            fresh = random_job(rng, pack.bg2, job.zc, job.job, limit=g + 1)
            fresh.et_en = number >= 2
            pack.slots[g] = fresh
        packs.append(pack)
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()
    bench.check_work_left()


@cocotb.test()
async def abort_at_end_load(dut):
    """An abort in the cycle a stopped slot's end record is loaded still marks the record."""
    bench = Bench(dut, seed=22, end_stall=1.0)
    await bench.start()
    rng = random.Random(22)
    pack = random_pack(rng, True, 3, next_job=0, limit=4, converge=1, et_en=True)
    for job in pack.slots.values():
        job.crc = [True] * 6
    label([pack])
    bench.submit(pack)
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
    await bench.run_until_done()
    if state["aborted"] is None:
        raise AssertionError("no end record was loaded behind another")
    record = pack.records[state["aborted"]]
    if not record["aborted"] or record["pass"]:
        raise AssertionError(f"abort in the load cycle missed slot {state['aborted']}: {record}")


@cocotb.test()
async def long_limits(dut):
    """Limits up to 31 with the adaptive factor, where the factor table's last entry repeats."""
    bench = Bench(dut, seed=23)
    await bench.start()
    rng = random.Random(23)
    packs = []
    for number, slots_log in enumerate((0, 1, 3)):
        pack = random_pack(rng, number == 1, slots_log, next_job=number * 8,
                           limit=rng.randint(20, 31), converge=rng.randint(12, 33))
        for g, job in pack.slots.items():
            job.adapt_en = g % 2 == 0
        packs.append(pack)
    label(packs)
    for pack in packs:
        bench.submit(pack)
    await bench.run_until_done()
    bench.check_work_left()


@cocotb.test()
async def uneven_limits(dut):
    """Slots that reach their limits or wait for slow crcs leave the other slots' passes at one
    block's iteration time."""
    bench = Bench(dut, seed=24, crc_delay=(300, 700), crc_stall=0.0, end_stall=0.0)
    await bench.start()
    rng = random.Random(24)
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
        bench.submit(pack)
        first = len(bench.iter_pulses)
        await bench.run_until_done(extra_cycles=2)
        pulses = bench.iter_pulses[first:]
        gaps = [b - a for a, b in zip(pulses, pulses[1:])]
        dut._log.info(f"pack {pack.name}: {len(pulses)} iterations, gaps {sorted(set(gaps))}")
        longest = max(job.iter_limit for job in pack.slots.values())
        if len(pulses) != longest:
            raise AssertionError(f"pack {pack.name}: {len(pulses)} iteration pulses, longest limit {longest}")
        if max(gaps) > ITER_TARGET[True]:
            raise AssertionError(f"pack {pack.name}: {max(gaps)} cycles per iteration, "
                                 f"target {ITER_TARGET[True]}")
