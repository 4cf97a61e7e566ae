bt_enc_rm
=========

``bt_enc_rm`` rate-matches every encoded block. It holds the two circular-buffer buffers that
``bt_enc_ldpc`` fills, selects ``E_r`` bits of each block from ``k0`` onwards modulo ``Ncb``
with the filler skipped and the buffer repeated as often as needed (3GPP TS 38.212 section
5.4.2.1), interleaves them by rows for ``Qm`` (section 5.4.2.2) and sends them to
``bt_enc_out`` at up to 64 bits a cycle. The order of the bits and every job parameter are
those of the Encoder interface chapter, section Encoding.

Submodules
----------

===================== =====================================================================
Module                Function
===================== =====================================================================
``bt_enc_rm_setup``   filler bounds, row length ``E_r / Qm`` and the start of every
                      interleaver row, one block ahead
``bt_enc_rm_plan``    one cursor per interleaver row, beat lengths, word use per beat
``bt_enc_rm_fetch``   word path of every row, read-port arbitration, two-word windows
``bt_enc_rm_pack``    run of each row from its window, interleaving, count mask
``bt_enc_rm``         circular-buffer RAM, record flow, block start and end, output slice
===================== =====================================================================

Circular-buffer RAM
-------------------

Both buffers sit in one ``bt_ram_1r1w`` of 256 words of 256 bits. Buffer ``b`` takes words
``128 b`` to ``128 b + 98``, so the buffer index is the top address bit. The 29 unused words
of each buffer cost no macro, because 198 words would also need two rows of
``fakeregfile_128x64`` (eight macros in all). ``bt_enc_ldpc`` writes word ``w`` of buffer
``i_cb_wbuf`` through ``i_cb_we``, ``i_cb_waddr`` and ``i_cb_wdata``, with positions
``256 w`` to ``256 w + 255`` in bits 0 to 255. ``bt_enc_rm`` reads only buffer ``i_cb_rbuf``
while ``i_cb_full`` is set, and it never reads a buffer after freeing it.

Virtual positions
-----------------

A virtual index counts the positions that are not filler. With the filler at ``K' - 2 Zc``
to ``K - 2 Zc - 1``, position ``k`` has the virtual index ``k`` below the filler and
``k - F`` above it. The span ``Ncb - F`` is the count of virtual indices, and ``e_m`` is the
bit at virtual index ``(v0 + m) mod span``, where ``v0`` is the virtual index of the first
non-filler position at or after ``k0``.

The buffer is read in at most two segments: A from position 0 to the filler start, and B
from the filler end to ``Ncb``. A cursor that reaches the end of A jumps to the start of B,
and one that reaches ``Ncb`` jumps to 0. Without filler, or when the filler ends at ``Ncb``,
there is only segment A, which ends at ``Ncb`` or at the filler start and jumps to 0.

Block setup
-----------

``bt_enc_rm_setup`` works on one record at a time. It takes the record at the head of the
hand-over while no block is being read, and otherwise the record behind it
(``i_cb_next_full``, ``i_cb_next_rec``), so that the setup of the next block runs while the
current one is read. The steps are:

#. the filler bounds, the span and ``v0``,
#. ``R = E_r / Qm`` by the shared restoring divider, one quotient bit a cycle,
#. ``R mod span`` by five conditional subtractions of 16, 8, 4, 2 and 1 times the span,
   which is exact because the job queue rejects ``E_r > 16 (Ncb - F)``,
#. the start of row ``i``, virtual index ``(v0 + i R) mod span``, one row a cycle, as a
   position with its segment and its distance to the end of that segment, and the least
   of these distances.

The setup takes 36 cycles. A record with ``drop`` set skips it. The result is held until the block
starts.

Cursors and beats
-----------------

A beat carries ``n`` groups of ``Qm`` bits, with ``n`` at most 64, 32, 16, 10 or 8 for
``Qm`` = 1, 2, 4, 6 or 8. Bit ``j Qm + i`` of the beat is the bit of row ``i`` in group
``j``. Row ``i`` therefore needs ``n`` consecutive selected positions in every beat, which
its cursor takes from the run that starts at its position.

``bt_enc_rm_plan`` keeps the position of every cursor, its distance to the end of its
segment and the gap, which is the least of these distances. A beat is cut at the gap, so no
run crosses a jump and a beat is short only where some row reaches the end of its segment.
The number of groups is the least of a full beat, the groups left in the block and the gap.
All cursors then move by ``n``, and the rows at the end of their segment jump. The gap after
the next jump is prepared in three pipelined cycles. Between two jumps all distances fall by
the same amount, so the prepared value stays valid, and a jump costs no cycle unless it
follows the previous one within three beats, in which case the planner waits for it. The
setup gives the first gap of a block, found as the least distance over the row starts.

For each beat the planner records the groups, the bit count ``n Qm``, the last flag and, per
row, the offset of the run in the row's first word, whether the run reaches into the second
word, and how many words the beat uses up (0, 1 or 2). A run that ends at a jump uses up
every word it touched.

Word fetch
----------

Each row keeps a window of two words in flops. ``bt_enc_rm_fetch`` follows the row's word
path (the next word, or the word of the jump target when the segment ends within the current
word) and asks for the next word whenever the window, counting a read in flight, has room. A
round-robin arbiter gives the one read port to one row a cycle. The word lands in the cycle
after the read. At 64 bits a cycle the rows use one word every four cycles between them, and
a row waits at most ``Qm`` cycles for its turn, while its current word lasts about ``4 Qm``
cycles.

A beat is taken when every row holds the words its run needs, the record of the block has
been accepted and the output slice has room. ``bt_enc_rm_pack`` shifts each row's window by
its offset, interleaves the runs for ``Qm``, and clears the bits past the count.

Records and bit stream
----------------------

Every record is offered on ``o_blk`` once the previous record's bits have all been
accepted. A record is dropped when its ``drop`` flag is set or when ``i_aborted`` is set for
its job in the cycle the block starts. ``o_blk`` then carries ``drop`` set, no bits follow,
and the buffer is freed in that cycle. For any other record, exactly ``E_r`` bits follow on
``o_bits``, in beats of 1 to 64 bits. The buffer is freed (``o_cb_pop``) with the last beat,
and reads still in flight are discarded. An abort that arrives after the block has started
does not stop it.

The output stream passes a two-entry register slice, so that ``i_bits_ready`` reaches no
logic before a register. ``o_busy`` is set while a block is read, while a record waits on
``o_blk`` and while a beat waits on ``o_bits``.

Reset
-----

Every control register is reset, and so is the hand-over of the buffers in ``bt_enc_top``.
Window words, cursor positions and setup results carry no reset and are loaded with each
block. From the first clock edge of reset ``o_blk_valid``, ``o_bits_valid`` and ``o_cb_pop``
are low, and a record handed over in the first cycle after reset is taken normally.

Ports
-----

==================== ====== =============== ================================================
Port                 Dir    Width           Description
==================== ====== =============== ================================================
i_clk, i_rst_n       in     1               clock, synchronous reset (active low)
i_cb_we              in     1               circular-buffer word write from ``bt_enc_ldpc``
i_cb_wbuf            in     1               buffer written
i_cb_waddr           in     7               word, 0 to 98
i_cb_wdata           in     256             positions ``256 w`` to ``256 w + 255``
i_cb_full            in     1               a block is held for reading
i_cb_rbuf            in     1               its buffer
i_cb_rec             in     ``enc_blk_t``   its record
i_cb_next_full       in     1               the block after it is held too
i_cb_next_buf        in     1               its buffer, checked by an assertion only
i_cb_next_rec        in     ``enc_blk_t``   its record, for the setup
o_cb_pop             out    1               frees the block being read
i_aborted            in     16              aborted flag per job identifier
o_blk_valid          out    1               record of the next block
i_blk_ready          in     1
o_blk                out    ``enc_blk_t``   the record, with ``drop`` set if dropped here
o_bits_valid         out    1               bit beat
i_bits_ready         in     1
o_bits               out    64              bit 0 is the earliest, bits past the count 0
o_bits_count         out    7               valid bits, 1 to 64
o_bits_last          out    1               last beat of the block
o_busy               out    1               a block in progress
==================== ====== =============== ================================================

Only ``job.kp``, ``job.zc``, ``job.f``, ``job.ncb``, ``job.k0``, ``job.qm``, ``job.job``,
``e`` and ``drop`` of a record are used. ``K - 2 Zc <= Ncb``, ``E_r`` a multiple of ``Qm``
and ``E_r <= 16 (Ncb - F)`` are assumed, as the job queue guarantees them.

Rates and timing
----------------

``test_rates`` of the unit testbench (``dv/unit/enc_rm``, run by ``make test``) measures
blocks of base graph 1 with ``Zc`` = 384 and ``E_r`` = 25,344, with no stalls. As
``E_r`` exceeds ``Ncb - F``, the selection crosses both the filler and the end of the buffer. The rate counts the
cycles from the first beat of a block to its last. With ``K'`` = 8,000 and RV0 the filler
and ``Ncb`` lie on 64-position boundaries. With ``K'`` = 8,008 and RV2 they do not, and each
jump then costs a short beat.

===== ======================== ========================== ===========================
Qm    bits a cycle, aligned    bits a cycle, not aligned  idle cycles between blocks
===== ======================== ========================== ===========================
1     63.839                   63.839                     5
2     64.000                   63.839                     6
4     64.000                   63.839                     8
6     59.915                   59.915                     10
8     64.000                   63.519                     12
===== ======================== ========================== ===========================

At ``Qm`` = 6 a beat holds 60 bits, and 25,344 bits take 423 beats, the last one short. The
idle cycles lie between the last beat of a block and the first beat of the next, for blocks
of ``E_r`` near 9,392 handed over back to back.

A row whose jump lands near the end of a word needs its second word at once. It may then
wait a cycle for the read, which is the lost cycle at ``Qm`` = 1.

Synthesis of ``bt_enc_rm`` alone (``make synth-run`` with ``SYNTH_TOP=bt_enc_rm``) at the
slow corner and 2,500 ps met setup and hold with 26,177 cells and eight
``fakeregfile_128x64`` macros. The least slack, 0 ps by the layout estimate and 100 ps by
timing, lies on the path from ``i_cb_rec`` through the abort look-up to ``o_cb_pop``, for
which the constraints leave the 20% of the cycle that the two ports do not take. In ``bt_enc_top``
this path runs from the hand-over registers back to them. The least slack between registers
is 366 ps. No layout of the unit was run.

Verification
------------

The testbench ``dv/unit/enc_rm`` connects ``bt_enc_rm`` to a ``bt_enc_hand``. The bench
writes each block's buffer (random bits with the filler at 0) through the write port, hands
the block over, and compares every bit with a NumPy model of bit selection and interleaving
written from the Encoder interface chapter. The model itself is checked against py3gpp's
``nrRateMatchLDPC`` on full buffers for every ``Qm`` and RV
(``test_model_against_py3gpp``), and four blocks of the first test take their expected bits
from py3gpp directly. Every record, its drop flag, the beat sizes and the last flag are
checked too.

==================================== ===========================================================
Test                                 Content
==================================== ===========================================================
test_every_qm_and_rv                 every ``Qm`` with every RV, random ``Zc`` up to 64, four
                                     py3gpp blocks up to ``Zc`` = 384, back to back
test_limited_buffer_and_repetition   ``Ncb < N``, the filler ending at ``Ncb`` within one word
                                     and over several, RV3 over the filler, repetition up to
                                     16 spans, ``Zc`` = 2 and 3, one and no filler bits,
                                     ``E_r`` not a multiple of 8
test_backpressure_and_drops          40 blocks, 30% stalls on both outputs, 20% writer gaps,
                                     dropped and aborted records
test_both_buffers_full               fast writer, both buffers full, setup behind a running
                                     block, 50% stalls on the bits
test_reset_mid_block                 reset while a block is read, twice, then a record in the
                                     first cycle after reset
test_abort_mid_block                 an abort during a block's bits, the block completes and
                                     the job's later blocks are dropped
test_rates                           the rates above
test_model_against_py3gpp            the model against py3gpp, no simulation
==================================== ===========================================================

Assertions check the handshakes, the hand-over of the buffers, that every block sends exactly
``E_r`` bits, that no cursor passes the end of its segment, and that no window overfills.
