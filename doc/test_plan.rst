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
``make test-sim2`` runs ``test_smoke`` and ``test_random_jobs`` on the second simulator.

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
