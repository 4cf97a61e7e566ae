bt_chk
======

``bt_chk`` keeps the hard decisions that the decoder writes, checks the CRC of one slot's
bank on request and, when a slot of the running pack ends, writes that block's decoded
bits into its place in the pack's reorder-buffer slot and reports the block's completion.
A pack of one block (S = 1) behaves as the unit did before packing.

Pack parameters
---------------

The unit takes the ``pack_t`` in the cycle the decoder accepts it and keeps, per lane
slot, the job, the reorder slot, ``Zc``, ``K'``, the number of 256-bit words of ``K'`` and
the CRC kind, together with S and the mask of used slots. The decoder may accept its next
pack before the running one ends, so the parameters of up to two packs wait in a queue.
The running pack is the oldest entry, and it leaves the queue when its last end record is
taken.

Hard-decision banks
-------------------

The lanes of a column form eight lane groups of 48 lanes. Each group has its own
``bt_ram_1r1w`` of 44 words of 48 bits, so every group is written alone. Column ``c`` of
parity bank ``b`` is word ``22b + c``. Lane group ``j`` belongs to lane slot
``j >> (3 - log2 S)``, and a write of ``i_hd_col`` enables a group when the mask bit of
its slot is set and addresses the bank named by that slot's bit of ``i_hd_bank``. A slot
of S = 8 therefore owns one group (1,056 bits per bank), S = 4 two groups, S = 2 four and
S = 1 all eight. The decoder keeps lanes at or above a slot's ``Zc`` at zero.

A read serves one slot. Every group reads the same word, and the slot's first group is
moved down to lane 0 by an eight-way select on the registered group index. A slot's bank
can thus be read while the slots that go on write the other parity bank, and a stopped
slot keeps both of its banks, because its mask bit stays clear.

The read address has 6 bits. A column past the last (22 to 31) is read as column 0, so that
no address passes the 44 words. ``bt_col_unpack`` never asks for such a column, and an
assertion checks this.

Word stream
-----------

Hard bit ``k`` of a block is column ``floor(k / Zc)``, lane ``k mod Zc`` of its slot. One
``bt_col_unpack`` engine turns a slot's bank into 256-bit words, in which bit ``i`` of
word ``w`` is hard bit ``256w + i`` and bits at or above ``K'`` are zero. It reads each
column once and handles one pair of a column and a word per cycle, so a check of
``K'`` = 8448 at ``Zc`` = 384 (22 columns, 33 words) takes 50 cycles from request to
result, as ``test_crc_edges`` measures. CRC checks and copies share the engine and run one
at a time, CRC checks first, because they hold up the decoder's iterations.

CRC check
---------

A request names a lane slot and a parity bank. ``K'``, ``Zc`` and the CRC kind are those of
that slot in the running pack (CRC24B, CRC24A or CRC16 as ``slot_cfg_t.crc_kind`` gives).
Each word goes bit-reversed into three 256-bit ``bt_crc`` instances, so that bit 0, the
earliest hard bit, is first in time, and the register starts at zero. The zeros past
``K'`` in the last word multiply the bit polynomial by a power of ``x``. The generators
have an ``x^0`` term, so the remainder of the padded stream is zero exactly when the
remainder of the ``K'`` bits is zero, and ``o_crc_ok`` is that test. ``o_crc_done`` is a
one-cycle pulse, and ``o_crc_ok`` holds its value until the next check.

Slot end
--------

An end record (``dec_end_t``) names the lane slot, the bank of its clean or last iteration
and the results. Records of slots other than the pack's last are taken at once into an
eight-entry queue, because their banks are no longer written. The record with
``pack_last`` is taken only when the queue is empty, the engine is idle and no done is
waiting, so that its copy starts in the cycle it is taken. The decoder may start the next
pack, which writes the same banks, as soon as that record is taken, and this keeps the
margin the unit had for a lone block.

A copy writes the words of the slot's bank through the reorder-buffer port, with the
reorder slot of the pack and word indices ``g * 40 / S`` to ``g * 40 / S +
ceil(K' / 256) - 1`` for lane slot ``g``. The done record follows only after the last word
was accepted, and it holds until ``i_done_ready``. Its ``rob`` and ``job`` come from the
slot's parameters, ``lane_slot``, ``buffer`` and the results from the end record, and
``core`` is set by ``bt_core``. An aborted slot writes no words, and its done reports
``aborted``.

The decoder no longer applies an abort once a slot's end is offered, so the unit watches
the abort broadcast itself. An abort of the slot's job while its end waits, in the queue or
at the port, makes the end aborted, and the block writes no words. An abort in the cycle
its copy starts, or while the words are written, lets the words complete and sets
``aborted`` and clears ``pass`` in the done. The done record is not changed once it is
offered. An abort that arrives later is applied by the abort masks of ``bt_disp`` and
``bt_out``.

Ports
-----

==================== ====== ============== ==================================================
Port                 Dir    Width          Description
==================== ====== ============== ==================================================
i_clk                in     1              clock
i_rst_n              in     1              synchronous reset, active low
i_start_valid        in     1              the decoder accepted a pack
i_start              in     pack_t         that pack
i_hd_valid           in     1              hard-decision column write
i_hd_bank            in     slot_mask_t    parity bank per lane slot
i_hd_mask            in     slot_mask_t    lane slots written
i_hd_col             in     COL_W          base-graph column, below 22
i_hd_bits            in     hd_col_t       lane ``z`` is the hard decision of lane ``z``
i_crc_req_valid      in     1              CRC check of a slot's bank
o_crc_req_ready      out    1              request taken
i_crc_req_slot       in     lane_slot_t    lane slot to check
i_crc_req_bank       in     1              parity bank to check
o_crc_done           out    1              one-cycle result pulse
o_crc_ok             out    1              remainder zero
i_end_valid          in     1              slot end
o_end_ready          out    1              end taken
i_end                in     dec_end_t      end record
i_abort_valid        in     1              abort broadcast
i_abort_job          in     job_id_t       aborted job
o_rob_valid          out    1              reorder-buffer word valid
i_rob_ready          in     1              word accepted
o_rob_slot           out    rob_t          reorder slot of the pack
o_rob_word           out    ROBW_W         word index, 0 to 39
o_rob_data           out    rob_word_t     256 hard bits
o_done_valid         out    1              block completion
i_done_ready         in     1              completion taken
o_done               out    core_done_t    completion record, with ``lane_slot``
==================== ====== ============== ==================================================

Assertions check that a pack is accepted only while the queue has room, that CRC requests
and end records name a used slot of the running pack that has not ended, that the record
with ``pack_last`` comes when every other used slot has ended, that no hard decision is
written to an ended slot or past the last column, that no hard-decision read names a
column past the last, that no write reaches a column of the bank being copied before the
copy has read it, that a slot's words fit its ``40 / S`` words, and that requests, end
records, words and dones are held while they wait.

Verification
------------

The testbench in ``dv/unit/chk`` (``python3 -m pytest dv/unit/chk/test_chk.py``) checks
CRC24A, CRC24B and CRC16 verdicts against the model's ``crc_remainder`` on blocks encoded by
py3gpp, blocks of random bits, blocks with one bit flipped, and blocks whose parity is
altered so that only the upper bits of the CRC register end up set. Its first six tests
drive packs of one block: ``K'`` from 40 to 8448, ``K' = 22 Zc``, final words of 1 to 256
bits, random stalls on both outputs, aborted blocks, the decoder taking the next pack
during CRC checks, a bank written while the other is copied, a reset during a copy, and
aborts while an end waits behind a held done, in the cycle its copy starts and after six
of its 33 words.

The packed tests model a decoder that writes every running slot's bank of the iteration's
parity, one column for all slots or split over several masks, with random bits in the
lanes of the slots that do not write. The CRC checks of an iteration run while the next
iteration writes the other bank, and each slot ends at its own iteration, in any order,
the pack's last slot last. Every slot's words, word indices and done are compared with its
block's final iteration, as if it had been decoded alone.

============================================== ==============================================
Test                                           Cases
============================================== ==============================================
``test_packed_slots``                          32 packs, S = 1, 2, 4 and 8 in turn, full and
                                               partly used, per-slot ``K'``, ``Zc`` and kind
``test_packed_crc_kinds``                      every CRC kind in every lane slot at every S,
                                               with passing and failing checks
``test_packed_clean_together``                 full packs whose slots all end after the same
                                               iteration while the next iteration has written
                                               different bits into the other bank
``test_packed_banks_during_next_iteration``    slots ending on both parities while the slots
                                               that go on write, checked every iteration
``test_packed_aborts``                         aborted slots in full packs
============================================== ==============================================

For S of 4 and 8 a slot holds at most 2,112 or 1,056 bits, below the smallest ``K'`` of a
CRC24A block. The kind tests still run CRC24A over these shorter blocks, because the check
does not depend on ``K'``.
