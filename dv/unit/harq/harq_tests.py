import random

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from harq_bench import (
    SLOT_DONE,
    SLOT_EMPTY,
    SLOT_HELD,
    SLOT_INVALID,
    STATE_NAMES,
    Harness,
    Job,
    JobEndWatch,
    ViewWatch,
    check_fill,
    check_flags,
    check_region,
    seg_of,
)
from harq_store import FORMATS, SCALE_MAX, code_max, failed_positions, pack, scale_of, stored_values, units

SMALL = (200, 1, 1200)
MEDIUM = (1000, 1, 4000)
TWO_BLOCKS = (4000, 1, 12000)
OTHER = (2000, 0, 6000)
LARGEST = (8000, 0, 30000)
# Ncb 1,300, 1,200 and 396 leave 1, 3 and 3 groups in a 6-bit job's last unit and an odd
# group count, SMALL's 1,400 leaves 2 groups and an even count
UNEVEN = ((136, 1, 1200), (120, 1, 1200), (96, 0, 6000))


async def start(dut, seed=1, **kwargs):
    harness = Harness(dut, seed=seed, **kwargs)
    await harness.reset()
    return harness


def new_job(job, slot, seg, addr, **kwargs):
    return Job(job=job, slot=slot, seg=seg, harq_addr=addr, **kwargs)


def retx_job(job, slot, seg, addr, **kwargs):
    return Job(job=job, slot=slot, seg=seg, harq_addr=addr, new_data=False, **kwargs)


async def written(harness, job, slot, seg, addr, **kwargs):
    """A new-data job run to its end, with the combined values of its first block."""
    done = harness.add_job(new_job(job, slot, seg, addr, **kwargs))
    await harness.finish()
    return done, check_fill(done.blocks[0])


def check_block(block, prev_h=None, stored=None, **flags):
    h = check_fill(block, prev_h, stored)
    check_flags(block, **flags)
    return h


def assert_slot(info, state, gen, record=None, fmt=0, scale=0):
    got_state, got_gen, rec_valid, rec_c, rec_ncb, rec_fmt, rec_scale = info
    assert (got_state, got_gen) == (state, gen), f"slot {info}, want state {state} generation {gen}"
    if record is None:
        assert info[2:] == (0,) * 5, f"slot record {info} should be clear"
    else:
        want = (1, record.c, record.ncb, fmt, scale)
        assert info[2:] == want, f"slot record {info}, want {want}"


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
    first = harness.add_job(new_job(0, 3, seg, 0x1000))
    plain = harness.add_job(new_job(1, 0, seg_of(*MEDIUM), 0, harq_en=False))
    # sums near the 12-bit limit exercise saturation
    sums = [np.array([(-1) ** k * (1500 if k % 7 == 0 else k % 200) for k in range(seg.ncb)])]
    second = harness.add_job(retx_job(2, 3, seg, 0x1000, passes=[True]), sums=sums)
    await harness.finish()

    h0 = check_block(first.blocks[0])
    check_block(plain.blocks[0])
    check_block(second.blocks[0], prev_h=h0, combined=1)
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
    first = harness.add_job(new_job(4, 9, seg, base, passes=[True, False]))
    second = harness.add_job(retx_job(5, 9, seg, base, passes=[True, True]))
    await harness.finish()

    h = [check_block(block) for block in first.blocks]
    for block in second.blocks:
        check_region(harness, block, check_block(block, prev_h=h[block.r], combined=1))
    assert_slot(await harness.slot_info(9), SLOT_DONE, 1, seg)
    for _, _, address, beats in harness.mem.aw_log + harness.mem.ar_log:
        assert beats <= 16 and (address % 4096) + 64 * beats <= 4096


@cocotb.test()
async def r1_retransmission_behind_writeback(dut):
    """A retransmission dispatched while the first write-back is in flight combines it."""
    harness = await start(dut, seed=4)
    seg = seg_of(*MEDIUM)
    first = harness.add_job(new_job(0, 7, seg, 0x8000, decode_cycles=600))
    second = harness.add_job(retx_job(1, 7, seg, 0x8000))
    await harness.finish()

    h0 = check_fill(first.blocks[0])
    h1 = check_block(second.blocks[0], prev_h=h0, combined=1)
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
    a = harness.add_job(new_job(0, 12, small, 0x40000))
    b = harness.add_job(new_job(1, 12, other, 0x50000))
    # combining with the old size finds the record of the new one
    c = harness.add_job(retx_job(2, 12, small, 0x40000))
    d = harness.add_job(retx_job(3, 12, small, 0x40000, passes=[True]))
    await harness.finish()

    check_fill(a.blocks[0])
    check_fill(b.blocks[0])
    hc = check_block(c.blocks[0], restarted=1)
    check_block(d.blocks[0], prev_h=hc, combined=1)
    assert [harness.gens[j][0] for j in range(4)] == [1, 2, 3, 3], harness.gens
    assert_slot(await harness.slot_info(12), SLOT_DONE, 3, small)


@cocotb.test()
async def errors(dut):
    """HARQ read, HARQ write and soft-bit errors flag the block and invalidate the slot."""
    harness = await start(dut, seed=6)
    seg = seg_of(*SMALL)
    w0 = harness.add_job(new_job(0, 20, seg, 0x60000))
    w1 = harness.add_job(new_job(1, 21, seg, 0x61000))
    w2 = harness.add_job(new_job(2, 22, seg, 0x62000))
    await harness.finish()
    h0, _, _ = [check_fill(job.blocks[0]) for job in (w0, w1, w2)]

    # read error on the second beat of slot 20's region, write error on slot 21's region
    harness.mem.read_errors.append((0x60000 + 64, 0x60000 + 128))
    harness.mem.write_errors.append((0x61000, 0x61000 + 64))
    r0 = harness.add_job(retx_job(3, 20, seg, 0x60000))
    r1 = harness.add_job(retx_job(4, 21, seg, 0x61000))
    r2 = harness.add_job(retx_job(5, 22, seg, 0x62000), sum_errs=[True])
    r0.blocks[0].failed_beats = (1,)
    await harness.finish()

    check_block(r0.blocks[0], prev_h=h0, rd=1, combined=1)
    check_flags(r1.blocks[0], combined=1)
    check_flags(r2.blocks[0], bus=1, combined=1)
    assert [slot for _, slot in harness.wr_err_log] == [21], harness.wr_err_log
    for slot in (20, 21, 22):
        assert_slot(await harness.slot_info(slot), SLOT_INVALID, 1)

    # the next combining job on an invalid slot restarts
    again = harness.add_job(retx_job(6, 20, seg, 0x60000))
    harness.mem.read_errors.clear()
    await harness.finish()
    check_block(again.blocks[0], restarted=1)
    assert_slot(await harness.slot_info(20), SLOT_HELD, 2, seg)


@cocotb.test()
async def read_error_last_beat(dut):
    """A HARQ read error on a block's last beat alone flags that block and not the next."""
    harness = await start(dut, seed=17)
    small = seg_of(*SMALL)
    medium = seg_of(*MEDIUM)
    sizes = (small, medium, small)
    bases = (0x70000, 0x72000, 0x74000)
    writers = [harness.add_job(new_job(j, 30 + j, sizes[j], bases[j])) for j in range(3)]
    await harness.finish()
    stored = [check_fill(job.blocks[0]) for job in writers]

    readers = [harness.add_job(retx_job(3 + j, 30 + j, sizes[j], bases[j])) for j in range(3)]
    # the first two regions fail on their last beat only
    for job in readers[:2]:
        block = job.blocks[0]
        block.failed_beats = (block.beats - 1,)
        harness.mem.read_errors.append((block.region + 64 * (block.beats - 1), block.region + 64 * block.beats))
    await harness.finish()
    harness.mem.read_errors.clear()

    for job, h in zip(readers, stored):
        check_fill(job.blocks[0], prev_h=h)
    check_flags(readers[0].blocks[0], rd=1, combined=1)
    check_flags(readers[1].blocks[0], rd=1, combined=1)
    check_flags(readers[2].blocks[0], combined=1)
    assert_slot(await harness.slot_info(30), SLOT_INVALID, 1)
    assert_slot(await harness.slot_info(31), SLOT_INVALID, 1)
    assert_slot(await harness.slot_info(32), SLOT_HELD, 1, small)


@cocotb.test()
async def r4_abort_vs_jobend(dut):
    """An aborted job leaves its slot INVALID, a job end after it does not revive it."""
    harness = await start(dut, seed=7)
    seg = seg_of(*SMALL)
    done, h0 = await written(harness, 0, 30, seg, 0x70000)

    aborted = harness.add_job(retx_job(1, 30, seg, 0x70000, decode_cycles=400))
    plain = harness.add_job(new_job(2, 31, seg, 0x71000))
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
    harness.add_job(retx_job(3, 31, seg, 0x71000, passes=[True]))
    harness.pending_aborts.append(harness.jobs[-1])
    await harness.finish()
    assert_slot(await harness.slot_info(31), SLOT_HELD, 1, seg)


@cocotb.test()
async def j0_j1_j2_same_slot(dut):
    """J1 combines J0's write-back although J2 takes a new generation on the slot behind it."""
    harness = await start(dut, seed=8)
    seg = seg_of(*MEDIUM)
    j0 = harness.add_job(new_job(0, 5, seg, 0x90000, decode_cycles=900))
    j1 = harness.add_job(retx_job(1, 5, seg, 0x90000))
    j2 = harness.add_job(new_job(2, 5, seg, 0x90000))
    harness.hold_jobend.add(0)
    await harness.run(lambda: j2.blocks[0].rob is not None)
    assert not j0.blocks[0].done, "J2 dispatched after J0 finished decoding"
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    check_block(j1.blocks[0], prev_h=h0, combined=1)
    h2 = check_block(j2.blocks[0])
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 2], harness.gens
    # write-backs of one region land in dispatch order, so J2's is last
    check_region(harness, j2.blocks[0], h2)
    assert_slot(await harness.slot_info(5), SLOT_HELD, 2, seg)


@cocotb.test()
async def slot_clear(dut):
    """A software clear empties the slot and drops a later retire of the old generation."""
    harness = await start(dut, seed=9)
    seg = seg_of(*SMALL)
    job = harness.add_job(new_job(0, 40, seg, 0xA0000, decode_cycles=300))
    await harness.run(lambda: job.blocks[0].h is not None)
    harness.pending_clears.append(40)
    await harness.finish()
    assert_slot(await harness.slot_info(40), SLOT_EMPTY, 2)
    again = harness.add_job(retx_job(1, 40, seg, 0xA0000))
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
    _, h0 = await written(harness, 0, 51, seg, 0xC0000)

    slow = harness.add_job(new_job(1, 50, seg, 0xB0000, decode_cycles=1500))
    # the region ends where the next one starts, so the ranges touch without overlapping
    beside = harness.add_job(new_job(2, 52, seg, 0xB0000 + seg.harq_bytes))
    other = harness.add_job(retx_job(3, 51, seg, 0xC0000))
    await harness.finish()
    check_block(other.blocks[0], prev_h=h0, combined=1)
    assert other.blocks[0].last_fill_cycle < slow.blocks[0].done_cycle, "combining block waited for another region"
    assert beside.blocks[0].released


@cocotb.test()
async def reader_after_adjacent_writeback(dut):
    """A combining block whose region starts where an older write-back ends reads without waiting."""
    harness = await start(dut, seed=17)
    seg = seg_of(*SMALL)
    base = 0xE0000
    _, h0 = await written(harness, 0, 71, seg, base + seg.harq_bytes)

    slow = harness.add_job(new_job(1, 70, seg, base, decode_cycles=1500))
    reader = harness.add_job(retx_job(2, 71, seg, base + seg.harq_bytes))
    await harness.finish()
    check_block(reader.blocks[0], prev_h=h0, combined=1)
    assert reader.blocks[0].last_fill_cycle < slow.blocks[0].done_cycle, (
        f"read of [{base + seg.harq_bytes:#x}, ...) held behind the write-back of [{base:#x}, "
        f"{base + seg.harq_bytes:#x}): last fill at {reader.blocks[0].last_fill_cycle}, "
        f"older block done at {slow.blocks[0].done_cycle}")


async def reader_behind_writeback(dut, seed, slot, base, third):
    """J0 writes back slowly, J1 combines behind it and a third job is dispatched meanwhile."""
    harness = await start(dut, seed=seed)
    seg = seg_of(*MEDIUM)
    j0 = harness.add_job(new_job(0, slot, seg, base, decode_cycles=900))
    j1 = harness.add_job(retx_job(1, slot, seg, base))
    j2 = third(harness, seg)
    harness.hold_jobend.add(0)
    await harness.run(lambda: j2.blocks[0].rob is not None)
    assert not j0.blocks[0].done, "the third job was dispatched after J0 finished decoding"
    return harness, j0, j1, j2


@cocotb.test()
async def younger_abort_behind_reader(dut):
    """An abort of a younger job on the slot does not clear the bitmap under a waiting reader."""
    harness, j0, j1, j2 = await reader_behind_writeback(
        dut, 11, 60, 0xD0000, lambda h, seg: h.add_job(retx_job(2, 60, seg, 0xD0000)))
    harness.pending_aborts.append(j2)
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    h1 = check_block(j1.blocks[0], prev_h=h0, combined=1)
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 1], harness.gens
    check_region(harness, j1.blocks[0], h1)
    assert_slot(await harness.slot_info(60), SLOT_INVALID, 1)


@cocotb.test()
async def younger_soft_error_behind_reader(dut):
    """A soft-bit error of a younger block on the slot invalidates it only after the reader decided."""
    harness, j0, j1, j2 = await reader_behind_writeback(
        dut, 12, 61, 0xD8000, lambda h, seg: h.add_job(retx_job(2, 61, seg, 0xD8000), sum_errs=[True]))
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    h1 = check_block(j1.blocks[0], prev_h=h0, combined=1)
    check_block(j2.blocks[0], prev_h=h1, bus=1, combined=1)
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 1], harness.gens
    assert_slot(await harness.slot_info(61), SLOT_INVALID, 1)


@cocotb.test()
async def mismatched_job_behind_reader(dut):
    """A younger combining job of another size restarts behind the reader, not ahead of it."""
    other = seg_of(*OTHER)
    harness, j0, j1, j2 = await reader_behind_writeback(
        dut, 13, 62, 0xE0000, lambda h, seg: h.add_job(retx_job(2, 62, other, 0xE0000)))
    harness.hold_jobend.clear()
    await harness.finish()

    h0 = check_fill(j0.blocks[0])
    check_block(j1.blocks[0], prev_h=h0, combined=1)
    h2 = check_block(j2.blocks[0], restarted=1)
    assert [harness.gens[j][0] for j in range(3)] == [1, 1, 2], harness.gens
    check_region(harness, j2.blocks[0], h2)
    assert_slot(await harness.slot_info(62), SLOT_HELD, 2, other)


@cocotb.test()
async def clear_while_reader_waits(dut):
    """A clear reaches a reader still waiting at the read stage, which then restarts."""
    harness = await start(dut, seed=14)
    seg = seg_of(*MEDIUM)
    j0 = harness.add_job(new_job(0, 63, seg, 0xF0000, decode_cycles=900))
    j1 = harness.add_job(retx_job(1, 63, seg, 0xF0000))
    await harness.run(lambda: j1.blocks[0].rob is not None)
    waited = harness.cycle + 20
    await harness.run(lambda: harness.cycle >= waited)
    assert not j0.blocks[0].done, "J0 finished before the clear"
    harness.pending_clears.append(63)
    await harness.finish()

    check_fill(j0.blocks[0])
    h1 = check_block(j1.blocks[0], restarted=1)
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
    first, h0 = await written(harness, 0, 42, seg, 0x78000)

    single = harness.add_job(retx_job(1, 42, seg, 0x78000, passes=[True]))
    pair_seg = seg_of(*TWO_BLOCKS)
    pair = harness.add_job(new_job(2, 43, pair_seg, 0x7A000, passes=[False, False]))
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
    first = harness.add_job(new_job(6, 30, seg, base, passes=[False, False]))
    await harness.finish()
    h = [check_fill(block) for block in first.blocks]

    # slots 31 and 32 are still INVALID from reset
    lost = harness.add_job(retx_job(7, 31, seg_of(*SMALL), 0x70000))
    again = harness.add_job(retx_job(8, 30, seg, base, passes=[False, False]))
    fresh = harness.add_job(retx_job(9, 32, seg, 0x80000, passes=[False, False]))
    await harness.finish()

    check_block(lost.blocks[0], restarted=1)
    for block in again.blocks:
        check_block(block, prev_h=h[block.r], combined=1)
    for block in fresh.blocks:
        check_block(block, restarted=1)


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
    writers = [harness.add_job(new_job(j, j, seg, 0x10000 + 0x1000 * j)) for j in range(32)]
    # each retransmission waits at the read stage behind its writer's held write-back
    readers = [harness.add_job(retx_job(32 + j, j, seg, 0x10000 + 0x1000 * j)) for j in range(16)]
    plain = harness.add_job(new_job(48, 0, seg, 0, harq_en=False))
    late = harness.add_job(new_job(49, 60, seg, 0x80000))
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
        h1 = check_block(reader.blocks[0], prev_h=check_fill(writer.blocks[0]), combined=1)
        check_region(harness, reader.blocks[0], h1)
        assert min(region_reads(harness, reader.blocks[0])) > region_writes(harness, writer.blocks[0])[0]
    for writer in writers[16:]:
        check_region(harness, writer.blocks[0], check_fill(writer.blocks[0]))
    check_region(harness, late.blocks[0], check_fill(late.blocks[0]))
    check_fill(plain.blocks[0])


@cocotb.test()
async def hazard_room_last_entry(dut):
    """With 63 entries held by write-backs, a new-data block that needs only the last free
    entry is accepted without waiting for a retire."""
    harness = await start(dut, seed=32, pack_slots=8)
    seg = seg_of(*SMALL)
    writers = [harness.add_job(new_job(j, j, seg, 0x10000 + 0x800 * j)) for j in range(HAZ_ENTRIES - 1)]
    last = harness.add_job(new_job(HAZ_ENTRIES - 1, HAZ_ENTRIES - 1, seg, 0x10000 + 0x800 * (HAZ_ENTRIES - 1)))
    assert writers[0].blocks[0].size <= 0x800
    assert sum(entries_of(job) for job in writers) == HAZ_ENTRIES - 1 and entries_of(last) == 1
    harness.hold_wb |= {job.job for job in writers}

    # once every block ahead is filled the stage queue is empty and only the pool can hold the
    # block back. It gets 100 cycles of margin, and no entry retires while the write-backs are held.
    ahead = [job.blocks[0] for job in writers]

    def dispatched():
        return last.blocks[0].rob is not None

    await harness.run(lambda: dispatched() or all(block.h is not None for block in ahead), limit=50_000)
    drained = harness.cycle
    await harness.run(lambda: dispatched() or harness.cycle >= drained + 100)
    assert all(block.rob is not None for block in ahead), "blocks ahead not dispatched"
    assert dispatched(), (f"block refused for {last.blocks[0].refused} cycles with one entry free,"
                          f" {harness.cycle - drained} of them after the blocks ahead were filled")
    assert not harness.release_log, "a write-back retired while held"

    harness.hold_wb.clear()
    await harness.finish()
    assert last.blocks[0].dispatch_cycle < min(cycle for cycle, _, _ in harness.release_log)
    for job in writers + [last]:
        check_region(harness, job.blocks[0], check_block(job.blocks[0]))


async def lane_slot_rounds(dut, seed, pack_slots):
    """Two rounds of eight one-block jobs in packs, the second reading what the first writes."""
    harness = await start(dut, seed=seed, pack_slots=pack_slots)
    seg = seg_of(*SMALL)
    first = [harness.add_job(new_job(j, 20 + j, seg, 0x40000 + 0x800 * j, decode_cycles=300)) for j in range(8)]
    second = [harness.add_job(retx_job(8 + j, 20 + j, seg, 0x40000 + 0x800 * j)) for j in range(8)]
    await harness.finish()

    # blocks of one pack share the reorder slot in their own lane slots
    for pack in harness.packs:
        assert [block.lane_slot for block in pack.blocks] == list(range(len(pack.blocks)))
        assert len({block.rob for block in pack.blocks}) == 1
    assert max(len(pack.blocks) for pack in harness.packs) == pack_slots
    for writer, reader in zip(first, second):
        h1 = check_block(reader.blocks[0], prev_h=check_block(writer.blocks[0]), combined=1)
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


async def random_order(dut, seed, pack_slots, stall=0.1, formats=((0, 0),)):
    """Random one-block jobs on six slots in packs, each block against the sequential model,
    each slot in a storage format and scale of its own."""
    rng = random.Random(seed)
    harness = await start(dut, seed=seed, pack_slots=pack_slots, stall=stall)
    sizes = [seg_of(*rng.choice((SMALL, MEDIUM))) for _ in range(6)]
    stores = [formats[slot % len(formats)] for slot in range(6)]
    jobs = []
    started = set()
    for j in range(40):
        slot = rng.randrange(6)
        fmt, scale = stores[slot]
        if rng.random() < 0.15:
            jobs.append(harness.add_job(new_job(j, slot, sizes[slot], 0, harq_en=False,
                                                decode_cycles=rng.randint(20, 400))))
            continue
        new_data = slot not in started or rng.random() < 0.3
        started.add(slot)
        jobs.append(harness.add_job(new_job(j, slot, sizes[slot], 0x80000 + 0x4000 * slot, new_data=new_data,
                                            fmt=fmt, scale=scale, decode_cycles=rng.randint(20, 400))))
    await harness.finish(limit=400_000)

    last = {}
    for job in jobs:
        block = job.blocks[0]
        if not job.harq_en:
            check_block(block)
            continue
        prev = None if job.new_data else last[job.slot]
        last[job.slot] = check_block(block, prev_h=prev, combined=int(not job.new_data))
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


# compressed soft buffers


def random_codes(rng, block, junk_padding=True):
    """A buffer of random codes for the block's region, the most negative code included, with
    nonzero codes after Ncb where the rule has zeros, so that a code that crosses into the next
    block shows."""
    job, ncb = block.job, block.seg.ncb
    limit = code_max(job.fmt)
    codes = [rng.randint(-limit - 1, limit) for _ in range(ncb)]
    count = units(ncb, job.fmt) * FORMATS[job.fmt][1] - ncb
    padding = [rng.choice((-1, 1)) * rng.randint(1, limit) for _ in range(count)] if junk_padding else None
    return pack(codes, job.fmt, ncb, padding)


async def writers_then_readers(harness, specs, base, slot_base=100, first_job=0):
    """A new-data job on each (segment, format, scale), run to its end with its region
    checked; then the same jobs as back-to-back retransmissions, not yet run."""
    writers = []
    address = base
    for index, (seg, fmt, scale) in enumerate(specs):
        writers.append(harness.add_job(new_job(first_job + index, slot_base + index, seg, address, fmt=fmt,
                                               scale=scale)))
        address += writers[-1].blocks[0].size
    await harness.finish()
    for job in writers:
        check_region(harness, job.blocks[0], check_block(job.blocks[0]))
    readers = [harness.add_job(retx_job(first_job + len(specs) + index, job.slot, job.seg, job.harq_addr,
                                        fmt=job.fmt, scale=job.scale)) for index, job in enumerate(writers)]
    return writers, readers


@cocotb.test()
async def stream_rate(dut):
    """Combining streams 64 positions a cycle in every format: a largest block (Ncb = 25,344)
    combines with no stall anywhere, and its fill beats must leave one a cycle."""
    harness = await start(dut, seed=61, stall=0)
    seg = seg_of(*LARGEST)
    specs = [(seg, 0, 0), (seg, 1, 1), (seg, 2, 2)]
    rates = {}
    for index, (_, fmt, scale) in enumerate(specs):
        _, readers = await writers_then_readers(harness, [specs[index]], 0x40000, slot_base=110 + index,
                                                first_job=2 * index)
        block = readers[0].blocks[0]
        raw = random_codes(harness.rng, block)
        harness.store(block, raw)
        await harness.finish()
        stored = stored_values(raw, fmt, scale, seg.ncb)
        check_block(block, stored=stored, combined=1)
        cycles = block.last_fill_cycle - block.first_fill_cycle + 1
        rates[fmt] = block.groups / cycles
        dut._log.info(f"format {fmt}: {block.groups} groups in {cycles} cycles, {rates[fmt]:.3f} a cycle")
    for fmt, rate in rates.items():
        assert rate >= 0.99, f"format {fmt} streams {rate:.3f} groups a cycle"


@cocotb.test()
async def gearbox_restart(dut):
    """Back-to-back combining blocks in formats 1 and 2 whose Ncb is not a multiple of the
    unit: each block starts clean and no padding code of one block reaches the next."""
    harness = await start(dut, seed=62)
    sizes = [seg_of(*SMALL)] + [seg_of(*size) for size in UNEVEN]
    specs = [(seg, fmt, fmt) for seg in sizes for fmt in (1, 2)]
    _, readers = await writers_then_readers(harness, specs, 0x10000)
    stored = []
    for job in readers:
        block = job.blocks[0]
        raw = random_codes(harness.rng, block)
        harness.store(block, raw)
        stored.append(stored_values(raw, job.fmt, job.scale, job.seg.ncb))
    await harness.finish()
    for job, values in zip(readers, stored):
        check_block(job.blocks[0], stored=values, combined=1)
    gaps = [b.blocks[0].dispatch_cycle - a.blocks[0].dispatch_cycle for a, b in zip(readers, readers[1:])]
    assert max(gaps) < 40, f"retransmissions not dispatched back to back: {gaps}"


@cocotb.test()
async def read_error_straddle(dut):
    """In format 1 a read error clears every position with a bit in the failed beat, the
    straddling positions 85 and 170 of a unit in both beats they touch, and an error on a beat
    that holds only padding flags the block and clears nothing."""
    harness = await start(dut, seed=63)
    seg = seg_of(*SMALL)
    # beats 1 and 3 hold positions 85 to 170 and 256 to 341, beat 2 170 to 255, beat 17 only padding
    failures = [(1,), (2,), (3, 5), (17,), ()]
    specs = [(seg, 1, 2)] * len(failures)
    _, readers = await writers_then_readers(harness, specs, 0x20000)
    stored = []
    for job, failed in zip(readers, failures):
        block = job.blocks[0]
        block.failed_beats = failed
        raw = random_codes(harness.rng, block)
        harness.store(block, raw)
        for beat in failed:
            harness.mem.read_errors.append((block.region + 64 * beat, block.region + 64 * beat + 64))
        stored.append(stored_values(raw, 1, 2, seg.ncb, failed))
    assert 85 in failed_positions(1, 1) and 170 in failed_positions(1, 1) and 170 in failed_positions(1, 2)
    await harness.finish()
    harness.mem.read_errors.clear()

    for job, failed, values in zip(readers, failures, stored):
        check_block(job.blocks[0], stored=values, rd=int(bool(failed)), combined=1)
        state = SLOT_INVALID if failed else SLOT_HELD
        record = None if failed else seg
        assert_slot(await harness.slot_info(job.slot), state, 1, record, fmt=1, scale=2)


@cocotb.test()
async def restart_on_format_change(dut):
    """A retransmission whose slot record has another format or scale restarts, one with the
    same combines: scale 1 to 2 in format 1, then format 2, then format 0, each change
    dispatched while the older write-back is in flight."""
    harness = await start(dut, seed=64)
    seg = seg_of(*SMALL)
    base = 0x30000
    steps = [(1, 1, True), (1, 2, False), (2, 2, False), (2, 2, False), (0, 3, False), (0, 0, False)]
    jobs = [harness.add_job(Job(job=j, slot=120, seg=seg, harq_addr=base, new_data=new_data, fmt=fmt,
                                scale=scale, decode_cycles=300))
            for j, (fmt, scale, new_data) in enumerate(steps)]
    await harness.finish()

    h0 = check_block(jobs[0].blocks[0])
    h1 = check_block(jobs[1].blocks[0], restarted=1)
    h2 = check_block(jobs[2].blocks[0], restarted=1)
    h3 = check_block(jobs[3].blocks[0], prev_h=h2, combined=1)
    h4 = check_block(jobs[4].blocks[0], restarted=1)
    h5 = check_block(jobs[5].blocks[0], prev_h=h4, combined=1)
    assert [harness.gens[j][0] for j in range(6)] == [1, 2, 3, 3, 4, 4], harness.gens
    for older, younger in zip(jobs, jobs[1:]):
        assert younger.blocks[0].dispatch_cycle < older.blocks[0].done_cycle, "dispatched after the older decode"
    check_region(harness, jobs[5].blocks[0], h5)
    assert_slot(await harness.slot_info(120), SLOT_HELD, 4, seg, fmt=0, scale=0)
    del h0, h1, h3


@cocotb.test()
async def format0_scale_field(dut):
    """Format 0 takes the scale as 0: a retransmission with another scale field combines, and
    the record shows scale 0."""
    harness = await start(dut, seed=65)
    seg = seg_of(*MEDIUM)
    first, h0 = await written(harness, 0, 121, seg, 0x38000, scale=5)
    check_region(harness, first.blocks[0], h0)
    assert_slot(await harness.slot_info(121), SLOT_HELD, 1, seg)
    second = harness.add_job(retx_job(1, 121, seg, 0x38000, scale=0))
    third = harness.add_job(retx_job(2, 121, seg, 0x38000, scale=7))
    await harness.finish()
    h1 = check_block(second.blocks[0], prev_h=h0, combined=1)
    h2 = check_block(third.blocks[0], prev_h=h1, combined=1)
    check_region(harness, third.blocks[0], h2)
    assert_slot(await harness.slot_info(121), SLOT_HELD, 1, seg)


@cocotb.test()
async def compressed_every_scale(dut):
    """Each format and scale written back and combined, filler positions included, in
    regions that cross a 64 KB boundary."""
    harness = await start(dut, seed=66)
    seg = seg_of(*SMALL)
    specs = [(seg, 0, 0)] + [(seg, fmt, scale) for fmt in (1, 2) for scale in range(SCALE_MAX + 1)]
    writers, readers = await writers_then_readers(harness, specs, 0x4F000)
    assert any(job.blocks[0].region < 0x50000 < job.blocks[0].region + job.blocks[0].size for job in writers)
    await harness.finish()
    for writer, reader in zip(writers, readers):
        h1 = check_block(reader.blocks[0], prev_h=check_fill(writer.blocks[0]), combined=1)
        check_region(harness, reader.blocks[0], h1)
        fmt, scale = reader.fmt, scale_of(reader.fmt, reader.scale)
        assert_slot(await harness.slot_info(reader.slot), SLOT_HELD, 1, seg, fmt=fmt, scale=scale)


@cocotb.test()
async def backpressure_formats(dut):
    """Random jobs in every format, with 30% stalls on every AXI channel and every stream."""
    await random_order(dut, 67, 4, stall=0.3, formats=((1, 1), (2, 2), (0, 0), (1, 4), (2, 0), (0, 0)))


# a clear reaches the software view this many cycles after the slot table takes it
CLEAR_SHOW = 5
SLOT_CLEARS = 4
SWEEP = 256
GEN_MASK = 0x7F


class ClearWatch(ViewWatch):
    """Clears issued, taken by the slot table and answered, besides the view.

    The take is read inside the unit (``clear_take``), since the answer is defined from it. At
    each answer the view of a slot selected for the last three cycles must be EMPTY at a
    generation from the count of that slot's clears up to the answered one to the count of
    those taken before the answer's cycle.
    """

    def __init__(self, dut):
        self.released = None
        self.issued = []
        self.takes = []
        self.dones = []
        self.gens = {}
        super().__init__(dut)

    def unanswered(self):
        return len(self.issued) - len(self.dones)

    def in_reset(self):
        self.released = None

    def sample(self, now):
        dut = self.dut
        if self.released is None:
            self.released = now
        if int(dut.slot_clear.value):
            self.issued.append((now, int(dut.slot_clear_slot.value)))
        if int(dut.dut.clear_take.value):
            self.takes.append((now, int(dut.dut.clear_slot.value)))
        if int(dut.slot_clear_done.value):
            self.dones.append(now)

    def check(self, start_gens=None):
        """Every issued clear taken in order and answered CLEAR_SHOW cycles later, the view holding it."""
        errors = []
        if [slot for _, slot in self.takes] != [slot for _, slot in self.issued]:
            errors.append(f"slots taken {[slot for _, slot in self.takes]}, issued "
                          f"{[slot for _, slot in self.issued]}")
        if self.dones != [cycle + CLEAR_SHOW for cycle, _ in self.takes]:
            errors.append(f"answers in cycles {self.dones}, takes in {[cycle for cycle, _ in self.takes]}")
        gens = dict(start_gens or {})
        for number, (take, slot) in enumerate(self.takes):
            gens[slot] = gens.get(slot, 0) + 1
            done = take + CLEAR_SHOW
            if not self.viewing(slot, done):
                continue
            latest = gens[slot] + sum(1 for cycle, other in self.takes[number + 1:] if other == slot and cycle < done)
            state, gen, valid, c, ncb = self.views[done]
            if state != SLOT_EMPTY or (valid, c, ncb) != (0, 0, 0) \
                    or not any(gen == count & GEN_MASK for count in range(gens[slot], latest + 1)):
                errors.append(f"clear {number} of slot {slot} answered in cycle {done} with the view "
                              f"{STATE_NAMES[state]} generation {gen} record {(valid, c, ncb)}, expected EMPTY at "
                              f"generation {gens[slot]} to {latest}")
        self.gens = gens
        return errors


@cocotb.test()
async def slot_clear_answer(dut):
    """Each clear is answered CLEAR_SHOW cycles after the slot table takes it, with the view on
    the slot already EMPTY at the new generation: alone, back to back on four slots, and in a
    stream behind the slot operations of running jobs."""
    harness = await start(dut, seed=21)
    watch = ClearWatch(dut)

    async def cycles(count):
        target = harness.cycle + count
        await harness.run(lambda: harness.cycle >= target)

    async def clears(slots, sel):
        dut.slot_sel.value = sel
        await cycles(4)
        harness.pending_clears += slots
        await harness.run(lambda: not harness.pending_clears and not watch.unanswered())
        await cycles(8)

    for slot in (3, 77, 255, 3, 0):
        await clears([slot], slot)
    await clears([10, 11, 12, 13], 12)
    await clears([10, 11, 12, 13], 10)

    # a stream of clears of slot 21 while two-block jobs on slot 20 take the table for their
    # decisions, retires and ends, so that some clears wait behind them
    seg = seg_of(*TWO_BLOCKS)
    jobs = [harness.add_job(new_job(0, 20, seg, 0x4000, decode_cycles=60)),
            harness.add_job(retx_job(1, 20, seg, 0x4000, decode_cycles=30))]
    dut.slot_sel.value = 21
    while not all(block.done for job in jobs for block in job.blocks):
        if not harness.pending_clears and watch.unanswered() < SLOT_CLEARS - 1:
            harness.pending_clears.append(21)
        await cycles(1)
    await harness.finish()
    await harness.run(lambda: not watch.unanswered())

    errors = watch.check()
    delays = {take[0] - issue[0] for issue, take in zip(watch.issued, watch.takes)}
    dut._log.info("%d clears, %d cycles from the pulse to the take", len(watch.takes), max(delays))
    assert not errors, "\n".join(errors[:10])
    assert len(watch.takes) >= 20 and max(delays) > min(delays), "no clear waited behind another operation"
    for slot, count in watch.gens.items():
        if slot == 20:
            continue
        assert_slot(await harness.slot_info(slot), SLOT_EMPTY, count & GEN_MASK)
    h = [check_block(block) for block in jobs[0].blocks]
    for block in jobs[1].blocks:
        check_block(block, prev_h=h[block.r], combined=1)
    assert_slot(await harness.slot_info(20), SLOT_HELD, 1, seg)


@cocotb.test()
async def clears_in_reset_sweep(dut):
    """Clears written in the slot table's sweep after reset, at most four unanswered, are all
    applied in order after it."""
    harness = Harness(dut, seed=22)
    watch = ClearWatch(dut)
    order = [5, 9, 5, 200, 5, 9, 31, 5, 200, 77, 5, 5]
    dut.slot_sel.value = 5
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    pending = list(order)
    in_sweep = 0
    while pending or watch.unanswered():
        await RisingEdge(dut.clk)
        dut.slot_clear.value = 0
        if pending and watch.released is not None and watch.unanswered() < SLOT_CLEARS \
                and watch.cycle >= watch.released + 2:
            dut.slot_clear.value = 1
            dut.slot_clear_slot.value = pending.pop(0)
            in_sweep += int(watch.cycle < watch.released + SWEEP)
        assert watch.cycle < 2000, "watchdog: clears not answered"
    dut.slot_clear.value = 0
    for _ in range(8):
        await RisingEdge(dut.clk)

    errors = watch.check()
    first = watch.takes[0][0] - watch.released
    dut._log.info("%d clears written in the sweep, the first taken %d cycles after reset", in_sweep, first)
    assert not errors, "\n".join(errors[:10])
    assert in_sweep == SLOT_CLEARS, f"{in_sweep} clears written in the sweep"
    assert SWEEP <= first < SWEEP + 20, f"first clear taken {first} cycles after reset"
    assert len(watch.dones) == len(order)
    for slot in sorted(set(order)):
        assert_slot(await harness.slot_info(slot), SLOT_EMPTY, order.count(slot))
    assert_slot(await harness.slot_info(6), SLOT_INVALID, 0)


# The state of a job end shows on the view 7 cycles after the header's write response, of
# which the output unit's response register and the top's register take two on the way here.
JOBEND_SHOW = 7 - 2
# write bursts that can wait for their responses
WRITE_BURSTS = 32


@cocotb.test()
async def jobends_during_retires(dut):
    """Job ends arrive back to back while held write-backs retire one a cycle: every job end
    is applied, each shown JOBEND_SHOW cycles after it arrives, and the slot of a passing job
    reads DONE."""
    harness = await start(dut, seed=24, stall=0, pack_slots=8)
    watch = JobEndWatch(dut)
    seg = seg_of(*UNEVEN[2])
    base, size = 0x20000, 0x200
    # jobs 0 to 23 end during the retires, three in four of them passing; every failing job,
    # 24 to 49 included, is written back in one burst whose response is held, 32 bursts in all
    jobs = [harness.add_job(new_job(j, 40 + j, seg, base + size * j, passes=[j < 24 and j % 4 != 2]))
            for j in range(50)]
    failing = [job for job in jobs if not job.passes[0]]
    assert len(failing) == WRITE_BURSTS
    end = base + size * len(jobs)
    assert jobs[0].blocks[0].beats <= 16 and jobs[0].blocks[0].size <= size
    harness.mem.b_hold.append((base, end))
    harness.hold_jobend |= {job.job for job in jobs}

    # every block decoded, the passing ones cancelled and released, the failing ones held at B
    await harness.run(lambda: harness.mem.held(base, end) == len(failing)
                      and len(harness.release_log) == len(jobs) - len(failing), limit=100_000)
    watched = jobs[9]
    dut.slot_sel.value = watched.slot
    harness.mem.release(base, end)
    await harness.run(lambda: len(watch.responses) >= 2)
    harness.hold_jobend.clear()
    await harness.finish()

    first, last = watch.responses[0], watch.responses[-1]
    assert watch.responses == list(range(first, last + 1)), f"write responses in cycles {watch.responses}"
    ends = [watch.ends[job.job] for job in jobs[:24]]
    assert ends == list(range(ends[0], ends[0] + 24)), f"job ends in cycles {ends}"
    assert first < ends[0] and ends[-1] < last, f"job ends {ends[0]} to {ends[-1]}, responses {first} to {last}"
    arrived = watch.ends[watched.job]
    shown = watch.shown(watched.slot, SLOT_DONE, arrived)
    assert shown == arrived + JOBEND_SHOW, f"job end in cycle {arrived} shown in cycle {shown}"

    for job in jobs:
        block = job.blocks[0]
        h = check_block(block)
        if not job.passes[0]:
            check_region(harness, block, h)
        assert_slot(await harness.slot_info(job.slot), SLOT_DONE if job.passes[0] else SLOT_HELD, 1, seg)
