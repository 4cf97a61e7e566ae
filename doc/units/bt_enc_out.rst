bt_enc_out
==========

``bt_enc_out`` writes the rate-matched bits of every job to system memory, followed by
the job header, and reports each job's completion. It takes one block record at a time
from ``bt_enc_rm`` and then that block's bits, appends them to the job's output at any bit
position, packs them into 256-bit beats and sends them through the decoder's burst former
and write engine. Head writes of ``bt_enc_csr`` share the write port. Every write uses
AWID 0, so write responses return in issue order.

Submodules
----------

==================== =====================================================================
Module               Function
==================== =====================================================================
``bt_enc_out_pack``  bit packer, 64 bits in, 256-bit words with byte strobes out
``bt_enc_out_hdr``   per-job write tracking, header image, completion
``bt_out_burst``     the decoder's burst former, write-data and burst queues
``bt_out_wr``        the decoder's address arbitration, write-data order, response tags
==================== =====================================================================

Records and bits
----------------

A record is taken when the unit is idle. A record that is not dropped is followed by its
bits, ``i_bits_count`` (1 to 64) valid bits a beat with bit 0 the earliest, until
``i_bits_last``. The next record is taken in the cycle after the block's last beat, so a
block costs one cycle more than its bit beats. After a job's last record the unit spends
one cycle on the flush that ends the job's output.

The job's fields (identifier, addresses, tag, ring, ring index and ``c``) are loaded with
its first record. ``bus_err`` of every record of the job is ORed together for the header.
Jobs are taken in the order their records arrive and complete in that order.

Bit packing
-----------

Bit ``g_k`` of a job goes to bit ``7 - (k mod 8)`` of byte ``floor(k / 8)`` from
``out_addr``, so the job's output is a stream of 256-bit words at ``out_addr + 32 q``.
``bt_enc_out_pack`` keeps the partial word and its fill (0 to 255 bits). A beat is masked
to its count, shifted to the fill and ORed in. A beat that completes the word loads the
word into the output register, and the bits past the word end start the next one. The
address of the word being filled advances by 32 bytes with every completed word. Stream
bit ``k`` of a word is turned into the memory bit order by reversing the bits of each
byte.

A flush ends the job's output. It sends the partial word with strobes on its first
``ceil(fill / 8)`` bytes, and the bits past the job's end are 0. A job of ``G`` bits
therefore writes exactly ``ceil(G / 8)`` bytes. A completed word that ends exactly on a
beat is held in the output register until the next beat or flush shows whether it is the
job's last.

Bursts and the write port
-------------------------

Packed words enter ``bt_out_burst`` while it has room for two more beats. It forms INCR
bursts of up to 16 beats that end before a 4 KB boundary and never mix jobs. The job's
last beat is marked as a status beat, so it forms a burst of its own and is pushed without
waiting for a later beat. Without the mark, the former would hold the job's last beat until
the next job's data arrived, and the header behind it would wait. The address channel
serves head writes first, then job headers, then data bursts.

Job header and completion
-------------------------

The job's record enters the header queue when its last block ends. The queue holds an
entry for every job identifier, in a RAM behind the wrapper. A header is
issued when the write response of the burst holding the job's last beat has arrived, or at
once for a job that wrote no data. Because responses return in order, every data write of
the job is then acknowledged. The header image is fixed in the cycle the write engine
takes it, and in that cycle ``o_hdr_issue_valid`` names the job. On the header's write
response the unit raises ``o_job_done_valid`` and ``o_job_pulse``.

============ ===========================================================================
Field        Value
============ ===========================================================================
tag          the descriptor's tag
done         1
desc_err     the job's ``desc_err``
aborted      ``i_aborted`` of the job's identifier when the header is issued
bus_err      ``bus_err`` of any record of the job, or an error response on its data writes
c            the job's ``c``, 0 for a descriptor error
ring_index   the descriptor's index in its ring
ring         the ring
============ ===========================================================================

``job_done_t.error`` is set when the header reports ``desc_err``, ``aborted`` or
``bus_err``, or when the header write itself failed, and ``tb_pass`` is its inverse.

Dropped records and aborts
--------------------------

A record stops the job's data when it is dropped, when ``i_aborted`` of its job is set
when the record is taken, or when an earlier record of the job stopped it. The bits of a
stopped record that is not marked dropped are taken and discarded. At the first stop the
partial word is flushed. Its strobes cover the byte that holds the last written bit, and
the bits after it are 0. No later data of the job are written, and the job's last record
still ends the job with its header. A descriptor-error job arrives as one dropped record
with ``first`` and ``last`` set and writes only its header.

``o_block_pulse`` is raised with the last beat of every block whose bits are written.
``o_busy`` is set while a job is open, a record or flush is in progress, the packer holds
bits, or a header waits for issue or response.

Errors
------

An error response (BRESP bit 1) on a data or header write raises ``o_wr_err_valid`` with
the job's ring. A data error sets ``bus_err`` in the job's header, and the other beats of
the job are still written. A head write's response goes back as ``o_hwb_done_valid`` with
its error bit. Its error does not raise ``o_wr_err_valid``, because the unit does not know
the ring of a head write, and ``bt_enc_csr`` handles it from ``o_hwb_done_err``.

Ports
-----

==================== ====== =================== ===========================================
Port                 Dir    Width               Description
==================== ====== =================== ===========================================
i_clk, i_rst_n       in     1                   clock, synchronous reset (active low)
i_blk_valid          in     1                   block record from ``bt_enc_rm``
o_blk_ready          out    1                   high while no block or flush is in progress
i_blk                in     enc_blk_t           job fields, ``first``, ``last``, ``drop``,
                                                ``bus_err``
i_bits_valid         in     1                   bit beat of the current block
o_bits_ready         out    1
i_bits               in     64                  bit 0 the earliest
i_bits_count         in     7                   valid bits, 1 to 64
i_bits_last          in     1                   last beat of the block
i_aborted            in     16                  abort flag per job identifier
i_hwb_valid          in     1                   head write from ``bt_enc_csr``
o_hwb_ready          out    1
i_hwb_addr           in     40                  4-byte aligned
i_hwb_data           in     32
o_hwb_done_valid     out    1                   its write response
o_hwb_done_err       out    1
o_job_done_valid     out    1                   header write response, to ``bt_enc_csr``
o_job_done           out    job_done_t
o_wr_err_valid       out    1                   error response on a data or header write
o_wr_err_ring        out    2
o_hdr_issue_valid    out    1                   header taken by the write engine, to
                                                ``bt_enc_jobq``
o_hdr_issue_job      out    4
o_block_pulse        out    1                   last beat of a written block
o_job_pulse          out    1                   with ``o_job_done_valid``
o_sys_aw*            out                        AW channel, ``i_sys_awready`` in
o_sys_w*             out                        W channel, ``i_sys_wready`` in
i_sys_b*             in                         B channel, ``o_sys_bready`` out
o_busy               out    1
==================== ====== =================== ===========================================

Timing
------

The packer's shift of a 64-bit beat by the fill (0 to 255) is an 8-level multiplexer over
320 bits, and the fill update is a 9-bit add, both in one stage. The word address add is
registered. The record and bit controls, the packer output register and the write
engine's slices separate the unit's inputs from the system port. No timing run has been
made of the unit.

Verification
------------

The testbench ``dv/unit/enc_out`` (``python3 -m pytest dv/unit/enc_out``, part of
``make test``) writes through the project's AXI memory model with a 300-cycle response
latency and ready stalls in 10% of cycles on AW, W and B. Head writes are interleaved with
the job traffic. Expected bytes and headers come from a Python packer in the bench, and
bytes past each job's output are checked to be untouched. The packer's proof properties
run in every test on a random watched stream position.

=========================== ===================================================================
Test                        Content
=========================== ===================================================================
test_random_jobs            25 jobs of 1 to 4 blocks with ``E_r`` mostly not a multiple of 8,
                            random beat counts, outputs across 4 KB boundaries, 12 head writes
test_drops_and_aborts       dropped records mid-job, descriptor errors, aborts before the first
                            record, between records and after the last, ``bus_err`` records
test_write_errors           error responses on data, header and head writes
test_reset_mid_traffic      reset with bursts in flight, then a record taken in the first
                            cycle after reset
test_word_boundaries        jobs, drops and aborts that end exactly on a 256-bit word, the last
                            at the end of traffic
test_throughput             16 blocks of 6,000 bits in full beats, no stalls
test_flush_held             48 jobs of one or two blocks of 2,000 to 6,000 bits behind a
                            write channel that stalls in 90% of cycles, so that a job's flush
                            waits for the burst former
=========================== ===================================================================

Measured by ``test_throughput`` in ``make test``, the unit takes 0.988 bit beats per cycle
(1,504 beats in 1,522 cycles over four jobs of four blocks).

The proof ``formal/enc_pack.sby`` shows that the packer neither loses nor duplicates a bit.
A watched stream position ``n`` is chosen freely. Its bit must appear once, at bit
``n mod 256`` of word ``floor(n / 256)``, with the strobe of its byte set exactly when the
byte holds a bit of the job. Positions past a flush must be 0 and leave in the job's last
word, and no watched bit may remain when the packer is empty. Lemmas tie the proof's
counters to the packer's fill, held bits and output register, so the properties hold by
induction and need no bound. ``make formal`` runs the first and last task below, and
``make -C formal extra`` the full-width proof, which took 31 s on a quiet machine and
14 minutes under a load of 30.

==================== ============================== =============================
Task                 Sizes                          Result
==================== ============================== =============================
enc_pack_prove       4 bits in, 16-bit words        k-induction, depth 2, passes
enc_pack_prove_full  64 bits in, 256-bit words      k-induction, depth 1, passes
enc_pack_cover       4 bits in, 16-bit words        both covers reached by step 6
==================== ============================== =============================

The proof covers the packer only. The burst former, the write engine and the header logic
are checked by the testbench.
