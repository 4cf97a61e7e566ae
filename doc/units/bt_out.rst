bt_out
======

``bt_out`` owns the reorder buffer and the write channels of the system port. It takes the
blocks of every job in dispatch order, one pack of up to ``PACK_SLOTS`` blocks in each
reorder slot, writes their decoded bits as one bit stream per
transport block, checks the transport-block CRC, writes a status word per block and the
job header, and reports the job's completion. Head writes of ``bt_csr`` share the port.
Every write uses AWID 0, so write responses return in issue order.

Submodules
----------

================== =========================================================================
Module             Function
================== =========================================================================
``bt_out_rob``     reorder-buffer RAM and its write arbiter, per-block status and flags,
                   per-pack close and drain counts
``bt_out_drain``   in-order drain, bit realignment, transport-block CRC, beats and job summary
``bt_out_burst``   burst forming, write-data and burst queues
``bt_out_hdr``     per-job write tracking, header image, completion outputs
``bt_out_wr``      address arbitration, write-data order, response tags
================== =========================================================================

Reorder buffer
--------------

The buffer is one ``bt_ram_1r1w`` of ``ROB_SLOTS x ROB_WORDS`` (16 x 40) words of 256 bits.
Word ``w`` of slot ``s`` is at address ``40 s + w``. A reorder slot holds one pack of S
blocks, and block ``g`` of the pack owns words ``g * 40 / S`` onward, so a block of S = 8
has 5 words and one of S = 1 has 40. The cores write absolute word indices. The cores'
write streams share the write port through a round-robin arbiter, and a granted word is
written in the cycle of its handshake, so a core's done, which follows its last word,
always finds the data in place.

Each reorder slot has ``PACK_SLOTS`` block entries, named by ``blkid_t`` (reorder slot and
lane slot). An entry keeps the status fields from ``bt_disp`` that the drain passes on
(iterations, ``pass``, ``crc_ok``, ``syndrome_ok``, ``check_pass``, ``aborted``), a bit
that the status is in, and the flags posted by ``bt_harq``. Flags are cleared when the
block is dispatched, a flag posted in that cycle is kept, and later flags are ORed in.
Flags of a block must arrive before its status.

The blocks' fields that the drain needs, with their lane slot and S, wait in a queue of
``ROB_SLOTS x PACK_SLOTS`` (128) entries in dispatch order, a ``bt_fifo_ram``. A queue of
at most 16 entries, as in the formal harness, is kept in flops.

Packs
-----

Blocks still arrive one at a time in dispatch order, the blocks of a pack one after the
other with lane slots 0 to S - 1. ``bt_disp`` sends a ``pack_close_t`` per pack on the
close port, which is always ready and may come before, between or after the pack's blocks.
Per reorder slot the unit keeps whether the close is in, the pack's block count from it,
and the number of its blocks drained. Packs are returned in dispatch order: the slot at the
return pointer is returned with ``o_rob_free_valid`` in the first cycle in which its close
is in and all of its blocks are drained, and the pointer moves on. A pack whose blocks have
drained before its close arrives is returned in the cycle after the close.

Drain
-----

The oldest block starts when its status is in, or at once when it came with
``i_blk_skip``. Its words are read from ``g * 40 / S`` on. A block with ``C > 1`` contributes its first ``K' - 24`` hard bits to the
job's stream, and the block of a job with ``C = 1`` its first ``A`` bits. The stream of a
``C > 1`` job is therefore ``A + 24`` bits long, its last 24 bits being the received
transport-block CRC.

The drain reads one word per cycle and passes it through four stages: the read, a
rotation by a multiple of 16, a rotation by the rest, and the merge with the partial word
left by earlier blocks. The rotation is the stream position modulo 256 at the block's
start, which stays constant over the block because only a block's last word is partial.
Every merged word of 256 stream bits becomes one output beat at ``out_addr + 32 q``, where
``q`` counts the job's stream words. Stream bit ``k`` of a beat is placed at bit
``7 - (k mod 8)`` of byte ``floor(k / 8)``. Strobes cover the bytes below ``A / 8``, and a
word that holds CRC bits only is not written. After the job's last block the partial word
is flushed.

CRC24A is computed over every stream word of a ``C > 1`` job, 256 bits per cycle, with the
first bit of the stream first. The flushed last word is padded with zeros after the
stream's end. Because the generator has a nonzero constant term, trailing zeros keep a zero
remainder zero and a nonzero one nonzero, so the check of the padded stream equals the
check over the ``A + 24`` bits. For ``C = 1``, ``tb_crc_ok`` is the block's own CRC
result.

The block's status word goes to ``status_addr + 32 + 4 r`` as a beat of its own with one
four-byte strobe group. Every block of a job ends with its status word, so a block's data
bursts never wait for the next block.

Bursts and the write port
-------------------------

Beats are collected into INCR bursts of up to 16 beats. A burst ends at 16 beats, at a
4 KB boundary, at the last data beat of a block, and a status word is a burst of its own.
The newest beat is held back one step until it is known whether it ends its burst. Beats
wait in a 64-entry queue (``bt_fifo_ram``) and bursts in a 32-entry queue, and the drain
reads a word only when both queues have room for every word in its pipeline. Data bursts
therefore reach 256 bits per cycle (0.946 beats per cycle over a 264-beat job, measured by
the unit bench's ``test_throughput`` in ``make test``).

The address channel serves head writes first, then job headers, then data bursts. A header
is held in the cycle of an abort lookup (``i_abort_lookup``) and the next one, together
with the bursts behind it. The lookup sees a header issued two cycles earlier at the
latest, and the broadcast of its answer reaches the header image in the second cycle, so
the two agree on whether the job is complete. Write
data follows the address order through a four-entry order queue. Headers and head writes
are single beats. Up to 64 writes may be outstanding, and a tag per write records the job,
the ring, its kind and whether it is the job's last data or status write. AW and W leave
through register slices. BREADY is driven from a register, low in the first cycle after
reset is released and high from the second.

Job header and completion
-------------------------

When the job's last block drains, its summary enters a header queue. The header is issued
only after the write response of the job's last data or status write. Responses return in
order, so all of the job's data and status writes are then acknowledged. Headers are issued
in job order, while the data of later jobs continues. A descriptor-error job writes the
header only, so its header needs no response.

The header follows the job-header table of the interface chapter. Its fields are built as
follows:

============ ====================================================================================
Field        Value
============ ====================================================================================
tb_crc_ok    CRC24A check of the stream (``C > 1``) or the block's CRC result (``C = 1``), 0 when
             the job was aborted during the drain
tb_pass      ``tb_crc_ok``, every block passed, and the job not aborted
aborted      a block was aborted, or the abort arrived before the header was issued
bus_err      a block's soft-bit error flag, or an error response on the job's data or status writes
passed       blocks with pass set in their status word
max_iter     largest iteration count reported by the cores, 0 for a skipped block
generation   the generation ``bt_harq`` reported for the job, otherwise 0
c            0 for a descriptor-error job
============ ====================================================================================

The header image is fixed when the write port accepts the header, and in that cycle the
unit raises ``o_hdr_issue_valid`` with the job's identifier. From that cycle on the job is
complete, and ``bt_jobq`` no longer finds it for an abort.

On the header's write response the unit raises ``o_job_done_valid``,
``o_job_free_valid`` and, for a HARQ job that reached ``bt_harq``, ``o_jobend_valid``, all
in that cycle and without a ready. ``job_done_t.error`` is set when the header reports
``desc_err``, ``aborted``, ``bus_err`` or ``harq_rd_err``, or when the header write itself
failed. An error response on a data, status or header write also raises
``o_wr_err_valid`` with the job's ring. A head write's response goes back to ``bt_csr`` as
``o_hwb_done_valid`` with its error bit.

Aborts
------

The unit keeps one abort bit per job identifier, set by the broadcast and cleared when the
identifier is returned. A block whose drain starts while its job's bit is set, or that the
core reported aborted, writes its status word with ``aborted`` set and ``pass`` clear, and
every later block of the job does the same. The other fields of the word are those the core
and ``bt_harq`` reported. A block skipped at dispatch reports 0 in every other field. No
data of an aborted block is written. At the first aborted block the partial word is
flushed with strobes on its complete bytes only, so the byte that holds the first aborted
bit is not written.

Ports
-----

==================== ====== =================== ===========================================
Port                 Dir    Width               Description
==================== ====== =================== ===========================================
i_clk, i_rst_n       in     1                   clock, synchronous reset (active low)
i_blk_valid          in     1                   dispatched block
o_blk_ready          out    1                   not full, always 1 while packs are counted
i_blk                in     blk_t
i_blk_skip           in     1                   complete on arrival (descriptor error, abort)
i_rob_valid          in     4                   hard-bit word, per core
o_rob_ready          out    4                   arbiter grant
i_rob_slot           in     4 x 4
i_rob_word           in     4 x 6
i_rob_data           in     4 x 256
i_status_valid       in     1                   block status from ``bt_disp``
o_status_ready       out    1                   always 1
i_status_blk         in     blkid_t
i_status             in     cb_status_t
i_flags_valid        in     1                   flags from ``bt_harq``, ORed in
i_flags_blk          in     blkid_t
i_flags              in     blk_flags_t
i_gen_valid          in     1                   slot generation of a job, from ``bt_harq``
i_gen_job            in     4
i_gen                in     5
i_abort_valid        in     1                   abort broadcast
i_abort_job          in     4
i_abort_lookup       in     1                   abort lookup running in ``bt_jobq``
i_close_valid        in     1                   pack close from ``bt_disp``
o_close_ready        out    1                   always 1
i_close              in     pack_close_t        reorder slot and block count
o_rob_free_valid     out    1                   oldest pack's slot returned to ``bt_disp``
o_job_done_valid     out    1                   to ``bt_csr``
o_job_done           out    job_done_t
o_job_free_valid     out    1                   to ``bt_jobq``
o_job_free_id        out    4
o_jobend_valid       out    1                   to ``bt_harq``
o_jobend_job         out    4
o_jobend_pass        out    1                   the header's ``tb_pass``
o_hdr_issue_valid    out    1                   header accepted by the write port, to
                                                ``bt_jobq``
o_hdr_issue_job      out    4
i_hwb_valid          in     1                   head write from ``bt_csr``
o_hwb_ready          out    1
i_hwb_addr           in     40                  4-byte aligned
i_hwb_data           in     32
o_hwb_done_valid     out    1                   its write response
o_hwb_done_err       out    1
o_wr_err_valid       out    1                   error response on a job's write
o_wr_err_ring        out    2
o_sys_aw*            out                        AW channel, ``i_sys_awready`` in
o_sys_w*             out                        W channel, ``i_sys_wready`` in
i_sys_b*             in                         B channel, ``o_sys_bready`` out
==================== ====== =================== ===========================================

Verification
------------

The unit bench ``dv/unit/out`` (``python3 -m pytest dv/unit/out``) writes through a
``cocotbext-axi`` memory with 10% back-pressure on AW and W, and delays every write
response by 300 cycles in the testbench, with error injection by address. Expected bytes,
block words and headers come from the interface and arithmetic chapters. The transport
block is built with ``btmodel.crc_attach``, the CRC check uses ``btmodel.crc_remainder``,
and the words are packed with the model's status and header layouts. The tests cover
drain order over 4 cores, ``C = 1`` and ``C > 1`` jobs of both base graphs, CRC failures,
descriptor errors, 4 KB crossings, head writes, the header-after-response rule (with data
responses delayed 500 cycles more than headers), aborts before, during and after a job's
drain, write errors on data, status, header and head writes, throughput and a reset in
mid-traffic. In every test the bench also checks that ``o_hdr_issue_valid`` names each job
once, in job order, before the header's address is offered on AW.

The bench forms packs from consecutive blocks in the queue: the first block sets the largest
S that its words allow (or a smaller one), and the following blocks join while they fit, up
to S of them. The blocks of a pack finish on their core in any order, and the bench checks
that every return of a reorder slot names the oldest pack, after its close and the status of
each of its blocks. The first six tests use packs of one block with the close right after
the block. The packed tests are:

============================== ===================================================================
Test                           Cases
============================== ===================================================================
``test_packed_mixed``          60 jobs, packs of S = 1, 2, 4 and 8 with full and partial block
                               counts, closes before the first block, right after the last and up
                               to 400 cycles later, flags and a status word per block
``test_packed_close_order``    closes that come before any block of their pack and closes held
                               until every block of the pack has written its status word
``test_packed_abort``          a job aborted before its status, one whose core stopped its block
                               and one aborted while it waits for dispatch, in packs shared with
                               other jobs' blocks
============================== ===================================================================

``make test`` runs its nine tests.
