Encoder microarchitecture
=========================

The encoder is a pipeline of four data path stages behind a job queue. ``bt_enc_jobq``
fetches and parses descriptors, derives every job parameter and queues the jobs. It hands
the data path one job at a time and issues the job's transport-block read to ``bt_ingest``
in the same cycle, so reads run up to two jobs ahead of segmentation. ``bt_enc_seg`` takes
the byte stream, attaches the CRCs and fills info buffers. ``bt_enc_ldpc`` encodes each
block into a circular-buffer buffer. ``bt_enc_rm`` selects and interleaves the bits, and
``bt_enc_out`` packs them into bursts and writes the job header. ``bt_enc_csr`` holds the
registers and rings.

::

   APB4 ── bt_enc_csr ───────────────────────────────────────────── o_irq
              │ rings, doorbells, abort           ▲ completions, head writes
   AXI read ──┼─ bt_ingest ◄── descriptors, reads ── bt_enc_jobq ── jobs
              │      │ 32 bytes a cycle                              │
              │  bt_enc_seg ──► info buffers ──► bt_enc_ldpc ──► circular buffers ──► bt_enc_rm
   AXI write ── bt_enc_out ◄──────────────────── 64 bits a cycle ─────────────────────────┘

Units
-----

============== ==============================================================================
Unit           Function
============== ==============================================================================
bt_enc_csr     APB registers, four rings, doorbells, abort, head write-back, interrupt
               coalescing, counters
bt_enc_jobq    descriptor fetch, parse and range check, segmentation, priority queues with
               aging, one job at a time to the data path with its transport-block read
bt_ingest      the decoder's read unit, without the soft-bit mapping and with a receive
               buffer of 128 beats
bt_enc_seg     transport-block CRC, code-block CRC, filler, info columns, drops of aborted
               blocks
bt_enc_ldpc    core parity and extension parity, one circulant a cycle, circular buffer in
               position order
bt_enc_rm      bit selection, filler skip, wrap and repetition, interleaving, 64 bits a cycle
bt_enc_out     bit packing, output bursts, job header, completion
bt_enc_hand    hand-over of two buffers between two stages, in block order
============== ==============================================================================

Jobs and blocks
---------------

A job leaves ``bt_enc_jobq`` as an ``enc_job_t``: the decoder's ``queued_t`` (every derived
parameter, with ``soft_addr`` holding the encoder's ``in_addr``) and a ``read`` flag. The
flag is set when a read of ``A / 8`` bytes from ``in_addr`` was issued with the job. A job
with ``desc_err`` set, or one that was aborted before it left the queue, has no read.

Every stage after that passes ``enc_blk_t`` records, one per block in block order. A record
holds the job, the block index ``r``, ``E_r``, ``first`` and ``last`` flags for the job's
first and last record, ``bus_err`` (an error response on the job's read so far) and
``drop``. A dropped record carries no data. ``bt_enc_seg`` emits a single dropped record with
``first`` and ``last`` set for a job with ``desc_err`` or without a read, and a dropped
record for every block of an aborted job from its first block not yet started on. Every
later stage turns a record of an aborted job into a dropped one at the block boundary, and
passes dropped records on without touching a buffer. A job's last record is always passed,
so ``bt_enc_out`` sees every job end.

Abort
-----

``bt_enc_jobq`` keeps one aborted flag per job identifier (``JOB_SLOTS``). An abort that
finds its job sets the flag, and the flag is cleared when ``bt_enc_out`` issues that job's
header, which frees the identifier. Every stage reads the flags (``i_aborted``) at each block
boundary. ``bt_enc_seg`` still takes every byte of an aborted job's read.

Buffers
-------

Two info buffers pass blocks from ``bt_enc_seg`` to ``bt_enc_ldpc``, and two circular-buffer
buffers from ``bt_enc_ldpc`` to ``bt_enc_rm``. Each pair has a ``bt_enc_hand``, which owns the
full flags and the records. The producer may write buffer ``o_wbuf`` while ``o_free`` is
set, and hands it over with ``i_push`` and the record. The consumer reads buffer ``o_rbuf``
while ``o_full`` is set, and frees it with ``i_pop``. Buffers are handed over and freed in
order. A dropped record also takes a buffer, which holds nothing. The consumer also sees
the record after the current one (``o_next_full``, ``o_next_rec``), so that it can prepare
the next block.

The RAM of each pair sits in its consumer, which gives its producer a write port.

============== ========================== ================================================
Pair           Write port                 Contents
============== ========================== ================================================
info           ``i_info_we``, buffer      word ``col`` holds bits ``col * Zc`` to
               ``i_info_wbuf``, column    ``col * Zc + Zc - 1`` of ``c`` in bits 0 to
               ``i_info_col``, 384 bits   ``Zc - 1``, the rest 0. Every info column of the
                                          base graph (22 or 10) is written for every block
circular       ``i_cb_we``, buffer        word ``w`` holds ``d_(256 w)`` to
buffer         ``i_cb_wbuf``, word        ``d_(256 w + 255)`` in bits 0 to 255, bits past
               ``i_cb_waddr``, 256 bits   ``N`` as 0. Filler positions hold 0
============== ========================== ================================================

Bit stream
----------

``bt_enc_rm`` offers each block's record on ``o_blk`` and then, for a record that is not
dropped, ``E_r`` bits on ``o_bits`` in order of ``f``: bit 0 of a beat is the earliest, and
``o_bits_count`` (1 to 64) bits are valid. The last beat of the block has ``o_bits_last``
set. ``bt_enc_out`` appends the bits to the job's output, so block ``r`` starts where block
``r - 1`` ended, at any bit.

Completion
----------

``bt_enc_out`` writes the header after the write response of the job's last output burst,
reports the identifier to ``bt_enc_jobq`` (``o_hdr_issue_valid``) when the header write is
issued, and the completion to ``bt_enc_csr`` (``o_job_done_valid``) when its response
arrives. Head writes from ``bt_enc_csr`` go out through the same write engine.

Counters
--------

``BUSY_CYCLES`` counts the cycles in which any of ``bt_enc_seg``, ``bt_enc_ldpc``,
``bt_enc_rm`` or ``bt_enc_out`` holds a block (``o_busy``). ``BLOCKS`` counts the pulses of
``bt_enc_out`` at the last bit of each block that is not dropped, and ``JOBS`` the
completions.
