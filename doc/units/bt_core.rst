bt_core
=======

``bt_core`` is one decoder core. It contains ``bt_load`` (input buffers), ``bt_dec``
(decoder) and ``bt_chk`` (hard decisions, CRC and reorder-buffer words), and two queues of
dispatched blocks. The parameter ``CORE_ID`` is the core's number, reported in every done
record.

::

   i_blk ── command queue ── bt_load ── decoder queue ── bt_dec ── bt_chk ── rob, done
   i_fill ─────────────────────┘  │  ▲ columns          hard bits ┘
   wbrd start, read-out ──────────┘  └──────────────────────────── rom

Block flow
----------

``bt_disp`` pushes a block into the command queue at dispatch. ``bt_load`` fills the head
block's buffer from the combined stream and, when the buffer is complete, moves the block
into the decoder queue. ``bt_dec`` takes blocks from that queue in dispatch order, once its
previous block has left, and reads the input buffer through ``bt_load``. Hard decisions,
CRC requests and the block end go to ``bt_chk``, which writes the reorder-buffer words and
then the done record. Both queues have two entries, one per input buffer, because a block
keeps its buffer until its write-back has completed or been cancelled.

The input buffer is only read after the decode. The write-back read-out streams it back
when ``bt_harq`` asks, and the buffer is reused only when ``bt_disp`` dispatches a new block
into it.

Aborts
------

``i_abort_valid`` goes to the decoder directly. The decoder also applies an abort to the
block at its start port and to the next block it holds, but not to blocks still in the
command queue or being filled. The core therefore keeps, per input buffer, the job of the
block queued for it and a flag set by an abort of that job, including an abort in the cycle
the block arrives and an earlier one that the dispatch abort mask (``i_abort_mask``) still
holds. While a flagged block is offered to the decoder, the abort is repeated on
the decoder's abort port in every cycle until the decoder takes the block, which it then
ends at once with ``aborted`` set. A live abort of another job has the port to itself, so a
flagged start that has not yet been offered waits one cycle for it. An offered start is
never withdrawn. An aborted block writes no reorder-buffer words.

Once the decoder has ended a block, ``bt_chk`` applies the abort. A block aborted while its
words wait for the reorder-buffer port still writes them, and its done reports ``aborted``
with ``pass`` clear. A done that is already offered holds unchanged (see ``bt_chk``).

Ports
-----

==================== ====== ============== ==================================================
Port                 Dir    Width          Description
==================== ====== ============== ==================================================
i_clk                in     1              clock
i_rst_n              in     1              synchronous reset, active low
i_blk_valid          in     1              dispatched block
o_blk_ready          out    1              command queue not full
i_blk                in     blk_t          block, ``blk.core`` equal to ``CORE_ID``
i_fill_valid         in     1              combined stream beat valid
o_fill_ready         out    1              beat accepted
i_fill_data          in     pos_beat_t     positions ``64b .. 64b + 63``
i_fill_last          in     1              last beat of the block
i_wbrd_start_valid   in     1              read-out request
o_wbrd_start_ready   out    1              read-out engine idle
i_wbrd_start_buffer  in     1              buffer to read out
i_wbrd_start_beats   in     HBEAT_W        ``ceil(Ncb / 64)``
o_wbrd_valid         out    1              read-out beat valid
i_wbrd_ready         in     1              read-out beat accepted
o_wbrd_data          out    pos_beat_t     read-out beat
o_wbrd_last          out    1              final beat
o_rob_valid          out    1              reorder-buffer word valid
i_rob_ready          in     1              word accepted
o_rob_slot           out    rob_t          reorder slot
o_rob_word           out    ROBW_W         word index
o_rob_data           out    rob_word_t     bit ``i`` is hard bit ``256 w + i``
o_done_valid         out    1              block completion
i_done_ready         in     1              completion taken
o_done               out    core_done_t    completion record
i_abort_valid        in     1              abort broadcast
i_abort_job          in     job_id_t       aborted job
i_abort_mask         in     16             dispatch abort mask, one bit per job
o_rom_req            out    1              base-graph ROM request
o_rom_bg2            out    1              graph of the request
o_rom_ils            out    ILS_W          set index
o_rom_index          out    ROM_INDEX_W    ROM word
i_rom_gnt            in     1              request granted
i_rom_valid          in     1              ROM data valid
i_rom_data           in     rom_word_t     ROM word
o_busy               out    1              decoding a block
o_iter_pulse         out    1              one update iteration finished
==================== ====== ============== ==================================================

The ROM ports, ``o_busy`` and ``o_iter_pulse`` are those of ``bt_dec``.

Verification
------------

``dv/unit/chk/test_core.py`` builds the core with the decoder and the base-graph ROM. It
runs four single-block jobs on both buffers (``Zc`` of 7, 24 and 28, both graphs, early
termination on and off, adaptive normalization, blocks that pass and blocks that fail after
the check pass) and compares the done fields and every reorder-buffer word with the model's
``decode_block``, and the read-out with the filled values. A second test aborts one block
while it is being filled and another in the cycle of its dispatch, and checks that both
report ``aborted`` without words while the blocks before and after them, and an abort of a
job the core does not hold, leave the other results unchanged. A third test resets the core
while one block decodes and the next fills, dispatches a block in the first cycle after the
reset, and checks that only that block completes, as the model decodes it. A fourth test
holds the reorder-buffer port while a decoded block that passes in the model has its first
word offered, aborts its job, and checks that the done reports ``aborted`` with ``pass``
clear and the words equal the model's. It also aborts the job of a done that is held by
``i_done_ready`` and checks that this done is delivered unchanged.
