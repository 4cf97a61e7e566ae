bt_disp
=======

``bt_disp`` hands the code-block tasks of ``bt_jobq`` to the front end and the cores in
task order, and routes every block completion to ``bt_out`` and ``bt_harq``. It holds no
block data. Its state is the reorder-slot count, the owner bit of each input buffer, a
table of two bits per input buffer and the mask of aborted jobs.

Submodules
----------

================= ==========================================================================
Module            Function
================= ==========================================================================
``bt_disp``       resource checks, core and buffer choice, block push, buffer ownership
``bt_disp_done``  completion arbitration, status and write-back requests, buffer table
================= ==========================================================================

Dispatch
--------

The task at the head of the task stream is taken only when all of these hold in the same
cycle: a reorder slot is free, a core with a free input buffer is ready, and ``bt_ingest``,
``bt_rrec``, ``bt_harq`` and ``bt_out`` are ready. The block is then pushed to each of them
and to the chosen core, with one valid per receiver, all raised in that cycle and only
then. A receiver's ready must therefore not depend on its valid. The ready of ``bt_harq``
covers room in its hazard table.

Reorder slots are allocated circularly from slot 0 after reset. ``bt_out`` drains them in
the same order and returns one per ``i_rob_free_valid`` pulse, so the slots in use are a
count. A core is idle when neither of its two buffers is owned. An idle, ready core is
chosen first, in turn among the idle cores, and otherwise a ready core with one free
buffer, in turn among those. The chosen buffer is buffer 0 when it is free and buffer 1
otherwise.

A buffer is owned from dispatch until ``bt_harq`` releases it after the block's
write-back or cancel (``i_release_*``). A block of a job without HARQ frees its buffer at
the done of its core.

``o_blk`` carries the task with the slot, the core and the buffer. ``harq_read`` is set for
a HARQ job that is not new data. The hazard-table entries are left 0 because ``bt_harq``
allocates them itself.

Completion
----------

The cores' done requests are served in turn. A done is accepted only when ``bt_out`` is
ready for the status and, for a block of a HARQ job, ``bt_harq`` is ready for the
write-back request in the same cycle. ``o_status_valid`` and ``o_wb_valid`` are raised
only in the cycle of acceptance. The status carries the core's iteration count, pass,
CRC, syndrome, check-pass and aborted bits. The write-back request is cancelled when the
job has one block and the block passed without being aborted. It is marked aborted when
the core reports the block aborted or the job is in the abort mask, an abort arriving in
that cycle included. The buffer table holds the job's HARQ enable and whether ``C = 1`` for
the block in each input buffer. It is written at dispatch and read with the core and buffer
of the done, which the block owns until then.

Descriptor errors and aborts
----------------------------

A task of a descriptor-error job, or of a job whose bit is set in the abort mask, takes a
reorder slot only. It is pushed to ``bt_out`` alone with ``o_out_blk_skip`` set, when a
slot is free and ``bt_out`` is ready, and it reaches no core and no front-end unit. Its
``core``, ``buffer`` and ``harq_read`` fields in ``o_blk`` carry no meaning.

The abort mask has one bit per job identifier. A bit is set by the abort broadcast, which
also applies to a task presented in the same cycle, and it is cleared when ``bt_out``
returns the identifier at job completion. An abort of a job that is still queued in
``bt_jobq`` is therefore kept until its tasks arrive, which clearing at the first task
would lose. The mask leaves on ``o_abort_mask``, so that ``bt_harq`` and the cores apply
an abort to a block that was dispatched before the abort but reaches them after it.

Ports
-----

======================== ====== =============== ===============================================
Port                     Dir    Width           Description
======================== ====== =============== ===============================================
i_clk, i_rst_n           in     1               clock, synchronous reset (active low)
i_task_valid             in     1               task from ``bt_jobq``
o_task_ready             out    1               may depend on the task and on valid
i_task                   in     task_t
i_abort_valid            in     1               abort broadcast
i_abort_job              in     4
i_job_free_valid         in     1               identifier returned by ``bt_out``
i_job_free_id            in     4
o_abort_mask             out    16              abort mask, one bit per job identifier
o_blk                    out    blk_t           dispatched block, shared by every receiver
o_ingest_blk_valid       out    1               to ``bt_ingest``
i_ingest_blk_ready       in     1
o_rrec_blk_valid         out    1               to ``bt_rrec``
i_rrec_blk_ready         in     1
o_harq_blk_valid         out    1               to ``bt_harq``
i_harq_blk_ready         in     1
o_core_blk_valid         out    4               to the chosen core
i_core_blk_ready         in     4
o_out_blk_valid          out    1               to ``bt_out``, also for a skipped block
i_out_blk_ready          in     1
o_out_blk_skip           out    1               block complete on arrival
i_rob_free_valid         in     1               oldest reorder slot returned
i_release_valid          in     1               buffer free after write-back
i_release_core           in     2
i_release_buffer         in     1
i_done_valid             in     4               block done, per core
o_done_ready             out    4
i_done                   in     4 x core_done_t
o_status_valid           out    1               status to ``bt_out``
i_status_ready           in     1
o_status_rob             out    4
o_status                 out    cb_status_t     core fields, the rest 0
o_wb_valid               out    1               write-back request to ``bt_harq``
i_wb_ready               in     1
o_wb_rob                 out    4
o_wb_core                out    2
o_wb_buffer              out    1
o_wb_cancel              out    1               ``C = 1`` and passed, not aborted
o_wb_aborted             out    1
======================== ====== =============== ===============================================

Verification
------------

The unit bench ``dv/unit/disp`` (``python3 -m pytest dv/unit/disp``) drives random tasks,
receiver readiness, core completions, buffer releases, slot returns and aborts against a
model of the rules above. It checks that every task is taken exactly when the rules allow,
the valids, the core and buffer choice with the idle-core preference, the status and
write-back fields, and that all 16 slots fill and drain. ``make test`` runs its four tests,
and the unit also runs in every top-level test.
