Formal verification
===================

SymbiYosys proves, at sizes a solver can finish, the rules that simulation misses most
easily: ordering, exclusive ownership, nothing lost or duplicated, and progress within a
bound. The proofs cover the reorder buffer and the HARQ hazard table. Each proof wraps the
RTL in a harness (``formal/bt_*_env_fv.sv``) that drives its inputs with the freedom the
neighbouring units have, and instantiates a checker (``formal/bt_rob_fv.sv``,
``formal/bt_haz_fv.sv``) that holds the properties. The RTL is read unchanged.

Every property is written twice. The solver reads single-expression immediate assertions
(``FORMAL`` defined), because Yosys takes no implication or delay operator. The simulators
read the same rules as concurrent SVA with ``|->`` and ``##`` (``BT_SVA`` defined).
``formal/bt_rob_bind_fv.sv`` binds the reorder-buffer checker into ``bt_top`` and
``formal/bt_haz_bind_fv.sv`` binds the hazard checker into ``bt_harq``.

Reorder buffer
--------------

Reorder slots form one ring that spans two units. ``bt_disp`` allocates the next slot
when it dispatches a block and counts the slots in use. ``bt_out`` queues the block in
dispatch order, records the slot's status from ``bt_disp``, drains the oldest slot once
its status is in (or at once for a skipped block) and returns it with
``o_rob_free_valid``. The harness ``bt_rob_env_fv`` therefore instantiates both units,
connected as in ``bt_top``, and the checker follows the ring with a reference model of
its own: the next slot to allocate, the oldest slot, the count, and per slot whether it is
in use, skipped or complete, and the status fields posted for it.

=================== ==========================================================================
Assertion           Rule
=================== ==========================================================================
alloc_order         a block takes the slot after the previous block's, from slot 0 after reset
alloc_free          a slot is allocated only while fewer than ``ROB_SLOTS`` are in use and
                    only when it is not in use
status_owned        a status arrives only for a slot in use, not skipped and without status
head_oldest         the drain queue head is the oldest slot in use, and the queue is empty
                    only when no slot is in use
head_skip           the head's skip bit is the one it was dispatched with
drain_status        the drain starts a block with the status fields posted for its slot
free_order          a slot is returned only as the oldest slot in use
free_complete       a slot is returned only when its status is in or it was skipped
slot_offered        a skipped task is taken whenever a slot is free
progress            the oldest slot, once complete, is returned within ``PROGRESS_BOUND``
                    cycles
=================== ==========================================================================

``alloc_free`` and ``free_order`` give exclusive ownership, and ``free_order`` with
``status_owned`` and ``drain_status`` give that no slot, status or block is lost or
duplicated. The progress bound is 36 cycles (``ROB_WORDS + 3``): one cycle to start, 33
data words of the largest block, the flush word of a job's last block and the status word.

Environment
~~~~~~~~~~~

Tasks follow the rules of ``bt_jobq``: the blocks of one job arrive in order ``r = 0`` to
``C - 1`` with the job's fields unchanged, a job identifier is used again only after
``bt_out`` returns it, a descriptor-error job is one block, and an offered task is held
until it is taken. ``C`` is 1 to 3, ``K'`` is 25 to 8,448 and ``A`` is at least 24 (at
most 8,424 for ``C = 1``). Output and status addresses are free in bits 11 to 5 so that
bursts meet 4 KB boundaries. Aborts, receiver readiness and buffer releases are free, and
a release only returns a buffer whose write-back was requested. A core reports done only
for a block it holds, once, with the block's core, buffer and job, and holds a done that
is not yet taken. Hard-bit words, HARQ flags and generations carry no slot state and are
tied off. Reset is applied in the first cycle only.

Proofs
~~~~~~

All tasks run at the full size, ``ROB_SLOTS = 16``, which comes from ``bt_pkg`` and is not
a module parameter.

=============== =============== ====================== ================================ ========
Task            Engine          Result                 Scope                            Run time
=============== =============== ====================== ================================ ========
rob_order       smtbmc yices    unbounded, k-induction every property except progress   19 s
                                (depth 1)
rob_order_cover smtbmc yices    all covers reached by  ring full, wrap, skipped slot,   28 s
                                step 33                status out of order, return and
                                                       allocation in one cycle
rob_drain       smtbmc yices    unbounded, k-induction every property with progress,    21 s
                                (depth 1)              under the room assumption
rob_room        abc bmc3        bounded, depth 36      queue room under a ready write   108 s
                                                       port
rob_room_cover  smtbmc yices    all covers reached by  a job completed, a head write,   320 s
                                step 20                room below 28 beats
=============== =============== ====================== ================================ ========

``rob_order`` and ``rob_drain`` cut the write path away: the drain's view of queue room,
the abort mask and the job-completion outputs of ``bt_out`` become free inputs, which
admits every behaviour of the real write path and more. The read data of the reorder RAM
is free in every task, because it carries hard bits only. ``rob_drain`` assumes that the
write queues report room for at least six beats (``DRAIN_ROOM``), which the drain needs to
issue in every cycle: the four words in its pipeline, the one it issues and one more.

``rob_room`` checks that assumption with the real write path, an AW and W channel that are
always ready, a write response as soon as a write is complete, and at most one head write
per completed job. Block completion (the drain's view of the slot status) is free there,
and only the room assertion is kept. ``rob_room_cover`` shows that this depth reaches a
completed job, a head write and room below 28 beats. The depth is short against the queues
(64 beats and 32 bursts), so the check does not show that the room holds when they fill.

The unbounded tasks carry lemmas in the harness that tie the RTL to the reference model:
the allocation pointer and count of ``bt_disp``, the queue pointers of ``bt_out`` (queue
entry ``k`` holds slot ``k``), its per-slot status bits and fields, the drain state, and the
drain's word counter against the cycles waited. They are proved along with the properties.

HARQ hazard table
-----------------

``bt_harq_haz`` holds a read and a write entry per reorder slot. When a HARQ block is
allocated, each of its entries records which older entries of an overlapping range it
waits for. The read stage of ``bt_harq`` takes a block's slot operation, and with it the
decision to combine, only when its read waits for nothing. ``bt_harq_wb`` starts or
cancels a write-back only when its write waits for nothing. Reads retire on the last
read response, and write-backs retire through the retire queue after their last write
response, their cancel or their drop.

The harness ``bt_haz_env_fv`` wraps ``bt_harq``. The checker follows the table with a
reference of its own: per slot the two entries, the range, which blocks are older (the
order of allocation, the read of a block before its write), and whether each entry was
granted, took effect and finished its access. It reads these events:

============== ================================================================================
Event          Signal in ``bt_harq``
============== ================================================================================
allocation     the allocation port of ``bt_harq_haz``
read grant     the read stage takes the slot operation of a block that must wait (``needs_order``)
read issue     ``bt_harq_read`` loads a read burst
read done      the last beat of the block's last read burst, or the read stage passes a block
               that reads nothing
write start    ``bt_harq_wb`` starts its engine on an entry
cancel, drop   ``bt_harq_wb`` picks an entry without starting the engine, or picks an aborted one
write done     the write response of the last burst
retire         the retire inputs of ``bt_harq_haz``
============== ================================================================================

=================== ========================================================================
Assertion           Rule
=================== ========================================================================
alloc_free          an entry is allocated only when it is not active
read_grant_owned    a read is granted once, for an active read entry
read_grant_order    a read is granted only when no older overlapping write is active
read_issue_owned    a read burst is issued only for an active, granted read entry
read_issue_order    a read burst is issued only when no older overlapping write is active
write_owned         a write-back starts, cancels or drops once, for an active write entry
write_order         a write-back or cancel proceeds only when no older overlapping read or
                    write is active, the block's own read included
read_retire_owned   only active read entries retire
write_retire_owned  only active write entries that have started, cancelled or dropped retire
write_retire_order  a write that took effect (not dropped) retires only when no older
                    overlapping write is active, so two writes of one range retire in
                    dispatch order
read_retire_bound   a read entry retires within ``RETIRE_BOUND`` cycles of its last beat
write_retire_bound  a write entry retires within ``RETIRE_BOUND`` cycles of its last write
                    response, cancel or drop
=================== ========================================================================

``RETIRE_BOUND`` is 18 cycles (``ROB_SLOTS + 2``), because the retire queue serves one
entry per cycle and holds at most one entry per slot. Note that the table does not order a
block's write-back after the block's own read. The data path does: the core finishes the
block only after its last combined beat, so its write-back request follows the read's last
beat. The harness makes this an assumption and ``write_order`` checks it. An aborted
write-back that has not started is dropped at once without waiting for older entries. It
writes nothing and changes no slot, so ``write_retire_order`` leaves it out.

Environment
~~~~~~~~~~~

The table and its users are read at the full size (16 slots, 34-bit ranges), but the
blocks use 4 of the 16 reorder slots (``SLOTS_USED``), a range start of 0 to 7 units
(``UNIT_BITS``) and 1 to 4 beats (``MAX_BEATS``), so ranges overlap often and every access
is one burst. A slot takes a new block only after its previous block has left the core: a
HARQ block with its write-back request, any other block with a free event after the read
stage. A write-back is requested once per block, after the block has passed the read stage
and its read entry has retired. Job fields, aborts, job ends and software clears are free.
A read response arrives only while a read burst is outstanding, with ``RLAST`` free, and a
write response only while an address and a last data beat are outstanding. The slot table
and the combiner are cut away: their readiness and results are free, a slot-table result
arrives only while the read stage waits for one, and landed beats are taken only once
they are there. The bound assumes that the slot table takes an operation in every cycle,
which it does after its reset sweep. Reset is applied in the first cycle only.

Proofs
~~~~~~

=============== ================ ====================== ============================== ========
Task            Engine           Result                 Scope                          Run time
=============== ================ ====================== ============================== ========
haz_order       smtbmc bitwuzla  unbounded, k-induction every property except the      79 s
                                 (depth 2)              bounds
haz_order_cover smtbmc yices     all covers reached by  a read waiting on a write, a    33 s
                                 step 8                 write waiting on a read, a
                                                        write after a write, cancel,
                                                        drop, read burst
haz_bound       smtbmc bitwuzla  unbounded, k-induction the two retire bounds           76 s
                                 (depth 2)
=============== ================ ====================== ============================== ========

The lemmas of these proofs tie the table's active bits, ranges and wait rows to the
reference, and give the contents of every queue between allocation and retire: the read
stage, the read commands, the read bursts, the write bursts and the retire queue, each
entry with its slot, its entry state and unique among the others.

Left out
--------

* ``ROB_SLOTS`` comes from ``bt_pkg`` and is no module parameter. The reorder-buffer proofs
  therefore run at 16 slots, and the hazard proofs at 16 entries of which the environment
  uses 4. Hazards among more than four blocks in flight, and a retire queue deeper than
  four, are not covered.
* Queue room for the drain is checked only to depth 36 after reset, so progress of the
  reorder buffer is unbounded only under the room assumption. An unbounded proof of the
  write path (``abc pdr``) did not finish in 15 minutes.
* Reset is not applied again after the first cycle.
* The data paths are not checked here: hard bits, CRC, strobes and beat addresses in
  ``bt_out``, and combined values, generations, bitmaps and slot states in ``bt_harq``. The
  unit testbenches and the HARQ protocol model cover them.

Simulation
----------

The concurrent forms were run in the unit testbenches with the checkers bound in:
``bt_rob_fv`` into ``bt_out`` (all six tests of ``dv/unit/out`` passed) and ``bt_haz_fv``
into ``bt_harq`` (all 14 tests of ``dv/unit/harq`` passed). With ``PROGRESS_BOUND`` set to 2
or ``RETIRE_BOUND`` set to 1, six of six and 13 of 14 tests failed on the bound, which
shows that the checkers are active. The bind files elaborate against ``bt_top``. In simulation
``PROGRESS_BOUND`` is 4,096 cycles, because the memory models add latency and stalls that
the proofs leave out, and ``RETIRE_BOUND`` keeps its value of 18.

Running
-------

``make formal`` runs ``formal/Makefile``, whose default target runs every task and fails
on a failed, undecided or timed-out proof. Each task is also a target of its own (``make
-C formal rob_order``), and ``make -C formal lint`` checks the concurrent forms with
Verilator and slang. The work folders go to ``build/formal``. ``TIME_LIMIT`` (900 s) stops a
task that runs too long, which fails the target. The run times above were measured with
``make -C formal -j2`` (6 minutes in all).
