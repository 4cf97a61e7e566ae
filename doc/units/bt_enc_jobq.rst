bt_enc_jobq
===========

``bt_enc_jobq`` turns the encoder's descriptors into jobs for the data path. It fetches
descriptors from the four rings, checks their fields, derives every job parameter of the
Decoder arithmetic chapter (section Job parameters), queues the jobs by ring and hands them
to ``bt_enc_seg`` one at a time in the scheduler's order. With each job it issues the job's
transport-block read to ``bt_ingest``. It also answers aborts and keeps one aborted flag per
job identifier for the stages after it.

Submodules
----------

====================== =====================================================================
Module                 Function
====================== =====================================================================
``bt_jobq_fetch``      descriptor fetch, round robin over the rings, four reads in flight
``bt_jobq_ids``        job identifiers, abort lookup, idle
``bt_jobq_parse``      descriptor fields and the checks that need no arithmetic, built with
                       ``ENCODER`` set
``bt_jobq_segment``    segmentation and the job parameters, one shared divider
``bt_jobq_sched``      job store, one queue per ring, priority with aging
``bt_enc_jobq_emit``   job queue towards ``bt_enc_seg``, transport-block reads, aborted flags
====================== =====================================================================

The first five are the decoder's modules and behave as the ``bt_jobq`` chapter describes.
Only the differences are given here. ``o_read_start``, ``o_read_job`` and ``o_read_drop``
report each ring's descriptor reads as the decoder's unit does.

Parse and range rules
---------------------

The parser runs with ``ENCODER`` set. Every rule of the Decoder arithmetic chapter applies
except the iteration limit, and ``out_addr`` and ``status_addr`` must be 32-byte aligned.
Nothing is checked at the decoder's ``harq_addr`` offset, and the decoder's fields that the
encoder reserves (HARQ slot and address, the flags at 0x00 bits 25 to 28, the iteration limit
and the normalization table) reach the job as 0. ``in_addr`` sits at the decoder's
``soft_addr`` offset, so ``job.soft_addr`` carries it. Address bits 63:40 are ignored.

A job that breaks a rule keeps its descriptor fields, has ``desc_err`` set and every derived
field 0, and is queued and scheduled like any other job.

Jobs and reads
--------------

The scheduler delivers a pick only when ``bt_enc_jobq_emit`` is ready, which it is while its
job queue (``ENC_JOB_DEPTH``, two entries) has room and no read request is waiting. Because
the scheduler looks at the ready four cycles before it delivers, and only a delivery takes
room, the ready it saw still holds. In the cycle of the delivery the emitter pushes an
``enc_job_t`` into the queue and loads the read request. The job appears on ``o_job`` and the
request on ``o_tb_req_*`` in the next cycle.

The ``read`` flag of the job is set, and a read of ``A / 8`` bytes from ``job.soft_addr`` is
requested, unless the job has ``desc_err`` or its aborted flag is set in the cycle of the
delivery. Jobs therefore leave strictly in the scheduler's order, a ring's jobs in ring order,
and reads are requested in the same order, up to two jobs ahead of ``bt_enc_seg``. A job
whose read request is still waiting for ``i_tb_req_ready`` holds back the next pick.

Abort and identifiers
---------------------

An abort is looked up by ``bt_jobq_ids`` as in the decoder and answered in the cycle after
the request. When it finds a job, the job's bit of ``o_aborted`` is set from the cycle after
the answer. The header issue of a job (``i_hdr_issue_valid``) returns its identifier to
``bt_jobq_ids`` and clears its aborted flag in the same cycle. A job is therefore found when
its descriptor was handed to the parser before the request cycle, its read started since the
ring's last restart, and its header has not been issued by the end of the answer cycle. A
job fetched before its ring was enabled again is no longer found by its index. ``o_idle`` is
high while every identifier is free, so no job is in flight anywhere in the encoder.

Timing
------

A job takes 15 cycles of segmentation without divisions and about 190 cycles with all six.
The scheduler delivers at most one job every five cycles.

``make synth-enc_jobq`` builds the unit in 24,091 cells, 5,904 of them registers, with the
job store (16 words of 480 bits) in 8 ``fakeregfile_64x64`` macros. At the slow corner the
estimate of synthesis leaves 30 ps and the netlist's timing with fan-out wire loads 101 ps,
and the netlist meets setup at WC by 150 ps. Both figures are set by the abort answer, in
which a header issue in the answer cycle (``i_hdr_issue_job``) decides ``o_abort_rsp_found``
through 5 cells, a path from a port straight to an output with 20 % of the period. The ring
read outputs leave from registers. ``make equiv-run EQUIV_UNIT=enc_jobq`` proves the netlist
equal to the RTL. ``make pnr-run PNR_UNIT=enc_jobq`` lays the unit out clean in 30,272 cells
on a core of 11,851 µm², with setup slack of 144 ps at WC and 285 ps at BC and hold slack of
26 ps and 19 ps, and ``make equiv-routed EQUIV_ROUTED_UNITS=enc_jobq`` proves the routed
netlist equal to the RTL. After reset from unknown state every control output of the netlist
is known (``make gate-reset-run GATE_UNIT=enc_jobq``).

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
o_idle                    out    1            no job in flight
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
o_tb_req_valid            out    1            transport-block read request
i_tb_req_ready            in     1
o_tb_req_addr             out    40           ``in_addr``
o_tb_req_bytes            out    19           ``A / 8``
o_job_valid               out    1            job to ``bt_enc_seg``
i_job_ready               in     1
o_job                     out    enc_job_t
i_hdr_issue_valid         in     1            header issued, the identifier is free
i_hdr_issue_job           in     4
i_abort_req_valid         in     1            abort request
i_abort_req_ring          in     2
i_abort_req_index         in     16
o_abort_rsp_valid         out    1            answer, one cycle after the request
o_abort_rsp_found         out    1
o_aborted                 out    16           aborted flag per job identifier
========================= ====== ============ ==============================================

Verification
------------

The unit bench ``dv/unit/enc_jobq`` (``python3 -m pytest -n 2 dv/unit/enc_jobq``) surrounds
the unit with a descriptor memory of 40 to 120 cycles of latency and random gaps, a
segmenter and a read port with random ready, and an output unit that issues the headers in
job order after a random delay. Descriptors carry random data in every reserved field.
Expected jobs come from the project's segmentation model (``dv/btmodel/segment.py``) and the
interface chapter's alignment rules. Every job is checked field by field, with ``E_r`` of
every block rebuilt from ``e_lo``, ``e_hi`` and ``r_split``, and every read request against
the jobs that have a read. Every abort answer is checked against the lowest identifier of
that ring and index among the jobs fetched since the ring's last restart whose header has
not been issued, and the flag that rises in the next cycle against that identifier. The read
reports are checked in every test by the model of the descriptor reads that the decoder's
bench uses as well (``dv/env/desc_reads.py``).

========================== ==================================================================
Test                       Checks
========================== ==================================================================
test_random_jobs           160 random jobs on four rings, valid and out of range
test_range_errors          each range rule and alignment rule alone, ignored address bits,
                           ``in_addr`` at any byte, limited-buffer rate matching
test_encoder_rules_only    descriptors with random data at the decoder's iteration limit and
                           ``harq_addr`` are accepted
test_priority_order        jobs held behind a waiting read leave highest ring first
test_abort_before_emission aborts of queued jobs give ``read = 0`` and no read, aborts of
                           jobs not fetched or already complete find nothing, flags clear at
                           the header
test_abort_random          random aborts, read flags and flags against the abort answers
test_descriptor_read_error error response on one descriptor, ring halted, other rings go on
test_reset_mid_traffic     reset with reads, jobs and aborts in flight, outputs quiet and a
                           ring enabled in the first cycle after reset
test_read_reports          ring 0 restarted 14 times, 0 to 600 cycles after a doorbell, and
                           once with answered reads held, a read error behind others on ring
                           2, every read report against the read model
test_abort_after_enable    jobs of two periods at one index, the earlier one's identifier
                           below and above the new one's, and an index held only by an
                           earlier job
========================== ==================================================================
