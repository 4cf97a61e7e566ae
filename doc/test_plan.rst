Test plan
=========

Expected values come from the reference model in ``dv/btmodel``, written from the
specification alone, or from py3gpp as an independent implementation. Every test runs on
fixed seeds with a cycle watchdog and assertions enabled. The top-level tests run the
full-size ``bt_top`` in ``tb_top`` with memory models of 300-cycle latency and 10% random
stalls on every AXI channel, unless a test says otherwise.

Unit benches
------------

==================================== =================================================== ==========
Bench                                Content                                             Findings
==================================== =================================================== ==========
``dv/unit/common``                   FIFOs, register slice, arbiter, divider, CRC and
                                     RAM wrappers against Python references
``dv/unit/bg_pkg``                   every entry of the base-graph package against
                                     py3gpp's tables
``dv/unit/model``                    model against py3gpp: segmentation, rate recovery,
                                     CRCs, decoding of encoded blocks, and the ring head
                                     and abort look-up model across enables
``dv/unit/jobq``                     segmentation and range checks against the model,
                                     fetch, priorities, aging, abort look-up
                                     ``test_read_reports`` read reports, restarts swept
``dv/unit/ingest``                   soft-bit reads, alignment, 4 KB splits, errors,
                                     sustained rate
``dv/unit/rrec``                     rate recovery against py3gpp and the model, every   R5, R6
                                     Qm and RV, limited buffer, three-segment runs,
                                     word forwarding, stalls
``dv/unit/harq``                     combining and write-back against the model, slot    R1 to R4,
                                     rules, errors, ordering cases of the HARQ models,   R8, D1
                                     a block accepted into the last free hazard entry
                                     ``slot_clear_answer`` answer 5 cycles after take
                                     ``clears_in_reset_sweep`` clears held by the sweep
``dv/unit/dec``                      decoder bit-true against the model, every lifting   R7, R11,
                                     set including Zc 2 to 6 and 384, normalization      D2
                                     modes, early termination, limits, abort,
                                     abort of a waiting block behind a block that
                                     stops in mid-pass, iteration time
``dv/unit/load``, ``dv/unit/chk``    input-buffer placement and read-out, CRC and
                                     packing
``dv/unit/out``                      drain order, output packing, transport-block CRC,   D4
                                     status words, header after data responses
``dv/unit/csr``                      register map, reset values, PSLVERR, doorbell       D3
                                     errors, interrupt coalescing and ordering
                                     ``test_slot_cmd_wait`` SLOT_CMD held at four clears
                                     ``test_slot_view_wait`` view reads wait for answers
                                     ``test_ring_periods`` earlier jobs over two enables
                                     ``test_earlier_write_error`` earlier job halts ring
                                     ``test_head_write_at_enable`` head write at enable
==================================== =================================================== ==========

The csr and enc_csr peers keep a model of each ring's periods, head and head write-back
(``dv/env/csr_bench.py``), against which every head write of every test is checked, and the
csr peer expects the wait states of ``SLOT_CMD``, ``SLOT_INFO`` and ``SLOT_RECORD`` from the
clears it has answered. The jobq and enc_jobq benches check every descriptor read report of
every test against a model of the reads (``dv/env/desc_reads.py``).

``test_head_write_at_enable`` of the csr and enc_csr benches disables a ring with its head
write-back kept on and has a job complete at offsets of -4 to +1 cycles from the access
phase of the write that enables it again. At -1 the head write is taken in the enable's
cycle. Its response must set no completion bit, because no job of the new period has
completed.

Top-level tests
---------------

``make test`` runs every top-level test but the long ones marked perf, which ``make perf`` runs.
``make test-sim2`` runs every top-level test of ``make test`` on the second simulator.

========================================== ========================================================== ========
Test                                       Content                                                    Findings
========================================== ========================================================== ========
``test_smoke``                             one noise-free block on base graph 2 decodes to its
                                           transmitted bits
``test_random_jobs``                       small lifting sizes chosen at run time, both base
                                           graphs, C = 1 and C > 1, every Qm, layers 1 to 4,
                                           RV 0 to 3, limited buffer, noise that fails some
                                           blocks, on four rings, then retransmissions of the
                                           HARQ jobs at other RVs and modulations
``test_large_blocks`` (perf)               Zc = 384 blocks on both base graphs, C = 2, and one
                                           combined retransmission
``test_rings_interleaved``                 four rings, priority while a twelve-block job holds the
                                           cores, aging of a ring 0 head, completion order
``test_harq_multiblock``                   C = 2 at RV0 with one block passing, then RV2              R8
                                           combining both, HARQ memory against the model
``test_harq_retx_behind_writeback``        a retransmission behind a slow write-back and two          R1
                                           combining jobs on other slots whose reads exceed the
                                           landing buffer, HARQ reads in dispatch order
``test_harq_slot_reuse``                   slot reused with another size while the older              R2
                                           write-back is in flight, then a retransmission
``test_harq_mismatch``                     mismatched retransmission, then a matching one             R3
``test_harq_newdata_behind_retx``          new-data job dispatched behind a waiting                   D1
                                           retransmission of the same slot
``test_abort_stages``                      abort before fetch, queued, in the front end, in a         R4
                                           core, after completion
``test_harq_write_error``                  write error response, slot INVALID, HARQ_ERR and           R4, R10
                                           the interrupt, for C = 1 and C = 2
``test_errors``                            descriptor range errors, soft-bit read, descriptor
                                           read and output write errors, doorbell errors,
                                           PSLVERR and write strobes
``test_irq_after_head_write``              slow head write, interrupt only after its response,        D3
                                           and after the header's without head write-back
``test_header_after_data``                 output data responses delayed, header after them           D4
``test_reset_mid_traffic``                 reset with jobs in flight, quiet ports in reset, APB
                                           read and write in the first cycle after reset, reset
                                           values, then a clean job and a restarted one
``test_throughput`` (perf)                 48 blocks of K = 8448 at eight iterations, half at RV2  R9
                                           with HARQ reads, cores busy fraction
``test_irq_coalescing``                    ``IRQ_COUNT`` of 3 with head write-back and 2 without,     D3
                                           ``IRQ_TIMER`` alone, a count and a timer together,
                                           every rise after the response that completes the count
``test_core_counters``                     per-core counters one block at a time, sums over cores
                                           under parallel traffic, ``CNT_CTRL`` while every core
                                           decodes
``test_slot_inspection``                   ``SLOT_SEL``, ``SLOT_INFO`` and ``SLOT_RECORD`` with a
                                           limited buffer, clears of an idle and of a decoding
                                           slot, retransmissions that restart
``test_harq_abort_writeback_after_header`` abort found while the write-back is held past the
                                           header, slot INVALID at job end, write-back still lands
``test_harq_clear_before_read_stage``      slot clear while a retransmission and a new-data job       D1
                                           of the slot wait ahead of the read stage
``test_abort_after_header``                abort swept across the header write, retransmissions
                                           that combine exactly where the abort found nothing
``test_abort_at_handover``                 abort swept in one-cycle steps across the end of a
                                           block's decode and its handover
``test_requests_meet_registers``           rows of the interface chapter's table of requests that
                                           meet, see below
``test_requests_meet_harq``                the same, for the HARQ rows
``test_random_mixed``                      random jobs with aborts, descriptor, soft-bit, HARQ read,
                                           HARQ write and output errors, slot clears and a reset
``test_bg1_smallest_lifting``              base graph 1 jobs of A = 24, which segment to Zc = 2: a
                                           noise-free job, a failing new-data job and its combined
                                           retransmission, and a limited buffer of Ncb = 96 at RV 3
``test_harq_read_error``                   error response on one beat of a HARQ read, for C = 1 and
                                           on block 1 of C = 2, harq_rd_err in the block word and
                                           header, the zeroed beat in the write-back, slot INVALID,
                                           no HARQ_ERR, then a retransmission that restarts
``test_head_write_error``                  error response on a ring head write, the header as
                                           written, ring halted with wr_err, the ring error
                                           interrupt, a job fetched before the error that still
                                           completes, no fetch while halted, and a job after the
                                           ring is enabled again
``test_reset_quiet_ports``                 reset asserted half a cycle after an edge while a HARQ
                                           write address or an output write beat is held and an
                                           APB access phase is open, every output quiet from then
                                           on, slots INVALID, then jobs against the model
``test_cores_finish_together``             an aborted block's done and a decoded block's offered in
                                           one cycle, one ``BLOCKS`` count on each core
``test_slot_clears_after_reset``           five to eight back-to-back slot clears soon after resets
                                           of 1 to 20 cycles with no job, ``SLOT_CMD`` held while
                                           four clears wait, reads right after clears inside and
                                           after the slot table's set-up
``test_slot_clear_read_wait``              wait states of ``SLOT_INFO`` and ``SLOT_RECORD`` reads
                                           right after a slot clear with no job in flight
``test_slot_clears_with_jobs``             bursts of eight slot clears while combining HARQ jobs of
                                           other slots run, then those jobs and slots against the
                                           model
``test_ring_reenable_while_decoding``      ring disabled and enabled again while four fetched jobs
                                           decode, ``RING_HEAD``, head write-back and interrupt count
                                           of the two later jobs only, the earlier jobs' outputs and
                                           headers
``test_ring_halt_recovery``                descriptor read error halts a ring, which is enabled again
                                           while its three fetched jobs decode, then two later jobs
                                           move ``RING_HEAD``
``test_ring_reenable_twice``               a second enable while jobs of two earlier periods still
                                           run
``test_jobends_behind_writeback_results``  forty one-block HARQ jobs on 1-cycle memories whose
                                           write responses are held, the system port released first
                                           and the HARQ port from the cycle after the first header's
                                           response, three seeds, every slot against the model
``test_abort_after_reenable``              ``ABORT`` of index 0 after an enable, while an earlier
                                           job at index 0 still decodes, takes the new job only
``test_abort_after_reenable_other_ring``   the same after three jobs of another ring
``test_abort_earlier_period``              ``ABORT`` of indices that only jobs of the earlier
                                           period hold, before and after a new fetch, finds nothing
========================================== ========================================================== ========

The slot clear tests drive the APB pins by hand, so that clears follow one another with no
idle cycle and every wait state is counted. ``test_jobends_behind_writeback_results`` does
the same to read ``SLOT_INFO`` with its access phase exactly 7 cycles after a passing job's
header response, for every such response that finds the APB free. The ring period tests
read ``RING_HEAD`` in back-to-back transfers while the jobs run. Each read must show a head
that the ring model had reached by the read's access phase, and not one that it had left
more than 100 cycles before the read's setup phase.

The two cases planned from the HARQ ordering models run in
``test_harq_abort_writeback_after_header`` and ``test_harq_clear_before_read_stage``. The
HARQ unit bench covers the other cases the models reached.

Timed cases hold a write response in the memory model until the test releases it, with a
memory latency of 40 cycles and no random stalls, so a probe can be repeated with the same
timing. A sweep moves one request in steps of one or two cycles against a held response
and checks every outcome the specification allows, that the outcome changes only once
over the sweep, and that the sweep reaches both sides.

A decoded block that waits at its core to hand over its result cannot be held there from
the ports. With the AW or the W channel of the HARQ port held for 6,000 cycles, every
decoded block was still handed over at once. ``test_abort_at_handover`` therefore sweeps
the abort in one-cycle steps across the end of the decode and the handover and checks
that an aborted block issues no write-back and a block handed over is written back, but
the abort rule's own case, an abort while the block waits, is left to the dispatch
unit's bench.

Code-block packing
------------------

Packing is invisible in every output, so the packing tests compare every job with the
model exactly as the other top-level tests do, and add the per-core counters. ``BLOCKS``
must count every decoded block, ``PACKS`` at most as many, and ``ITERATIONS`` lies between
the longest block's iterations and their sum, equal to the sum when every pack holds one
block. Most tests first start four single-block jobs (``A`` = 2,000 on base graph 2, Zc =
208) with a fixed iteration count, one per core, and submit the jobs behind them once
``PACKS`` shows that all four decode. A pack also closes while its own core has no pack
decoding, which holds while that core's next pack still loads. While the four decode no
core is free, so the packs behind them close only when they are full or the next task
cannot join, and the number of packs started is known exactly.

=================================== ================================================================
Test                                Content
=================================== ================================================================
``test_pack_every_size``            groups of jobs that fill packs of eight, four, two and one
                                    block on base graph 2 and of eight, four and two on base
                                    graph 1, each opened by its widest block and joined by
                                    narrower ones, some with HARQ, ``PACKS`` exact
``test_pack_slot_parameters``       one pack of eight with a factor table, limit, early
                                    termination and normalization mode of its own per slot; a
                                    pack of two on base graph 1 with a CRC24A block (``A`` =
                                    3,840, Zc = 176) and a CRC16 block; a pack of eight whose
                                    slots are all clean with a matching CRC after the same
                                    iteration and whose factor drops to 1 in the next, so that
                                    hard decisions change if the decode goes on
``test_pack_harq_retransmissions``  failing new-data jobs packed, their retransmissions
                                    combining in a pack, and new data followed by its own
                                    retransmission, whose read must close the open pack and
                                    wait for the write-back
``test_pack_long_slot``             a never-converging slot with a limit of 31 on one core
                                    while small packs run on the others, the younger jobs
                                    submitted once all four cores decode, with the budget below
``test_pack_long_slot_loading``     the same, with the younger jobs submitted while the long
                                    job's pack still loads, with the same budget
``test_pack_small_and_large``       small blocks interleaved with blocks of Zc 208 and above and
                                    a two-block job, on two rings
``test_pack_on_off``                twelve random small jobs with packing on and then off, every
                                    output byte, block word, header and HARQ buffer the same,
                                    and ``PACKS`` equal to ``BLOCKS`` with packing off
``test_pack_ctrl``                  ``PACK_CTRL`` reset value and fields, ``MAX_SLOTS`` of 1, 2,
                                    4 and 8 with ``PACKS`` exact, and writes in mid-traffic
``test_pack_abort``                 aborts of a job whose block is in the open pack, in a closed
                                    pack that still loads, and in a decoding pack: that slot
                                    aborted with no write-back and its slot INVALID, the other
                                    slots as decoded alone
``test_pack_read_errors``           a HARQ read error on one retransmission and a soft-bit read
                                    error on one new-data block of a pack
``test_pack_reset``                 reset while four packs decode and others form, ``PACK_CTRL``
                                    read in the first cycle after it, counters and slots at
                                    their reset values, a doorbell in the first cycle after a
                                    second reset, then packed traffic and retransmissions that
                                    restart
``test_pack_small_jobs``            the small-jobs targets below, scaled to 32 jobs
``test_pack_small_jobs_target``     the small-jobs targets at 64 jobs
(perf)
``test_pack_random`` (perf)         four waves of 24 random small jobs on four rings, each wave
                                    under a random ``PACK_CTRL``, with retransmissions of the
                                    previous wave's HARQ jobs
=================================== ================================================================

The long-slot budget follows from the iteration time. A block placed behind the long slot
can start only when the long pack ends, and then decodes for its own eight iterations, at
least 8 x 232 = 1,856 cycles on base graph 2, so its job completes at least that long after
the long job. The test therefore requires every younger job to complete within 1,856 cycles
of the long job's completion (header write response). The in-order drain of the eight
younger jobs, which were decoded on the other cores, takes far less.

The small-jobs targets are run as the requirement states them: 64 one-block jobs on base
graph 2 with ``A`` = 200, QPSK, ``G`` = 1,200, eight fixed iterations, new data and HARQ
enabled, at 3 dB, submitted together behind one doorbell, with 300-cycle memory latency and
10% random stalls on every AXI channel. They must complete, up to the write response of the
last ring head write, within 64 x 150 + 4,000 = 13,600 cycles of the doorbell, and the four
``BUSY_CYCLES`` counters summed over the run must be at most a third of 64 times the busy
cycles of one such block decoded alone, measured in the same test. ``test_pack_small_jobs``
applies the same two rules to 32 jobs (8,800 cycles and 32/3 single-block decodes) and
``make test`` runs it. Each run writes its figures to ``small_jobs.txt`` in its test folder.

The core bench drives ``bt_core`` at its ports with blocks, their fill and the pack close,
and checks every done, every reorder-buffer word at its place (block g of a pack of S
writes from word g x 40 / S on) and every write-back read-out of a block's own lanes against
the model's decode of the block alone.

=================================== ================================================================
Core bench test                     Content
=================================== ================================================================
``test_packed_small_lifting``       a pack of eight on base graph 1 with Zc = 2 to 7, 10 and 48,
                                    a pack of four with Zc = 96 and 2 to 6 dispatched and closed
                                    while the first decodes, with the close before its blocks,
                                    and a pack of two with a CRC24A block of Zc = 192, each
                                    block with its own limit, options and factor table, and
                                    ``pack_start`` once per pack with its buffer
``test_packed_clean_then_flip``     a full pack of eight base graph 2 blocks, all clean with a
                                    matching CRC after the same iteration, with the factor at 1
                                    in the next so that hard decisions change there; every slot
                                    must stop with the bits and iteration count of the block
                                    decoded alone
``test_packed_abort_slot``          a job aborted while its slot decodes in a pack of four: that
                                    slot reports aborted and writes no words, the others end as
                                    decoded alone
=================================== ================================================================

In every packed case the bench also checks ``work_left`` and the iteration time. The
iteration pulses of a pack are those of its longest block, and packs decode in the order
they start. Between two pulses, from eight cycles after the first, with i iterations done,
``work_left`` must lie between the limit less i + 1 of the slots that the model has still
running and the longest limit less i, times the iteration time (232 or 348), and it must be
zero three cycles after the core goes idle. Every interval between two pulses of a pack
must be within the iteration-time target (236 cycles on base graph 2, 379 on base graph 1),
except the one in which a slot is aborted. ``test_packed_abort_slot`` first showed a pass of
246 cycles after a slot stopped at its limit, while the scheduler held the pack for that
slot's last result. Each slot now sits a pass out instead, and every interval is within the
target.

The pack size S and the close reasons are covered inside ``bt_disp`` by ``cg_pack_open``
and ``cg_pack_close`` (section Cover points), which every build of the unit collects, the
top level and the dispatch bench alike. ``cg_pack_slot`` covers the lane slot of every done
against its stop. The gap
between a pack's input-buffer load and its first read, which the shift-table fill may
lengthen, is not measured by any test.

Soft-buffer formats
-------------------

The format tests compare every job with the model exactly as the other top-level tests do.
The scoreboard compares each HARQ buffer byte for byte as the model packs it in its job's
format, and the HARQ read and write beats against each block's storage beats. Where a test
runs a wave of jobs on distinct HARQ areas, each write-back is also read back from memory.
Its bursts must cover the block's ``S`` bytes exactly once and nothing beyond them, its filler
positions must hold ``compress(127)`` and its positions from ``Ncb`` to the end of the last
unit must hold 0.

Unless a test says otherwise, a process is a one-block job on base graph 2 with ``A`` = 200
(Zc = 28, ``Ncb`` = 1,400, 64 filler positions), and every transmission of it fails (-3 dB,
three iterations, no early termination), so that every one writes back and every
retransmission combines.

=================================== ================================================================
Test                                Content
=================================== ================================================================
``test_harq_fmt_every_scale``       thirteen processes: formats 1 and 2 at every scale and format 0
                                    with scale fields 0, 5 and 7, soft bits at two amplitudes, new
                                    data and then two retransmissions, packed eight to a core,
                                    ``SLOT_RECORD`` format and scale at the end
``test_harq_fmt_repetition``        repetition (``E`` = 1,200 over a limited ``Ncb`` of 300, and
                                    ``E`` = 1,600 over 1,400) in formats 1 and 2 at three scales
                                    each and in format 0, then RV 3, which wraps the limited
                                    buffer, and RV 1 posted four cycles later, whose read must
                                    follow the response of RV 3's write-back
``test_harq_fmt_unaligned_ncb``     back-to-back combining blocks in formats 1 and 2 whose ``Ncb``
                                    ends inside a unit: six packed processes of ``Ncb`` = 1,400,
                                    a two-block job of ``Ncb`` = 2,000 (``A`` = 3,832) and a
                                    limited ``Ncb`` = 25,000 at Zc = 384 (``A`` = 8,424), with RV 3
                                    retransmissions
``test_harq_fmt_change``            a scale change and then a format change on one process, each
                                    restarting it, format 0 written with scale field 5 and combined
                                    with 0 and then 3, a change from format 0 to 1, and a format
                                    change while the older write-back's response is held, whose
                                    write-back must follow that response and leave a buffer that the
                                    next retransmission combines
``test_harq_fmt_descriptor_errors`` ``VERSION``, ``SLOT_RECORD`` of records in every format,
                                    ``harq_fmt`` = 3 and scales 5, 6 and 7 with and without HARQ, new
                                    data and combining, each a descriptor error that leaves
                                    ``SLOT_INFO`` and ``SLOT_RECORD`` of its slot unchanged, then
                                    retransmissions that combine what each slot held
``test_harq_fmt_read_error``        an error response on beats 1, 3, 4 and 5 of 6-bit buffers and
                                    beat 3 of a 4-bit buffer, then retransmissions that restart
``test_harq_fmt_abort``             an abort found while a 6-bit write-back's responses are held
                                    past the header, and an abort of a 4-bit two-block job once
                                    block 0's write-back is issued, then retransmissions that
                                    restart and a fresh process that combines
``test_harq_fmt_reset``             reset while 6-bit and 4-bit retransmissions read their buffers
                                    and new jobs of both formats are in flight, a read of
                                    ``VERSION`` in the first cycle after it, slots and
                                    ``SLOT_RECORD`` at their reset values, a write of ``SLOT_SEL``
                                    in the first cycle after a second reset, then retransmissions
                                    that restart and new processes that combine
``test_harq_fmt_mixed_pack``        a pack of eight small blocks of all three formats behind four
                                    primers, and their retransmissions in a second such pack,
                                    ``PACKS`` exact
``test_harq_fmt_footprint``         one two-block process (``A`` = 3,832, ``Ncb`` = 10,400) in
                                    each format at its recommended scale, new data and a
                                    retransmission, beats read and written at the port
``test_harq_fmt_throughput_6bit``   the throughput workload of ``test_throughput`` with 6-bit
(perf)                              buffers at scale 1
``test_harq_fmt_throughput_4bit``   the same with 4-bit buffers at scale 2
(perf)
=================================== ================================================================

The read-error test checks its own premise before it posts each retransmission. For the
positions at both ends of the failing beat and the positions just outside it, the model's
write-back must differ between the stored value read as 0 and as stored, so that the byte
compare sees a straddling position left as stored or a neighbour zeroed by mistake. In
format 1 beat 1 holds positions 85 to 170, beat 3 positions 256 to 341, beat 4 positions 341
to 426 and beat 5 positions 426 to 511, so every straddling position of a unit is probed.
Position 170 of unit 0 is a filler position of these blocks, which reads 127 whatever is
stored, so unit 1's straddling positions stand in for it.

``test_harq_fmt_footprint`` requires every block of a 6-bit job to move 3/4 and of a 4-bit
job 1/2 of the beats of the same block in 8 bits, to within one unit (three beats and one),
and every read and write-back to move exactly the block's storage beats. In ``make test`` a
block of ``Ncb`` = 10,400 moved 163, 123 and 82 beats in formats 0, 1 and 2, that is 0.755
and 0.503 of 8-bit storage. The test writes its figures to ``footprint.txt`` in its test
folder.

The throughput tests apply the 90% busy rule of ``test_throughput``, which is the 8-bit run
of the same workload, and write their figures with the HARQ beats moved to
``throughput.txt`` in their test folder. Measured by ``make perf``:

====== ===================== ================= =====================
Format Busy in the window    Window (cycles)   HARQ beats written,
                                               read
====== ===================== ================= =====================
8-bit  95.5%                 40,463            19,008, 9,504
6-bit  95.5%                 40,478            14,256, 7,128
4-bit  95.5%                 40,472            9,504, 4,752
====== ===================== ================= =====================

The 8-bit beats are those that the scoreboard requires of ``test_throughput``, 396 for each
write-back and read of a block of ``Ncb`` = 25,344. The busy fraction is the same in every
format.

Random regression
-----------------

``test_random_mixed`` runs four waves on four rings. The first wave mixes new jobs with
descriptor errors, soft-bit read errors and an output write error, which halts ring 3
until the test clears the halt. The second retransmits the HARQ jobs of the first, some
with a HARQ read or write error, beside new jobs. Both waves take aborts and a slot clear
at random times. The third wave is cut by a reset and left unchecked, and the fourth
retransmits after the reset, where every retransmission must restart. Every wave but the
third is checked by the scoreboard and the invariants.

``make regress SEEDS=N`` runs ``test_random_jobs`` and ``test_random_mixed`` for each seed
from 1 to N, which reaches the tests in the environment variable ``BT_SEED``. The seeds run
side by side on two workers each, half as many seeds at once as ``JOBS``, with one log per
seed in ``build/regress``. Each test logs the seed it runs with, and a seed passes only
when both of its tests pass and both logged that seed. Without ``BT_SEED`` the tests keep
seeds 21 and 241, which ``make test`` runs.

``make regress SEEDS=20`` was run on the release RTL over seeds 1 to 20, three seeds at a
time (``JOBS=6``), in 11 minutes. Both tests passed at every seed, each with its own seed.
Earlier runs of the target, before each test logged its seed, handed every test the
default seed, because the placeholder that passed the seed also matched part of the
variable's name. Their results counted one seed only and are withdrawn.

==== ======================== ========================================================
Seed ``test_random_jobs``     ``test_random_mixed``
==== ======================== ========================================================
1-20 pass                     pass
==== ======================== ========================================================

Two earlier runs over the same seeds found faults, each since fixed. Seed 7 failed on the
memory model, which paired a write request sampled on the last edge before a reset with
the first burst after it, and a second flush after the reset mends it. Seed 3 of
``test_random_mixed`` failed in the first wave. The job at ring 1 index 1 (tag 0x5, ``A`` =
8992, base graph 1, RV 3, iteration limit 9, early termination on) had its block 0 end
after 5 iterations where the model stops after 4. Core 0 had aborted job 0 just as that
job's fourth pass ended, and the pass completed while the stopped block drained. Its
results (the unsatisfied-check count and the ready flags) were cleared only at the next
block's start, one cycle after that block began, so the next block counted a false pass
and every later pass of it was one off. The scheduler now clears them when the next block
is promoted, an assertion checks that none is pending at a block's start, and the decoder
bench's ``abort_at_pass_end`` aborts a block 1 to 60 cycles before a pass ends and checks
the block that follows against the model. It failed before the fix.

Requests that meet
------------------

Each row of the interface chapter's table of requests that meet is driven as below. Where
the ports cannot make the two requests fall in one cycle, the row is stressed at the top
and its exact cycle is left to the unit bench of the unit that takes both requests.

============================================ ===================================== ===========================================
Requests                                     Test                                  How the cycles meet
============================================ ===================================== ===========================================
doorbell write and a fetch of the same ring  ``test_requests_meet_registers``      stressed with a doorbell per descriptor
                                                                                   while the ring fetches, no descriptor
                                                                                   read before its doorbell and none lost
ABORT for a job that completes in that cycle ``test_abort_after_header``           swept across the header write, every cycle
                                                                                   within four of where ``found`` changes
two ABORT writes while busy                  ``test_requests_meet_registers``      back-to-back APB writes, the second two
                                                                                   cycles after the first, inside busy
slot clear and a write-back retire on that   ``test_requests_meet_harq``           every cycle of the twelve after the
slot                                                                               write-back's response is released
slot clear and a read-stage decision         ``test_requests_meet_harq``           swept across the decision, every cycle
                                                                                   within four of where the outcome changes
job end and a write-back error on its slot   ``test_requests_meet_harq``           the error response six cycles before to six
                                                                                   cycles after the last data response, in
                                                                                   steps of one
HARQ regions of two jobs that overlap        ``test_harq_retx_behind_writeback``   ordering by dispatch over whole runs
                                             ``test_harq_slot_reuse``
                                             ``test_harq_newdata_behind_retx``
                                             ``test_harq_clear_before_read_stage``
output or status regions of two jobs that    ``test_requests_meet_registers``      two jobs share both areas, every byte and
overlap                                                                            word is one of the two jobs' own
two cores finishing in one cycle             ``test_cores_finish_together``        an aborted block's done meets a decoded
                                             ``test_random_jobs``                  block's, and each core's ``BLOCKS`` counts
                                             ``test_random_mixed``                 one; four busy cores, output order by
                                                                                   dispatch
CNT_CTRL write and a count in one cycle      ``test_core_counters``                the clear is written while every core
                                                                                   decodes, so every counter counts in its
                                                                                   cycle
completion and an IRQ_STATUS write of 1 to   ``test_requests_meet_registers``      swept across the head write's response,
the same bit                                                                       every cycle within four of where the
                                                                                   outcome changes
============================================ ===================================== ===========================================

A doorbell against a fetch of the same ring cannot be made to meet from the ports, because
the fetch decision is internal, and its exact cycles are left to the job queue's bench. Two
decoded blocks never offer their done in one cycle, because each done follows its block's
last word into the reorder buffer, which takes one word per cycle. An aborted block skips
that step, so ``test_cores_finish_together`` moves a second doorbell until a decoded block's
done meets an aborted one's.

The throughput test reads the four ``BUSY_CYCLES`` counters over APB every 64 cycles. The
sustained window runs from the first decode start to the last decode end, both taken from
the samples of a core that is busy across them, and the target is 90% of the four cores'
cycles in that window. The test also reports the fraction from the first doorbell to the
write response of the last ring head write.

Scoreboard
----------

The scoreboard predicts every job with the model, in the order of the header writes, which
is the dispatch order, and from the same descriptors, soft bits and HARQ memory. It compares
the output bytes, every block status word, the header, the HARQ memory the job's
write-backs leave, the slot state read through ``SLOT_SEL`` and ``SLOT_INFO``, and the
ring head. It also checks the port rules: AXI IDs, RREADY and BREADY high outside reset,
no request while reset is held, every HARQ burst inside a predicted write-back or
combining block, and the HARQ beat counts. Output and status areas start filled with a
marker byte, so every byte written is accounted for.

Where the outcome depends on timing, only what the specification fixes is checked. An
aborted block must report ``aborted``, no pass and its index, the aborted blocks must be
the tail of the job, and no output byte past the one holding the first aborted bit may be
written. An aborted block issues no write-back, so its HARQ region must keep its earlier
contents, while the blocks handed over before the abort are written back as predicted. An
abort whose ``ABORT`` write starts after the job's header AW handshake must read ``found``
0, and an abort that reads ``found`` 1 must leave ``aborted`` set in the header. A job
aborted before dispatch may leave its slot untouched or take a generation and become
INVALID. Blocks after a HARQ read or write error are checked for their index only, and for
their transmitted bits when they report a pass.

A slot clear written while a job of that slot is in flight is placed in the model before
or after the job's read-stage decision. A clear before the decision gives the job the
generation after the clear's, which it takes in no other case, so the job's header tells
which side the clear fell on, and everything else is then checked exactly.

Invariants
----------

Every top-level test checks three invariants. Each circular-buffer position in HARQ memory
holds the saturated sum of every soft bit mapped to it over all transmissions, as the model
computes it. A reported pass implies a zero syndrome and a matching CRC: the block's status
and output bits must equal the model's, whose hard decisions are checked against the
parity-check matrix and the block CRC, the transport-block CRC is checked over the output
bits, and a passing transport block must equal the transmitted bits. Every code block of
every job yields exactly one status word, and jobs complete in ring order.

Cover points
------------

Functional coverage is collected by covergroups that sample the design at its internal
handshakes. ``dv/top/tb_cover.sv`` is bound into ``bt_top`` and is part of every top-level
build. Covergroups are also bound into units, by ``dv/coverage/tb_cover_rrec_bank.sv``,
``dv/coverage/tb_cover_dsched_fill.sv`` and ``dv/coverage/tb_cover_disp.sv``, and the
coverage build adds them to every build that compiles the unit, the top level and the unit
benches alike. Every bin below must be
hit by the suite, and ``make coverage`` reports each bin with its count.

================================ ============================================================
Covergroup                       Sampled and binned
================================ ============================================================
``cg_job``                       every descriptor that passes the field checks
                                 (``u_jobq.u_parse``): base graph, Qm, layers, redundancy
                                 version, limited buffer, no HARQ, new data or
                                 retransmission, table or adaptive normalization, early
                                 termination enabled, with the crosses of base graph and
                                 RV, RV and limited buffer, and Qm and layers
``cg_block``                     every code-block task of a valid job (``task_info``):
                                 base graph crossed with the lifting-size set, C = 1 and
                                 C > 1 per base graph, the smallest lifting size that
                                 segmentation gives (2 on base graph 1, 7 on base graph 2),
                                 and a limited-buffer block at RV 3 whose reads wrap the
                                 buffer
``cg_outcome``                   every core result (``done``): early stop with a pass, a
                                 pass or a failure at the iteration limit, each crossed with
                                 table and adaptive normalization, and aborted blocks
``cg_pack_slot``                 every core result (``done``): its lane slot 0 to 7 crossed
                                 with the slot's stop, early, at its limit or aborted
``cg_pack_open``                 ``bt_disp``: every pack opened, by its slot count S of 1, 2,
                                 4 and 8
``cg_pack_close``                ``bt_disp``: every pack close by each reason that holds in
                                 its cycle (full, next task cannot join, error or aborted
                                 task, HARQ region of the open pack, another core free, own
                                 core not decoding)
``cg_status``                    every block status that is not aborted: pass and fail
                                 crossed with plain, combined and restarted
``cg_error``                     every error kind: descriptor field, descriptor
                                 segmentation, descriptor read, soft-bit read, HARQ read,
                                 HARQ write, output write, head write-back, doorbell tail
                                 and unmapped APB access
``cg_abort``                     abort requests that found their job and that did not
``cg_retx_behind_wb``            a HARQ read allocated while an older write-back of an
                                 overlapping region is in flight (``u_harq.hazards``)
``cg_abort_invalid``             the slot of a job with a block aborted in a core is made
                                 INVALID (``u_harq``, by invalidation or at job end)
``cg_repetition``                ``bt_rrec_bank``: a staging word position that is added
                                 again one, two or three cycles after its previous add, so
                                 the base word is forwarded from the add, write or last-write
                                 stage
``cg_shift_modulo``              ``bt_dsched_fill``: a shift-table word with a value at or
                                 above the lifting size, reduced modulo Zc, for Zc = 2, 3 to
                                 7 and larger, on each base graph
``cg_harq_store``                HARQ bench (``dv/unit/harq/tb_harq.sv``): the first group
                                 of every block that the unpacking gearbox delivers, by
                                 format and scale (format 0 at scale 0, formats 1 and 2 at
                                 every scale 0 to 4)
``cg_harq_straddle``             HARQ bench: a 6-bit group that needs two beats of which one
                                 failed, by which of the two failed
``cg_harq_restart``              HARQ bench: a read-stage decision that restarts a combining
                                 job because the record's format, or its scale, differs
================================ ============================================================

Mutants
-------

``dv/mutants/mutants.csv`` lists one-line faults planted in the RTL on purpose. They are
deliberate test bugs and are only ever applied to a copy of the repository. Each row gives
the unit, the file and line, the original and the mutated text, the test that must catch
the fault and its status. CI runs ``make mutants``, which judges every row of the table
against its status:

======================================== ============================== ========================
Status                                   Run                            Passes when
======================================== ============================== ========================
``killed``                               the row's test on its own copy a cocotb test fails
``killed only through the simulator``    the row's test on its own copy a cocotb test fails
``equivalent``                           the row's eqy or sby script    the proof passes
``waived``                               none                           at most two rows are
                                                                        waived
``survived``                             the row's test on its own copy always; a kill is
                                                                        printed as a change to
                                                                        record
======================================== ============================== ========================

A row's copy first has the mutated module linted from the file list of the shipped block
that holds it, and the test then runs under ``pytest -x``. A failing cocotb test kills the
mutant, and so do a bench's cycle watchdog and a failed assertion. A lint error, a line
that no longer holds the row's old text, a run past the 40-minute wall-clock limit and a
pytest failure without a failing cocotb test (a build or runner error) are not kills, and
each fails the target. So does a proof that fails or has not finished after 30 minutes.
Both shipped tops and every mutated module are also linted, and every named test run, on an
unmutated copy. A row is judged only once the checks it needs have run there, and a row
whose test fails on the unmutated copy fails the target. A named test that is a plain
pytest node, file or folder is not run again on the unmutated copy when the last
``make test`` passed every node of it on the same sources, which ``make test`` records in
``build/coverage/tests.json`` with a digest of ``rtl/`` and ``dv/`` (the mutant table and its
scripts left out). In CI ``make test`` runs first, so only the narrowed tests run there
again. A narrowed test always runs on the unmutated copy, because it runs alone there and
within its whole bench in ``make test``. At the end the target prints one
line of counts for the decoder rows, one for the encoder rows (units ``bt_enc_*``) and one
for all rows, then each failure with its reason, and exits non-zero on any failure.
``--id`` and ``--unit`` select rows, and ``--record`` writes a result that differs from the
status into the table.

Each row names the single test that kills it. For a bench that runs every cocotb test in
one simulation (``csr``, ``disp``, ``out``, ``harq``, ``rrec``, ``load`` and
``test_chk.py``), the test column sets ``BT_COCOTB_TESTS`` ahead of the pytest node, for
example ``BT_COCOTB_TESTS=reset_state dv/unit/harq/test_harq.py::test_harq``. The bench
then runs only the named tests and checks that exactly that many ran. The head of the table
lists the rows whose test was narrowed, and from which bench. The test of a narrowed row is
the first that failed in a run of the row against its whole bench.

Every row builds its bench in its own copy. ccache (``OBJCACHE``, which the Makefile
exports and the script sets when it is unset) serves each generated C++ file that the fault
leaves unchanged, so a unit row costs its simulation and a few compiles. The script also
sets ``BT_OUTPUT_GROUPS=0``, which has the top-level bench compile each file that Verilator
generates on its own instead of joining them into one compile per job. A fault in
``bt_top.sv`` changes six of the 194 files, and ccache serves the others. The unmutated
copy's runs fill the cache for the benches of the narrowed tests. For every other bench the
first row runs alone, and the bench's other rows wait for it so that they find its objects
in the cache. Rows are judged on ``MUTANT_JOBS`` workers, by default one per core and per
4 GiB of memory, because a row whose objects the cache serves spends its time in one
simulator process. The rows of the top-level bench go first, because the top's build takes
several GiB, at most one for every two workers and 8 GiB of memory (one on two cores, two on
the eight-core machine), and the first of them alone. The other rows follow longest first,
so that no long row is left to run alone at the end.

In ``.ci/run`` on a clean clone of commit c89931c on two cores (``taskset -c 0,1``), with an
empty compiler cache, ``make mutants`` judged all 150 rows on two workers in 33.7 minutes
and 67 CPU-minutes: 128 killed, 20 proved equivalent, 2 waived and no failure. The 31 tests
that ``make test`` had passed were not run again, and 17 narrowed tests ran on the unmutated
copy. The six top-level rows took 18 minutes of the rows' 64 (the first, which builds the
top, six), the 22 proofs 16 (M32 five, M138 four) and the 13 rows of the decoder bench 9.
On the eight-core machine, with other runs on five of its cores, the target took 15.1
minutes and 83 CPU-minutes on commit e31ec2b with two top-level rows at once. The aims of
15 minutes on eight cores and 60 CPU-minutes are not met. Earlier, on commit b3e1137,
the target took 31 minutes and 135 CPU-minutes on four workers of the eight-core machine.
After code blocks were packed, the repointed and the new rows were first judged with
``--id`` on three or four workers beside other jobs, and then the whole table in the
``.ci/run`` that the README's measured results give.

The row's lint elaborates the mutated module alone, with its default parameters, rather
than the whole top, whose lint takes about 80 CPU-seconds. The unmutated top is linted
once per run. The decoder rows name ``test_dec.py::test_small`` cases and the check and
core rows name ``test_chk.py``, because the full-size decoder and core tests take 30 to 40
minutes, and each common row names the one case of its module. A row that survives its
short test is run again with the unit's longer test, and its status says where that was
not done.

Three rows gained a check after surviving. M93 names ``test_small[rom_contention]``, where
the decoder bench asserts that the base-graph ROM never serves a port twice in a row while
another port asks. M103 to M106 name ``test_reset_quiet_ports``, which asserts reset while
the block offers a HARQ write address or an output write beat on a held channel, with an
APB transfer in its access phase, and checks every port from that cycle to the release.
M107 names ``test_cores_finish_together``, which makes an aborted block's done meet a
decoded block's on another core and checks each core's ``BLOCKS``. Two decoded blocks'
dones never meet, because each follows its block's last word into the reorder buffer, whose
port takes one word per cycle.

A row that no test can observe is proved equivalent with
``python3 dv/mutants/mutants.py prove --id M..``, which ``make mutants`` runs for every
row whose status is ``equivalent``. There are three kinds of script.

A row whose extra loop pass only writes past the top of a vector (M16, M43, M67, M143 and
M151) is proved by one sby script, ``dv/mutants/sby/merge.sby``, which its status
names and which the proof fills in with the row's module. It reads the original and the
mutated module, keeps the
unchanged submodules as shared black boxes, turns every undefined value into a free input,
and pairs the two netlists with yosys's ``equiv_make`` and ``equiv_struct``. The write past
the vector is dropped at elaboration, so every pair merges cell for cell and no assertion
is left for sby to prove. A pair that does not merge becomes an assertion, which abc's PDR
must prove. For each row a copy whose extra pass writes a real element instead (lane 0,
as the simulator does, for M16 and M67) or whose loop skips the first element fails the same
script, which shows that the script can fail. This script replaces the eqy proofs of M43 and
M151 and the unfinished proofs of M16, M67 and M143. A row's proof is the script
its status names, or else ``eqy/<id>.eqy`` or ``sby/<id>.sby``.

M32 and M99 keep scripts in ``dv/mutants/eqy``, which have eqy read the original module as
gold and the mutated copy as gate and prove every partition with its sby strategy,
k-induction to depth 3 for M32 and 10 for M99. The proofs first used eqy's sat strategy,
which passed a one-register design that loads ``x`` against the same design loading ``!x``. The sby
strategy fails that pair, and every proof was run again with it.

Some rows change behaviour only in states that the design never reaches. For these a
script in ``dv/mutants/sby`` has sby prove the invariant that hides the change on the
original RTL, from a reset in the first cycle. A copy with each invariant negated fails,
which shows that the check sees the states it is about. For M91 the copy bounds a BG1
request one word lower, and its counterexample reaches word 315 at the 417th cycle. For
M188 the copy bounds a ring read one word lower, and fails in the first cycle after reset.

===== ========================================================== ===========================
Row   Fault                                                      Why it changes nothing
===== ========================================================== ===========================
M16   the data path's lane-inside loop runs one lane past        sby, merged cell for cell:
      ``LANES``                                                  writes out of range are
                                                                 dropped
M67   the hard-decision loop runs one lane past ``LANES``        sby, merged cell for cell:
                                                                 the out-of-range read feeds
                                                                 only the dropped write
M43   the ring loop runs once more, past the rings               sby, merged cell for cell
M143  the encoder's row loop runs once more, past the rows       sby, merged cell for cell
M151  the encoder's header loop runs once more, past the job     sby, merged cell for cell
      slots
M32   a quotient equal to N takes the other branch               eqy: both branches give N
M99   the register slice pushes without its ready term           eqy: both uses of the push
                                                                 need an empty skid register,
                                                                 so the ready is high
M65   the data path's busy output drops ``count_a_valid_r``      sby: it is only set with
                                                                 ``rf_valid_r``, which stays
                                                                 in the output
M57   the load unit sets its first-column flag in the flush      sby: the assembly register
      state                                                      is zero for every flush
                                                                 column the flag blanks
M91   the ROM word one past the last BG1 circulant reads the     sby: no core's fill unit
      table                                                      requests a word at or past
                                                                 its graph's last circulant
M181  ROM words past the last circulant of each graph read as    as M91
      all ones
M188  a ring's unmapped register words 11 to 15 read as all ones sby: the register decode
                                                                 reads and writes a ring
                                                                 only at words 0 to 10
M45   the soft-bit stream resets ``s1_valid_r`` to 1             sby: after reset
                                                                 ``previous_r`` is loaded
                                                                 before any beat that uses it
M128  the encoder packer's done flag is set in reset             sby: the segmenter is never in
                                                                 its drain state in the cycle
                                                                 after a reset
M129  the segmenter's error flag is set in reset                 sby: every record push follows
                                                                 a job take, which clears it
M137  the encoder reads an info column at every taken step       sby: the info word is used
                                                                 only in the cycle after its
                                                                 read; that the shifter's
                                                                 result is used only under
                                                                 ``x3_valid_r`` is read from
                                                                 the code
M138  a parity step issues while a core step is in the shifter   sby: no core step is in the
                                                                 shifter's first two stages
                                                                 while a parity step is
                                                                 offered (k-induction)
M41   the scheduler writes a job's entry time without its ready  sby: no job is offered to a
      term                                                       full scheduler queue (two
                                                                 proofs, below)
===== ========================================================== ===========================

The cell-for-cell proofs hold from any equal power-up state of the two halves, since merged
registers share one state, and ``equiv_struct`` also merges undefined values of the same
shape with each other. They rely on the front end dropping the out-of-range writes, as the
language requires, and on slang's ``--keep-hierarchy``, which slang marks experimental.

M45 assumes that every block given to the
stream has at least one buffer beat, which the segmentation's ``lengths_fit`` assertion
(a nonzero ``E`` for every block) gives in simulation. Under that assumption ``previous_r``
is loaded in the first read of every block, which emits no beat, so the mutant's extra loads
in reset and in the cycle after it are overwritten before they are used.

M13 and M28 are waived with the reasons given in their rows.

M41, the scheduler writing a job's entry time without its ready term, is proved equivalent
by two sby scripts, both at the decoder's 64 job slots. The mutated line differs only when the
job queue offers a job to a full scheduler queue, which the scheduler's ``enqueue_has_room``
assertion rules out in every simulation and the two proofs rule out in every state.

``dv/mutants/sby/M41_sched.sby`` proves on ``bt_jobq_sched`` alone that it never takes a job
while the queue of its ring is full. Its input is bounded by an assumption: a job is offered
only while fewer than ``JOB_SLOTS`` jobs have been taken and not yet delivered, counted at the
scheduler's ports. The pick is cut free among the queues that hold a job, which is what the
scheduler's ``pick_from_present`` assertion checks in every simulation, so the entry times
and the aging compares leave the proof. A lemma ties the count at the ports to the queues'
counts and the job in delivery, and k-induction proves it at depth 1 in about a second. The
count is 12 bits wide, because the four queue counts could wrap an 8-bit sum in the induction
step. The proof also shows that a delivery leaves the count above zero. A copy that allows
``JOB_SLOTS`` jobs fails.

``dv/mutants/sby/M41_feed.sby`` proves the bound as an assertion on the job queue that feeds
the scheduler. The scheduler is cut away, so its readiness and deliveries are free, except
that it delivers only while it holds a job, which the first proof shows. The output unit is
assumed to return only identifiers of delivered jobs. Every job held in fetch, parse,
segmentation, the scheduler or after delivery has an identifier that is not free, so the
sum of those counts stays at or below the identifiers in use, and the job that segmentation
offers is one of them. Only the fetch count, the free identifiers, the parser's valid and the
segmentation state are kept, and every other register of those units is cut free.

That bound alone is inductive, but its induction step has to count the whole free list
before and after each change. In that form the proof took 6 seconds with 16 job slots and 4
minutes with 32, and did not finish in 30 minutes with 64. Helper assertions, proved in the
same induction, make every step local. The harness keeps a count
of allocated identifiers for each group of eight and one for all identifiers below each
group's upper boundary, and moves them by the changes that the cycle's take, drop and return
make at their own identifiers. The assertions are:

- each group's count equals the identifiers of its group that are not free,
- each boundary's count exceeds the one below it by the group's count and is at most the
  number of identifiers below the boundary,
- the held jobs are at most the count below the top boundary.

k-induction proves them at depth 1 with bitwuzla in about 15 seconds (yices had not finished
after six minutes), and ``make mutants`` judges the row in about 20 seconds. The induction
step fails for a copy without the assumption on the output unit, one whose group counts
leave out drops, one whose bound is a job lower, and one whose identifier unit leaves a
taken identifier free.

The earlier proof of the assertion on the whole of ``bt_jobq``, with the scheduler's queues
inside, did not finish (its k-induction step had not returned after 10 minutes, and abc's
PDR reached frame 28 in 15 minutes), and the same count argument run by PDR on the job queue
with only the scheduler cut away was stopped unfinished after 19 minutes. The two proofs
replace it.

The HARQ bench stops a run after 20,000 cycles without a handshake at its ports, far above
its longest decode of 1,500 cycles. A mutant that hangs the unit then ends at that
watchdog instead of the wall-clock limit.

Verilator 5.052 writes an index past the top of a packed vector into its lowest element,
where the language drops the write. M16 and M143 run a loop one element past such a vector
and were killed only through that fault. Both are now proved equivalent and counted so, and
their tests are no longer run.

M153 to M168 restore sixteen rows that had left the table: M01, M02, M06, M19, M20, M21,
M26, M27, M30, M33, M38, M49, M51, M68, M75 and M97, in that order, each with its own
fault on the line that now does its job. M01, M02, M06, M20 and M26 had left although their
text had only moved, and M27, M38, M51 and M97 although only their indentation had changed,
so they should have stayed; the lines of the others had been rewritten. M25 stays out,
because M37 holds its fault on the same line, and M132 stays out because it does not build.
Every restored row is killed. M160 survived the HARQ bench and is killed by
``two_block_jobs_behind_restart``, which was added for it: a restarted job, then a
two-block retransmission that must combine both blocks, then a two-block retransmission to
an INVALID slot that must restart both. When those rows left, M108 to M115 were drawn
(seeds 20261221 and 20261222) to redraw their units' shares, and M152 (seed 20261224)
redraws M132's. The redrawn rows stay as well. No fault of a present row was rewritten.
Lines were repointed only where the row's text had moved unchanged, and the head of the
table lists every repointed row. Where a restored row's job is now spread over more than
one line, its fault goes on one of them: M160 mutates the second of the two updates that
the original condition guarded, M162 only the running cursor of the two that the original
covered, M156 the task ready, which now also holds the skipped blocks, and M161 the overlap
line that read and write entries now share. M158's fault was placed by hand, because the
script's term-dropping operator does not match an indexed field such as
``i_done[core].pass``.

When code blocks were packed, 56 rows were repointed to the lines that their text moved to,
M13 and M61 into the new ``bt_dsched_slot.sv`` and M91 under a new indentation, which its
old and new text follow. Twenty rows left the table because their lines were rewritten or removed, and
the head of the table gives each reason. M169 to M188 (seed 20261225) redraw the shares of
the units that lost them, six for ``bt_chk``, five for ``bt_disp``, two each for
``bt_bg_rom`` and ``bt_enc_jobq`` and one each for ``bt_dsched``, ``bt_jobq``, ``bt_dpath``,
``bt_harq`` and ``bt_csr``. Ten of them are in control logic, and eleven are on lines that
packing changed. M175 to M179 were first run against every ``disp`` test except
``test_pack_close_on_free``, which failed without any mutant until its tasks were spaced for
64 job identifiers, and name the first test that killed them. M185 stalls the segmentation's second
division, and the job-queue sweep then waits for ring space until the wall-clock limit,
because its posting loop has no watchdog. It is killed by ``test_multi_block_jobs``, which
was added for it. That test posts three jobs of two and three code blocks on both base
graphs, checks them against the model and drains them under a 50,000-cycle watchdog. M181
changes only ROM words that M91's proof shows are never requested, and M188 only register
words that the decode never selects.
M66 left later, because the full-width shifter that it mutates is no longer part of the
decoder's file list, which uses the segmented shifter, so the row no longer builds. M189
(seed 20261226) redraws its data row of ``bt_dpath`` in the segmented shifter. When the
encoder took the segmented shifter at one slot, the full-width shifter was deleted and the
segmented one moved to ``rtl/common``. No row stood on the deleted file, so none left, and
M189 was repointed to the moved file, where its text stands unchanged. The rows of
``bt_enc_ldpc`` and M189 ran again on that RTL and keep their results.

================= ==== ====== ========== ====== ========
Unit              Rows Killed Equivalent Waived Survived
================= ==== ====== ========== ====== ========
``common``        7    6      1          0      0
``bt_dsched``     7    6      0          1      0
``bt_dpath``      7    4      3          0      0
``bt_bg_rom``     6    4      2          0      0
``bt_chk``        7    7      0          0      0
``bt_core``       6    6      0          0      0
``bt_rrec``       11   11     0          0      0
``bt_load``       6    5      1          0      0
``bt_ingest``     6    5      1          0      0
``bt_harq``       10   9      0          1      0
``bt_top``        6    6      0          0      0
``bt_disp``       11   11     0          0      0
``bt_csr``        8    7      1          0      0
``bt_out``        7    7      0          0      0
``bt_jobq``       9    6      2          0      1
decoder           114  100    11         2      1
``bt_enc_csr``    6    6      0          0      0
``bt_enc_jobq``   6    6      0          0      0
``bt_enc_seg``    6    4      2          0      0
``bt_enc_ldpc``   6    4      2          0      0
``bt_enc_rm``     6    5      1          0      0
``bt_enc_out``    6    5      1          0      0
encoder           36   30     6          0      0
all               150  130    17         2      1
================= ==== ====== ========== ====== ========

The counts are the statuses of the table, which ``make mutants`` checks row by row.

Where tests run
---------------

CI runs ``.ci/run``, which installs the packages it uses and runs ``make -k`` on ``lint``,
``test``, ``elab``, ``coverage``, ``test-sim2-checkers``, ``formal`` and ``mutants`` in turn,
timing each and going on after a failure. ``make test`` runs every
unit bench and every top-level test under pytest on as many workers as ``nproc`` reports
(``JOBS`` sets another count), with every model built for coverage (Coverage chapter).
``dv/conftest.py`` orders the tests by a table of their run times, longest first. The pytest
scheduler gives each worker two tests at the start and one more as each ends, so the first
two rounds are paired: the longest test shares its worker with the shortest test of the
second round. The first top-level test to start also builds the top level, and its time in
the table includes that build.

Each Verilator model is built once in a run. The tests that share a model (the top level,
the core bench, each lane count of the decoder bench, each configuration of the common
benches including the twenty RAM tilings, and the ingest and job queue benches) wait on a
lock in its build folder while the first of them builds it. Every other bench builds its
own model, and no two benches build the same one. The encoder's round trip decodes on the
decoder's top-level build. The four tests of the core bench run as four pytest tests on one
model, so they spread over the workers. The top level is compiled at ``-O1`` on every core,
the decoder bench's models on four jobs, and ccache serves the Verilator runtime after the
first build. At its end ``make test`` prints the CPU seconds of the longest tests and their
sum, which is how a run on a loaded machine is read back.

``make coverage`` measures the data that ``make test`` left and adds no simulation.
``make test-sim2-checkers`` runs top-level tests on the second simulator with the proofs'
checkers bound in (``make -C formal sim-second sim-second-enc``): four decoder tests
(``test_smoke``, ``test_random_jobs``, ``test_harq_retx_behind_writeback`` and
``test_harq_slot_reuse``) and every encoder test. ``make mutants`` takes the outcomes that
``make test`` recorded, so a mutant row's test that already passed there on the same
sources is not run again without a mutant (section Mutants). ``make formal`` runs its
proofs on every core.

Every top-level test of the decoder on the second simulator, without the checkers, runs
only before a release in ``make test-sim2`` (``test-sim2-dec`` and ``test-sim2-enc``). Its
decoder half took longer than ``make test`` in the last eight-core CI run that timed it, and
a CI run on two cores must end well within its limit. The second simulator is there to catch what Verilator cannot show, unknown
values above all, and every proof's assertions and a few tests of each block still run on
it in every CI run.

=========================== ================================================== ===================
Target                      Tests                                              Where
=========================== ================================================== ===================
``make test``               every unit bench and the 52 top-level tests of     CI
                            the decoder and 26 of the encoder, with the
                            shortened cases below, built for coverage
``make coverage``           the coverage of ``make test``'s runs               CI
``make test-sim2-checkers`` 4 decoder and 26 encoder top-level tests on the    CI
                            second simulator, with the proofs' checkers
``make formal``             the proofs of ``formal/``                          CI
``make mutants``            every row of the mutant table                      CI
``make test-sim2``          every top-level test of both blocks on the         before a release
                            second simulator
``make perf``               the tests marked ``perf``: ``test_large_blocks``,  on demand
                            ``test_throughput`` and its 6-bit and 4-bit
                            variants, ``test_pack_small_jobs_target``,
                            ``test_pack_random``, ``test_full_size_all`` and
                            the twenty ``test_ram_tiled`` cases ending in
                            ``_long``
``make regress``            ``test_random_jobs`` and ``test_random_mixed``     on demand
                            over seeds 1 to ``SEEDS``
``make accuracy``,          the accuracy sweep and the HARQ ordering models    on demand
``make model``
=========================== ================================================== ===================

Two top-level tests run outside CI, in ``make perf``. ``test_large_blocks`` decodes
blocks of Zc = 384, whose logic CI covers in full with ``test_full_size`` of the decoder
bench (both base graphs at Zc = 384), the core bench (the full-width core) and
``rates_zc384`` of the rate recovery bench, while its HARQ combining is covered by
``test_harq_multiblock`` and ``test_random_jobs``. ``test_throughput`` measures the
cores' busy fraction over 48 blocks of K = 8448. It adds a figure, and the blocks, HARQ
reads and four-core dispatch it drives are those of ``test_random_jobs`` and
``test_harq_multiblock`` at a larger size. Its 6-bit and 4-bit variants add the same figure
for compressed storage, whose gearboxes, limited buffers and blocks of Zc = 384 CI covers
with the format tests, ``test_harq_fmt_unaligned_ncb`` among them.

Two unit tests run shorter in CI and in full in ``make perf``:

- ``test_ram_tiled`` writes and reads back every word of the selected tiling and then
  runs random traffic. In CI each of the twenty tilings runs 500 random cycles, and
  ``make perf`` runs the 3,000 cycles of the ``_long`` cases. The full write and read-back
  before the random traffic crosses every tile boundary, every macro row and the padded
  last column in CI, and the directed collisions are the same in both.
- ``test_full_size`` of the decoder bench decodes the two timing blocks, one per base
  graph at Zc = 384, which take the full-size path and give the iteration figures.
  ``test_full_size_all`` in ``make perf`` adds a Zc = 384 block with early termination
  and adaptive normalization and a random block at Zc = 352. CI covers that logic with the
  16-lane cases of the same bench, which cover early termination, both normalization
  modes and a lifting size below the lane count, and with the core bench and the
  top-level tests, whose 384-lane cores decode blocks below Zc = 384 with early
  termination and adaptive normalization.
