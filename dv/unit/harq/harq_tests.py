import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from harq_bench import (
    SLOT_DONE,
    SLOT_EMPTY,
    SLOT_HELD,
    SLOT_INVALID,
    Harness,
    Job,
    check_fill,
    check_flags,
    check_region,
    seg_of,
)

SMALL = (200, 1, 1200)
MEDIUM = (1000, 1, 4000)
TWO_BLOCKS = (4000, 1, 12000)
OTHER = (2000, 0, 6000)


async def start(dut, seed=1, **kwargs):
    harness = Harness(dut, seed=seed, **kwargs)
    await harness.reset()
    return harness


def assert_slot(info, state, gen, record=None):
    got_state, got_gen, rec_valid, rec_c, rec_ncb = info
    assert (got_state, got_gen) == (state, gen), f"slot {info}, want state {state} generation {gen}"
    if record is None:
        assert rec_valid == 0 and rec_c == 0 and rec_ncb == 0, f"slot record {info} should be clear"
    else:
        assert (rec_valid, rec_c, rec_ncb) == (1, record.c, record.ncb), f"slot record {info}"


@cocotb.test()
async def reset_state(dut):
    """Every slot reads INVALID at generation 0 after reset."""
    harness = await start(dut)
    for slot in (0, 5, 255):
        assert_slot(await harness.slot_info(slot), SLOT_INVALID, 0)
    assert not harness.mem.ready_faults, f"RREADY or BREADY low at cycles {harness.mem.ready_faults}"
    assert harness.ready_after_reset == [(0, 0), (1, 1), (1, 1)], harness.ready_after_reset
    assert int(dut.blk_ready.value) == 1, "blocks refused after the slot sweep"


@cocotb.test()
async def combine_and_cancel(dut):
    """New data written back, a retransmission combines it and cancels on pass."""
    harness = await start(dut, seed=2)
    seg = seg_of(*SMALL)
    first = harness.add_job(Job(job=0, slot=3, seg=seg, harq_addr=0x1000, passes=[False]))
    plain = harness.add_job(Job(job=1, slot=0, seg=seg_of(*MEDIUM), harq_addr=0, harq_en=False))
    # sums near the 12-bit limit exercise saturation
    sums = [np.array([(-1) ** k * (1500 if k % 7 == 0 else k % 200) for k in range(seg.ncb)])]
    second = harness.add_job(Job(job=2, slot=3, seg=seg, harq_addr=0x1000, new_data=False, passes=[True]),
                             sums=sums)
    await harness.finish()

    h0 = check_fill(first.blocks[0])
    check_flags(first.blocks[0])
    check_fill(plain.blocks[0])
    check_flags(plain.blocks[0])
    check_fill(second.blocks[0], prev_h=h0)
    check_flags(second.blocks[0], combined=1)
    # the pass cancels the second write-back, so the region keeps the first
    check_region(harness, first.blocks[0], h0)
    assert harness.gens[0] == [1] and harness.gens[2] == [1], harness.gens
    assert 1 not in harness.gens
    assert_slot(await harness.slot_info(3), SLOT_DONE, 1, seg)
    assert [address for _, _, address, _ in harness.mem.aw_log] == [0x1000, 0x1400], harness.mem.aw_log


@cocotb.test()
async def r8_two_blocks(dut):
    """Every block of a two-block job is written back and both combine later."""
    harness = await start(dut, seed=3)
    seg = seg_of(*TWO_BLOCKS)
    assert seg.c == 2
    # the region crosses 4 KB boundaries at odd offsets
    base = 0x20000 + 64 * 5
    first = harness.add_job(Job(job=4, slot=9, seg=seg, harq_addr=base, passes=[True, False]))
    second = harness.add_job(Job(job=5, slot=9, seg=seg, harq_addr=base, new_data=False, passes=[True, True]))
    await harness.finish()

    h = [check_fill(block) for block in first.blocks]
    for block in first.blocks:
        check_flags(block)
    h2 = [check_fill(block, prev_h=h[block.r]) for block in second.blocks]
    for block in second.blocks:
        check_flags(block, combined=1)
    for block in second.blocks:
        check_region(harness, block, h2[block.r])
    assert_slot(await harness.slot_info(9), SLOT_DONE, 1, seg)
    for _, _, address, beats in harness.mem.aw_log + harness.mem.ar_log:
        assert beats <= 16 and (address % 4096) + 64 * beats <= 4096


@cocotb.test()
async def r1_retransmission_behind_writeback(dut):
    """A retransmission dispatched while the first write-back is in flight combines it."""
    harness = await start(dut, seed=4)
    seg = seg_of(*MEDIUM)
    first = Job(job=0, slot=7, seg=seg, harq_addr=0x8000, passes=[False], decode_cycles=600)
    harness.add_job(first)
    second = harness.add_job(Job(job=1, slot=7, seg=seg, harq_addr=0x8000, new_data=False, passes=[False]))
    await harness.finish()

    h0 = check_fill(first.blocks[0])
    h1 = check_fill(second.blocks[0], prev_h=h0)
    check_flags(second.blocks[0], combined=1)
    assert second.blocks[0].dispatch_cycle < first.blocks[0].done_cycle, "second job dispatched too late"
    # the combining reads start after the first write-back's last response
    bursts = (first.blocks[0].beats + 15) // 16
    first_b = max(cycle for cycle, _, _, _, index in harness.mem.b_log if index < bursts)
    reads = [cycle for cycle, _, address, _ in harness.mem.ar_log]
    assert reads and min(reads) > first_b, (reads[:2], first_b)
    check_region(harness, second.blocks[0], h1)
    assert_slot(await harness.slot_info(7), SLOT_HELD, 1, seg)


@cocotb.test()
async def r2_r3_reuse_and_mismatch(dut):
    """Slot reuse with another size takes a new generation, a mismatched retransmission restarts."""
    harness = await start(dut, seed=5)
    small = seg_of(*SMALL)
    other = seg_of(*OTHER)
    a = harness.add_job(Job(job=0, slot=12, seg=small, harq_addr=0x40000, passes=[False]))
    b = harness.add_job(Job(job=1, slot=12, seg=other, harq_addr=0x50000, passes=[False]))
    # combining with the old size finds the record of the new one
    c = harness.add_job(Job(job=2, slot=12, seg=small, harq_addr=0x40000, new_data=False, passes=[False]))
    d = harness.add_job(Job(job=3, slot=12, seg=small, harq_addr=0x40000, new_data=False, passes=[True]))
    await harness.finish()

    check_fill(a.blocks[0])
    check_fill(b.blocks[0])
    hc = check_fill(c.blocks[0])
    check_flags(c.blocks[0], restarted=1)
    check_fill(d.blocks[0], prev_h=hc)
    check_flags(d.blocks[0], combined=1)
    assert [harness.gens[j][0] for j in range(4)] == [1, 2, 3, 3], harness.gens
    assert_slot(await harness.slot_info(12), SLOT_DONE, 3, small)


@cocotb.test()
async def errors(dut):
    """HARQ read, HARQ write and soft-bit errors flag the block and invalidate the slot."""
    harness = await start(dut, seed=6)
    seg = seg_of(*SMALL)
    w0 = harness.add_job(Job(job=0, slot=20, seg=seg, harq_addr=0x60000, passes=[False]))
    w1 = harness.add_job(Job(job=1, slot=21, seg=seg, harq_addr=0x61000, passes=[False]))
    w2 = harness.add_job(Job(job=2, slot=22, seg=seg, harq_addr=0x62000, passes=[False]))
    await harness.finish()
    h0 = check_fill(w0.blocks[0])
    check_fill(w1.blocks[0])
    check_fill(w2.blocks[0])

    # read error on the second beat of slot 20's region, write error on slot 21's region
    harness.mem.read_errors.append((0x60000 + 64, 0x60000 + 128))
    harness.mem.write_errors.append((0x61000, 0x61000 + 64))
    r0 = harness.add_job(Job(job=3, slot=20, seg=seg, harq_addr=0x60000, new_data=False, passes=[False]))
    r1 = harness.add_job(Job(job=4, slot=21, seg=seg, harq_addr=0x61000, new_data=False, passes=[False]))
    r2 = harness.add_job(Job(job=5, slot=22, seg=seg, harq_addr=0x62000, new_data=False, passes=[False]),
                         sum_errs=[True])
    await harness.finish()

    block = r0.blocks[0]
    stored = h0.copy()
    stored[64:128] = 0
    check_fill(block, prev_h=stored)
    check_flags(block, rd=1, combined=1)
    check_flags(r1.blocks[0], combined=1)
    check_flags(r2.blocks[0], bus=1, combined=1)
    assert [slot for _, slot in harness.wr_err_log] == [21], harness.wr_err_log
    for slot in (20, 21, 22):
        assert_slot(await harness.slot_info(slot), SLOT_INVALID, 1)

    # the next combining job on an invalid slot restarts
    again = harness.add_job(Job(job=6, slot=20, seg=seg, harq_addr=0x60000, new_data=False, passes=[False]))
    harness.mem.read_errors.clear()
    await harness.finish()
    check_fill(again.blocks[0])
    check_flags(again.blocks[0], restarted=1)
    assert_slot(await harness.slot_info(20), SLOT_HELD, 2, seg)


@cocotb.test()
async def read_error_last_beat(dut):
    """A HARQ read error on a block's last beat alone flags that block and not the next."""
    harness = await start(dut, seed=17)
    small = seg_of(*SMALL)
    medium = seg_of(*MEDIUM)
    w0 = harness.add_job(Job(job=0, slot=30, seg=small, harq_addr=0x70000, passes=[False]))
    w1 = harness.add_job(Job(job=1, slot=31, seg=medium, harq_addr=0x72000, passes=[False]))
    w2 = harness.add_job(Job(job=2, slot=32, seg=small, harq_addr=0x74000, passes=[False]))
    await harness.finish()
    stored = [check_fill(job.blocks[0]) for job in (w0, w1, w2)]

    # the first two regions fail on their last beat only
    for job, h in zip((w0, w1), stored):
        block = job.blocks[0]
        last = 64 * (block.beats - 1)
        harness.mem.read_errors.append((block.region + last, block.region + last + 64))
        h[last:] = 0
    r0 = harness.add_job(Job(job=3, slot=30, seg=small, harq_addr=0x70000, new_data=False, passes=[False]))
    r1 = harness.add_job(Job(job=4, slot=31, seg=medium, harq_addr=0x72000, new_data=False, passes=[False]))
    r2 = harness.add_job(Job(job=5, slot=32, seg=small, harq_addr=0x74000, new_data=False, passes=[False]))
    await harness.finish()
    harness.mem.read_errors.clear()

    for job, h in zip((r0, r1, r2), stored):
        check_fill(job.blocks[0], prev_h=h)
    check_flags(r0.blocks[0], rd=1, combined=1)
    check_flags(r1.blocks[0], rd=1, combined=1)
    check_flags(r2.blocks[0], combined=1)
    assert_slot(await harness.slot_info(30), SLOT_INVALID, 1)
    assert_slot(await harness.slot_info(31), SLOT_INVALID, 1)
    assert_slot(await harness.slot_info(32), SLOT_HELD, 1, small)


@cocotb.test()
async def r4_abort_vs_jobend(dut):
    """An aborted job leaves its slot INVALID, a job end after it does not revive it."""
    harness = await start(dut, seed=7)
    seg = seg_of(*SMALL)
    done = harness.add_job(Job(job=0, slot=30, seg=seg, harq_addr=0x70000, passes=[False]))
    await harness.finish()
    h0 = check_fill(done.blocks[0])

    aborted = harness.add_job(Job(job=1, slot=30, seg=seg, harq_addr=0x70000, new_data=False, passes=[False],
                                  decode_cycles=400))
    plain = harness.add_job(Job(job=2, slot=31, seg=seg, harq_addr=0x71000, passes=[False]))
    await harness.run(lambda: aborted.blocks[0].h is not None)
    harness.pending_aborts.append(aborted)
    await harness.finish()

    check_fill(aborted.blocks[0], prev_h=h0)
    writes = [address for _, _, address, _ in harness.mem.aw_log if 0x70000 <= address < 0x71000]
    assert len(writes) == (seg.harq_bytes + 1023) // 1024, "the aborted block was written back"
    check_region(harness, done.blocks[0], h0)
    assert_slot(await harness.slot_info(30), SLOT_INVALID, 1)
    check_fill(plain.blocks[0])
    assert_slot(await harness.slot_info(31), SLOT_HELD, 1, seg)

    # an abort before dispatch leaves the slot alone
    harness.add_job(Job(job=3, slot=31, seg=seg, harq_addr=0x71000, new_data=False, passes=[True]))
    harness.pending_aborts.append(harness.jobs[-1])
    await harness.finish()
    assert_slot(await harness.slot_info(31), SLOT_HELD, 1, seg)


@cocotb.test()
async def j0_j1_j2_same_slot(dut):
    """J1 combines J0's write-back although J2 takes a new generation on the slot behind it."""
    harness = await start(dut, seed=8)
    seg = seg_of(*MEDIUM)
    j0 = harness.add_job(Job(job=0, slot=5, seg=seg, harq_addr=0x90000, passes=[False], decode_cycles=900))
    j1 = harness.add_job(Job(job=1, slot=5, seg=seg, harq_addr=0x90000, new_data=False, passes=[False]))
    j2 = harness.add_job(Job(job=2, slot=5, seg=seg, harq_addr=0x90000, passes=[False]))
    harness.hold_jobend.add(0)
    await harness.run(lambda: j2.blocks[0].rob is not None)
    assert not j0.blocks[0].done, "J2 dispatched after J0 finished decoding"
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    h1 = check_fill(j1.blocks[0], prev_h=h0)
    check_flags(j1.blocks[0], combined=1)
    h2 = check_fill(j2.blocks[0])
    check_flags(j2.blocks[0])
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 2], harness.gens
    # write-backs of one region land in dispatch order, so J2's is last
    check_region(harness, j2.blocks[0], h2)
    assert_slot(await harness.slot_info(5), SLOT_HELD, 2, seg)
    del h1


@cocotb.test()
async def slot_clear(dut):
    """A software clear empties the slot and drops a later retire of the old generation."""
    harness = await start(dut, seed=9)
    seg = seg_of(*SMALL)
    job = harness.add_job(Job(job=0, slot=40, seg=seg, harq_addr=0xA0000, passes=[False], decode_cycles=300))
    await harness.run(lambda: job.blocks[0].h is not None)
    harness.pending_clears.append(40)
    await harness.finish()
    assert_slot(await harness.slot_info(40), SLOT_EMPTY, 2)
    again = harness.add_job(Job(job=1, slot=40, seg=seg, harq_addr=0xA0000, new_data=False, passes=[False]))
    await harness.finish()
    check_flags(again.blocks[0], restarted=1)
    assert_slot(await harness.slot_info(40), SLOT_HELD, 3, seg)
    for _ in range(4):
        await RisingEdge(dut.clk)


@cocotb.test()
async def unrelated_region_passes(dut):
    """A combining block waits only for writes whose range overlaps its own region."""
    harness = await start(dut, seed=10)
    seg = seg_of(*SMALL)
    prior = harness.add_job(Job(job=0, slot=51, seg=seg, harq_addr=0xC0000, passes=[False]))
    await harness.finish()
    h0 = check_fill(prior.blocks[0])

    slow = harness.add_job(Job(job=1, slot=50, seg=seg, harq_addr=0xB0000, passes=[False], decode_cycles=1500))
    # the region ends where the next one starts, so the ranges touch without overlapping
    beside = harness.add_job(Job(job=2, slot=52, seg=seg, harq_addr=0xB0000 + seg.harq_bytes, passes=[False]))
    other = harness.add_job(Job(job=3, slot=51, seg=seg, harq_addr=0xC0000, new_data=False, passes=[False]))
    await harness.finish()
    check_fill(other.blocks[0], prev_h=h0)
    check_flags(other.blocks[0], combined=1)
    assert other.blocks[0].last_fill_cycle < slow.blocks[0].done_cycle, "combining block waited for another region"
    assert beside.blocks[0].released



@cocotb.test()
async def reader_after_adjacent_writeback(dut):
    """A combining block whose region starts where an older write-back ends reads without waiting."""
    harness = await start(dut, seed=17)
    seg = seg_of(*SMALL)
    base = 0xE0000
    prior = harness.add_job(Job(job=0, slot=71, seg=seg, harq_addr=base + seg.harq_bytes, passes=[False]))
    await harness.finish()
    h0 = check_fill(prior.blocks[0])

    slow = harness.add_job(Job(job=1, slot=70, seg=seg, harq_addr=base, passes=[False], decode_cycles=1500))
    reader = harness.add_job(Job(job=2, slot=71, seg=seg, harq_addr=base + seg.harq_bytes, new_data=False,
                                 passes=[False]))
    await harness.finish()
    check_fill(reader.blocks[0], prev_h=h0)
    check_flags(reader.blocks[0], combined=1)
    assert reader.blocks[0].last_fill_cycle < slow.blocks[0].done_cycle, (
        f"read of [{base + seg.harq_bytes:#x}, ...) held behind the write-back of [{base:#x}, "
        f"{base + seg.harq_bytes:#x}): last fill at {reader.blocks[0].last_fill_cycle}, "
        f"older block done at {slow.blocks[0].done_cycle}")


async def reader_behind_writeback(dut, seed, slot, base, third):
    """J0 writes back slowly, J1 combines behind it and a third job is dispatched meanwhile."""
    harness = await start(dut, seed=seed)
    seg = seg_of(*MEDIUM)
    j0 = harness.add_job(Job(job=0, slot=slot, seg=seg, harq_addr=base, passes=[False], decode_cycles=900))
    j1 = harness.add_job(Job(job=1, slot=slot, seg=seg, harq_addr=base, new_data=False, passes=[False]))
    j2 = third(harness)
    harness.hold_jobend.add(0)
    await harness.run(lambda: j2.blocks[0].rob is not None)
    assert not j0.blocks[0].done, "the third job was dispatched after J0 finished decoding"
    return harness, seg, j0, j1, j2


@cocotb.test()
async def younger_abort_behind_reader(dut):
    """An abort of a younger job on the slot does not clear the bitmap under a waiting reader."""
    harness, seg, j0, j1, j2 = await reader_behind_writeback(
        dut, 11, 60, 0xD0000,
        lambda h: h.add_job(Job(job=2, slot=60, seg=seg_of(*MEDIUM), harq_addr=0xD0000, new_data=False,
                                passes=[False])))
    harness.pending_aborts.append(j2)
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    h1 = check_fill(j1.blocks[0], prev_h=h0)
    check_flags(j1.blocks[0], combined=1)
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 1], harness.gens
    check_region(harness, j1.blocks[0], h1)
    assert_slot(await harness.slot_info(60), SLOT_INVALID, 1)
    del seg


@cocotb.test()
async def younger_soft_error_behind_reader(dut):
    """A soft-bit error of a younger block on the slot invalidates it only after the reader decided."""
    harness, seg, j0, j1, j2 = await reader_behind_writeback(
        dut, 12, 61, 0xD8000,
        lambda h: h.add_job(Job(job=2, slot=61, seg=seg_of(*MEDIUM), harq_addr=0xD8000, new_data=False,
                                passes=[False]), sum_errs=[True]))
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    h1 = check_fill(j1.blocks[0], prev_h=h0)
    check_flags(j1.blocks[0], combined=1)
    check_fill(j2.blocks[0], prev_h=h1)
    check_flags(j2.blocks[0], bus=1, combined=1)
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 1], harness.gens
    assert_slot(await harness.slot_info(61), SLOT_INVALID, 1)
    del seg


@cocotb.test()
async def mismatched_job_behind_reader(dut):
    """A younger combining job of another size restarts behind the reader, not ahead of it."""
    other = seg_of(*OTHER)
    harness, seg, j0, j1, j2 = await reader_behind_writeback(
        dut, 13, 62, 0xE0000,
        lambda h: h.add_job(Job(job=2, slot=62, seg=other, harq_addr=0xE0000, new_data=False, passes=[False])))
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    check_fill(j1.blocks[0], prev_h=h0)
    check_flags(j1.blocks[0], combined=1)
    h2 = check_fill(j2.blocks[0])
    check_flags(j2.blocks[0], restarted=1)
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 2], harness.gens
    check_region(harness, j2.blocks[0], h2)
    assert_slot(await harness.slot_info(62), SLOT_HELD, 2, other)
    del seg


@cocotb.test()
async def clear_while_reader_waits(dut):
    """A clear reaches a reader still waiting at the read stage, which then restarts."""
    harness = await start(dut, seed=14)
    seg = seg_of(*MEDIUM)
    j0 = harness.add_job(Job(job=0, slot=63, seg=seg, harq_addr=0xF0000, passes=[False], decode_cycles=900))
    j1 = harness.add_job(Job(job=1, slot=63, seg=seg, harq_addr=0xF0000, new_data=False, passes=[False]))
    await harness.run(lambda: j1.blocks[0].rob is not None)
    waited = harness.cycle + 20
    await harness.run(lambda: harness.cycle >= waited)
    assert not j0.blocks[0].done, "J0 finished before the clear"
    harness.pending_clears.append(63)
    await harness.finish()

    check_fill(j0.blocks[0])
    h1 = check_fill(j1.blocks[0])
    check_flags(j1.blocks[0], restarted=1)
    # the clear takes generation 2, J1 then takes 3 and J0's late write-back is dropped
    assert [harness.gens[j][0] for j in range(2)] == [1, 3], harness.gens
    check_region(harness, j1.blocks[0], h1)
    assert_slot(await harness.slot_info(63), SLOT_HELD, 3, seg)


@cocotb.test()
async def abort_while_done_waits(dut):
    """Decoded blocks that still wait to hand over their result when their job is aborted issue
    no write-back, and their slots end INVALID: the passing block of a C = 1 combining job and
    both blocks of a C = 2 job."""
    harness = await start(dut, seed=16)
    seg = seg_of(*SMALL)
    first = harness.add_job(Job(job=0, slot=42, seg=seg, harq_addr=0x78000, passes=[False]))
    await harness.finish()
    h0 = check_fill(first.blocks[0])

    single = harness.add_job(Job(job=1, slot=42, seg=seg, harq_addr=0x78000, new_data=False, passes=[True]))
    pair_seg = seg_of(*TWO_BLOCKS)
    pair = harness.add_job(Job(job=2, slot=43, seg=pair_seg, harq_addr=0x7A000, passes=[False, False]))
    assert pair_seg.c == 2
    harness.hold_wb.update({1, 2})
    harness.hold_jobend.update({1, 2})
    waiting = single.blocks + pair.blocks
    await harness.run(lambda: all(block.done for block in waiting))
    harness.pending_aborts += [single, pair]
    await harness.run(lambda: not harness.pending_aborts)
    harness.hold_wb.clear()
    harness.hold_jobend.clear()
    await harness.finish()

    check_fill(single.blocks[0], prev_h=h0)
    writes = [address for _, _, address, _ in harness.mem.aw_log if 0x78000 <= address < 0x7C000]
    assert len(writes) == (seg.harq_bytes + 1023) // 1024, f"aborted blocks were written back: {writes}"
    check_region(harness, first.blocks[0], h0)
    assert all(block.released for block in waiting), "a buffer of an aborted block was not released"
    assert_slot(await harness.slot_info(42), SLOT_INVALID, 1)
    assert_slot(await harness.slot_info(43), SLOT_INVALID, 1)


@cocotb.test()
async def two_block_jobs_behind_restart(dut):
    """Back-to-back jobs each keep their own restart decision for their second block: a
    two-block retransmission behind a restarted job combines both blocks, and a two-block
    retransmission to an INVALID slot behind it restarts both."""
    harness = await start(dut, seed=18)
    seg = seg_of(*TWO_BLOCKS)
    base = 0x60000
    first = harness.add_job(Job(job=6, slot=30, seg=seg, harq_addr=base, passes=[False, False]))
    await harness.finish()
    h = [check_fill(block) for block in first.blocks]

    # slots 31 and 32 are still INVALID from reset
    lost = harness.add_job(Job(job=7, slot=31, seg=seg_of(*SMALL), harq_addr=0x70000, new_data=False,
                               passes=[False]))
    again = harness.add_job(Job(job=8, slot=30, seg=seg, harq_addr=base, new_data=False, passes=[False, False]))
    fresh = harness.add_job(Job(job=9, slot=32, seg=seg, harq_addr=0x80000, new_data=False, passes=[False, False]))
    await harness.finish()

    check_fill(lost.blocks[0])
    check_flags(lost.blocks[0], restarted=1)
    for block in again.blocks:
        check_fill(block, prev_h=h[block.r])
        check_flags(block, combined=1)
    for block in fresh.blocks:
        check_fill(block)
        check_flags(block, restarted=1)


HAZ_ENTRIES = 64


def entries_of(job):
    """Hazard entries a block of the job holds: a write for HARQ, and a read unless new data."""
    return int(job.harq_en) + int(job.harq_en and not job.new_data)


def region_writes(harness, block):
    return sorted(cycle for cycle, _, address, _, _ in harness.mem.b_log
                  if block.region <= address < block.region_end)


def region_reads(harness, block):
    return sorted(cycle for cycle, _, address, _ in harness.mem.ar_log
                  if block.region <= address < block.region_end)


@cocotb.test()
async def pack_table_full_waits(dut):
    """With all 64 entries held, a HARQ block waits at dispatch and a block without HARQ passes."""
    harness = await start(dut, seed=31, pack_slots=8)
    seg = seg_of(*SMALL)
    writers = [harness.add_job(Job(job=j, slot=j, seg=seg, harq_addr=0x10000 + 0x1000 * j, passes=[False]))
               for j in range(32)]
    # each retransmission waits at the read stage behind its writer's held write-back
    readers = [harness.add_job(Job(job=32 + j, slot=j, seg=seg, harq_addr=0x10000 + 0x1000 * j,
                                   new_data=False, passes=[False])) for j in range(16)]
    plain = harness.add_job(Job(job=48, slot=0, seg=seg, harq_addr=0, harq_en=False))
    late = harness.add_job(Job(job=49, slot=60, seg=seg, harq_addr=0x80000, passes=[False]))
    held = {job.job for job in writers}
    harness.hold_wb |= held
    harness.hold_jobend |= held

    assert sum(entries_of(job) for job in writers + readers) == HAZ_ENTRIES
    await harness.run(lambda: late.blocks[0].refused >= 400, limit=100_000)
    assert all(job.blocks[0].rob is not None for job in writers + readers + [plain]), "blocks ahead not dispatched"
    assert late.blocks[0].rob is None, "a HARQ block was dispatched into a full hazard table"
    assert not harness.release_log, "a write-back retired while held"

    harness.hold_wb.clear()
    await harness.run(lambda: all(job.blocks[0].wb_sent for job in writers), limit=100_000)
    harness.hold_jobend.clear()
    await harness.finish()

    first_release = min(cycle for cycle, _, _ in harness.release_log)
    assert late.blocks[0].dispatch_cycle > first_release, "dispatch did not wait for a retired entry"
    assert plain.blocks[0].dispatch_cycle < first_release, "a block without HARQ waited for the table"
    for writer, reader in zip(writers, readers):
        h0 = check_fill(writer.blocks[0])
        h1 = check_fill(reader.blocks[0], prev_h=h0)
        check_flags(reader.blocks[0], combined=1)
        check_region(harness, reader.blocks[0], h1)
        assert min(region_reads(harness, reader.blocks[0])) > region_writes(harness, writer.blocks[0])[0]
    for writer in writers[16:]:
        check_region(harness, writer.blocks[0], check_fill(writer.blocks[0]))
    check_region(harness, late.blocks[0], check_fill(late.blocks[0]))
    check_fill(plain.blocks[0])


async def lane_slot_rounds(dut, seed, pack_slots):
    """Two rounds of eight one-block jobs in packs, the second reading what the first writes."""
    harness = await start(dut, seed=seed, pack_slots=pack_slots)
    seg = seg_of(*SMALL)
    first = [harness.add_job(Job(job=j, slot=20 + j, seg=seg, harq_addr=0x40000 + 0x800 * j, passes=[False],
                                 decode_cycles=300)) for j in range(8)]
    second = [harness.add_job(Job(job=8 + j, slot=20 + j, seg=seg, harq_addr=0x40000 + 0x800 * j,
                                  new_data=False, passes=[False])) for j in range(8)]
    await harness.finish()

    # blocks of one pack share the reorder slot in their own lane slots
    for pack in harness.packs:
        assert [block.lane_slot for block in pack.blocks] == list(range(len(pack.blocks)))
        assert len({block.rob for block in pack.blocks}) == 1
    assert max(len(pack.blocks) for pack in harness.packs) == pack_slots
    for writer, reader in zip(first, second):
        h0 = check_fill(writer.blocks[0])
        check_flags(writer.blocks[0])
        h1 = check_fill(reader.blocks[0], prev_h=h0)
        check_flags(reader.blocks[0], combined=1)
        check_region(harness, reader.blocks[0], h1)
        bursts = (writer.blocks[0].beats + 15) // 16
        assert min(region_reads(harness, reader.blocks[0])) > region_writes(harness, writer.blocks[0])[bursts - 1], \
            f"job {reader.job} read before the write it combines"
    return harness


@cocotb.test()
async def pack_lane_slots_two(dut):
    """Reads and write-backs of blocks that share a reorder slot, two slots a pack."""
    await lane_slot_rounds(dut, 41, 2)


@cocotb.test()
async def pack_lane_slots_four(dut):
    """The same with four slots a pack."""
    await lane_slot_rounds(dut, 42, 4)


@cocotb.test()
async def pack_lane_slots_eight(dut):
    """The same with eight slots a pack."""
    await lane_slot_rounds(dut, 43, 8)


async def random_order(dut, seed, pack_slots):
    """Random one-block jobs on six slots in packs, each block against the sequential model."""
    rng = random.Random(seed)
    harness = await start(dut, seed=seed, pack_slots=pack_slots)
    sizes = [seg_of(*rng.choice((SMALL, MEDIUM))) for _ in range(6)]
    jobs = []
    started = set()
    for j in range(40):
        slot = rng.randrange(6)
        if rng.random() < 0.15:
            jobs.append(harness.add_job(Job(job=j, slot=slot, seg=sizes[slot], harq_addr=0, harq_en=False,
                                            decode_cycles=rng.randint(20, 400))))
            continue
        new_data = slot not in started or rng.random() < 0.3
        started.add(slot)
        jobs.append(harness.add_job(Job(job=j, slot=slot, seg=sizes[slot], harq_addr=0x80000 + 0x4000 * slot,
                                        new_data=new_data, passes=[False],
                                        decode_cycles=rng.randint(20, 400))))
    await harness.finish(limit=400_000)

    last = {}
    for job in jobs:
        block = job.blocks[0]
        if not job.harq_en:
            check_fill(block)
            check_flags(block)
            continue
        prev = None if job.new_data else last[job.slot]
        last[job.slot] = check_fill(block, prev_h=prev)
        check_flags(block, combined=int(not job.new_data))
    for slot, h in last.items():
        final = [job for job in jobs if job.harq_en and job.slot == slot][-1]
        check_region(harness, final.blocks[0], h)
    largest = max(len(pack.blocks) for pack in harness.packs)
    assert largest <= pack_slots and (largest > 1 or pack_slots == 1), f"largest pack {largest}"


@cocotb.test()
async def pack_random_one(dut):
    """Random jobs, one block a pack."""
    await random_order(dut, 51, 1)


@cocotb.test()
async def pack_random_two(dut):
    """Random jobs, two slots a pack."""
    await random_order(dut, 52, 2)


@cocotb.test()
async def pack_random_four(dut):
    """Random jobs, four slots a pack."""
    await random_order(dut, 53, 4)


@cocotb.test()
async def pack_random_eight(dut):
    """Random jobs, eight slots a pack."""
    await random_order(dut, 54, 8)
