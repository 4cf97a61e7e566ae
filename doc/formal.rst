Formal verification
===================

SymbiYosys proves, at sizes a solver can finish, the rules that simulation misses most
easily: ordering, exclusive ownership, nothing lost or duplicated, and progress within a
bound. The proofs cover the reorder buffer and the write path behind it, the HARQ hazard
table and the HARQ slot table. Each proof wraps the RTL in a harness
(``formal/bt_*_env_fv.sv``) that drives its inputs with the freedom the neighbouring units
have, and instantiates a checker (``formal/bt_rob_fv.sv``, ``formal/bt_haz_fv.sv``,
``formal/bt_slot_fv.sv``) that holds the properties. The write-path rules hold only under
the harness's ready port, so they stay in the harness ``formal/bt_wr_env_fv.sv`` and have no
checker. The RTL is read unchanged.

Every property is written twice. The solver reads single-expression immediate assertions
(``FORMAL`` defined), because Yosys takes no implication or delay operator. The simulators
read the same rules as concurrent SVA with ``|->`` (``BT_SVA`` defined). The bind files
``formal/bt_rob_bind_fv.sv``, ``formal/bt_haz_bind_fv.sv`` and ``formal/bt_slot_bind_fv.sv``
place the checkers in ``bt_top``, ``bt_harq`` and ``bt_harq_slot``.

Reorder buffer
--------------

A reorder slot holds one pack of up to ``PACK_SLOTS`` blocks. ``bt_disp`` takes the next
slot when a pack opens and sends the pack's blocks, with lane slots 0, 1 and so on, and one
close with the pack's block count, which ``bt_out`` may see before, between or after the
blocks. ``bt_out`` queues the blocks in dispatch order, records each block's status from
``bt_disp``, drains the oldest block once its status is in (or at once for a skipped block)
and returns a slot with ``o_rob_free_valid`` once the pack's close is in and all of its
blocks are drained, packs in dispatch order. The harness ``bt_rob_env_fv`` instantiates
``bt_out`` and drives its block, close and status inputs as a dispatch model, and the
checker follows the packs with a reference model of its own: the next slot to open, the
oldest slot, the count, per slot whether it is in use and closed, its block count, the
blocks arrived and drained, and per block whether it is skipped or complete, and the status
fields posted for it.

=================== ==========================================================================
Assertion           Rule
=================== ==========================================================================
alloc_order         a pack's first block, in lane slot 0, takes the slot after the previous
                    pack's, from slot 0 after reset, only while fewer than ``SLOTS`` are in use
                    and only when it is not in use; a later block takes the next lane slot of
                    the newest pack
alloc_room          no block joins a closed pack that already holds its count
close_once          a slot is closed once per pack
status_owned        a status arrives only for a block that has arrived, is not skipped, is not
                    drained and has no status
head_present        the drain queue has a head exactly when a block has arrived and is not
                    drained
head_oldest         the head is the oldest such block: the first undrained lane slot of the
                    oldest pack that has one
head_skip           the head's skip bit is the one it was dispatched with
drain_status        the drain starts a block with the status fields posted for it
drain_complete      a block is drained only when its status is in or it was skipped
free_complete       a slot is returned only as the oldest slot in use, closed, with every block
                    of its count arrived and drained
free_prompt         the oldest slot is returned in the first cycle in which it is closed and
                    every block of its count is drained
progress            the head, once complete, is drained within ``PROGRESS_BOUND`` cycles, not
                    counting the cycles in which the write queues hold the drain for room
=================== ==========================================================================

``alloc_order`` and ``free_complete`` give exclusive ownership of a slot, and
``head_oldest`` with ``status_owned``, ``drain_status`` and ``drain_complete`` give that no
block or status is lost, duplicated or drained out of order. With ``free_prompt`` a pack
is returned as soon as its last block and its close are in, whichever comes last. The
progress bound is 43 cycles (``ROB_WORDS + 3``): one cycle to start, 40 data words of the
largest block, the flush word of a job's last block and the status word. A cycle in which
the drain has a word to issue but the queues of the burst former report too little room
(``space_ok`` low in ``bt_out_drain``) is not counted.

Environment
~~~~~~~~~~~

The dispatch model opens a pack with a free S (1 or 2 here) and block count (1 to S),
either with its first block or with a close that comes before its blocks, sends the pack's
blocks in lane order, and sends the closes in pack order with the pack's count. A new pack
opens only after every block of the previous one has been sent and while fewer than
``SLOTS`` slots are in use. Blocks follow the rules of ``bt_jobq``: the blocks of one job
arrive in order ``r = 0`` to ``C - 1`` with the job's fields unchanged, a job identifier
is used again only after ``bt_out`` returns it, and a descriptor-error job is one skipped
block. Any other block may be skipped. ``C`` is 1 to 3, ``K'`` is 25 to 8,448 and ``A`` is
at least 24 (at most 8,424 for ``C = 1``), and a block's output bits fit the ``40 / S``
words of its lane slot. Output and status addresses are free in bits 11 to 5 so that bursts
meet 4 KB boundaries. A core posts the status of a block it holds, once, with free fields
(``pass`` never with ``aborted``). Aborts are free. Hard-bit words, HARQ flags and
generations carry no slot state and are tied off. Reset is applied in the first cycle only.

Proofs
~~~~~~

``bt_out`` and ``bt_out_rob`` take the number of reorder slots and of block entries per
slot as parameters (``SLOTS``, ``PACK``), which the design leaves at ``ROB_SLOTS`` (16)
and ``PACK_SLOTS`` (8). The proofs run with ``SLOTS = 4`` and ``PACK = 2`` (packs of
S = 1 and 2), set in the harness, because the lemmas over the block queue grow with the
number of entries. The block queue of 8 entries is then held in flops (``bt_fifo``), while
the design's 128-entry queue is a ``bt_fifo_ram``, which these proofs do not read.

=============== =============== ====================== ================================ =====
Task            Engine          Result                 Scope                            Time
=============== =============== ====================== ================================ =====
rob_order       smtbmc yices    unbounded, k-induction every property except progress   33 s
                                (depth 1)
rob_order_cover smtbmc yices    all covers reached by  ring full, wrap, full pack,      6 s
                                step 10                close before the blocks, close
                                                       after the drain, skipped block,
                                                       status out of order, return and
                                                       opening in one cycle
rob_drain       smtbmc yices    unbounded, k-induction every property with progress     31 s
                                (depth 1)
=============== =============== ====================== ================================ =====

The tasks cut the write path away: the drain's view of queue room, the abort mask and the
job-completion outputs of ``bt_out`` become free inputs, which admits every behaviour of
the real write path and more. The read data of the reorder RAM is free, because it carries
hard bits only.

The unbounded tasks carry lemmas in the harness that tie the RTL to the reference model:
the dispatch model's pointers against the checker's, the return pointer, close bits, counts
and drain counts of ``bt_out_rob``, its per-block status bits and fields, the queue
pointers and count of ``bt_out``, every live queue entry as an arrived and undrained block
of its pack, consecutive entries as the next lane slot of the same pack or lane slot 0 of
the next, the queue head as the checker's oldest block, the drain state, and the drain's
word counter against the cycles waited. They are proved along with the properties.

Queue room
~~~~~~~~~~

The drain issues a word only when the burst former reports room for the words already in
its pipeline, the word it issues and one more. ``rob_drain`` does not count the cycles in
which the drain has a word but lacks that room (``space_ok`` low in ``bt_out_drain``). The
write path bounds them: with a system write port that takes every address and data beat at
once, the W channel carries a beat in every such cycle. The drain therefore moves in every
cycle with room and the port in every cycle without. Note that the beat in a cycle without
room can be a job header or a ring head write rather than one of the drain's beats.

A drain that waits is no fault in itself. With a ready port the W channel carries one beat
per cycle, and it carries job headers and ring head writes as well as the drain's beats. A
one-block job of 8,192 bits takes the drain 34 cycles (start, 32 data words, status word)
and gives 33 beats, and its header and a head write add two more. Jobs that follow each
other at that rate, with their blocks decoded in time, fill the write queues by one beat per
job until the queues hold the drain back, and from then on the drain runs at the rate of the
port. An earlier form of ``rob_drain`` assumed room for six beats in every cycle. That
assumption is false for such a stream, and ``make -C formal extra`` still runs its bounded
check (``rob_room``, ``abc bmc3`` to depth 36, 116 s, and ``rob_room_cover``, 607 s), which
cannot reach the stream and on which no proof relies.

Write path
~~~~~~~~~~

The harness ``bt_wr_env_fv`` instantiates ``bt_out_burst`` and ``bt_out_wr``, connected as in
``bt_out``, and replaces the drain by its issue rule. The drain may have a word in any cycle
and issues it only when ``space_ok`` holds, computed from the burst former's room and the
drain's four pipeline stages as in ``bt_out_drain``. Four cycles later the word leaves the
pipeline as a beat or as no beat, with a free 32-byte-aligned address, status flag, job and
ring, so bursts of every length and every break are formed. Job headers and ring head writes
are offered in any cycle, which admits more than ``bt_out_hdr`` and the ring unit send.
AWREADY and WREADY are tied high. A write response arrives only for a write whose address
and last data beat have been taken, in order.

=========== ================================================================================
Assertion   Rule
=========== ================================================================================
rate        in a cycle in which the drain has a word and lacks room, WVALID is high, when
            every write response arrives within ``B_BOUND`` cycles of the write's last data
            beat
rate_tags   with write responses at any time, the same holds unless all ``WR_OUTSTANDING``
            write tags were in use two cycles earlier
=========== ================================================================================

``B_BOUND`` is 8 cycles. The tags in use are the writes in the order queue, a last data
beat in the W register, the writes that wait for their response and a response held in
``bt_out_wr``'s response register for one cycle, so with responses
within 8 cycles the 64 tags never run out. With slower responses ``rate_tags`` gives the
only other cause of a wait, 64 writes outstanding.

The proof is split in two. ``wr_queue`` shows by induction, with responses left free, the
lemmas on the queues. They give the counts and pointers of the data queue (its RAM, its read
register and its prefetch queue), the order queue, the burst queue and the register slices,
and the room held for the words in the drain's pipeline. A shadow copy gives every word in
the data queue the number of its burst and moves with the word. A word belongs to a closed
burst exactly when its burst is older than the open one. The oldest word belongs to the
oldest queued burst, the next word belongs to the same burst unless this one is last, and the
newest closed word is the last word of the newest closed burst. The queued bursts are those
of the burst queue and the drain entries of the order queue. ``wr_rate`` and ``wr_rate_tags``
take these lemmas as assumptions and prove, with the lemmas on the tags in use and the
responses owed, that the W register is loaded in every cycle in which the queues are near
full, and from that the two rules.

=============== ================= ================================= ======================= ======
Task            Engine            Result                            Scope                   Time
=============== ================= ================================= ======================= ======
wr_queue        smtbmc yices,     unbounded, k-induction (depth 1)  the 358 queue lemmas    476 s
                bitwuzla by
                ``induct.py``
wr_rate         smtbmc yices      unbounded, k-induction (depth 1), ``rate``, ``B_BOUND``   31 s
                                  given the queue lemmas            = 8
wr_rate_tags    smtbmc yices      unbounded, k-induction (depth 1), ``rate_tags``           28 s
                                  given the queue lemmas
wr_rate_cover   smtbmc yices      cover reached by step 32          the drain lacks room    53 s
wr_queue_bmc    smtbmc yices      no failure to depth 14            every assertion,        110 s
                                                                    responses free
=============== ================= ================================= ======================= ======

The queue lemmas are inductive as they stand, and no lemma had to be added. Checked one at a
time, each of the 358 assertions of ``wr_queue`` holds in the induction step at depth 1, with
bitwuzla in 802 s on one process and every lemma of all 64 words as hypothesis. The solvers
did not decide the step in the form that sby gives it, one query for the disjunction of all
failures. That query was stopped undecided after 30 minutes with yices, ``abc pdr`` on each
assertion alone after 2 minutes, ``abc pdr`` on their conjunction after 16 and the induction
step of ``abc ind`` on the conjunction after 10. The cost grows far faster than the number of
assertions in one query. In a trial with a copy of the harness that asserted ``l_ram_next``
alone, yices took 3 s for one word, 7 s for two, 52 s for four and 221 s for eight.

``wr_queue`` therefore runs in two parts on one model. sby checks the base case (``queue``,
bounded to depth 2, the reset state and the state after it). ``formal/induct.py`` then loads
the model that sby wrote into the solver and checks the induction step once for every
assertion: all assertions hold in the first state, the transition and the assumptions hold,
neither state is an initial state, and the one assertion fails in the second. The step
leaves out paths through an initial state, and the base case covers every state that such a
path of one step reaches. The step holds for the conjunction exactly when it holds for each
assertion, so the split proves the same as the induction of sby. The assertions are shared
between ``QUEUE_JOBS`` solver processes (one for each processor unless set), each of which
keeps the model and the hypothesis loaded and checks its assertions in turn. Before the
first assertion each process checks that some pair of states meets the hypothesis, because a
hypothesis that none meets would pass every query. Any assertion whose query does not return
unsat fails the target, and a failed query prints its name. A copy of the harness with
``l_tag_count`` cut to 63 tags was run through both parts with that lemma and ``l_fresh``
only, and the step of ``l_tag_count`` failed with a nonzero exit.

In ``make formal`` the base case took 29 s and the step 447 s of wall time on two processes,
at a load of about 17 on 8 cores (542 s in an earlier run at a load of about 23). Half of the
step goes to the 64 queries of ``l_ram_burst``, and ``wr_queue`` is the longest task of
``make formal``. In ``.ci/run`` on an otherwise idle eight-core machine, with one solver
process for each processor, the step took 201 s.

With the lemmas proved from reset, the assumptions of ``wr_rate`` and ``wr_rate_tags`` hold in
every reachable state, so the two rules hold without condition on the queues. The cover of
``wr_rate_cover`` (``B_BOUND`` = 8, no lemmas) starts from reset and therefore satisfies the
lemmas, which shows that both rate proofs admit a cycle without room. The rules still rest on
the harness's port: AWREADY and WREADY high in every cycle, and for ``rate`` every response
within 8 cycles of the write's last data beat. ``rate_tags`` allows any response time but
leaves out the cycles that follow a cycle with all 64 write tags in use.

``wr_queue_bmc`` runs outside CI in ``make -C formal extra``. A bounded run of it to depth 24
passed every step up to 13 and did not finish step 14 in 6 minutes.

HARQ hazard table
-----------------

``bt_harq_haz`` holds 64 entries (``HAZ_ENTRIES``), which ``bt_harq`` takes from a pool: a
write entry for every HARQ block, and a read entry as well unless the block is new data. When a
HARQ block is allocated, each of its entries records which older entries of an overlapping
range it waits for. The read stage of ``bt_harq`` takes a block's slot operation, and with it
the decision to combine, only when its read waits for nothing. ``bt_harq_wb`` starts or cancels
a write-back only when its write waits for nothing. Reads retire on the last read response, and
write-backs retire through the retire queue after their last write response, their cancel or
their drop.

The checker ``bt_haz_fv`` follows the table with a reference of its own: per entry whether it
is an active read or write, the range, which blocks are older (the order of allocation, the
read of a block before its write), and whether each entry was granted, took effect and finished
its access. It reads these events:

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
                    response, cancel or drop, not counting cycles in which a job end takes
                    the slot table
=================== ========================================================================

``RETIRE_BOUND`` is 66 cycles (``HAZ_ENTRIES + 2``), because the retire queue serves one
entry per cycle and holds each entry once at most. A job end takes the slot table ahead of
the retire queue, so the write bound counts only the cycles that job ends leave free. Note that the table does not order a
block's write-back after the block's own read. The data path does: the core finishes the
block only after its last combined beat, so its write-back request follows the read's last
beat. The harnesses make this an assumption and ``write_order`` checks it. An aborted
write-back that has not started is dropped at once without waiting for older entries. It
writes nothing and changes no slot, so ``write_retire_order`` leaves it out.

The checker checks the events of the entries in its ``i_focus`` mask and follows every
entry. The unit harness and the simulations check every entry.

Harnesses
~~~~~~~~~

The proofs split at the table's outputs. ``bt_haz_table_env_fv`` proves the table itself,
``bt_haz_pair_env_fv`` carries that result to all 64 entries, and ``bt_haz_env_fv`` proves
the users of the table (the read stage, ``bt_harq_read`` and ``bt_harq_wb``).

``bt_haz_table_env_fv`` instantiates ``bt_harq_haz`` alone. Blocks take 4 of the 64 entries
(``ENTRIES_USED``), with ranges of any start and length. The users are free within the rules
that ``bt_harq`` keeps: every HARQ block has a write entry, an entry is allocated only while it
is free, a read is granted only while the table shows it unblocked, a write-back starts or
cancels only while the table shows it unblocked and after the block's own read has retired, a
burst is issued only for a granted read, and only granted (or dropped) entries retire, any
number in one cycle. Every property of the list except the two bounds is then a property of the
table. The checker looks at the events of one entry, chosen freely by the solver and fixed for
the run, so the proof holds for every entry in use. The lemmas tie the table's active bits and
ranges to the reference for every entry, and the chosen entry's three wait rows to the older
active entries of an overlapping range.

Every property of the list, for an event of entry ``q``, is a rule on ``q`` alone or a rule
on ``q`` and each other entry ``p`` in turn (``p`` older, active, overlapping). The pair
check ``bt_haz_pair_env_fv`` shows that what the table holds about a pair, their active
bits, their ranges while active and their wait bits on each other, follows from the pair's
own allocations and retires alone, the same at any two entries as at entries 0 and 1. It
runs two tables, one holding the pair at two entries chosen freely by the solver and one at
entries 0 and 1, gives both the same allocations and retires of the pair and leaves every
other entry free in each, and proves by induction that the two pairs stay equal. The rules
of the users restricted to a pair follow from the full rules (a grant needs the whole row
clear, so the bit of ``p`` as well). Every history of a pair in a table with 64 entries in
use is thus a history of entries 0 and 1 with the other entries idle, which
``bt_haz_table_env_fv`` covers, so the ordering rules hold at the full size.

``bt_haz_env_fv`` wraps ``bt_harq``. The table and its users are read at the full size (64
entries, 34-bit ranges), but the blocks use 2 reorder slots (``SLOTS_USED``) and 2 lane slots
(``LANES_USED``), so 4 blocks and 8 entries at most, a range start of 0 to 7 units
(``UNIT_BITS``) and 1 to 4 beats (``MAX_BEATS``), so ranges overlap often and every access is
one burst. It proves the whole list, including that the users keep the rules the table
harness assumes, and the two bounds. A block's reorder and lane slot take a new block only
after the previous block has left the core: a HARQ block with its write-back request,
any other block with a free event after the read stage. A write-back is requested once per
block, after the block has passed the read stage and its read entry has retired. Job fields,
aborts, job ends and software clears are free. A read response arrives only while a read
burst is outstanding, with ``RLAST`` free, and a write response only while an address and a
last data beat are outstanding. The slot table and the combiner are cut away: their
readiness and results are free, a slot-table result arrives only while the read stage waits
for one, and landed beats are taken only once they are there. The bounds assume that the
slot table takes an operation in every cycle, which it does after its reset sweep. Reset is
applied in the first cycle only.

The users consult the table per entry, by the same expression for every entry: the read
stage waits on the ``o_blocked`` bit of the block's read entry, and ``bt_harq_wb`` treats an
entry as a candidate only when its ``i_blocked`` bit is low. That they keep these rules is
proved with four blocks in flight only. With more blocks in flight their queues hold more
entries (the read stage up to 18, the read commands up to 16, the read and write bursts up
to 32 each and the retire queue up to 64), and that part, with the retire bound, is not
proved. Before the entries came from a pool, a direct proof of ``bt_haz_env_fv`` with all 16
reorder slots in use (``SLOTS_USED = 16``) did not finish in 22 minutes, and one of
``bt_haz_table_env_fv`` with all its entries in use did not finish in 30.

Proofs
~~~~~~

=============== ================ ====================== ============================== =====
Task            Engine           Result                 Scope                          Time
=============== ================ ====================== ============================== =====
haz_table       smtbmc yices     unbounded, k-induction every property except the      60 s
                                 (depth 1)              bounds, the table alone, 4
                                                        entries in use
haz_pair        smtbmc yices     unbounded, k-induction any pair of entries behaves    176 s
                                 (depth 1)              as entries 0 and 1
haz_order       smtbmc bitwuzla  unbounded, k-induction every property except the      472 s
                                 (depth 2)              bounds, 4 blocks in use
haz_order_cover smtbmc yices     all covers reached by  a read waiting on a write, a   118 s
                                 step 8                 write waiting on a read, a
                                                        write after a write, cancel,
                                                        drop, read burst
haz_bound       smtbmc bitwuzla  unbounded, k-induction the two retire bounds, 4       448 s
                                 (depth 2)              blocks in use
=============== ================ ====================== ============================== =====

The times are from ``make formal JOBS=3`` after the write-back engine took its load cycle, at a
load of 11 to 20 on 8 cores. The earlier figures (69 s, 47 s, 130 s, 53 s and 144 s in the
order of the table) were measured on a quieter machine and before the hazard entries came from
a pool of 64, so the two sets do not compare directly. ``haz_table`` and ``haz_pair`` do not
contain the write-back engine. ``haz_order`` took 547 s and ``haz_bound`` 518 s of wall time,
against the limit of 900 s.

In a trial of ``haz_bound`` with yices in place of bitwuzla, the induction step reported a
failure of ``l_entries_free`` that the Yosys simulator did not reproduce from the same witness.
In the solver's trace the lowest free entry of an all-free table came out as 63, so the two
proofs of ``bt_haz_env_fv`` keep bitwuzla.

The lemmas of ``haz_order`` and ``haz_bound`` tie the table's active bits, ranges and wait
rows to the reference, and give the contents of every queue between allocation and retire:
the read stage, the read commands, the read bursts, the write bursts and the retire queue,
each entry with its block, its entry state and unique among the others.

The write-back engine has lemmas of its own for the span from its start until its burst is
issued. The engine holds its entry from the cycle after the selection, a cycle in which
``eng_load_r`` is high, loads the entry's beats, start unit and gearbox settings at the end of
that cycle, and only then offers the read-out start. In that load cycle no address beats are
left and the read-out has not started (``l_engine_load``), and an idle engine has no load
pending and no address beats left (``l_engine_idle``). Over the whole span the engine's entry
is one of those in use, issued, took effect and is not retiring (``l_engine``), and it is in
neither the write burst queue nor the retire queue (``l_write_burst_engine``,
``l_retire_engine``). Once the counts are loaded, the beats left and the start unit stay within
the harness's ranges. The data side of the engine (the beats left on W, the burst count behind
``WLAST`` and the gearbox) has no lemma, because it only decides when the engine is free again
and the proofs need none there.

HARQ slot table
---------------

``bt_harq_slot`` keeps a word per HARQ slot (generation, state, record and bitmap) in a RAM
and serves one operation per cycle. It reads the slot in the first cycle and writes the
new word in the second, and a forwarding register hands the word written in one cycle to an
operation on the same slot in the next. The HARQ ordering models settled three rules that
the table must keep, and the checker ``bt_slot_fv`` holds them with a few rules they rest
on:

=============== ===============================================================================
Assertion       Rule
=============== ===============================================================================
write_slot      after the reset sweep, the table writes only the slot of the operation in its
                second cycle
current         an operation works on the slot's latest word, through the RAM or the forwarding
                register
stale           a set, unset, write error, invalidation or job end whose generation is not the
                slot's changes nothing
gen_kept        every operation but a decision and a clear keeps the generation
gen_step        an operation changes the generation by one at most
invalid_clean   a word written as INVALID has no valid record and an empty bitmap
invalid_holds   a slot that is INVALID stays INVALID, with no record and no bits, as long as
                its generation stays
clear           a clear writes EMPTY at the next generation, with no record and no bits
clear_wins      a clear that directly follows a retire of the same slot writes the word the
                clear alone would have written
=============== ===============================================================================

The arbiter of ``bt_harq`` serves a retire before a clear that arrives in the same cycle.
``stale``, ``gen_kept`` and ``clear`` together make the order irrelevant: a retire served
first keeps the generation and the clear then writes from the generation alone, and a
retire served after a clear carries the old generation and changes nothing. Either way the
slot ends as the clear alone leaves it, which is the rule of the interface chapter.
``invalid_holds`` with ``gen_kept`` gives that INVALID is left only by a decision, which
always restarts on an INVALID slot and takes a new generation, or by a clear.

The harness ``bt_slot_env_fv`` drives any operation in any cycle, with bit indices below
``MAX_CB``. The RAM is cut away, and the checker follows one slot, chosen freely by the
solver and fixed for the run, with a copy of its word written from the table's own write
port. A read of that slot returns the copy as it was before a write in the same cycle, as
``bt_ram_1r1w`` does. Because the slot is free, the properties hold for every slot. In
simulation the checker keeps a copy of every slot. The lemmas tie the forwarding register,
the read data and the sweep to the copy.

============ ============ ====================== ============================================ =====
Task         Engine       Result                 Scope                                        Time
============ ============ ====================== ============================================ =====
slot_prove   smtbmc yices unbounded, k-induction every property, any of the 256 slots         2 s
                          (depth 2)
slot_cover   smtbmc yices all covers reached by  a stale set and a stale write error, an      2 s
                          step 2                 unset and a decision on an INVALID slot, a
                                                 clear after a set, a retire after a clear,
                                                 a forwarded word
============ ============ ====================== ============================================ =====

The covers start just after the reset sweep, with the chosen slot INVALID at generation 0,
because the sweep of 256 slots is too deep for a cover search. The proof starts from reset.

Left out
--------

* The users of the hazard table are proved with 4 of the 16 reorder slots in use, so their
  queues with more than four entries and the retire bound with more than four blocks in
  flight are not covered. The table's ordering holds at the full size through the pair
  check.
* The reorder buffer is proved with 4 reorder slots of 2 block entries, so packs of S = 4
  and 8, more than 8 blocks in flight and the design's RAM-backed block queue are not
  covered. The unit bench covers packs of every S.
* ``bt_disp``'s side of the reorder slots (allocation, counting and the closes it sends) is
  modelled by the harness and not proved with ``bt_disp``. The concurrent forms of the
  checker's input rules check it in the top-level tests.
* Progress of the reorder buffer is proved in cycles with queue room, and the write path's
  rate in the cycles without, with the queue lemmas of ``wr_queue`` proved. The rate is
  proved for a port that is always ready and answers every write within 8 cycles (or, with
  ``rate_tags``, at any time). Real response
  times, such as the 300-cycle memory latency of the performance tests, are covered by
  ``rate_tags`` only, and how long all 64 write tags stay in use is not bounded here.
* The beats that the port carries in a cycle without room may be job headers and ring head
  writes. That ``bt_out_hdr`` sends one header per job and the ring unit at most one head
  write per completed job is not proved here, and the drain is modelled by its issue rule
  rather than read from ``bt_out_drain``.
* Reset is not applied again after the first cycle.
* The data paths are not checked here: hard bits, CRC, strobes and beat addresses in
  ``bt_out``, and combined values, generations and bitmaps in ``bt_harq`` outside the slot
  table. The decision of the slot table (restart, combine) is checked only through the
  generation rules above. The unit testbenches and the HARQ protocol model cover them.

Simulation
----------

``make -C formal sim`` builds the HARQ unit bench and the top-level bench in Verilator with
the three checkers bound in (``BT_SVA`` defined) and runs all 33 HARQ tests and the 29
top-level tests of ``make test``. ``make -C formal sim-second`` runs top-level tests with the
checkers bound in on the second simulator (``test_smoke``, ``test_random_jobs``,
``test_harq_retx_behind_writeback`` and ``test_harq_slot_reuse`` unless ``SECOND_TESTS``
names others), and ``make -C formal sim-second-enc`` runs every encoder top-level test with
the hand-over checker ``formal/bt_enc_hand_bind_fv.sv`` bound into both ``bt_enc_hand``
instances (``ENC_SECOND_TESTS`` names others). CI runs both through
``make test-sim2-checkers``, so every property above with a concurrent form runs on the
second simulator in every CI run. The packer's properties have no concurrent form, because
they follow one stream position that the solver chooses. In simulation the hazard checker
follows every entry and the slot checker keeps a copy of every slot. ``PROGRESS_BOUND``
keeps its proved value of 36 cycles, because cycles held for queue room are not counted.

The top registers the blocks, statuses and slot returns that pass between ``bt_disp`` and
``bt_out``, which the proof's harness connects directly. In the top the reorder checker
therefore follows the slots at ``bt_out``'s ports, after those registers, and checks the
dispatch unit's offers (``slot_offered``) with the slots that are still in them
(``i_unseen``), which the dispatch unit counts as used. The harness ties ``i_unseen`` to 0.
Before this, the checker followed the allocations at ``bt_disp``'s side, one cycle ahead of
``bt_out``'s queue, and ``head_present`` failed on the second simulator in all four tests.

======================================= ==================================================
Run                                     Result
======================================= ==================================================
``make -C formal sim``, HARQ bench      all 33 tests passed
``make -C formal sim``, top-level tests all 29 tests passed
``make -C formal sim-second``           all four tests passed
``make -C formal sim-second-enc``       all 26 encoder tests passed
======================================= ==================================================

``a_stage_op_head`` compares the read stage's registered slot operation with the one formed
again in the cycle it is offered. It failed on the second simulator while a decision's
generation field was read from the generation register of the job's identifier, which is not
reset and is first written when a first block of that identifier passes the read stage, so
the comparison was unknown. A decision takes its generation from the slot, and the field is
now 0 for it, after which all four tests pass.

To show that the bound checkers are active, a copy of the bind files with
``PROGRESS_BOUND`` set to 2, ``RETIRE_BOUND`` set to 1 and the slot checker's current word
tied to 0 was run on the second simulator with ``test_harq_slot_reuse``: ``a_progress``,
``a_current`` and a retire bound of ``bt_haz_fv`` failed. With ``test_smoke`` only
``a_progress`` failed.

Running
-------

``make formal`` runs ``formal/Makefile``, whose default target runs every task of the tables
above and fails on a failed, undecided or timed-out proof. Each task is also a target of its
own (``make -C formal slot_prove``), and ``make -C formal lint`` checks the concurrent forms
with Verilator and slang. The work folders go to ``build/formal``. ``TIME_LIMIT`` (900 s)
stops a task that runs too long, which fails the target, and bounds each of the two parts of
``wr_queue`` on its own. ``make -C formal extra`` runs the room check and the bounded run of
the write queue lemmas (``wr_queue_bmc``).

The times in the tables are the processor time that sby reports for each task, measured
with ``make -C formal -j2`` and ``make -C formal extra``, and for the write-path tasks with
``make -C formal wr_rate`` and the like, one at a time. The CI tasks took 501 s in all before
``haz_pair`` (47 s) and the write-path tasks (112 s) joined them, and on two cores the longer
of the two chains takes about 340 s. On the shared machine, at a
load of about 30 on 8 cores, ``make -C formal -j2`` took 22.6 minutes of wall time. The time
of ``wr_queue`` is wall time, base case and step together, from ``make formal JOBS=1``, which
ran every CI task in turn, ``wr_queue`` included, in 20.5 minutes at a load of about 17.
After the write-back engine took its load cycle, ``make formal JOBS=3 QUEUE_JOBS=1`` passed
every task in 14.4 minutes of wall time at a load of 11 to 20, with the step of ``wr_queue``
on one process in 343 s.
