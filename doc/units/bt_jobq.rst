bt_jobq
=======

``bt_jobq`` turns descriptors in the four rings into code-block tasks. A descriptor passes
five stages in order: fetch, field check, segmentation, the priority queue of its ring, and
task emission. Each stage holds one job at a time except fetch, which keeps up to four
descriptor reads in flight. The unit also owns the job identifiers and resolves aborts.
The decoder has ``JOB_SLOTS`` (64) identifiers, enough one-block jobs in flight to fill packs
behind four busy cores.

Submodules
----------

===================== ======================================================================
Module                Function
===================== ======================================================================
``bt_jobq_fetch``     fetch pointers, ring choice, descriptor reads and their response slots
``bt_jobq_ids``       free list of job identifiers, ring, index and period of every job, abort
                      lookup
``bt_jobq_parse``     descriptor fields and the checks that need no arithmetic
``bt_jobq_segment``   segmentation and the remaining range checks, one shared divider
``bt_jobq_sched``     four job queues, the job store and the aging choice
``bt_jobq_emit``      one task per code block of the chosen job
===================== ======================================================================

``bt_jobq_ids`` and ``bt_jobq_sched`` take the number of identifiers as ``JOB_COUNT``
(``JOB_SLOTS`` by default). The encoder's job queue uses the same modules with
``ENC_JOB_SLOTS`` (16). Identifiers keep the width of ``job_id_t`` in both, and an
encoder identifier never exceeds 15. The job store holds one word per identifier and maps
to one column of 64-word register-file macros at either count.

Descriptor fetch
----------------

A ring can be fetched when ``i_enable``, its enable bit and work (fetch pointer not equal
to the tail) are present, it is not halted, and a job identifier and one of the four
response slots are free. A round-robin arbiter picks one such ring per cycle. The request
(ring base plus 64 times the fetch pointer) is loaded into an output register, and in the
same cycle the identifier is taken, a slot is reserved and the fetch pointer advances,
wrapping at the ring size. ``i_ring_base`` is registered, and the addresses of every
ring's fetch pointer and of its successor are formed from that register a cycle ahead, so
a ring's base must be stable for two cycles before the ring is fetched. The register map
only lets software change it while the ring is disabled, and the enable that follows
reaches the unit later than that. Responses arrive in request order, two beats per
descriptor, without a ready signal, because their slot is reserved. Every job has an
identifier, so the queues never overflow.

A descriptor counts as fetched when its slot is complete and the parser takes it. The
parser then receives the ring, the index and the identifier with it, ``o_fetch_valid``
reports them for one cycle, and from the next cycle the job can be found by an abort.
The oldest slot is read through a binary pointer, which selects its descriptor words, and
its flags through a one-hot copy of that pointer, which keeps ``o_fetch_valid`` clear of the
fan-out of the word select.

A rising ring enable reaches the unit as ``i_ring_restart``, which sets the fetch pointer
to 0, clears the local halt and drops every read of that ring still in flight.

``o_read_start``, ``o_read_job`` and ``o_read_drop`` carry one bit per ring and leave from
registers. A bit of ``o_read_start`` is set in the cycle after a read of that ring takes its
identifier, a bit of ``o_read_job`` in the cycle after the parser takes one of its
descriptors (with ``o_fetch_valid``), and a bit of ``o_read_drop`` in the cycle after its
oldest slot is dropped, for a read error or a restart. The register unit counts them to
tell the jobs fetched before a ring's last enable from those after it.

Descriptor read errors
----------------------

An error response on either beat of a descriptor read raises ``o_desc_rd_err_valid`` for
one cycle with the ring. The job is not queued and its identifier is returned. In the same
cycle the ring is halted inside the unit, and every younger read of that ring already
issued is marked to be dropped when its response arrives, so no descriptor past the failed
one is queued. No request is loaded in that cycle. Older descriptors of the ring, also those
that arrived but still wait for the parser, and the other rings are not affected.

The fetch pointer is left where it was, past the failed descriptor and the dropped ones.
It is not used again, because the ring stays halted until ``i_ring_restart``, which sets it
to 0. The first descriptor not completed is the one at ``RING_HEAD``, because the failed
descriptor never completes.

Field checks and segmentation
-----------------------------

The parser checks the fields that need no arithmetic: ``A`` below 24 or not a multiple of
8, ``Qm`` not 1, 2, 4, 6 or 8, layers outside 1 to 4, an iteration limit of 0, the
alignment of ``out_addr`` and ``status_addr`` (32 bytes) and ``harq_addr`` (64 bytes), and
the soft-buffer format: ``harq_fmt`` of 3, or ``harq_scale`` above 4 with format 1 or 2.
The HARQ address and format are checked also when HARQ is disabled. Address bits 63:40 and
reserved fields are ignored. Format 0 takes the scale as 0, so the job's ``harq_scale`` is
0 whatever the descriptor holds.

The parameter ``ENCODER`` (default 0) gives the encoder's rules. With it set, the iteration
limit, ``harq_addr`` and the format are not checked, and the decoder's own fields of the job
(HARQ address, slot, format and scale, the flags at 0x00 bits 25 to 28, the iteration limit
and the normalization table) are 0, because the encoder reserves them.

The descriptor fields are loaded into the parser's output register in every cycle in which
the stage can take a job, whether or not one is offered. The wide load enable then depends
on the stage's own state only, not on the fetch's choice of slot.

``bt_jobq_segment`` then computes the parameters of the decoder arithmetic chapter with one
``bt_divider`` (26-bit dividend, 15-bit divisor, 28 cycles per division). The divisions,
each skipped where the case allows, are:

================================= ============================== ==========================
Quantity                          Division                       Skipped when
================================= ============================== ==========================
``C``                             ``B / (Kcb - 24)``, rounded up ``B <= Kcb``
``K'`` and the ``B mod C`` check  ``B / C``                      ``C = 1``
``Nref``                          ``3 TBS_LBRM / (2 C)``         ``TBS_LBRM`` is 0 or at
                                                                 least 2^24
``k0``                            ``n Ncb / N``                  ``rv = 0``
``G'`` and the ``G`` check        ``G / (NL Qm)``                ``NL Qm`` is a power of 2
``E_r``                           ``G' / C``                     ``C = 1``
================================= ============================== ==========================

Two screens keep the operands within the divider. ``G`` at or above 2^26 is rejected
without dividing, because then the largest ``E_r`` is at least ``G / 152``, above the
largest ``16 (Ncb - F)`` of 405,504. ``C`` above 152 is recognised by comparing ``B``
with ``152 (Kcb - 24)``. A ``TBS_LBRM`` at or above 2^24 always gives ``Nref > N``.

``Zc`` is found by comparing ``K'`` with ``Kb`` times every entry of the lifting-size
table at once. ``k0`` is the quotient times ``Zc``, formed from the set's odd base and a
shift. ``E_r`` leaves as ``e_lo`` (blocks ``r < r_split``) and the larger length, which
the queue keeps beside ``job_t``. ``r_split`` is ``C - (G' mod C)``, so it equals ``C``
when every block has the same length. A job takes 15 cycles without divisions and about
190 cycles with all six.

Once ``Ncb`` is known, the soft-buffer counts of each block are formed by shifts, since the
positions ``P`` of a storage unit are a power of two:

======== ===================================== ==================
Format   ``harq_beats`` (storage beats)        ``harq_groups``
======== ===================================== ==================
0        ``ceil(Ncb / 64)``                    ``ceil(Ncb / 64)``
1        ``3 ceil(Ncb / 256)``                 ``ceil(Ncb / 64)``
2        ``ceil(Ncb / 128)``                   ``ceil(Ncb / 64)``
======== ===================================== ==================

A block's soft buffer is ``S = 64 harq_beats`` bytes. A 6-bit job with ``Ncb`` of 1,400, for
example, has 18 storage beats and 22 groups.

A job that fails any check is queued with ``desc_err`` set. Its descriptor fields are
kept, and every derived field (``crc16``, ``c``, ``kp``, ``zc``, ``ils``, ``kb``, ``f``,
``ncb``, ``k0``, ``e_lo``, ``r_split``, ``harq_beats``, ``harq_groups``) is 0, as are
``harq_fmt`` and ``harq_scale``.

Queues and scheduling
---------------------

The parsed job is written into the job store (``bt_ram_1r1w``, one word per identifier),
its identifier is pushed into the queue of its ring, and the cycle count is kept as its
entry time. When the emitter is idle and a queue holds a job, the scheduler takes a
snapshot of the four heads and decides in four cycles. It serves the highest non-empty
ring unless the head of a lower ring has waited more than ``i_age_limit`` cycles, in which
case the head that entered first among those goes first. A head enters the snapshot if it
was queued at least one cycle before it, and its wait is counted up to the cycle after the
snapshot. The first task appears five cycles after the
snapshot, and six cycles after the job was queued when the queues were empty. Waits are
measured modulo 2^32 cycles (about 10.7 s at 400 MHz).

The wait is formed in two halves. The snapshot cycle reads each head's entry time and
subtracts it from the count of the following cycle, the lower 16 bits once and the upper 16
bits both with and without a borrow, and the next cycle picks the upper half by the borrow
of the lower. The cycle count is kept in two registers, one a cycle ahead of the other, so
that the ahead copy, which starts the subtraction, does not carry the load of the 64 entry
times.

Task emission
-------------

The emitter sends the tasks of one job, ``r = 0`` to ``C - 1``, before it becomes idle.
``e`` is ``E_r``, ``soft_addr`` starts at the job's soft-bit address and grows by each
block's ``E``, and ``harq_addr`` starts at the job's HARQ address and grows by
``S = 64 harq_beats``, so block ``r``'s soft buffer starts at ``harq_addr + r S``. The
task carries the job's format, scale, storage beats and groups. A descriptor-error job is one task
with ``r = 0``, ``first = last = 1`` and ``e = 0``. Tasks of aborted jobs are emitted
like any other.

Abort lookup
------------

``i_abort_req_valid`` is registered, and the answer follows in the next cycle with
``o_abort_rsp_valid``. The job is found when a job of that ring and index was handed to the
parser by the end of the request cycle, its identifier was taken after the last
``i_ring_restart`` of its ring up to the request cycle, and ``bt_out`` has not issued its
header by the end of the answer cycle (``i_hdr_issue_valid``). A header issued in the answer
cycle therefore means not found. A job whose identifier is returned in the answer cycle is
not found either, and a restart in the answer cycle does not change the answer. When found,
``o_abort_valid`` is raised in the answer cycle with the job in ``o_abort_job``, which holds
no meaning without it. Should several jobs of one period share a ring and index, which
software prevents but a tail moved past jobs in flight can cause, the lowest identifier left
is named.

Every identifier carries a period bit, set when the identifier is taken and cleared for
every identifier of a ring in the cycle after that ring's restart, from a register of the
restart pulses. The fetch takes no identifier for a ring in its restart cycle, so every take
falls in one period. In the request cycle the ring and index are compared with those of
every job that will be live and not complete in the answer cycle and whose period bit is
set. A request for a ring restarted in the request cycle or the one before matches nothing,
because its bits are not cleared yet and every job of it that can be live was taken earlier.
The matches are registered. The answer cycle takes the three lowest matching identifiers
from that register. A return and a header issue in the answer cycle can each remove one of
them, so one of the three is always left when there are three. The ports of the answer cycle
then pass only the compare with the three identifiers and the final choice.

Ports
-----

========================= ====== ============ ==============================================
Port                      Dir    Width        Description
========================= ====== ============ ==============================================
i_clk, i_rst_n            in     1            clock, synchronous reset (active low)
i_enable                  in     1            global fetch enable
i_ring_enable             in     4            per-ring enable
i_ring_base               in     4 x 40       ring base addresses, 64-byte aligned
i_ring_size               in     4 x 16       descriptors per ring
i_ring_tail               in     4 x 16       tail indices (doorbells)
i_ring_halted             in     4            halt bits from the registers
i_ring_restart            in     4            one-cycle pulse when a ring enable rises
i_age_limit               in     32           ``AGE_LIMIT``
o_desc_rd_err_valid       out    1            error response on a descriptor read
o_desc_rd_err_ring        out    2            its ring
o_fetch_valid             out    1            a descriptor was fetched
o_fetch_ring              out    2            its ring
o_fetch_index             out    16           its index
o_fetch_job               out    6            its job identifier
o_idle                    out    1            every job identifier is free
o_read_start              out    4            a descriptor read of the ring started
o_read_job                out    4            a read of the ring became a job
o_read_drop               out    4            a read of the ring was dropped
o_desc_req_valid          out    1            descriptor read request, 64 bytes
i_desc_req_ready          in     1
o_desc_req_addr           out    40
i_desc_rsp_valid          in     1            response beat, no back-pressure
i_desc_rsp_data           in     256
i_desc_rsp_last           in     1
i_desc_rsp_err            in     1            error response on this beat
i_job_free_valid          in     1            job identifier returned by bt_out
i_job_free_id             in     6
i_hdr_issue_valid         in     1            job header issued by bt_out, job complete
i_hdr_issue_job           in     6
o_task_valid              out    1            code-block task
i_task_ready              in     1
o_task                    out    task_t
i_abort_req_valid         in     1            abort request
i_abort_req_ring          in     2
i_abort_req_index         in     16
o_abort_rsp_valid         out    1            answer, one cycle after the request
o_abort_rsp_found         out    1
o_abort_valid             out    1            broadcast to the units holding blocks
o_abort_job               out    6            the job found, valid with ``o_abort_valid``
========================= ====== ============ ==============================================

Timing
------

``make synth-jobq`` builds the unit in 45,225 cells, 10,515 of them registers, and the job
store (64 words of 480 bits) in 8 ``fakeregfile_64x64`` macros, 94 % filled. At the slow
corner the estimate of synthesis leaves 38 ps and the netlist's timing with fan-out wire
loads 77 ps, both short of the 125 ps margin asked of the unit, and the netlist meets setup
at WC by 137 ps. The estimate is set by the abort answer, in which a header issue in the
answer cycle (``i_hdr_issue_job``) is compared with the lowest matched identifiers to decide
``o_abort_rsp_found``, a path from a port straight to an output with 20 % of the period,
through 7 cells. By wire loads that path keeps 101 ps, and the figure is set by the
subtraction of the head wait in the scheduler, which keeps 107 ps by the estimate. The abort
answer and the head wait hold counts or sums, which synthesis builds as small as the time
left allows, so their slack stays small. The port paths of the answer cycle cannot leave the
cycle, because a return or header issue in the answer cycle decides the answer.
``o_abort_rsp_found`` and ``o_abort_valid`` are driven by gates of their own, so that
neither port waits behind a buffer of the other. The ring read outputs are registered, and
the path from the ring tails to their registers keeps 386 ps by wire loads.

``make equiv-run EQUIV_UNIT=jobq`` proves the netlist equal to the RTL. ``make pnr-run
PNR_UNIT=jobq`` lays the unit out clean in 52,336 cells on a core of 18,320 µm², with setup
slack of 87 ps at WC and 263 ps at BC and hold slack of 24 ps and 19 ps, and ``make
equiv-routed EQUIV_ROUTED_UNITS=jobq`` proves the routed netlist equal to the RTL. After
reset from unknown state every control output of the netlist is known (``make
gate-reset-run GATE_UNIT=jobq``).

Verification
------------

The testbench ``dv/unit/jobq`` (run by ``make test``) connects ``bt_jobq`` through
``bt_ingest`` to a cocotbext-axi read memory with a configurable latency and random stalls.
Every task is compared with the job and block lengths of ``btmodel.segment``, and ``C``,
``K'``, ``Zc``, ``F``, ``E_r`` and, without limited-buffer rate matching, ``k0`` are
compared with py3gpp as well. The bench's own model gives each job's format, scale, storage
beats, groups and buffer size ``S`` by the rules of the interface chapter, and the block
addresses from ``S``. A model of the queues checks every scheduling choice. The bench can
issue headers ahead of the returns, and every lookup is checked against the lowest
identifier of that ring and index whose header has not been issued, among the jobs whose
read started since the ring's last restart. In every test a model of the descriptor reads
(``dv/env/desc_reads.py``) checks ``o_read_start``, ``o_read_job`` and ``o_read_drop``: a
start for each descriptor request, one job or drop for each start in ring order, and drops
for a failed read, the ring's reads behind it and its reads in flight at a restart.

============================== ==============================================================
Test                           Content
============================== ==============================================================
test_segmentation_sweep        700 seeded descriptors over ``A``, base graph, ``G``, ``Qm``,
                               layers, rv and ``TBS_LBRM``, a third of them out of range
test_segmentation_edges        both ends of every lifting size of both base graphs, the
                               ``Kb``, CRC-length and single-block thresholds
test_range_errors              every range rule on both sides of its limit, and alignment
test_fetch_four_rings          rings of 5, 7, 16 and 3 entries with doorbells, 300-cycle
                               latency, 10% stalls, task back-pressure, at most four reads
test_descriptor_read_error     error on a second beat, halt, other rings, restart
test_error_on_first_beat       error on a first beat with younger reads in flight
test_error_behind_waiting_jobs error while older descriptors of the ring wait for the parser
test_priority, test_aging      queue order without and with aged heads
test_aging_boundary            a head whose wait equals ``AGE_LIMIT``, and one cycle more
test_random_scheduling         random traffic with ``AGE_LIMIT`` of 300
test_abort_lookup              lookups of queued, emitting, emitted, returned and unfetched
                               jobs, and answers in the cycle of the job's return
test_first_task_latency        six cycles or fewer from queue entry to the first task
test_reset_mid_traffic         reset with reads in flight, then traffic right after it
test_sixty_four_jobs           96 jobs on four rings with returns held back: exactly 64
                               identifiers in flight at once, every one used, and a lookup of
                               each of the 64 jobs finds it
test_multi_block_jobs          jobs of two and three blocks on both base graphs, drained under
                               a cycle limit
test_soft_buffer_formats       every format with every scale (format 0 also with scales 1 to
                               7) on ``Ncb`` of 1,400, limited ``Ncb`` of 25,000 in one block
                               and in three, and a two-block job at full ``Ncb``, reserved
                               bits beside the fields set, the counts checked also against
                               the figures of the interface chapter
test_format_errors             format 3 with every scale and formats 1 and 2 with scales 4
                               to 7, with HARQ enabled and disabled, and a format error
                               together with another error
test_format_sweep              300 seeded descriptors of the sweep's shapes with random
                               formats, scales and reserved bits
test_abort_headers             lookups aimed at header issues, in the answer cycle and one
                               cycle after it
test_abort_duplicates          three jobs at one ring index in one period, the tail moved past
                               jobs in flight, lookups with a return and a header issue in the
                               answer cycle and a return in the request cycle
test_abort_after_enable        jobs of two periods at one index, the earlier one's identifier
                               below and above the new one's, an index held only by an
                               earlier job, and lookups answered in the restart cycle and
                               requested in it and in the cycle after it
test_read_reports              ring 0 restarted 16 times, 0 to 700 cycles after a doorbell,
                               and once with answered reads held, a read error behind others
                               on ring 2, every read report against the read model
============================== ==============================================================
