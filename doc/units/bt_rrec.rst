bt_rrec
=======

``bt_rrec`` recovers the circular buffer of every dispatched block from its soft bits. It
de-interleaves the rate-matched sequence (3GPP TS 38.212 section 5.4.2.2), places each
value at its circular-buffer position from ``k0`` onwards, skipping filler and wrapping at
``Ncb`` (section 5.4.2.1), and adds repetitions exactly in 12 bits, as the decoder
arithmetic chapter requires. It takes 32 LLRs per cycle from ``bt_ingest`` into a
double-buffered staging memory and streams each finished block to ``bt_harq`` as 64 sums
per cycle, positions 0 to ``Ncb - 1`` in order.

Submodules
----------

================== =========================================================================
Module             Function
================== =========================================================================
``bt_rrec_setup``  per-block parameters: filler bounds, non-filler span, ``E / Qm`` and the
                   start of every interleaver row
``bt_rrec_tile``   two tiles of ``Qm`` beats and the de-interleaver
``bt_rrec_place``  row cursors, splitting of runs into segments, alignment to staging words
``bt_rrec_bank``   one staging bank of both buffers: RAMs, written flags, read-modify-write
                   pipeline with forwarding, read-out port
``bt_rrec``        block queue, buffer states, read-out and output queue
================== =========================================================================

Ports
-----

============== ====== ================ ==========================================================
Port           Dir    Type             Description
============== ====== ================ ==========================================================
i_clk          in     1                clock
i_rst_n        in     1                synchronous reset, active low
i_blk_valid    in     1                a dispatched block, in dispatch order
o_blk_ready    out    1                block queue not full
i_blk          in     ``blk_t``        only ``job.qm``, ``ncb``, ``k0``, ``kp``, ``zc``, ``f``
                                       and ``e`` are used
i_llr_valid    in     1                soft-bit beat valid
o_llr_ready    out    1                soft-bit beat accepted
i_llr          in     ``llr_beat_t``   LLR ``j`` of beat ``b`` is ``f_(32b+j)`` of the block
i_llr_count    in     6                valid LLRs in the beat, 32 on every beat but the last
i_llr_last     in     1                last beat of the block
i_llr_err      in     1                soft-bit read error of the block, valid with last
o_sum_valid    out    1                sum beat valid
i_sum_ready    in     1                sum beat accepted
o_sum          out    ``acc_beat_t``   exact sums ``s_k`` of positions ``64b`` to ``64b + 63``
o_sum_last     out    1                last of the block's ``ceil(Ncb / 64)`` beats
o_sum_err      out    1                the block's ``i_llr_err``, valid with last
============== ====== ================ ==========================================================

Every stream holds its data while valid is high and ready is low. Positions at or above
``Ncb``, filler positions and positions that receive nothing carry 0. The soft bits of a
block may arrive before or after its ``blk_t``. They are accepted once the block's
parameters are ready.

========== ======= ==============================================================
Parameter  Default Meaning
========== ======= ==============================================================
BLK_DEPTH  4       blocks queued ahead of the one being set up
OUT_DEPTH  4       sum beats buffered towards ``bt_harq``
========== ======= ==============================================================

Block parameters
----------------

A virtual index counts the non-filler positions of the circular buffer. Position ``k``
has virtual index ``k`` below the filler start ``K' - 2 Zc`` and ``k - F`` at or above the
filler end ``K - 2 Zc``. The span is ``Ncb - F``. Soft bit ``e_m`` lands on virtual index
``(v0 + m) mod span``, where ``v0`` is the virtual index of the first non-filler position at
or after ``k0``. Interleaver row ``i`` starts at ``(v0 + i E / Qm) mod span``.

``bt_rrec_setup`` takes one block at a time from the queue. It divides ``E`` by ``Qm`` one
quotient bit per cycle, reduces ``E / Qm`` modulo the span by subtracting 16, 8, 4, 2 and
1 times the span, and adds it to the previous row start once per row, with one
compare-subtract for the wrap. The setup takes ``25 + Qm`` cycles and runs while the
previous block fills, so it is hidden for every block longer than that. The result is
held until the intake has taken ``Qm`` and the placement has taken the rest. The
descriptor check guarantees ``E <= 16 span``, which bounds both the reduction and every
sum to 12 bits.

Tiles and runs
--------------

``Qm`` consecutive beats form a tile of 32 symbols (the last tile of a block may be
shorter). Row ``i`` of a tile holds symbol ``j``'s soft bit ``i``, that is 32 consecutive
values of ``e`` for row ``i``. Two tiles alternate, so one is filled while the rows of the
other are read. ``o_llr_ready`` is low while both tiles are full and while the next block's
parameters are not ready. The next block's intake starts with the current block's last
beat.

Each row of a tile is one run of up to 32 values on consecutive virtual indices, starting at
the row's cursor, which then advances by the run length modulo the span. The advance is
computed both for the cursor of the running block and for the first row start of the next
block, and the result is selected by whether a block is active, so the run compare that
starts a block stays off the cursor path. The room and position of a row's first run are
formed for both sources in the same way. A run is split into segments of consecutive
positions at the filler start and at ``Ncb``, and one segment is placed per cycle. A block
with a span of 32 or more has at most three segments per run (A = 24, BG2, Zc = 7, RV3,
QPSK, E = 88 gives positions 345 to 349, 0 to 25 and 56). Only limited buffers of A = 24
have a smaller span (down to 26), and their runs can take four or five segments, with the
same position placed twice within one run.

Staging
-------

Each of the two staging buffers holds 25,344 positions of 12 bits in words of 32
positions. Word ``w`` is row ``w / 2`` of bank ``w mod 2``, so a segment, which covers at
most two adjacent words, writes one row of each bank, and the read-out reads one row of
both. Every bank and buffer is a ``bt_ram_1r1w`` of 396 words of 384 bits. The fill
buffer and the read-out buffer are always different RAMs, so each RAM has one reader at a
time.

A written flag per word replaces clearing. The flags of a buffer are cleared at reset and
when a block starts filling it, and a word whose flag is clear reads as zero to the
read-modify-write and to the read-out. As the first write of a word in a block adds to zero,
positions that receive nothing stay 0.

Each bank runs the same read-modify-write pipeline:

===== ======================================================================================
Stage Action
===== ======================================================================================
S1    RAM read and written-flag look-up
S2    base word: the newest copy among S3 (its sum), S4, S5 and the RAM data
S3    add the segment's values in the lanes of its mask
S4    RAM write and flag set
S5    copy of the word written in the previous cycle
===== ======================================================================================

A read issued in S1 does not see the writes of the three segments ahead of it, which are
in S2 to S4 at that time, so the base word is forwarded by buffer and row from those
stages. Two runs of one row meet in a word one or two cycles apart in nearly every block,
and a small span brings a position back within a few cycles. A block is complete when its
last segment leaves S4.

Read-out
--------

The oldest complete buffer is read from row 0 to ``ceil(Ncb / 64) - 1``, one row of both
banks per cycle. A read is issued only when the four-entry output queue has room for it
and for the read in flight. The buffer is free for the next block once its last read is
issued.

Measured rates
--------------

The rates case of the unit testbench (``dv/unit/rrec``, run by ``make test``) measures
blocks of A = 8000 on base graph 1 (Zc = 384, ``Ncb`` = 25,344, F = 424) with no stalls.
The input rate counts the cycles from the block's first accepted beat to its last.

=============================== ======================= =========================================
Case                            Target                  Measured
=============================== ======================= =========================================
E = 16,896, RV0 to RV3, each Qm 32 LLRs per cycle       31.94 to 32.00 (528 or 529 cycles)
E = 62,400, RV3, each Qm        32 LLRs per cycle       31.92 to 31.97 (one cycle per extra
                                                        segment, 2 to 5 per block)
five blocks back to back        32 LLRs per cycle       31.94 (Qm 1 to 6), 31.96 (Qm 8)
read-out, every block           64 positions per cycle  64.00 (396 beats in 396 cycles)
A = 24, E = 88 back to back     none                    one block every 31 cycles
=============================== ======================= =========================================

Every segment beyond the first of a run costs one input cycle, and nothing else stops the
input between or within blocks. Short blocks are paced by the setup.

Verification
------------

The testbench in ``dv/unit/rrec`` drives blocks and soft bits with random valid gaps and
ready drops, checks every sum beat, and counts the segments of every run against its own
position sequence. Full-buffer blocks are checked against py3gpp's rate recovery
(``_rateRecover``, called with the block's own K, F, Zc and k0), whose sums of integer soft
bits are exact. Limited-buffer blocks and blocks that repeat the buffer a whole number of
times, where py3gpp's helper fails, are checked against the reference model.

=========================== =================================================================
Case                        Content
=========================== =================================================================
``full_buffer_py3gpp``      every Qm and RV on both base graphs, E below and above the span,
                            Zc from 2 to 208 and two blocks at Zc = 384, error flags
``limited_buffer_model``    every Qm and RV on limited buffers, RV3 wrapping, ``k0`` inside
                            the filler, filler at the end of the buffer, Zc = 384 at RV3
``review_cases``            A = 24 RV3 QPSK with E = 88 and 728, QPSK E = 16,500, unaligned
                            row starts at every Qm, spans below 32, sums of +-2032, with a
                            check that three-segment runs occur
``heavy_stall``             30 short blocks with 60% input gaps and 70% ready drops
``reset_mid_traffic``       reset in the middle of a block, a block offered in the first
                            cycle after reset
``rates_zc384``             the rates above
=========================== =================================================================
