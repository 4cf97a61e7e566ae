Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working
concrete cases through it step by step. A second reading of the plan added cases D1 to D4,
and review of the RTL found the abort faults A1 and A2, which are fixed in the RTL. Each row
gives the failing case, its severity, the fix now in the specification, and the tests or runs
that cover it. Unit benches are named by their folder in ``dv/unit`` and top-level tests by
their name in ``dv/top``. The test plan lists every test.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - HARQ reads granted out of dispatch order. A retransmission waits on an older
       write-back while younger combining blocks fill the 512-beat landing buffer, so the
       older block gets no space and the younger data cannot drain.
     - hang
     - Reads are issued, and landing space reserved, strictly in dispatch order at the
       read stage.
     - HARQ bench ``r1_retransmission_behind_writeback`` and top-level
       ``test_harq_retx_behind_writeback``. The pipeline model reaches the case but is too
       small to show the hang.
   * - R2
     - A slot reused with another block size. An older job's late write-back retires after
       a younger new-data job and sets a bitmap bit for memory the younger block never
       wrote, and a later retransmission combines foreign data. An older job's abort can
       also clear a younger job's state.
     - data corruption
     - Per-slot generation, taken at the read stage. Entries carry it and stale results are
       dropped.
     - message model in ``make model``, HARQ bench ``r2_r3_reuse_and_mismatch`` and
       top-level ``test_harq_slot_reuse``
   * - R3
     - A combining job whose slot record does not match writes back under the old record,
       so a later matching retransmission combines another code's soft bits.
     - data corruption
     - A mismatched or record-less combining job takes a new generation and writes the
       record, and its status says it restarted.
     - HARQ bench ``r2_r3_reuse_and_mismatch`` and top-level ``test_harq_mismatch``
   * - R4
     - Job end sets HELD after an abort or a bus error already made the slot INVALID, so
       the final state depends on timing.
     - wrong state
     - INVALID holds until the next generation. Job end updates the state only under its
       own generation and when the slot is not INVALID.
     - HARQ bench ``r4_abort_vs_jobend`` and top-level ``test_abort_stages`` and
       ``test_harq_write_error``
   * - R5
     - A 32-value rate-recovery run can have three segments (A = 24, base graph 2, Zc = 7,
       RV3, QPSK, E = 88: positions 345 to 349, 0 to 25, then 56). A two-segment writer
       puts a value on a filler position.
     - data corruption
     - Runs are split at every discontinuity. A full buffer gives at most three pieces,
       but a limited buffer whose non-filler span is below 32 positions (A = 24, Ncb = 57)
       gives four or five and can hit one position twice in a run, so the splitter takes
       as many cycles as a run needs.
     - rate-recovery bench ``review_cases``, which fails when no three-segment run occurs
       and holds the spans below 32, and ``limited_buffer_model``
   * - R6
     - Two runs of one interleaver row touch the same staging word one or two cycles apart
       (QPSK, E = 16,500, word 258). Without forwarding, the second write restores stale
       data.
     - data corruption
     - The staging read-modify-write forwards and merges by word address over its whole
       depth.
     - rate-recovery bench ``review_cases`` (QPSK with E = 16,500, unaligned row starts at
       every Qm, repetition on spans below 32)
   * - R7
     - A variable-to-check buffer for two layers stalls every short layer, so base graph 2
       needs about 336 cycles per iteration against a target of 236.
     - target missed
     - A pool of 38 column entries freed at write, check-node state for five layers, and an
       order generator that checks occupancy and models the single APP write port.
     - decoder bench ``test_full_size``, which measures the cycles per iteration, and
       ``test_order_table_check`` in ``dv/unit/order``, which runs the order generator's own
       check (``gen/order_table.py --check``) in ``make test``
   * - R8
     - With C > 1, a block that passes at RV0 skips write-back while the transport block
       fails on another block. At RV2 the passed block has only RV2 soft bits and fails,
       and its RV0 soft bits are lost.
     - data loss
     - Write-back is skipped only when C = 1. Every block of a multi-block HARQ job is
       written back.
     - HARQ bench ``r8_two_blocks`` and top-level ``test_harq_multiblock``
   * - R9
     - Throughput counted from the first doorbell cannot reach 90%, because the cores start
       at least 590 cycles apart and fixed latencies add to that.
     - target missed
     - The target is measured over the sustained window, from the first decode start to the
       last decode end. The doorbell-to-completion figure is reported too, and the first
       soft-bit reads start as early as possible.
     - top-level ``test_throughput``, which ``make perf`` runs and ``make test`` leaves out
   * - R10
     - An error response on a HARQ write can arrive after the job's status was written, so
       the status cannot carry it.
     - minor
     - Reported through ``HARQ_ERR`` and the interrupt, and the slot becomes INVALID.
     - top-level ``test_harq_write_error``
   * - R11
     - The core budget ignored the single APP write port, and the memory table missed the
       hard-decision buffer, shift tables, base-graph ROM and job storage.
     - minor
     - Budget restated at about 2,950 cycles per block, arrays added, one shared base-graph
       ROM.
     - decoder bench ``test_full_size`` for the budget. The arrays are listed in the RAM
       chapter, each one above 4,096 bits is built in ``test_ram_tiled``, and ``make synth``
       checks the macros of every instance (Implementation, Memories).
   * - D1
     - A new-data job dispatched behind a waiting retransmission of the same slot took its
       generation at dispatch and cleared the bitmap, so the retransmission combined
       nothing although the older write-back had completed. A younger job's abort or
       soft-bit error could do the same.
     - data loss
     - Generations are taken, and INVALID from a soft-bit error applied, at the in-order
       read stage, and an abort's INVALID waits until every dispatched block of the job has
       passed it.
     - message and pipeline models, HARQ bench ``j0_j1_j2_same_slot``,
       ``younger_abort_behind_reader`` and ``younger_soft_error_behind_reader``, and
       top-level ``test_harq_newdata_behind_retx``
   * - D2
     - A block whose last wrong hard decision is corrected in its final allowed iteration
       reported fail, because that iteration is not clean.
     - accuracy loss
     - After a final iteration that was not clean, a read-only check pass decides the pass
       from the final hard decisions.
     - decoder bench ``iteration_limits``, which fails unless a block decides its pass in
       the check pass
   * - D3
     - The interrupt could be raised before the ring head write reached memory, so software
       found no new completion and the finished job went unnoticed.
     - lost completion
     - A completion counts towards the interrupt only after the head write's response.
     - register bench ``test_head_write_order`` and top-level
       ``test_irq_after_head_write``
   * - D4
     - The job header could be written before the decoded bits were visible, or claim a pass
       for data whose write failed.
     - data corruption
     - The header waits for the write responses of the job's data and block words and
       carries any error.
     - output bench ``test_header_after_responses`` and top-level
       ``test_header_after_data``
   * - A1
     - An abort that arrived after a job's header was issued, but before the header's write
       response, found the job and read ``found`` 1, although the header did not show the
       abort.
     - wrong status
     - A job stops matching an abort once ``bt_out`` issues its header, and an abort in the
       cycle of the issue is answered not found.
     - the header-issue check that every test of the output bench runs, and top-level
       ``test_abort_after_header``
   * - A2
     - An abort that arrived while a decoded block waited at its core to hand over its
       result left the result unchanged, so the block could report a pass and be written
       back for an aborted job.
     - wrong state
     - ``bt_chk`` takes the abort broadcast and marks the waiting end aborted, and
       ``bt_harq`` issues no write-back for it.
     - check bench ``test_late_abort``, core bench ``test_abort_after_decode``, HARQ bench
       ``abort_while_done_waits`` and top-level ``test_abort_at_handover``

Encoder
-------

The encoder's plan was reviewed in the same way, by a reviewer who read the requirements,
the decoder's plan and interface chapter and the encoder's plan. Every budget was worked
again and holds (encode time of 265 circulant cycles for BG1 and 150 for BG2 at
``Zc = 384``, rate matching of 396 cycles for a block of ``E = 25,344``, about 160 cycles
for a small job). The two faults below were found and fixed in the plan before the RTL was
written. Encoder tests are named by their folder in ``dv/unit`` or by their name in
``dv/enc``.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Base graph 2 with ``Kb`` below 10 (``A = 100`` gives ``B = 116``, ``Kb = 6``,
       ``Zc = 20``, ``K = 200``). Writing only ``Kb`` info columns leaves columns 6 to 9
       holding the previous block or unknown RAM contents, and rows 0, 1 and 3 of the base
       graph read them, so every parity bit is wrong for every such job.
     - data corruption
     - ``bt_enc_seg`` writes every info column of the base graph (22 or 10), with bits
       ``K'`` to ``K - 1`` as 0.
     - segmentation bench ``test_small_bg2_after_ones``, top-level
       ``test_bg2_short_info`` and ``test_lifting_sizes_bg2``
   * - E2
     - Abort while ``bt_enc_seg`` fills block 2 of a six-block job (``A = 50,520``). The
       read unit still delivers the remaining 3,156 bytes of the job's read, which would be
       taken as the next job's transport block and corrupt it and every later job until
       reset. The same holds for a job aborted after its read was issued but before it
       started.
     - data corruption
     - ``bt_enc_seg`` takes the whole stream of every job whose read was issued and drops
       the blocks of an aborted job after it, so later stages drop them too.
     - segmentation bench ``test_drops_and_aborts``, top-level ``test_abort_stages`` and
       ``test_random_aborts``, each checking the next job bit for bit

Code-block packing
------------------

The packing plan was reviewed in the same way, by a reviewer who read the requirements,
the decoder's plan and the packing plan. The budgets were worked again and hold:
descriptor fetch limits one-block jobs to about one every 76 cycles, 64 small jobs end
near cycle 9,100 against 13,600, and the cores' summed busy cycles come to about 24,000 to
29,000 against a limit of about 41,800. Segmentation gives ``Zc`` of at least 208 whenever
a job has two or more blocks, so a pack of more than one slot holds one-block jobs only.
The three faults below were fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Eight BG2 blocks (``A = 200``, ``Zc = 28``) in one pack all become clean after
       iteration 3. One CRC engine serves the slots in turn during iteration 4, which
       rewrites every slot's information columns within its first 50 cycles, so slot 7's
       CRC and its output mix iterations 3 and 4. A hard decision can still change after a
       clean iteration, so the slot either runs on or reports a pass for bits that were
       never checked.
     - data corruption
     - The hard-decision buffer is kept twice, by iteration parity, in per-slot banks. The
       CRC and the copy into the reorder buffer read the bank of the slot's clean or last
       iteration, and a stopped slot's banks are no longer written. A pass starts only
       when no slot's bank that it would write is still waiting for the CRC engine.
     - decoder bench ``packs_clean_then_flip``, core bench
       ``test_packed_clean_then_flip``, check-unit bench packed cases, scheduler bench
       ``all_clean_together`` and ``slow_crc``, and the top-level bit-exactness tests
       ``test_pack_every_size`` and ``test_pack_on_off``
   * - P2
     - The open pack sits on core 0 behind a slot with a 24-iteration limit that does not
       converge. Core 1 frees and closes the pack, but its five loaded blocks wait about
       3,500 cycles on core 0 while core 1 idles, and every younger block waits behind
       them in the reorder buffer. The close rule also fired for a core whose closed pack
       was still loading, which turned later packs into single blocks.
     - performance
     - The open pack goes to the core with the least work left (the largest remaining
       iteration limit of its running slots times the iteration time). The close rule
       counts only another core with a free buffer, no pack decoding and no closed pack
       assigned, or the pack's own core being free. A closed pack that waits on a core,
       loaded or still loading, counts as that core's work in the placement and keeps the
       own-core rule from firing.
     - top-level ``test_pack_long_slot`` and ``test_pack_long_slot_loading`` (the younger
       jobs sent while the long pack still loads) with a cycle budget for the younger blocks,
       dispatch bench least-work and close-reason tests, and the dispatch unit's cover
       properties for each close reason
   * - P3 (minor)
     - The shift table is filled only after the pack closes. When the close comes as the
       core frees, the core idles about 250 cycles (BG1) or 145 (BG2) after its APP load,
       8 to 9 % of an eight-iteration decode, twice that when two cores fill at once from
       the shared ROM.
     - performance
     - The fill runs in schedule order, and the first pass may follow the fill pointer
       one circulant behind.
     - scheduler bench ``fill_follow`` and ``rom_contention``, and the core-time figure of
       ``test_pack_small_jobs_target``
