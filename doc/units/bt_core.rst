bt_core
=======

``bt_core`` is one decoder core. It contains ``bt_core_pack`` (command queue and pack
table), ``bt_load`` (input buffers), ``bt_dec`` (decoder) and ``bt_chk`` (hard decisions,
CRC and reorder-buffer words). The parameter ``CORE_ID`` is the core's number, reported in
every done record.

::

   i_blk, i_close ── bt_core_pack ── pack_t ── bt_dec ── bt_chk ── rob, done
                          │                     ▲  │       ▲
   i_fill ──────────── bt_load ──── columns ────┘  └───────┘
   wbrd start, read-out ──┘

Block flow
----------

``bt_disp`` pushes a block into the command queue at dispatch and sends the pack's close
once the pack's last block is dispatched. ``bt_load`` fills the blocks in dispatch order,
each into its buffer and lane slot, and pops the queue when a block's buffer holds it. The
oldest closed pack is offered to ``bt_dec`` once every block that joined it is loaded, and
``bt_chk`` takes the same ``pack_t`` in the cycle the decoder accepts it. Hard decisions, CRC
requests and the slots' end records go from the decoder to ``bt_chk``, which writes each
block's reorder-buffer words and then its done record.

A pack keeps its input buffer until every one of its blocks' write-backs has completed or
been cancelled. The write-back read-out streams one block's lanes back when ``bt_harq``
asks, and the buffer is reused only when ``bt_disp`` opens a new pack on it. With packing
disabled every pack holds one block and the core behaves as it did before packing.

Pack assembly
-------------

``bt_core_pack`` keeps what the core needs of its dispatched blocks in two places.

- The command queue holds the fill parameters of up to 16 blocks (lifting size, graph,
  ``Ncb``, buffer and place in the pack), one per lane slot of each buffer, in dispatch
  order. It is a ``bt_fifo`` of 16 words of 32 bits.
- The pack table holds, per buffer, the ``slot_cfg_t`` of each lane slot, the graph, S,
  the mask of used slots, an abort flag per slot and the count of loaded blocks.

A block's ``slot_cfg_t`` is formed at dispatch from its ``blk_t``. The CRC kind is
``CRC24B`` when the job has more than one code block, otherwise ``CRC16`` or ``CRC24A`` by
``job.crc16``. Closes wait in a queue of two, one per buffer. The pack of the oldest close is
offered from the cycle after both its close and its last block's load have been taken.
Slots that hold no block are all zero in the offered ``pack_t``. When the decoder accepts
the pack, the buffer's table entry is emptied and the close is popped. ``o_pack_start``
pulses in the next cycle with the pack's buffer, so that ``bt_disp`` never sees the start
before the decoder's busy level.

Aborts
------

``i_abort_valid`` goes to the decoder and to ``bt_chk`` directly, and they apply it to the
packs they hold. The decoder does not see aborts of packs it has not taken, so the pack
table keeps an abort flag per slot. The flag is set at dispatch when the job's bit in the
dispatch abort mask (``i_abort_mask``) is set or an abort of the job arrives in the same
cycle, and later by any abort of the job, until the decoder takes the pack. The offered
``pack_t`` carries the flag as ``slot_cfg_t.aborted``, merged with an abort of the slot's job
in the current cycle. The offered pack therefore never changes while it waits, except that
an ``aborted`` bit may rise. The decoder ends an aborted slot at the next layer boundary
with an aborted status, and the other slots decode on.

Every dispatched block receives its whole fill stream, aborted or not, because the fill
takes the next block only after the last beat.

Ports
-----

====================== === ============ =======================================================
Port                   Dir Width        Description
====================== === ============ =======================================================
i_clk                  in  1            clock
i_rst_n                in  1            synchronous reset, active low
i_blk_valid            in  1            dispatched block
o_blk_ready            out 1            command queue not full
i_blk                  in  blk_t        block, ``blk.core`` equal to ``CORE_ID``
i_close_valid          in  1            end of a pack's dispatch
o_close_ready          out 1            close accepted
i_close                in  pack_close_t reorder slot, core, buffer and block count
i_fill_valid           in  1            combined stream beat valid
o_fill_ready           out 1            beat accepted
i_fill_data            in  pos_beat_t   positions ``64b .. 64b + 63``
i_fill_last            in  1            last beat of the block
i_wbrd_start_valid     in  1            read-out request
o_wbrd_start_ready     out 1            no request waiting and the engine idle
i_wbrd_start_buffer    in  1            buffer to read out
i_wbrd_start_lane_slot in  lane_slot_t  lane slot of the block
i_wbrd_start_slots_log in  pack_log_t   log2 S of the block's pack
i_wbrd_start_beats     in  HBEAT_W      ``ceil(Ncb / 64)``
o_wbrd_valid           out 1            read-out beat valid
i_wbrd_ready           in  1            read-out beat accepted
o_wbrd_data            out pos_beat_t   read-out beat
o_wbrd_last            out 1            final beat
o_rob_valid            out 1            reorder-buffer word valid
i_rob_ready            in  1            word accepted
o_rob_slot             out rob_t        reorder slot
o_rob_word             out ROBW_W       word index, 0 to 39
o_rob_data             out rob_word_t   bit ``i`` is hard bit ``256 w + i`` of the slot's place
o_done_valid           out 1            block completion
i_done_ready           in  1            completion taken
o_done                 out core_done_t  completion record, with ``lane_slot``
i_abort_valid          in  1            abort broadcast
i_abort_job            in  job_id_t     aborted job
i_abort_mask           in  JOB_SLOTS    dispatch abort mask, one bit per job
o_rom_req              out 1            base-graph ROM request
o_rom_bg2              out 1            graph of the request
o_rom_index            out ROM_INDEX_W  ROM word, the circulant in read order
i_rom_gnt              in  1            request granted
i_rom_valid            in  1            ROM data valid
i_rom_data             in  rom_word_t   ROM word
o_pack_start           out 1            the decoder took a pack, one cycle earlier
o_pack_start_buffer    out 1            buffer of that pack
o_work_left            out work_t       work left in the running pack, in cycles
o_busy                 out 1            decoding a pack
o_iter_pulse           out 1            one update iteration of a pack finished
====================== === ============ =======================================================

The ROM ports, ``o_work_left``, ``o_busy`` and ``o_iter_pulse`` are those of ``bt_dec``.

Verification
------------

``test_core_pack`` in ``dv/unit/load`` checks ``bt_core_pack`` against a Python model of
the rules above. In every cycle it compares the fill head with the oldest dispatched block
not yet loaded, the offer's valid with the rule for the oldest pack (closed and every
block loaded in an earlier cycle), every field of the offered ``pack_t`` with the blocks of
the pack, and ``o_pack_start`` with the cycle after each accept. The dispatcher stalls at
random, closes a pack before, among or after its blocks, and reuses a buffer a random time
after its pack is taken.

===================== ================================================================
Test                  Case
===================== ================================================================
test_single_blocks    40 packs of one block, as with packing disabled
test_full_packs       24 full packs of every S on both buffers
test_random_packs     200 packs of random S and block count, heavy stalls, quick reuse
test_aborts           150 packs with live aborts and a changing dispatch abort mask
===================== ================================================================

``dv/unit/chk/test_core.py`` builds the core with the decoder and the base-graph ROM and
compares every block's done fields and reorder-buffer words with the model's
``decode_block``, and the read-out with the filled values.
