bt_enc_seg
==========

``bt_enc_seg`` turns each job's transport-block bytes into code blocks. It attaches the
transport-block CRC, splits the result into ``C`` blocks of ``K' - L`` bits, attaches CRC24B
to each block when ``C > 1``, and writes every block as the info columns of its base graph
into the info buffer that ``bt_enc_hand`` offers. It then pushes one ``enc_blk_t`` record per
block. It works on one job at a time and on the blocks of a job in order.

Submodules
----------

====================== ====================================================================
Module                 Function
====================== ====================================================================
``bt_enc_seg_tbcrc``   transport-block CRC16 or CRC24A over the byte stream
``bt_enc_seg_pack``    bit gearbox that cuts the block's bit stream into columns of ``Zc``
====================== ====================================================================

Data path
---------

A job is taken when the unit is idle. Its bytes arrive on ``i_tb_*`` in a two-entry input
queue, 32 bytes a beat, and every beat but the last carries 32 bytes.

``bt_enc_seg_tbcrc`` computes the transport-block CRC from the beats as they are taken, one
beat a cycle. The block is read as if ``p = (-A / 8) mod 32`` zero bytes preceded it, so its
last beat is full and the CRC never needs a partial beat. Leading zeros do not change a
remainder that starts at 0. The CRC of a job is ready two cycles after its last beat is
taken. The last beat then leaves the input queue with the CRC bytes placed after its last
byte, most significant byte first. When they do not fit, one more beat carries the rest.

The resulting stream of ``b`` bits enters a window of two beats. Bit ``k`` of the stream is
``b_k``, so ``a_k`` is bit ``7 - (k mod 8)`` of byte ``k / 8``. Each cycle the window gives
one chunk of up to 128 bits at any bit offset. A block is sent as a sequence of chunks:

#. its ``K' - L`` bits of ``b``, the first chunk holding ``(K' - L) mod 128`` bits (128 when
   that is 0) and every later chunk 128 bits,
#. its CRC24B (24 bits) when ``C > 1``,
#. ``F`` filler bits of 0, in chunks of up to 128 bits.

Chunks pass an extract stage and a stage that prepares the CRC input. The CRC24B register is
updated with each data chunk, 128 bits a cycle. Because only the first chunk of a block is
short, it is taken as the low bits of a 128-bit word whose upper bits are 0, and the CRC
needs no tail step. When the CRC chunk reaches the last stage, the register already holds
the block's CRC.

``bt_enc_seg_pack`` writes each chunk into a 512-bit circular gearbox and reads one column
of ``Zc`` bits whenever it holds at least ``Zc`` bits. A chunk is taken while at most 384
bits are held. Every column is written to the info buffer as it is read, with lanes ``Zc``
to 383 set to 0. Because ``K = 22 Zc`` for base graph 1 and ``K = 10 Zc`` for base graph 2,
the block ends exactly with its last info column, and every info column of the base graph
(22 or 10) is written whatever ``Kb`` is.

Blocks and records
------------------

A block starts when the info buffer is free and the previous block has been pushed. The
record is pushed in the cycle after the block's last column write.

=========== ===================================================================================
Field       Value
=========== ===================================================================================
job         the job's ``job_t``
e           ``e_lo`` when ``r < r_split``, otherwise ``e_hi``
r           block index
first       ``r = 0``
last        ``r = C - 1``, or 1 for the single record of a job without a read
drop        1 for a dropped record
bus_err     set once any beat of the job has had ``i_tb_err``
=========== ===================================================================================

``bus_err`` is sticky over the job. The error arrives with the job's last beat, which every
last record waits for, so the last record always carries it. An earlier record carries it
only when the last beat was taken before that record was pushed.

Dropped records and abort
-------------------------

A job without a read (``read = 0``) gets one dropped record with ``first`` and ``last``
set, and no bytes are taken for it.

At each block start the unit reads ``i_aborted`` for the job. When it is set, that block and
every later block of the job become dropped records. A dropped record writes no column but
still takes an info buffer. The window and the input queue are cleared, and every further
byte of the job's read is taken and thrown away. The job's last record waits until the
job's last beat is taken and the input queue is empty, so the next job starts on its own
bytes. An abort that arrives while a block is being filled takes effect at the next block
start.

Ports
-----

====================== ====== ============== =================================================
Port                   Dir    Width          Description
====================== ====== ============== =================================================
i_clk, i_rst_n         in     1              clock, synchronous reset (active low)
i_job_valid            in     1              job from ``bt_enc_jobq``
o_job_ready            out    1              high while idle
i_job                  in     enc_job_t      job with its read flag
i_tb_valid             in     1              transport-block beat from ``bt_ingest``
o_tb_ready             out    1              driven from registers
i_tb_data              in     llr_beat_t     byte ``j`` of the beat in lane ``j``
i_tb_count             in     6              valid bytes, 32 except on the last beat
i_tb_last              in     1              last beat of the job's read
i_tb_err               in     1              error response on the read, with the last beat
i_aborted              in     16             aborted flag per job identifier
i_info_free            in     1              the offered info buffer is free
i_info_wbuf            in     1              the offered info buffer, checked for stability
o_info_we              out    1              column write
o_info_col             out    5              column index
o_info_wdata           out    384            lane ``z`` holds ``c_(col Zc + z)``
o_info_push            out    1              hands the buffer over with its record
o_info_rec             out    enc_blk_t      record of the block
o_busy                 out    1              a block that is not dropped is in progress
====================== ====== ============== =================================================

Timing and throughput
---------------------

Each stage holds at most one 512-bit shifter with a registered shift amount, or one CRC tree
of 128 or 256 data bits, for the 2,500 ps clock. The unit must deliver at least 64 info bits
a cycle for large blocks. The figures below were measured by ``test_throughput`` in
``make test``, with bytes always available and each buffer freed at once. A block's time
runs from the previous block's push (or the first column write) to its own push, and
includes the job boundaries.

=================================== ==============================
Case                                Info bits per cycle
=================================== ==============================
BG1, ``K = 8448``, slowest block    87.1
BG2, ``K = 3840``, slowest block    78.4
all 24 blocks                       87.8
=================================== ==============================

A block within a job needs about ``K / 128`` cycles and about eight more to drain the
pipeline and push, because the next block starts only after the push. A job adds the
acceptance of the job, the first beat's way to the window and, on its last block, the two
cycles of the transport-block CRC.

Reset
-----

Every control register returns to idle in reset. ``o_job_ready`` and ``o_tb_ready`` are low
while reset is asserted, and a job offered in the first cycle after reset is taken. Blocks
and bytes in flight are abandoned, so ``bt_ingest`` and ``bt_enc_hand`` must be reset with
the unit.

Verification
------------

The testbench ``dv/unit/enc_seg`` (run by ``make test``) drives the unit with a
``bt_enc_hand`` behind it and a consumer that frees each buffer 0 to 6 cycles after it is
handed over. Job valid is high in 70% and beat valid in 80% of cycles, and the lanes past
the count of the last beat hold random bytes. The info buffers start with random contents,
so an unwritten column is seen. Expected columns come from a NumPy model of CRC attachment
and segmentation, which the bench checks for every job against py3gpp's ``nrCRCEncode`` and
``nrCodeBlockSegmentLDPC``. Every record is compared field by field, a kept block must
write each info column of its base graph exactly once, and a dropped block must write none.

============================ =================================================================
Test                         Content
============================ =================================================================
test_random_jobs             40 random jobs over both base graphs, ``C = 1`` and ``C > 1``
test_crc_boundary            ``A`` of 24, 32, 256, 3816, 3824, 3832 and 3840 on both graphs
test_small_bg2_after_ones    BG2 jobs with ``Kb`` 6, 8 and 9, each after jobs of all-one bytes
test_drops_and_aborts        jobs without a read, aborts before the first block and at every
                             later block start, each followed by a checked job
test_bus_errors              error flag on the last beat of 8 of 12 jobs
test_reset_mid_traffic       reset while blocks are filled, then jobs from the first cycle
test_throughput              three BG1 jobs of ``C = 6`` and three BG2 jobs of ``C = 2``, all
                             at ``Zc = 384``, bytes always valid, buffers freed at once
============================ =================================================================
