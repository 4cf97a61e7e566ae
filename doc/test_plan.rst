Test plan
=========

Expected values come from the reference model in ``dv/btmodel``, written from the
specification alone, or from py3gpp as an independent implementation. Every test runs on
fixed seeds with a cycle watchdog and assertions enabled. The top-level tests run the
full-size ``bt_top`` in ``tb_top`` with memory models of 300-cycle latency and 10% random
stalls on every AXI channel, unless a test says otherwise. A test marked planned does not
exist yet.

Unit benches
------------

================================ =================================================== ==========
Bench                            Content                                             Findings
================================ =================================================== ==========
``dv/unit/common``               FIFOs, register slice, arbiter, divider, CRC and
                                 RAM wrappers against Python references
``dv/unit/bg_pkg``               every entry of the base-graph package against
                                 py3gpp's tables
``dv/unit/model``                model against py3gpp: segmentation, rate recovery,
                                 CRCs, decoding of encoded blocks
``dv/unit/jobq``                 segmentation and range checks against the model,
                                 fetch, priorities, aging, abort look-up
``dv/unit/ingest``               soft-bit reads, alignment, 4 KB splits, errors,
                                 sustained rate
``dv/unit/rrec``                 rate recovery against py3gpp and the model, every   R5, R6
                                 Qm and RV, limited buffer, three-segment runs,
                                 word forwarding, stalls
``dv/unit/harq``                 combining and write-back against the model, slot    R1 to R4,
                                 rules, errors, ordering cases of the HARQ models    R8, D1
``dv/unit/dec``                  decoder bit-true against the model, every lifting   R7, R11,
                                 set including Zc 2 to 6 and 384, normalization      D2
                                 modes, early termination, limits, abort,
                                 iteration time
``dv/unit/load``, ``dv/unit/chk`` input-buffer placement and read-out, CRC and
                                 packing
``dv/unit/out``                  drain order, output packing, transport-block CRC,   D4
                                 status words, header after data responses
``dv/unit/csr``                  register map, reset values, PSLVERR, doorbell       D3
                                 errors, interrupt coalescing and ordering
================================ =================================================== ==========

Top-level tests
---------------

==================================== ======================================================== =========
Test                                 Content                                                  Findings
==================================== ======================================================== =========
``test_smoke``                       one noise-free block on base graph 2 decodes to its
                                     transmitted bits
``test_random_jobs`` (planned)       small lifting sizes chosen at run time, both base
                                     graphs, C = 1 and C > 1, every Qm, layers 1 to 4,
                                     RV 0 to 3, limited buffer, against the model
``test_large_blocks`` (planned)      a handful of Zc = 384 blocks
``test_rings_interleaved`` (planned) four rings, priorities and aging, completion order
``test_harq_multiblock`` (planned)   C = 2 at RV0 with one block passing, then RV2           R8
                                     combining both, HARQ memory against the model
``test_harq_retx_behind_writeback``  a retransmission behind an in-flight write-back and     R1
(planned)                            two combining jobs on other slots
``test_harq_slot_reuse`` (planned)   slot reused with another size while the older           R2
                                     write-back is in flight
``test_harq_mismatch`` (planned)     mismatched retransmission, then a matching one          R3
``test_harq_newdata_behind_retx``    new-data job dispatched behind a waiting                 D1
(planned)                            retransmission of the same slot
``test_abort_stages`` (planned)      abort before fetch, queued, in the front end, in a      R4
                                     core, after completion
``test_harq_write_error`` (planned)  write error response, slot INVALID, HARQ_ERR and         R4, R10
                                     the interrupt
``test_errors`` (planned)            descriptor range errors, soft-bit and output write
                                     errors, doorbell errors
``test_irq_after_head_write``        slow head write, interrupt only after it                D3
(planned)
``test_header_after_data`` (planned) output data responses delayed, header after them         D4
``test_reset_mid_traffic`` (planned) reset with jobs in flight, an APB access in the first
                                     cycle after reset, then a clean job
``test_throughput`` (planned)        48 blocks of K = 8448 at eight iterations, half at RV2  R9
                                     with HARQ reads, cores busy fraction
==================================== ======================================================== =========

Invariants
----------

Every top-level test checks three invariants. Each circular-buffer position in HARQ memory
holds the saturated sum of every soft bit mapped to it over all transmissions, as the model
computes it. A reported pass implies a zero syndrome and a matching CRC, checked on the
output bits by the model's parity-check matrix and CRC. Every code block of every job
yields exactly one status word, and jobs complete in ring order.
