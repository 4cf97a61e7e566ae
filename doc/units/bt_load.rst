bt_load
=======

``bt_load`` holds the two input buffers of a core. A buffer holds ``IN_COLS`` (66) columns
of ``LANES`` 8-bit values, and column ``j`` holds base-graph column ``j + 2`` of every block
of the buffer's pack. Block ``g`` of a pack of S slots occupies lanes ``g * W`` to
``g * W + W - 1`` (W = 384 / S) and its lane ``z`` is lane ``g * W + z`` of the column.
A buffer has one client at a time: the fill, the decoder or the write-back read-out. The
port multiplexer gives the fill priority over the decoder and the decoder priority over the
read-out, and assertions flag any cycle in which two clients address the same buffer.

Lane banks
----------

Each buffer is built of 48 lane banks of eight lanes, and each bank is one ``bt_ram_1rw`` of
66 words of 64 bits, which the wrapper maps to one ``fakeram7_128x64``. Six banks make a
group of 48 lanes, the lanes of one slot in a pack of eight, and a slot of a smaller pack
covers ``8 / S`` neighbouring groups. A block's fill enables only the banks of its own
groups, so the other slots of the pack keep their lanes without a read-modify-write. A
decoder read enables every bank of the buffer, and a read-out enables the banks of its
block.

============================== ============ ============= ===========
Arrangement                    Macros, core Area, core    Fill
============================== ============ ============= ===========
lane banks of 8 lanes          96           33,022 µm²    52 %
whole columns (before packing) 24           66,045 µm²    26 %
============================== ============ ============= ===========

The banks halve the macro area of the buffers and double their fill, at the cost of 72 more
macros to place in each core. The decoder reads a whole column of 3,072 bits in one cycle,
so the banks of a buffer must be 3,072 bits wide in all. At 66 words they are two words too
deep for the 64-word shapes, and the 128-word shape is about half full.

Fill
----

The block at the head of the core's command queue is filled into the buffer named by
``blk.buffer``, in the slot named by ``blk.pack``. Its lifting size, graph, ``Ncb`` and
place are read from the queue head, which must stay in place until ``o_blk_ready``.
Position ``k`` of the combined stream goes to buffer column ``floor(k / Zc)``, lane
``k mod Zc`` of the slot. The unit tracks the end of the current column relative to the
first position of the head beat with an adder and a comparator, so no division is needed.

The fill is a three-stage pipeline:

#. The planner decides per cycle which lanes of the current column the head beat supplies,
   whether the column is complete and whether the beat is used up. Beat lane 0 lands on
   column lane ``Zc - e``, where ``e`` is the column end relative to the beat, and the
   planner splits ``Zc + 63 - e`` into a multiple of 64 and a remainder.
#. The shift stage moves the beat up by the remainder inside a 127-lane window, and a
   second shifter moves the positions past the column end to the bottom of the next column.
#. The merge stage places the window's two halves into two neighbouring 64-lane blocks of
   the column, masks lanes at or above ``Zc`` and merges the result into the assembly
   register. A completed column goes to the RAM in the same cycle, and the spilled positions
   of the next column take its place in the register, so a beat that crosses a column
   boundary costs no extra cycle.

The assembly register holds the block in lanes 0 to ``Zc - 1``. On the way to the banks
the column is shifted up by whole groups to the slot's first group, ``g * 8 / S``, a
multiplexer of up to eight inputs per lane whose select is fixed for the block. The groups
below the first get zeros, and their banks are not enabled. The slot's lanes end at lane 383
at most, so no lane of the block is shifted out of the column, and an assertion checks this.

For ``Zc`` of 64 or more every beat is taken in one cycle, so the fill sustains 64
positions per cycle. For ``Zc`` below 64 a beat holds several columns and the unit writes
one column per cycle, about ``Zc`` positions per cycle.

Every column ``0 .. Nc - 3`` is written for every block (``Nc`` is 68 or 52). Columns after
the last beat are written from the assembly register and then with zeros, and positions
past the last column (beats longer than ``N``) are dropped. Lanes of the slot at or above
``Zc`` are always written as zero, so nothing of an earlier block remains in the slot. The
block is complete when its last column write has reached the RAM. ``o_blk_ready`` then pops the command queue in
the same cycle as the block is pushed into the core's decoder queue (``i_done_ready``).

Positions at or above ``Ncb`` must arrive as zero, as the decoder reads them as the
initial value 0. An assertion checks every beat for this. Every dispatched block must
receive its whole fill stream, aborted or not, because the unit takes the next block only
after the last beat.

Decoder reads
-------------

A read request on ``i_rd_valid`` addresses the RAM in the same cycle, and the read word is
registered, so ``o_rd_data`` holds the column exactly two cycles after the request. Reads
never stall.

Lanes of the groups that hold no block of the buffer's pack read as zero, whatever an
earlier pack left in them. A register of eight bits per buffer records the groups in use.
The fill of a block with ``pack.first`` set clears it before adding the block's groups, and
every other block adds its own. A pack of one slot therefore reads every lane.

Write-back read-out
-------------------

A start request names a buffer, a lane slot with the pack's ``slots_log`` and the beat
count ``ceil(Ncb / 64)``. ``bt_col_unpack`` then reads the buffer's columns in order and
converts the block's lanes back into 64-position beats, with ``o_wbrd_last`` on the final
beat. The read column is shifted down by whole groups, so that the block's lanes reach
``bt_col_unpack`` from lane 0, and the groups shifted in at the top are zero. Lanes of other
slots are masked as lanes at or above ``Zc``, and an assertion checks that the block's lanes
end inside the column. The lifting size and ``Ncb`` are taken from the values recorded for that buffer and
lane slot when the block was filled. Positions at or above ``Ncb`` are masked to zero. The
beats of a block are those it gets alone, in any slot.

The start request is registered, and the engine starts in the next cycle. The lifting size
and ``Ncb`` of the slot are chosen among 16 recorded pairs by the request's buffer and lane
slot, and the register keeps that choice apart from the engine's offset adders.

``bt_col_unpack`` plans one operation per cycle, a pair of one column and one beat. A new
column is read from the RAM once and then kept in a column register. Two pipelined shifters
pick the column's lanes for the beat: the first moves the column by whole multiples of 64
lanes into a 127-lane window, and the second moves the window by the remaining 0 to 63
lanes. A word queue of six entries with a credit count absorbs the pipeline, so the
read-out runs at full rate without a path from ``i_wbrd_ready`` to the RAM. A beat that
takes positions from two columns costs two operations. The read-out therefore moves one
beat per cycle when ``Zc`` is a multiple of 64, needs up to one more cycle per column for
other ``Zc`` of 64 or more, and reads about one column per cycle below 64.
``test_full_rate`` (``make test``) measured 396 beats in 402 cycles at ``Zc`` = 384, 275 beats in 306
cycles at 352 and 297 beats in 336 cycles at 288, counted from the start handshake, while
the fill took one cycle per beat at each of these sizes.

Ports
-----

====================== === =========== ===================================================
Port                   Dir Width       Description
====================== === =========== ===================================================
i_clk                  in  1           clock
i_rst_n                in  1           synchronous reset, active low
i_blk_valid            in  1           command queue not empty
o_blk_ready            out 1           pops the queue head, its buffer is complete
i_blk                  in  blk_t       queue head
i_done_ready           in  1           room for the loaded block
i_fill_valid           in  1           combined stream beat valid
o_fill_ready           out 1           beat accepted
i_fill_data            in  pos_beat_t  positions ``64b .. 64b + 63``
i_fill_last            in  1           last beat of the block
i_rd_valid             in  1           decoder column read
i_rd_buffer            in  1           buffer to read
i_rd_col               in  COL_W       buffer column, 0 to 65
o_rd_data              out col_t       column, two cycles after the request
i_wbrd_start_valid     in  1           read-out request
o_wbrd_start_ready     out 1           no request waiting and the engine idle
i_wbrd_start_buffer    in  1           buffer to read out
i_wbrd_start_lane_slot in  lane_slot_t lane slot of the block
i_wbrd_start_slots_log in  pack_log_t  log2 S of the block's pack
i_wbrd_start_beats     in  HBEAT_W     beats to send
o_wbrd_valid           out 1           read-out beat valid
i_wbrd_ready           in  1           read-out beat accepted
o_wbrd_data            out pos_beat_t  read-out beat
o_wbrd_last            out 1           final beat
====================== === =========== ===================================================

Verification
------------

The testbench in ``dv/unit/load`` checks every written column, read through the decoder
port, against the model's ``decoder_input`` and every read-out beat against the filled
values. It runs every lifting size on alternating graphs, random lifting sizes with ``Ncb``
below ``N``, random stalls on the fill, the queue handshake and the read-out, buffer reuse
by a smaller block, and a reset during a fill and a read-out. ``make test`` runs it.

The packing tests keep a model of both buffers in Python, written from the placement rule
above, and fill both buffers first with a full-width block so that every lane has a known
value. After each block of a pack they read all 66 columns of the buffer and compare every
lane with the model, which checks that a slot's fill leaves the other slots' lanes and
every lane of an empty slot as the rule says. Each block of the pack is then read out, in
random order, and compared with its own fill stream.

===================== ===========================================================
Test                  Packs
===================== ===========================================================
``test_pack_slots``   full packs of S = 1, 2, 4, 8, 8, 4, 2, mixed lifting sizes
                      with the largest of each S in one slot, both graphs
``test_pack_partial`` packs with fewer blocks than slots, then one block per buffer
``test_pack_random``  14 packs of random S, block count, ``Zc``, ``Ncb`` and graph
===================== ===========================================================
