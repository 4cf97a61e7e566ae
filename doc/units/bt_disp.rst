bt_disp
=======

``bt_disp`` hands the code-block tasks of ``bt_jobq`` to the front end and the cores in
task order, groups consecutive blocks into packs, and routes every block completion to
``bt_out`` and ``bt_harq``. It holds no block data. Its state is the reorder-slot count,
the record of the open pack, one pending close, the pack state and work of each input
buffer, the work each core reports, a block table per lane slot of each buffer, the write
regions of the open pack and the mask of aborted jobs.

Submodules
----------

================== =========================================================================
Module             Function
================== =========================================================================
``bt_disp``        resource checks, pack forming, core and buffer choice, block push, close
``bt_disp_buf``    pack state of each input buffer, block release count, waiting work
``bt_disp_region`` HARQ write regions of the open pack, overlap with the head task's read
``bt_disp_done``   completion arbitration, status and write-back requests, block table
================== =========================================================================

State
-----

==================================== ===================== =====================================
Register                             Width                 Content
==================================== ===================== =====================================
``alloc_r``                          4                     next reorder slot
``used_r``                           5                     reorder slots in use, one per pack
``abort_r``                          JOB_SLOTS             abort mask
``head_abort_r``                     1                     abort mask entry of the head task
``open_r``                           1                     a pack is open
``pack_rob_r``, ``pack_core_r``,     rob_t, core_t, 1      place of the open pack
``pack_buffer_r``
``pack_bg2_r``, ``pack_zc_limit_r``  1, 9                  join test of the open pack
``pack_log_r``, ``pack_count_r``     pack_log_t,           S as log2, blocks so far
                                     pack_count_t
``close_valid_r``, ``close_r``,      1, pack_close_t, 1    pending close, and whether it goes
``close_core_r``                                           to a core
``held_r`` and flags (per buffer)    4 x 2 x 6             held, closed, close sent, started,
                                                           core seen idle, counted by the core
``blocks_r``, ``released_r``         4 x 2 x pack_count_t  blocks of the buffer's pack, releases
(per buffer)
``limit_r``, ``bg2_r`` (per buffer)  4 x 2 x (5 + 1)       largest iteration limit and base
                                                           graph of the buffer's pack
``work_r``                           4 x work_t            work left that each core reported
``valid_r``, ``start_r``, ``end_r``  8 x (1 + 34 + 35)     HARQ write regions of the open pack,
(per lane slot)                                            in 64-byte beats
``head_known_r``, ``overlap_r``      1, 1                  head task not taken in the last cycle,
                                                           and its overlap with those regions
``harq_en_r``, ``single_r``,         4 x 2 x 8 x           block table, by core, buffer and
``job_r``, ``aborted_r``             (1 + 1 + 6 + 1)       lane slot
==================================== ===================== =====================================

Dispatch
--------

The task at the head of the task stream is taken only when every receiver is ready in the
same cycle: ``bt_ingest``, ``bt_rrec``, ``bt_harq``, ``bt_out`` and the core that receives
the block. The block is then pushed to each of them, with one valid per receiver, all
raised in that cycle and only then. A receiver's ready must therefore not depend on its
valid. The ready of ``bt_harq`` covers room in its hazard table, so every block reserves
its hazard entries in dispatch order.

``o_blk`` carries the task with the reorder slot, the core, the buffer and the block's
place in its pack (``pack.first``, ``pack.slots_log`` and ``pack.lane_slot``). ``harq_read``
is set for a HARQ job that is not new data. The hazard-table entries are left 0 because
``bt_harq`` allocates them itself.

Packs
-----

At most one pack is open. A task that finds no open pack opens one: it takes the next
reorder slot, a free input buffer and lane slot 0, and it sets the pack's slot count S from
its lifting size and from ``PACK_CTRL``, which is sampled at this moment.

=============== ================
Zc              S of the block
=============== ================
up to 48        8
49 to 96        4
97 to 192       2
above 192       1
=============== ================

S is the smaller of this value and ``2 ** i_pack_max_log``, and 1 when ``i_pack_enable`` is
clear. A later task joins the open pack in the next lane slot when it has the pack's base
graph and a lifting size of at most 384 / S. It takes the pack's reorder slot, core and
buffer. The open pack closes:

- at the dispatch of its S-th block,
- when the head task cannot join it (another base graph, a larger lifting size, a
  descriptor error or an aborted job),
- when the head task reads HARQ data (HARQ enabled and not new data) and its read region
  overlaps the write region of a HARQ block already in the pack,
- when another core has a free input buffer, no pack decoding (``i_core_busy`` low) and no
  waiting pack, or when the pack's own core has neither a pack decoding nor a waiting pack.

A block's HARQ region is ``job.harq_beats`` beats of 64 bytes from ``harq_addr``, as the
hazard table of ``bt_harq`` sees it. A read that overlaps a write of its own pack would
wait for that pack's decode, which waits for the read, so the pack is closed before the
task joins. The overlap test passes a register, so such a task waits one cycle at the head
before it can join a pack that holds a HARQ block.

A waiting pack is a closed pack whose work the core does not report yet, loaded or still
loading, accepted by the decoder or not (see Buffers and reorder slots). The last rule
closes a pack as soon as its own core has nothing to decode, so a closed pack waits only
for blocks that were dispatched before its close and never for a task that has not
arrived. While the own core's next pack still loads, the open pack stays open and can
take more blocks, because it could not start before that pack in any case.

With S = 1 the pack closes at the dispatch of its only block, so with
``i_pack_enable`` clear every block is followed by its close and dispatch behaves as
before packing.

Placement
---------

A new pack is placed on an idle, ready core first, in turn among the idle cores. A core is
idle when neither of its two buffers is held. Otherwise the pack is placed on the ready
core with a free buffer whose work is smallest, the lower core index on a tie. The work of
a core is its ``i_core_work_left`` of the previous cycle (``work_r``) plus the work of each
of its waiting packs, which is the pack's largest iteration limit times ``ITER_CYCLES_BG1``
or ``ITER_CYCLES_BG2``. A core that holds a long pack still loading is therefore not
chosen over a core whose running pack ends sooner. The chosen buffer is buffer 0 when it
is free and buffer 1 otherwise. The placement depends on registers and on the cores'
readies only.

Close
-----

The close carries ``pack_close_t`` (reorder slot, core, buffer and block count). It is held
in one register and sent once per pack, after the dispatch of the pack's last block, to
the pack's core and to ``bt_out`` together. ``o_core_close_valid`` of the core and
``o_out_close_valid`` are raised in the same cycle, and only when both readies are high. A
dispatch that closes its pack, and a close without a dispatch, need the register to be
empty or sent in that cycle. A task that cannot join the open pack is taken no earlier
than the cycle after the close.

Buffers and reorder slots
-------------------------

An input buffer is held from the dispatch that opens its pack until every block of the
pack has been released and the close has been sent. ``bt_harq`` releases a block after its
write-back or cancel (``i_release_*``), and a block of a job without HARQ is released at the
done of its core. The releases are counted against the pack's block count, and the buffer
is free one cycle after the last one. ``bt_disp_buf`` also marks the buffer's pack closed
when its close is decided and started when the core reports ``i_core_pack_start`` with the
buffer. It keeps the largest iteration limit of the pack's blocks and the pack's base
graph.

A closed pack is waiting until the core's work figure holds it. The decoder accepts the
next pack while the running one decodes, raises ``i_core_busy`` for it only after the
running pack has ended, and reports its work a few cycles after that. The pack is
therefore counted by the core from the first cycle with ``i_core_busy`` high and
``i_core_work_left`` above zero after the core was seen without a pack decoding since the
pack's start. That cycle's work reaches ``work_r`` in the cycle the pack stops waiting. A
pack that the core never reports, because all its blocks were aborted before it started,
stays waiting until its buffer is free.

A reorder slot is taken by each pack when it opens, so the slots in use are a count of
packs. Slots are allocated circularly from slot 0 after reset. ``bt_out`` drains the
blocks of every pack, learns their number from the close, and returns the slot with one
``i_rob_free_valid`` pulse.

Completion
----------

The cores' done requests are served in turn, one block at a time. A done is accepted only
when ``bt_out`` is ready for the status and, for a block of a HARQ job, ``bt_harq`` is ready
for the write-back request in the same cycle. ``o_status_valid`` and ``o_wb_valid`` are
raised only in the cycle of acceptance, and both name the block by its reorder slot and
lane slot (``blkid_t``). The status carries the core's iteration count, pass, CRC,
syndrome, check-pass and aborted bits. The write-back request is cancelled when the job
has one block and the block passed without being aborted. It is marked aborted when the
core reports the block aborted or the job is in the abort mask, an abort arriving in that
cycle included.

The block table holds, for each lane slot of each buffer, the job's HARQ enable, whether
``C = 1``, the job identifier and the job's bit of the abort mask. It is written at
dispatch and read with the core, buffer and lane slot of the done, which the block's pack
holds until then. The abort bit is written with the mask's next value for the job and then
takes every abort broadcast and identifier return of that job, as the mask does, so it
always equals the mask's entry for the slot's job. A done therefore reads 16 entries of its
own core rather than the 64-bit mask by its job, which is too deep for the paths from
``i_done`` to ``o_wb_cancel`` and ``o_wb_aborted``. Only the abort broadcast of the done's
own cycle is compared with the done's job. The slots compare the broadcast and the returned
identifier through a decode of each pair of bits, which keeps the load of 64 compares off
``i_abort_job``.

Every core's done is looked up in parallel, and the arbiter only selects the results. The
HARQ enables of the cores without the grant are cleared before the lookup, so that the
selection adds no level after it on the path to ``o_status_valid``.

Descriptor errors and aborts
----------------------------

A task of a descriptor-error job, or of a job whose bit is set in the abort mask, forms a
pack of its own. It closes the open pack first, then takes a reorder slot and is pushed to
``bt_out`` alone with ``o_out_blk_skip`` set, when a slot is free, ``bt_out`` is ready and
the close register is free. It reaches no core and no front-end unit. Its close, with a
count of 1, goes to ``bt_out`` only, so ``bt_out`` drains and frees every reorder slot by
the same rule and the block's status keeps its place in dispatch order. Its ``core``,
``buffer`` and ``harq_read`` fields in ``o_blk`` and in the close carry no meaning.

A job that is aborted after some of its blocks joined a pack leaves them in the pack. The
core stops those slots, and their done and write-back are routed as for any other aborted
block.

The abort mask has one bit per job identifier. A bit is set by the abort broadcast, which
also applies to a task presented in the same cycle, and it is cleared when ``bt_out``
returns the identifier at job completion. The head task's entry of the mask is read
through a register (``head_abort_r``), which takes the abort and the identifier return of
its cycle. While any bit of the mask is set, a task therefore waits one cycle at the head
before it is taken, as a task that reads HARQ data does. With the mask clear, only an
abort in the task's own cycle can make it a short-path task. An abort of a job that is still queued in
``bt_jobq`` is therefore kept until its tasks arrive, which clearing at the first task
would lose. The mask leaves on ``o_abort_mask``, so that ``bt_harq`` and the cores apply
an abort to a block that was dispatched before the abort but reaches them after it.

Ports
-----

========================== ====== ================= ==========================================
Port                       Dir    Width             Description
========================== ====== ================= ==========================================
i_clk, i_rst_n             in     1                 clock, synchronous reset (active low)
i_task_valid               in     1                 task from ``bt_jobq``
o_task_ready               out    1                 may depend on the task and on valid
i_task                     in     task_t
i_pack_enable              in     1                 ``PACK_CTRL`` enable
i_pack_max_log             in     pack_log_t        ``PACK_CTRL`` most slots, as log2
i_abort_valid              in     1                 abort broadcast
i_abort_job                in     job_id_t
i_job_free_valid           in     1                 identifier returned by ``bt_out``
i_job_free_id              in     job_id_t
o_abort_mask               out    JOB_SLOTS         abort mask, one bit per job identifier
o_blk                      out    blk_t             dispatched block, shared by every receiver
o_ingest_blk_valid         out    1                 to ``bt_ingest``
i_ingest_blk_ready         in     1
o_rrec_blk_valid           out    1                 to ``bt_rrec``
i_rrec_blk_ready           in     1
o_harq_blk_valid           out    1                 to ``bt_harq``
i_harq_blk_ready           in     1
o_core_blk_valid           out    4                 to the pack's core
i_core_blk_ready           in     4
o_out_blk_valid            out    1                 to ``bt_out``, also for a skipped block
i_out_blk_ready            in     1
o_out_blk_skip             out    1                 block complete on arrival
o_core_close_valid         out    4                 close to the pack's core
i_core_close_ready         in     4
o_out_close_valid          out    1                 close to ``bt_out``, for every pack
i_out_close_ready          in     1
o_close                    out    pack_close_t      shared by both receivers
i_core_busy                in     4                 a pack decoding, per core
i_core_work_left           in     4 x work_t        work left of the running pack, per core,
                                                    registered before use
i_core_pack_start          in     4                 the core's decoder took a pack
i_core_pack_start_buffer   in     4                 the buffer of that pack
i_rob_free_valid           in     1                 oldest reorder slot returned
i_release_valid            in     1                 block released after write-back
i_release_core             in     core_t
i_release_buffer           in     1
i_done_valid               in     4                 block done, per core
o_done_ready               out    4
i_done                     in     4 x core_done_t
o_status_valid             out    1                 status to ``bt_out``
i_status_ready             in     1
o_status_blk               out    blkid_t
o_status                   out    cb_status_t       core fields, the rest 0
o_wb_valid                 out    1                 write-back request to ``bt_harq``
i_wb_ready                 in     1
o_wb_blk                   out    blkid_t
o_wb_core                  out    core_t
o_wb_buffer                out    1
o_wb_cancel                out    1                 ``C = 1`` and passed, not aborted
o_wb_aborted               out    1
========================== ====== ================= ==========================================

Verification
------------

The unit bench ``dv/unit/disp`` (``python3 -m pytest dv/unit/disp``) drives random tasks,
receiver and close readiness, ``PACK_CTRL``, buffer releases, slot returns in drain order,
aborts and a model of each core. The core model takes a closed and loaded pack while
another decodes or once it is free, decodes it after at least one cycle without a pack
decoding, reports its work zero to four cycles after its busy level rises and reports its
blocks done in any order. A Python model of the rules above checks every dispatch
(reorder slot, lane slot, S, join test, HARQ overlap, core and buffer choice, the work of
waiting packs included), every close (its fields and receivers, and that a close reason
held since the pack's last block), and every status and write-back. It also fails a run
when a close reason, or a dispatch the rules allow, stays unserved for longer than a few
cycles.

================================ ==========================================================
Test                             Content
================================ ==========================================================
test_dispatch_random             packing disabled, multi-block jobs, random readiness
test_dispatch_full_readiness     packing disabled, every receiver ready
test_dispatch_aborts             packing disabled, frequent aborts
test_dispatch_slots_full         packing disabled, slow drain, all 16 reorder slots in use
test_pack_random                 packing, small jobs, random ``PACK_CTRL`` changes
test_pack_each_size              runs of one lifting-size range, a full pack of each S
test_pack_close_reasons          every close reason seen at least once
test_pack_least_work             at least 10 placements decided by the least work left
test_pack_waiting_work           slow loads, at least 10 placements that the waiting packs
                                 decide and 5 packs kept open by a waiting pack on an idle
                                 own core
test_pack_ctrl_changes           ``PACK_CTRL`` changes while a pack is open, every S opened
test_pack_aborts                 frequent aborts, an aborted block in a pack of several
test_pack_close_on_free          tasks with gaps, packs closed by a free core alone
test_pack_harq_overlap           retransmissions over two HARQ regions, 10 overlap closes
test_pack_seeds                  six runs with random parameters
================================ ==========================================================

A proof on the whole unit (``formal/disp_close.sby``, tasks ``prove`` and ``cover``, run by
``make formal``) shows
by k-induction that an open pack whose own core has neither a pack decoding nor a waiting
pack is closed within one cycle, and that a pending close is sent at once when both of its
receivers are ready. The
receivers' readies are held high in that proof and every other input is free. The checker
``bt_disp_close_fv`` also has a concurrent form for simulation.

The model checks the acceptance in the four tests without packing against the rules with a short
tolerance, where the bench before packing required acceptance in the exact cycle. Cover
properties in ``bt_disp`` mark each close reason and each S, an open pack kept open by a
waiting pack, a placement that the waiting packs decide and a task held for the abort
mask, for a formal or coverage run. ``make test`` runs the unit's fourteen tests, and the
unit also runs in every top-level test. ``test_pack_long_slot_loading`` checks the
placement at the top level.
