Encoder test plan
=================

The encoder is checked against a reference model of its coding chain, written from the
Encoder interface chapter and the Decoder arithmetic chapter (section Job parameters)
without reference to the RTL. The model in ``dv/btmodel/encoder.py`` takes a descriptor and
the transport block as memory returns it, and gives the output bytes, the bit at which each
code block starts and the job header. It reuses the project's segmentation model for the
job parameters and range rules, and adds the encoder's own rules (``G`` below 2^26 and the
alignment of ``out_addr`` and ``status_addr``).

The LDPC encoder of the model does not use a generator matrix. It accumulates the four core
rows of the base graph over the info columns, solves the first core parity column from the
sum of those rows, whose one odd shift is all that remains of that column, and then runs
down the double diagonal and the extension rows. It checks the double-diagonal form of the
table it is given, so a wrong shift set fails loudly rather than encoding to another code.

Model tests
-----------

``dv/unit/model/test_encoder.py`` compares the model with py3gpp's ``nrCRCEncode``,
``nrCodeBlockSegmentLDPC``, ``nrLDPCEncode`` and ``nrRateMatchLDPC``. The whole file runs in
about 45 seconds on two workers.

========================================= ===========================================================
Test                                      Content
========================================= ===========================================================
``test_lifting_sizes_reached``            the lifting sizes that a job with ``C = 1`` reaches: all 51
                                          on base graph 1, and all but 2 to 6, 9 and 13 on base graph 2
``test_ldpc_every_lifting_size_direct``   the LDPC encoder alone at all 51 lifting sizes of both graphs,
                                          against py3gpp, with a zero syndrome
``test_every_lifting_size``               the whole chain at every lifting size a job reaches, both
                                          graphs, random RV
``test_parameter_matrix``                 20 jobs over Qm, one to four layers, every RV, ``C`` up to 8,
                                          the CRC boundary, limited buffers
``test_every_qm_layers_and_rv``           every combination of Qm, layer count and RV on random sizes,
                                          40% of them with a limited buffer
``test_repetition_past_buffer``           ``E`` above three times ``Ncb - F`` with the filler inside the
                                          wrap
``test_limited_buffer_rv3_wraps``         base graph 1 at ``Zc = 2`` with ``Ncb = 96`` and ``k0 = 80``
``test_selection_order_by_definition``    bit selection against a position-by-position walk
``test_output_bytes_and_padding``         ``ceil(G / 8)`` bytes with zeros past ``g_(G-1)``
``test_descriptor_round_trip``            field offsets of the descriptor
``test_descriptor_errors``                every range rule gives a header with ``desc_err`` and ``c`` 0
``test_job_prediction_and_abort``         header fields, and the exact and free bytes of an aborted job
``test_decoder_model_round_trip``         noiseless soft bits of the encoder model decode in the
                                          decoder model with every CRC passing
========================================= ===========================================================

py3gpp needs three workarounds, each named in the test with its reason:

* ``nrLDPCEncode`` takes ``Kb`` and the shift set from ``K = 10 Zc`` rather than from ``B``,
  which is wrong for base graph 2 at ``K`` up to 640. Those blocks go through py3gpp's
  row-by-row encoder with the set of Table 5.3.2-1 of 38.212.
* That row-by-row encoder reads a shift of ``Zc - 105 = -1`` as an empty circulant, so at
  ``Zc = 104`` on base graph 1 it leaves row 3 unsatisfied. It is used for base graph 2
  only, where no lifting size meets the case.
* ``nrRateMatchLDPC`` accepts one layer only and always takes ``Ncb = N``. Jobs with more
  layers or a limited buffer go through its per-block core, ``_rateMatch``, with ``E_r``,
  ``Ncb`` and ``k0`` computed in the test from the formulas of 38.212 section 5.4.2.1.

Unit benches
------------

The encoder's register unit and job queue share their ring registers and descriptor fetch
with the decoder's, and their benches check them by the same models (Test plan chapter,
Unit benches). The tests added with the earlier-period rule of the rings:

=================================== ================================================================
Test                                Content
=================================== ================================================================
``test_ring_periods``               ``enc_csr``: reads, drops and jobs of earlier periods around two
                                    re-enables of every ring, with and without head write-back,
                                    against the ring model, and an earlier job's write error
``test_head_write_at_enable``       ``enc_csr``: an earlier completion swept across the enable
                                    with the head write-back kept on, its head write taken in the
                                    enable's cycle counted for neither period
``test_read_reports``               ``enc_jobq``: every read report against the read model,
                                    restarts swept across reads in flight, a read error behind
                                    others
=================================== ================================================================

Top-level bench
---------------

The top-level tests in ``dv/enc`` run the full-size ``bt_enc_top`` under ``tb_enc_top``, a
wrapper that only renames the ports, on Verilator with assertions enabled. The model is
built once and shared by every test. The system memory answers after 300 cycles and stalls
every AXI channel at random in 10% of cycles. APB goes through cocotbext-apb.

Every job's transport block is placed at a random byte offset, and its output area and 256
bytes of status area are filled with a marker byte. After a job completes, the bench
compares every output byte and all 32 header bytes with the model and checks from the
memory's log that every output byte was written and nothing past ``ceil(G / 8)``. It also
checks the ring head in ``RING_HEAD`` and in memory, that the header's write address is
issued after the job's last output write response, and the port rules: ARID 0 for
descriptors and 1 for transport blocks, AWID 0, no burst over a 4 KB boundary, RREADY and
BREADY high outside reset, and every output quiet while reset is held. A descriptor error
must leave its transport block unread.

For an aborted job the bench finds the first dropped block from the bytes that were
written. The bytes before the one holding that block's first bit must equal the model's,
that byte is free, and no later byte may be written. A job whose abort read ``found`` 1
must carry ``aborted`` in its header, and the job after every abort is checked in full.

Top-level tests
---------------

``make test`` runs every test below but the round trip, which ``make perf`` runs because it
builds the decoder's top as well. Each of the others takes 3 to 10 seconds after the build.

=================================== ================================================================
Test                                Content
=================================== ================================================================
``test_smoke``                      one base graph 2 job
``test_lifting_sizes_bg1``          every lifting size of base graph 1 at its smallest ``A``, down
                                    to ``Zc = 2`` at ``A = 24``, random Qm and RV
``test_lifting_sizes_bg2``          the 44 lifting sizes that base graph 2 reaches
``test_random_jobs``                40 random jobs on four rings over every parameter, 15% with
                                    ``C > 1``, 30% with a limited buffer (seed 51, ``BT_SEED``
                                    overrides it and the seed is logged)
``test_segmented_jobs``             ``C = 1`` at the largest block of each graph, ``C`` of 2 to 4
                                    on both graphs with one to four layers
``test_crc_boundary``               ``A`` of 3816 to 3840 on both graphs, CRC16 to CRC24A
``test_bg2_short_info``             base graph 2 at ``Kb`` 6, 8 and 9, each after a job whose
                                    info columns 6 to 9 hold ones, all info bits ones
``test_rate_matching_edges``        RV3 wraps through the filler at ``Zc = 7``, repetition with
                                    ``E`` above ``Ncb - F``, limited buffers down to ``Ncb = 96``,
                                    Qm = 6, ``E`` and ``G`` not multiples of 8
``test_alternating_graphs``         16 jobs of alternating base graphs under one doorbell
``test_registers``                  reset values, read-write fields, strobes, reads of
                                    write-only registers
``test_irq_and_counters``           interrupt after the head write's response, ``IRQ_COUNT`` of 3
                                    without write-back, ``IRQ_TIMER`` alone, W1C, ``JOBS``,
                                    ``BLOCKS``, ``BUSY_CYCLES`` and ``CNT_CTRL``
``test_descriptor_errors``          14 range rules, each followed by a good job
``test_reserved_fields``            every reserved descriptor bit and address bits 63:40 set
``test_output_address_misaligned``  a misaligned ``out_addr`` alone, then a good job
``test_status_address_misaligned``  a misaligned ``status_addr``: the header at its 32-byte beat,
                                    nothing read, no output, the next job exact
``test_descriptor_read_error``      ring halted, ``desc_rd_err``, interrupt, no header, and jobs
                                    after the ring is enabled again
``test_input_read_error``           error beats in two transport blocks: the job is encoded from
                                    the zeros returned, with ``bus_err``
``test_write_errors``               error responses on an output, a header and a head write:
                                    ``bus_err`` where the header is still to come, halt,
                                    ``wr_err``, interrupt, no fetch while halted, a clean job after
``test_reenable_in_flight``         the ring disabled and enabled while four six-block jobs run,
                                    then two small jobs: ``RING_HEAD`` read in every transfer, head
                                    write-back and an ``IRQ_COUNT`` of 2 follow the new jobs only,
                                    ``JOBS`` counts all six
``test_reenable_after_halt``        the same after a descriptor read error halts the ring behind
                                    three six-block jobs, with ``RING_STATUS`` cleared by 0xE
``test_abort_after_reenable``       two jobs held at AWREADY, the ring enabled again and a new job
                                    at index 0, then an ``ABORT`` of index 0: the new job is
                                    aborted, the earlier ones complete as the model gives, and
                                    ``RING_HEAD``, head write-back and interrupt follow the new job
``test_abort_reenable_other_ring``  the same after three ring 3 jobs, fetched first, have their
                                    headers issued, with the earlier jobs held by their output
                                    write responses
``test_abort_reenable_old_index``   the same with an ``ABORT`` of index 1, which only an earlier
                                    job holds: nothing is found and every job completes normally
``test_doorbell_and_apb_errors``    a tail equal to ``RING_SIZE``, PSLVERR at 16 unmapped offsets
                                    including the decoder's HARQ registers
``test_abort_stages``               aborts that find nothing, an abort of a queued job whose read
                                    was issued, and aborts of six-block jobs 60 to 1600 cycles
                                    after the first read and 0 to 900 cycles after the first write,
                                    then ``JOBS`` and ``BLOCKS`` without the dropped blocks
``test_random_aborts``              24 random jobs on two rings, 40% with ``C > 1``, aborts of half
                                    of them at random times and read errors in 15% (seed 63,
                                    ``BT_SEED`` overrides it)
``test_reset_mid_traffic``          reset while a six-block job writes, quiet ports, an APB read
                                    and write in the first cycle after reset, a doorbell there
                                    that finds ``RING_SIZE`` at 0 and sets ``tail_err``, reset
                                    values, then clean jobs
``test_largest_blocks``             ``Zc = 384`` with ``C`` of 1 and 6 on base graph 1 and 1 and 3
                                    on base graph 2
``test_throughput_large``           48 blocks of ``K = 8448`` at QPSK, ``E = 25,344``
``test_throughput_high_rate``       the same blocks at Qm = 8, ``E = 9,392``
``test_throughput_small``           64 one-block jobs, base graph 2, ``A = 1000``, ``G = 3000``
``test_enc_round_trip``             eight jobs on both graphs at rates 0.24 to 0.70, then the
                                    decoder's top decodes the encoder's output as soft bits of
                                    plus or minus 12
=================================== ================================================================

The abort stage cannot be seen at the ports, so the abort test sweeps the abort's time and
logs the first dropped block of each job. On the design as it stands the seven aborts of
six-block jobs first dropped blocks 0, 0, 1, 4, 2, 3 and 5, and the queued job dropped its
only block. Which of segmentation, encoding, rate matching or output held the job at each abort
is not known from the ports. The reset test checks the first-cycle doorbell against the
same write made 20 cycles later.

The round trip runs in two simulations. The encoder's run checks its jobs against the model
and leaves the transport blocks and output bytes in ``build/enc_top/round_trip``. The
decoder's run uses the decoder's own top-level build in ``build/top``, which ``make test``
builds for ``dv/top`` anyway, places the output as soft bits and requires ``tb_pass``, every
block passed, the transport block as output and the decoder's scoreboard.

Cover points
------------

``dv/coverage/tb_cover_enc.sv`` is bound into ``bt_enc_top`` by ``make coverage`` and holds
a covergroup and cover properties. Jobs are sampled as the segmenter takes them, and every
cover below must be hit by the top-level tests.

================================ ============================================================
Cover                            Hit by
================================ ============================================================
``cg_enc_lifting``               every lifting size of base graph 1 (51) and the 44 that base
                                 graph 2 reaches from a whole number of bytes
``cov_enc_bg1_one_block``        a base graph 1 job with C = 1
``cov_enc_bg1_blocks``           a base graph 1 job with C > 1
``cov_enc_bg2_one_block``        a base graph 2 job with C = 1
``cov_enc_bg2_blocks``           a base graph 2 job with C > 1
``cov_enc_crc16_largest``        a CRC16 job with A above 3816
``cov_enc_crc24a_smallest``      a CRC24A job with A up to 3832
``cov_enc_bg2_kb6``              base graph 2 at Kb = 6
``cov_enc_bg2_kb8``              base graph 2 at Kb = 8
``cov_enc_bg2_kb9``              base graph 2 at Kb = 9
``cov_enc_bg2_kb10``             base graph 2 at Kb = 10
``cov_enc_bg2_short_after_wide`` base graph 2 with Kb below 10 right after a job with more
                                 info columns
``cov_enc_rv3_wrap_filler``      RV 3 with filler, where E reaches past Ncb into the filler
``cov_enc_repetition``           E above Ncb - F
``cov_enc_limited_buffer``       Ncb below N
``cov_enc_qm6``                  Qm = 6
``cov_enc_e_not_bytes``          a block record with E not a multiple of 8
``cov_enc_g_not_bytes``          a job with G not a multiple of 8
``cov_enc_abort_queued``         an abort that finds a job whose read was issued and that the
                                 segmenter has not taken
``cov_enc_abort_seg``            an abort of the job in segmentation
``cov_enc_abort_ldpc``           an abort of the job in the LDPC encoder
``cov_enc_abort_rm``             an abort of the job in rate matching
``cov_enc_abort_out``            an abort of the job open in the output unit
``cov_enc_err_desc_field``       a job with ``desc_err``
``cov_enc_err_desc_read``        an error response on a descriptor read
``cov_enc_err_tb_read``          an error beat of a transport block
``cov_enc_err_out_write``        an error response on an output data write
``cov_enc_err_header_write``     an error response on a header write
``cov_enc_err_head_write``       an error response on a ring head write
``cov_enc_err_doorbell``         ``tail_err`` raised by a doorbell
``cov_enc_err_apb``              PSLVERR
================================ ============================================================

Performance
-----------

Each throughput test counts cycles from the end of the APB write of its one doorbell,
written once for all its jobs, to the write response of the last ring head write. The three
tests are part of ``make test``, and the figures below are from the run given under Runs.

================================ ===================== ================ ========
Test                             Target (cycles)       Measured         Result
================================ ===================== ================ ========
``test_throughput_large``        48 x 450 + 4,000      18,952           pass
``test_throughput_high_rate``    48 x 340 + 4,000      13,755           pass
``test_throughput_small``        64 x 200 + 4,000      12,322           pass
================================ ===================== ================ ========

Runs
----

The figures above come from one run of ``python3 -m pytest -n 2
dv/unit/model/test_encoder.py dv/enc`` on the encoder's first integration. All 80 tests
passed in 7 minutes, the round trip among them. A later run of the 25 top-level tests then in
``dv/enc`` passed in 97 seconds with the same three figures, and ``test_reserved_fields``,
added after it, passed on its own. The round trip passed again with the decoder's shared
build. ``test_random_jobs`` also ran at seeds 1 to 8 and ``test_random_aborts`` at seeds 1
to 5, and every seed passed. ``make test-sim2-enc`` runs every top-level test of
``dv/enc`` on the second simulator, and CI runs them all there with the hand-over checkers
bound in (``make -C formal sim-second-enc``). ``make coverage`` measures the encoder from the
runs of ``make test`` (Coverage chapter).

Known issues
------------

* The Encoder interface chapter does not give the time from a completion's last write
  response to its ``IRQ_STATUS`` bit. ``test_irq_and_counters`` allows 200 cycles and saw 4.
* ``BUSY_CYCLES`` is only checked to count while jobs run and to stop while idle, because
  the cycles in which a stage holds a block cannot be seen at the ports.
* The Encoder interface chapter does not give the time from a header's write response to
  ``RING_HEAD``. The re-enable tests allow a read to lag by 200 cycles and saw 2.
* No test answers a write of a job fetched before the ring's last enable with an error, so
  the rule that such an error still sets ``wr_err``, halts the ring and sets its error bit is
  not checked.
* The rows of the Encoder interface chapter's table of requests that meet are not driven by
  a test of their own, apart from the overlap of the abort and the end of a block, which the
  abort tests accept either way.
