HARQ ordering models
====================

The HARQ slot and ordering rules of the interface chapter are model-checked in Murphi with
``rumur``. ``make model`` (``model/Makefile``) generates each verifier, compiles it with
``cc -O2 -mcx16`` and runs it with two threads and a limit of five minutes. A verifier
fails the target on an assertion, an invariant, a liveness property or a cover that is
never hit. ``make -C model mutants`` checks that the models catch broken rules.

Message model
-------------

``model/harq_msg.m`` treats every exchange of the protocol as one atomic step: dispatch of
a block, the read-stage decision, each R beat, each write burst and its B response, the
combine, the core's done with its write-back request or cancel, the job end, an abort, a
slot clear and a reset. Each handler asserts the state that expects its message.

Three jobs are dispatched in order. Each chooses its slot, new data or combining, and one
of three layouts: ``C = 1`` with a one-cell region, ``C = 1`` with a two-cell region (the
same ``C`` with another ``Ncb``), and ``C = 2`` with one cell per block. Slot 0 places its
regions from memory cell 0 and slot 1 from cell 1, so the second cell of slot 0 aliases the
region of slot 1. Three core buffers are shared by the blocks. One fault is allowed per
run: an error response on an R beat or a B response, a soft-bit error, an abort, a slot
clear or a reset.

Ghost state records, for every memory cell, the job and block that last wrote it, whether
that write-back completed with every response OKAY and whether a burst is in flight. Each
job carries the transport block that software means it to be. A new-data job starts one,
and a combining job continues the slot's last one. The model checks that:

* a combining block reads no cell with a write burst in flight, and every cell it reads
  that belongs to its own slot holds the complete write-back of the same transport block,
  block index and layout (cells written through an aliasing slot are software's choice),
* a combining job that is not restarted, and whose transport block saw no error, abort,
  clear or reset from its own or an older job, combines exactly when the last older
  write-back of its region completed and was not cancelled (this fails for the case of a
  waiting reader whose bitmap is cleared by a younger job),
* such a job is not restarted while its stored buffer is complete,
* no two write bursts to one cell are in flight, and writes of one region land in dispatch
  order,
* at the end, a job with an error or abort has left its slot INVALID unless the slot has
  moved to a later generation, every buffer is released and every burst answered,
* whenever the system is not at rest some step of the protocol can still be taken.

Pipeline model
--------------

``model/harq_pipe.m`` follows ``bt_harq`` one clock at a time: the allocation register and
the hazard rows written at allocation, the in-order read stage (idle, wait, pass), the slot
table with its arbiter, its S1 register, the bitmap RAM that returns old data on a
same-cycle write and the forwarding register, read issue against landing credits returned
one cycle after the combine reads them, the in-order combine, the pending write-backs per
buffer, the write engine with its B tracker, the retire queue and the job-end queue. Only
the stalls and bypasses of the unit are present.

It has one slot, two memory cells, a landing buffer of one beat, one-beat blocks and
bursts, three buffers and two jobs of up to two blocks. The slot starts HELD with a
complete two-block buffer of an earlier transport block, so the first job can combine. R
data and B responses return one cycle after their request, a job ends as soon as it can and
a block is dispatched as soon as a buffer is free. Decode times, the cycles in which sums
arrive and the moment a new job appears are free. One fault is allowed: an R error, an
abort or a slot clear. The data and completeness checks are those of the message model. A
liveness property requires that every state can still reach the state in which every job
has ended and every hazard entry, credit and buffer is back.

Reachability
------------

Each case below is a cover that must be hit:

========================= ========= ===========================================================
Case                      Model     Cover
========================= ========= ===========================================================
R1                        both      a combining block held at the read stage by an older write
                                    while a younger combining block waits behind it
R2                        message   a write-back retires after a younger generation was taken
R3                        message   a mismatched retransmission restarts
R4                        message   a job end finds its slot INVALID at its own generation
R8                        message   the second block of a two-block retransmission combines
J0, J1, J2                message   a reader combines behind a younger new-data job dispatched
                                    while it waited
younger abort             message   a reader combines although a younger job on its slot was
                                    aborted while it waited
aliasing                  message   a block reads a cell last written through the other slot
clear before a decision   message   a slot clear while a job waits for its generation
abort at job end          both      an abort takes effect at the job end
same-cycle requests       pipeline  a clear and a decision, a retire and a decision, an
                                    allocation beside the retire of an overlapping entry
forwarding                pipeline  a reader combines a write-back applied in the cycle before
write-back order          pipeline  a write-back requested while an older one of its region
                                    is still decoding
========================= ========= ===========================================================

Results
-------

Measured by ``make model`` with two threads on an otherwise idle machine:

============= ============ ============== ======== ==========
Model         States       Rules fired    Time     Result
============= ============ ============== ======== ==========
harq_msg      4,786,152    16,385,356     118 s    no error
harq_pipe     363,781      955,543        37 s     no error
============= ============ ============== ======== ==========

The limit of five minutes is wall time. On a machine loaded with other runs (a load
average near 20 on eight cores) ``harq_msg`` reached about 2.9 million states in that
time and failed the target.

``make -C model mutants`` breaks one rule in a copy of a model. Every mutant below is
caught:

=================== ========= ===============================================================
Mutant              Model     Fault and result
=================== ========= ===============================================================
gen_at_dispatch     message   generation decided at dispatch, so a waiting reader misses
                              the older write-back (completeness)
read_no_wait        message   no hazard wait at the read stage, and a write lands in a
                              region being read
write_no_order      message   writes wait only for older reads, and two bursts to one cell
                              are in flight
abort_at_once       message   an abort invalidates the slot at once, and the older reader
                              restarts although its buffer is complete
abort_early         message   an abort takes effect without waiting for the read stage, and
                              the aborted job leaves its slot valid
no_forward          pipeline  S1 ignores the forwarding register, and a decision misses a
                              bit set in the cycle before
head_of_line_write  pipeline  only the first pending write-back may start, and liveness
                              fails
alloc_beside_retire pipeline  allocation counts an entry retiring in the same cycle, and
                              liveness fails
=================== ========= ===============================================================

Findings
--------

Generation at dispatch. A new generation taken when a job's first block is dispatched
fails the message model with J0 new data, J1 combining and J2 of the same slot with another
size (or new data), dispatched while J1 waits for J0's write-back. J2 clears the bitmap,
J0's write-back is then dropped and J1 adds zero. Taking the generation at the read stage,
as the interface chapter does, passes every check.

Soft-bit errors. Making the slot INVALID when the block leaves the read stage is too early,
because a block leaves the read stage before its sums are complete, and the error is not
known then. The interface chapter, the unit and the models apply it when the block's last
beat is combined, under the generation rule. Every older reader has decided by then, and a
younger job that took a new generation is not touched. HARQ read errors are applied at
the same point.

Aborts after the job end. A job's identifier is reused once its header is written, which
can come before the last write response of its write-backs. The unit therefore applies an
abort that still waits for write bursts at the job end, under the generation rule. The
job's blocks have all left the read stage then, so no older reader is affected, and a later
OKAY response of the job finds the slot INVALID and sets no bit. Both models check this
rule. The final slot state is the one the interface chapter gives, but INVALID can be seen
before the last write response.

Slot clear before the read stage. A clear drops the updates of jobs that already hold a
generation. A job whose first block has not reached the read stage takes its generation
after the clear and runs normally, and a combining job waiting at the read stage restarts.
The interface chapter therefore drops only the updates of jobs past the read stage.

Redundant rules. Two rules never decide anything in the models: a write-back waiting for
older overlapping reads (every older read has retired before a younger block is decoded,
because blocks are combined in dispatch order), and an OKAY retire setting no bit while the
slot is INVALID (every way out of INVALID takes a new generation, and a later block of the
same generation checks INVALID). Mutants that remove either survive. The unit keeps both.

Freeing a write entry. The unit frees a write entry when the slot table takes its retire.
In the pipeline model, freeing it when the retire enters the queue is also safe, because
the slot table serves every queued retire, invalidation and job end before a decision.

Landing deadlock. The pipeline model is too small to show the deadlock of R1 with reads
issued out of order, because it needs three combining blocks whose regions do not overlap. A
mutant that issues reads youngest first survives, and R1 is covered by the unit's bench
(``r1_retransmission_behind_writeback``) instead.

Decisions
---------

* The read-stage decision of a first block is taken after the block's hazard wait, so a
  job behind a failed write-back restarts instead of running under an INVALID generation.
* A decision and a clear that reach the slot table together are served decision first, as
  the interface chapter's table of simultaneous requests asks. A retire, invalidation or job
  end in the same cycle as a clear is served before it, with the same final state as if it
  had been dropped.
* An abort of a job none of whose blocks was dispatched leaves the slot alone.
* A write-back whose first burst has been issued completes, so a region is never left half
  written by an abort.
* The models treat memory aliasing between slots as software's choice. A block that combines
  a cell last written through another slot is not an error.

Left out
--------

The message model allows one fault per run and bounds each run to three jobs, so two
faults in one run and longer histories are not checked. Generations do not wrap in either
model. The pipeline model has one slot, one-beat blocks, no error response on writes, no
reset, fixed R and B latencies and fixed-priority write-back selection (the unit uses round
robin, which only changes the order among ready write-backs). Neither model contains the
combine arithmetic, burst splitting at 4 KB or the reset sweep of the slot table, which the
unit's bench covers.

Tests from the models
---------------------

Each counterexample of the models is a directed test of ``dv/unit/harq``:

================================== ============================================
Test                               Case
================================== ============================================
j0_j1_j2_same_slot                 generation at dispatch, J2 new data
mismatched_job_behind_reader       generation at dispatch, J2 of another size
younger_abort_behind_reader        abort at once or without the read-stage wait
younger_soft_error_behind_reader   soft-bit error of a younger block
clear_while_reader_waits           clear before the read stage
r1_retransmission_behind_writeback read waits for an older write
r2_r3_reuse_and_mismatch           stale write-back, mismatched retransmission
r4_abort_vs_jobend                 abort and job end
r8_two_blocks                      every block of a two-block job written back
================================== ============================================

Two cases run at the top level, because they need the whole job flow. The top-level test
``test_harq_abort_writeback_after_header`` aborts a job whose write-back stays in flight
after its header is written, and ``test_harq_clear_before_read_stage`` clears a slot while a
retransmission and a new-data job of the slot wait ahead of the read stage.
