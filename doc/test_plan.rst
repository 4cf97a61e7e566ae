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
                                     CRCs, decoding of encoded blocks
``dv/unit/jobq``                     segmentation and range checks against the model,
                                     fetch, priorities, aging, abort look-up
``dv/unit/ingest``                   soft-bit reads, alignment, 4 KB splits, errors,
                                     sustained rate
``dv/unit/rrec``                     rate recovery against py3gpp and the model, every   R5, R6
                                     Qm and RV, limited buffer, three-segment runs,
                                     word forwarding, stalls
``dv/unit/harq``                     combining and write-back against the model, slot    R1 to R4,
                                     rules, errors, ordering cases of the HARQ models    R8, D1
``dv/unit/dec``                      decoder bit-true against the model, every lifting   R7, R11,
                                     set including Zc 2 to 6 and 384, normalization      D2
                                     modes, early termination, limits, abort,
                                     iteration time
``dv/unit/load``, ``dv/unit/chk``    input-buffer placement and read-out, CRC and
                                     packing
``dv/unit/out``                      drain order, output packing, transport-block CRC,   D4
                                     status words, header after data responses
``dv/unit/csr``                      register map, reset values, PSLVERR, doorbell       D3
                                     errors, interrupt coalescing and ordering
==================================== =================================================== ==========

Top-level tests
---------------

``make test`` runs every top-level test but the two long ones, which ``make perf`` runs.
``make test-sim2`` runs every top-level test of ``make test`` on the second simulator.

==================================== ======================================================== =========
Test                                 Content                                                  Findings
==================================== ======================================================== =========
``test_smoke``                       one noise-free block on base graph 2 decodes to its
                                     transmitted bits
``test_random_jobs``                 small lifting sizes chosen at run time, both base
                                     graphs, C = 1 and C > 1, every Qm, layers 1 to 4,
                                     RV 0 to 3, limited buffer, noise that fails some
                                     blocks, on four rings, then retransmissions of the
                                     HARQ jobs at other RVs and modulations
``test_large_blocks`` (perf)         Zc = 384 blocks on both base graphs, C = 2, and one
                                     combined retransmission
``test_rings_interleaved``           four rings, priority while a twelve-block job holds the
                                     cores, aging of a ring 0 head, completion order
``test_harq_multiblock``             C = 2 at RV0 with one block passing, then RV2           R8
                                     combining both, HARQ memory against the model
``test_harq_retx_behind_writeback``  a retransmission behind a slow write-back and two       R1
                                     combining jobs on other slots whose reads exceed the
                                     landing buffer, HARQ reads in dispatch order
``test_harq_slot_reuse``             slot reused with another size while the older           R2
                                     write-back is in flight, then a retransmission
``test_harq_mismatch``               mismatched retransmission, then a matching one          R3
``test_harq_newdata_behind_retx``    new-data job dispatched behind a waiting                 D1
                                     retransmission of the same slot
``test_abort_stages``                abort before fetch, queued, in the front end, in a      R4
                                     core, after completion
``test_harq_write_error``            write error response, slot INVALID, HARQ_ERR and         R4, R10
                                     the interrupt, for C = 1 and C = 2
``test_errors``                      descriptor range errors, soft-bit read, descriptor
                                     read and output write errors, doorbell errors,
                                     PSLVERR and write strobes
``test_irq_after_head_write``        slow head write, interrupt only after its response,     D3
                                     and after the header's without head write-back
``test_header_after_data``           output data responses delayed, header after them         D4
``test_reset_mid_traffic``           reset with jobs in flight, quiet ports in reset, APB
                                     read and write in the first cycle after reset, reset
                                     values, then a clean job and a restarted one
``test_throughput`` (perf)           48 blocks of K = 8448 at eight iterations, half at RV2  R9
                                     with HARQ reads, cores busy fraction
==================================== ======================================================== =========

Two cases from the HARQ ordering models are planned for the top level: an abort whose
job's write-back is still in flight after its header is written, and a slot clear while a
new-data job of that slot waits ahead of the read stage. The HARQ unit bench covers the
other cases the models reached.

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
written. A job aborted before dispatch may leave its slot untouched or take a generation
and become INVALID. Blocks after a HARQ read or write error are checked for their index
only, and for their transmitted bits when they report a pass.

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
build. Two covergroups are bound into units, by ``dv/coverage/tb_cover_rrec_bank.sv`` and
``dv/coverage/tb_cover_dsched_fill.sv``, and ``make coverage`` adds them to every build
that compiles the unit, the top level and the unit benches alike. Every bin below must be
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
================================ ============================================================

Where tests run
---------------

CI runs ``.ci/run``, which installs the packages it uses and calls
``make -k lint test elab test-sim2 formal``. ``make test`` runs every unit bench and every
top-level test under pytest on as many workers as ``nproc`` reports (``JOBS`` sets
another count), and hands the tests out one or two at a time. Each Verilator model is
built once in a run. The tests that share a model (the top level, the 16-lane decoder and
the ingest and job queue benches) wait on a lock in its build folder while the first of
them builds it, and every other bench builds its own model once. The first top-level test
is handed out ahead of the unit benches, so the top level builds on every core while the
unit benches run beside it, and the other top-level tests follow them, longest first. The
top level is compiled at ``-O1``, and ccache serves the Verilator runtime after the first
build. ``make test-sim2`` runs every top-level test of ``make test`` on the second
simulator, as many at once as ``nproc`` reports, and ``make formal`` runs its proofs on
every core.

=================== ================================================== ===================
Target              Tests                                              Where
=================== ================================================== ===================
``make test``       every unit bench and the 14 top-level tests        CI
``make test-sim2``  the same 14 top-level tests on the second          CI
                    simulator
``make formal``     the proofs of ``formal/``                          CI
``make perf``       ``test_large_blocks`` and ``test_throughput``      on demand
``make coverage``   every bench and top-level test of ``make test``,   on demand
                    built again with coverage
``make accuracy``,  the accuracy sweep, the HARQ ordering models and   on demand
``make model``,     the planted faults
``make mutants``
=================== ================================================== ===================

Two top-level tests run outside CI, in ``make perf``. ``test_large_blocks`` decodes
blocks of Zc = 384, whose logic CI covers in full with ``test_full_size`` of the decoder
bench (both base graphs at Zc = 384), the core bench (the full-width core) and
``rates_zc384`` of the rate recovery bench, while its HARQ combining is covered by
``test_harq_multiblock`` and ``test_random_jobs``. ``test_throughput`` measures the
cores' busy fraction over 48 blocks of K = 8448. It adds a figure, and the blocks, HARQ
reads and four-core dispatch it drives are those of ``test_random_jobs`` and
``test_harq_multiblock`` at a larger size. ``make coverage`` stays outside CI
because it builds every model again.
