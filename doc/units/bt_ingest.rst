bt_ingest
=========

``bt_ingest`` owns the read channels of the system port. It reads the soft bits of every
dispatched block and streams them as 32 LLRs per cycle, and it carries the descriptor reads
of ``bt_jobq`` on a path of their own. Soft-bit reads use ARID 1 and descriptor reads
ARID 0. RREADY is driven from a register, low in the first cycle after reset is released
and high from the second. It never drops, so every read burst is issued only when the space
for all of its beats is reserved.

The encoder uses the same module for its transport-block reads, with the soft-bit mapping
turned off and a smaller receive buffer.

========== ======= ========= ==================================================================
Parameter  Decoder Encoder   Meaning
========== ======= ========= ==================================================================
MAP_LLR    1       0         1 reads a byte of -128 as -127, 0 passes every byte unchanged
BUF_BEATS  512     128       receive buffer in beats of 256 bits, a power of two
========== ======= ========= ==================================================================

Submodules
----------

===================== ======================================================================
Module                Function
===================== ======================================================================
``bt_ingest_issue``   block command queue, soft-bit bursts, receive-buffer credits
``bt_ingest_stream``  receive buffer, per-block error tracking, realignment, LLR output
===================== ======================================================================

Soft-bit reads
--------------

Each read request (``i_req_addr``, ``i_req_bytes``) enters a 16-entry command queue. In
the decoder they are ``task_info.soft_addr`` and ``task_info.e`` of the block that
``bt_disp`` dispatches, and in the encoder the transport block's address and ``A / 8``. The
issuer takes one request at a time and reads the 32-byte beats that hold bytes
``i_req_addr`` to ``i_req_addr + i_req_bytes - 1``. A burst ends at the block's last beat or
at the next 1 KB boundary, so it has at most 32 beats and never crosses 4 KB. A burst is
issued when the receive buffer has credits for all its beats and fewer than 16 soft-bit
bursts are outstanding. Credits return as the stream reads beats out of the buffer. The
issuer moves on to the next block as soon as the last burst of the current one is issued,
so reads of the next block overlap the current block's stream.

The receive buffer is a ``bt_ram_1r1w`` of ``BUF_BEATS`` beats of 256 bits (16 KB in the
decoder, 4 KB in the encoder), written in arrival order. A second queue of block lengths
follows the arriving beats, so the error flag of every block is complete when its last beat
arrives.

Realignment and output
----------------------

Output beat ``j`` of a block holds soft bits ``32 j`` to ``32 j + 31``. With the block
starting at byte offset ``o`` of its first buffer beat, output beat ``j`` takes bytes ``o``
to 31 of buffer beat ``j`` and bytes 0 to ``o - 1`` of beat ``j + 1``, joined by a byte
shifter. The stream reads one buffer beat per cycle and sends beat ``j`` when beat
``j + 1`` has been read. Its pipeline is a read cycle, a shift cycle and a cleaning cycle,
which turns every byte of -128 into -127 when ``MAP_LLR`` is 1 and sets the bytes past
``o_llr_count`` of the last beat to 0. A four-entry output queue absorbs back-pressure.
Every beat but the last has a count of 32, and ``o_llr_err`` is valid with ``o_llr_last``.

The first read of a block sends nothing. When a block's bytes end inside its last buffer
beat, its last output beat leaves in a slot without a read, and the next block's first read
is placed in that slot. When they end in the following beat, the block needs one more
buffer beat than output beats, so the stream loses one cycle at that block boundary.

Descriptor reads
----------------

Descriptor requests pass a register slice and take the read address channel ahead of
soft-bit bursts. Their two response beats are forwarded without back-pressure, one cycle
after they arrive, because ``bt_jobq`` reserves space before it asks. R beats of the two
IDs may interleave, so a descriptor read waits only for the memory, never behind soft-bit
data.

An error response (RRESP bit 1) on any beat of a block sets ``o_llr_err`` with the block's
last beat, and the data are passed on as returned. No abort input is needed, because an
aborted block still streams and its core discards it.

Ports
-----

========================= ====== ============ ==============================================
Port                      Dir    Width        Description
========================= ====== ============ ==============================================
i_clk, i_rst_n            in     1            clock, synchronous reset (active low)
o_sys_arid                out    4            0 descriptor, 1 soft bits
o_sys_araddr              out    40           beat aligned
o_sys_arlen               out    8            1 for descriptors, at most 31 for soft bits
o_sys_arsize              out    3            5
o_sys_arburst             out    2            INCR
o_sys_arvalid             out    1
i_sys_arready             in     1
i_sys_rid                 in     4
i_sys_rdata               in     256
i_sys_rresp               in     2            bit 1 marks an error
i_sys_rlast               in     1
i_sys_rvalid              in     1
o_sys_rready              out    1            high from the second cycle after reset
i_desc_req_valid          in     1            descriptor read from bt_jobq
o_desc_req_ready          out    1
i_desc_req_addr           in     40
o_desc_rsp_valid          out    1            descriptor beat, no back-pressure
o_desc_rsp_data           out    256
o_desc_rsp_last           out    1
o_desc_rsp_err            out    1
i_req_valid               in     1            read request
o_req_ready               out    1
i_req_addr                in     40           first byte, any alignment
i_req_bytes               in     19           bytes to read, at least 1
o_llr_valid               out    1
i_llr_ready               in     1
o_llr                     out    llr_beat_t   LLR ``j`` is soft bit ``32 beat + j``
o_llr_count               out    6            valid LLRs, 1 to 32
o_llr_last                out    1            last beat of the block
o_llr_err                 out    1            error response on a read of the block
========================= ====== ============ ==============================================

Verification
------------

The testbench ``dv/unit/ingest`` (run by ``make test``) drives ``bt_ingest`` from a
cocotbext-axi read memory that answers every burst 300 cycles after its address (40 or 120
in some tests), interleaves the beats of the two IDs at random, and stalls ARREADY and
RVALID in 10% of cycles. The LLR ready is low in 10% of cycles. Every beat is compared
with the memory contents, and the bursts are checked for length, 4 KB crossings and the
count outstanding.

=========================== ===================================================================
Test                        Content
=========================== ===================================================================
test_random_blocks          163 blocks of 1 to 17,000 bytes at random and page-end addresses,
                            two error regions
test_short_blocks           blocks of 1 to 70 bytes at every byte offset, back to back
test_errors                 error responses on first, middle and last beats
test_descriptor_reads       25 descriptor reads inside heavy soft-bit traffic, worst latency
test_reset_mid_traffic      reset with bursts in flight, then requests in the first cycle after
test_throughput             12 blocks of 16,896 bytes at byte offset 7, no stalls
test_throughput_aligned     the same blocks on beat boundaries
=========================== ===================================================================

The same bench is built a second time with the encoder's parameters (``MAP_LLR`` 0,
``BUF_BEATS`` 128) and runs ``test_short_blocks``, ``test_reset_mid_traffic`` and two tests
of its own. In this build every byte, -128 included, must arrive unchanged.

=========================== ===================================================================
Test                        Content
=========================== ===================================================================
test_encoder_bytes          62 reads of 1 to 17,000 bytes at random addresses, one error region
test_encoder_rate           eight transport blocks of 6,318 bytes at 300-cycle latency, with
                            ARREADY and RVALID stalled in 10% of cycles
=========================== ===================================================================

Measured with ``make test`` at 300-cycle latency, no stalls and the output always ready:

=============================== =====================
Case                            LLRs per cycle
=============================== =====================
within a block                  32.000
12 blocks, byte offset 7        31.945
12 blocks, beat aligned         32.000
=============================== =====================

In the encoder's build, ``test_encoder_rate`` in ``make test`` measured 11.66 bytes (93.3
bits) per cycle from the first to the last output beat, with at most 5 bursts outstanding.
The 128-beat buffer limits the rate to about 128 beats per memory latency. The encoder
needs at least 8 bytes (64 bits) a cycle.

The worst descriptor read latency under full soft-bit load, measured by
``test_descriptor_reads`` in ``make test``, was 322 cycles at a memory latency of 300.
