bt_chk
======

``bt_chk`` keeps the hard decisions that the decoder writes, checks a bank's CRC on request
and, at the end of a block, writes the decoded bits into the block's reorder-buffer slot and
reports the block's completion.

Hard-decision banks
-------------------

Both banks share one ``bt_ram_1r1w`` of 44 words of ``LANES`` bits. Column ``c`` of bank
``b`` is word ``22b + c``. Every ``i_hd_valid`` writes one whole column, and the decoder
keeps lanes at or above ``Zc`` at zero. A read and a write in the same cycle are allowed,
so the decoder can fill one bank while the other is read.

Word stream
-----------

Hard bit ``k`` of a block is column ``floor(k / Zc)``, lane ``k mod Zc``. One
``bt_col_unpack`` engine turns a bank into 256-bit words, in which bit ``i`` of word ``w``
is hard bit ``256w + i`` and bits at or above ``K'`` are zero. The engine reads each column
from the RAM once and handles one pair of a column and a word per cycle, so a check of
``K'`` = 8448 at ``Zc`` = 384 (22 columns, 33 words) takes 50 cycles from request to
result, as ``test_crc_edges`` measures. The CRC and the packing share the engine and run
one after the other. A block end goes first when both are waiting.

CRC check
---------

A request names a bank. The code parameters (``K'``, ``Zc`` and the CRC kind) are those of
the block that the decoder is running. Because the decoder takes its next block before the
running one ends, the parameters of up to two accepted blocks wait in a queue, which is
written when the decoder accepts a block and read when that block's end is taken. The kind
is CRC24B when ``C > 1``, otherwise CRC16 when ``crc16`` is set and CRC24A when it is not.

Each word goes bit-reversed into three 256-bit ``bt_crc`` instances, so that bit 0, the
earliest hard bit, is first in time, and the register starts at zero. The zeros past ``K'``
in the last word multiply the bit polynomial by a power of ``x``. The generators have an
``x^0`` term, so the remainder of the padded stream is zero exactly when the remainder of
the ``K'`` bits is zero, and ``o_crc_ok`` is that test. ``o_crc_done`` is a one-cycle
pulse, and ``o_crc_ok`` holds its value until the next check.

Block end
---------

A block end is taken when the engine is idle. The unit then writes the words of the end's
bank through the reorder-buffer port, with the slot from ``blk.rob`` and word indices 0 to
``ceil(K' / 256) - 1`` in order. The done record follows only after the last word was
accepted, and it holds until ``i_done_ready``. An aborted block writes no words, and its
done reports ``aborted``. The other done fields come from the decoder's end record and the
block's identifiers, except ``core``, which ``bt_core`` sets to its ``CORE_ID``.

The decoder no longer applies an abort once it offers the end record, so the unit watches
the abort broadcast itself. An abort of the block's job while its end waits makes the end
aborted, and the block writes no words. An abort in the cycle the end is taken, or while
the words are written, lets the words complete and sets ``aborted`` and clears ``pass`` in
the done. The done record is not changed once it is offered. An abort that arrives later
is applied by the abort masks of ``bt_disp`` and ``bt_out``.

Ports
-----

==================== ====== ============== ==================================================
Port                 Dir    Width          Description
==================== ====== ============== ==================================================
i_clk                in     1              clock
i_rst_n              in     1              synchronous reset, active low
i_start_valid        in     1              the decoder accepted a block
i_start_blk          in     blk_t          that block
i_hd_valid           in     1              hard-decision column write
i_hd_bank            in     1              bank
i_hd_col             in     COL_W          base-graph column, below 22
i_hd_bits            in     hd_col_t       lane ``z`` is the hard decision of lane ``z``
i_crc_req_valid      in     1              CRC check of a bank
o_crc_req_ready      out    1              request taken
i_crc_req_bank       in     1              bank to check
o_crc_done           out    1              one-cycle result pulse
o_crc_ok             out    1              remainder zero
i_end_valid          in     1              block end
o_end_ready          out    1              end taken
i_end_blk            in     blk_t          block of the end
i_end_bank           in     1              bank of the final hard decisions
i_end_iterations     in     ITER_W         update iterations run
i_end_pass           in     1              block passed
i_end_crc_ok         in     1              CRC matched in the last check
i_end_syndrome_ok    in     1              every check satisfied
i_end_check_pass     in     1              pass decided by the check pass
i_end_aborted        in     1              block aborted
i_abort_valid        in     1              abort broadcast
i_abort_job          in     job_id_t       aborted job
o_rob_valid          out    1              reorder-buffer word valid
i_rob_ready          in     1              word accepted
o_rob_slot           out    rob_t          reorder slot
o_rob_word           out    ROBW_W         word index
o_rob_data           out    rob_word_t     256 hard bits
o_done_valid         out    1              block completion
i_done_ready         in     1              completion taken
o_done               out    core_done_t    completion record
==================== ====== ============== ==================================================

Verification
------------

The testbench in ``dv/unit/chk`` writes banks in random column order, with stale columns
written first, and checks CRC24A, CRC24B and CRC16 verdicts against the model's
``crc_remainder`` on blocks encoded by py3gpp, blocks of random bits, blocks with one bit
flipped, and blocks whose parity is altered so that only the upper bits of the CRC register
end up set. It covers ``K'`` from 40 to 8448, ``K' = 22 Zc`` and final words of 1 to 256 bits.
Every block's words and done record are checked with random stalls on both outputs,
including aborted blocks, the decoder taking the next block during CRC checks, a bank being
written while the other is packed, and a reset during packing. ``test_late_abort`` aborts
a block whose end waits behind a held done, one in the cycle its end is taken and one after
six of its 33 words, and aborts the job of a done that is offered, which must stay
unchanged.
