bt_enc_ldpc
===========

``bt_enc_ldpc`` encodes one code block at a time. It owns the two info buffers, which
``bt_enc_seg`` fills, and writes each block's circular buffer ``d_0 .. d_(N-1)`` into the
circular-buffer buffer that ``bt_enc_rm`` reads next. Every nonzero circulant on an info
column, and every one on a core parity column in an extension row, takes one cycle in a
cyclic shifter as wide as the largest lifting size. The core parity is solved from the sums
of the four core rows without a cycle per circulant, and each extension row gives its own
parity column, because its diagonal circulant is an identity.

Submodules
----------

====================== ================================================================================
Module                 Function
====================== ================================================================================
``bt_enc_ldpc_front``  step list of the base graph, set select, shift reduction modulo ``Zc``
``bt_shift_mod``       shared modulo pipeline (``rtl/common``), two conditional subtractions a stage
``bt_dpath_seg_shift`` the decoder's cyclic lane shifter (``rtl/common``), one slot of 1-bit lanes here
``bt_enc_ldpc_pack``   repacking of ``Zc``-bit columns into 256-bit words in position order
``bt_ram_1r1w``        info buffers, 64 words of 384 bits
``bt_fifo``            column queue of four columns in front of the packer
====================== ================================================================================

Step list
---------

Each base graph has a fixed list of steps, built from the base-graph package when the
design is elaborated. A step is one circulant, or one pass of the core parity solve. The
list has three parts:

1. The info circulants of rows 0 to 3, column by column and, within a column, row by row.
   Each is added to the sum of its row (``lambda``).
2. The circulants of rows 4 onwards, row by row, without the diagonal one. A row's sum is
   its parity column when the row's last step leaves the shifter.
3. Two solve steps, which are placed after the first two extension steps so that the last
   core step has left the shifter when they issue.

Base graph 1 has 267 steps (67 core, 198 extension, 2 solve) and base graph 2 has 152 (27,
123, 2). Each step selects its shift for the block's set ``iLS`` and reduces it modulo
``Zc`` in ``bt_shift_mod``, which takes four cycles for 9-bit shifts. For a shift ``s``,
output lane ``z`` of the shifter takes input lane ``(z + s) mod Zc``, and lanes at or above
``Zc`` come out as 0.

A step issues in the cycle it reads the info buffer, or in place of that read when it uses
a core parity column or the core sums. The front end stops while the issue stage holds a
step. A step waits at issue in three cases:

* A solve step waits until no core step is left between the buffer read and the shifter
  output.
* A step on a core parity column waits until the second solve step has left the shifter.
* A step that will put a column into the column queue waits for a free entry. Credits are
  taken at issue and returned when the packer takes the column.

Core parity
-----------

Let ``a`` be the shift of the first parity column (22 for base graph 1, 10 for base graph 2)
in row 0, and ``b`` its shift in row 1 (base graph 1) or row 2 (base graph 2), both reduced
modulo ``Zc``. The sum of the four core rows is ``P^b p0``, so the solve passes that sum
through the shifter once for ``P^(a-b)`` and once for ``P^-b``. With ``v = P^a p0`` and
``lambda_i`` the sum of core row ``i``:

============ ==================================== ====================================
Column       Base graph 1                         Base graph 2
============ ==================================== ====================================
``p0``       ``P^-b (lambda_0 + ... + lambda_3)`` ``P^-b (lambda_0 + ... + lambda_3)``
``p1``       ``lambda_0 + v``                     ``lambda_0 + v``
``p2``       ``lambda_2 + lambda_3 + v``          ``lambda_0 + lambda_1 + v``
``p3``       ``lambda_3 + v``                     ``lambda_3 + v``
============ ==================================== ====================================

The step list stores ``a - b`` and ``b`` per set with a sign, so the same reduction serves
every set, including set 6 of base graph 1 (``a = 0``, ``b = 105``). The four core sums
and then the four core parity columns are kept in flops, and extension steps on columns 22
to 25 (10 to 13) read them from there.

Circular buffer
---------------

The packer takes the columns 2 to 67 (2 to 51) of the codeword in order: info columns from
the column queue, core parity columns from the flops, and extension columns from the
column queue. Info columns enter the queue from the buffer read of their first core step,
masked to ``Zc`` bits, and extension columns when their row ends. Column ``j`` holds
positions ``(j - 2) Zc`` to ``(j - 1) Zc - 1``.

The packer shifts each column to its bit offset within the current word in one cycle, and
merges it and writes the completed words in the next. A column completes no word, one or
two, and the last column also writes the partial last word, whose bits past ``N`` are 0.
The write port takes one word a cycle, so a column that completes two words holds the
packer for a cycle. Every position of the block is written, from word 0 up to word
``ceil(N / 256) - 1``, including positions at or above ``Ncb``.

Block flow
----------

A block starts when the info buffer is full and the circular-buffer buffer is free. The
unit then owns both until the block ends, so it needs no stall on the write side. The info
buffer is freed (``o_info_pop``) when the last step reads it, and the record is pushed
(``o_cb_push``) in the cycle after the last word is written.

A record with ``drop`` set, or of a job whose flag in ``i_aborted`` is set when the block
starts, passes as a dropped record. It still waits for a free circular-buffer buffer, then frees
its info buffer and pushes its record with ``drop`` set in the next cycle, and it writes
nothing. A job aborted after its block has started is encoded in full.

Reset returns the unit to idle and clears every valid bit, credit and counter. The RAM
keeps its contents, which are written again before use.

Ports
-----

================ ====== ========== ===================================================
Port             Dir    Width      Description
================ ====== ========== ===================================================
i_clk            in     1          clock
i_rst_n          in     1          synchronous reset, active low
i_info_we        in     1          info buffer write
i_info_wbuf      in     1          info buffer written
i_info_col       in     5          info column written
i_info_wdata     in     384        column bits, bit ``z`` for lane ``z``, 0 from ``Zc`` up
i_info_full      in     1          the buffer ``i_info_rbuf`` holds a block
i_info_rbuf      in     1          info buffer to read
i_info_rec       in     enc_blk_t  record of that block
o_info_pop       out    1          info buffer freed
i_aborted        in     16         aborted flag per job identifier
i_cb_free        in     1          the buffer ``i_cb_wbuf`` may be written
i_cb_wbuf        in     1          circular-buffer buffer written
o_cb_we          out    1          circular-buffer word write
o_cb_waddr       out    7          word address
o_cb_wdata       out    256        positions ``256 w`` to ``256 w + 255``
o_cb_push        out    1          block handed over
o_cb_rec         out    enc_blk_t  record handed over, ``drop`` set for a dropped block
o_busy           out    1          a block is in progress
================ ====== ========== ===================================================

Timing
------

The shifter splits its nine shift bits over two register stages. A step reaches the
accumulators three cycles after it issues: the buffer read, the first shifter stage and
the shifter's output register. The modulo pipeline and the set select come before the issue
stage, so a block's first buffer read follows its start by seven cycles.

The encode time is counted from the first info-column read to the last circular-buffer
write of a block at ``Zc = 384``, measured by ``make test`` (unit bench test
``test_encode_time``).

============ ====== ========
Base graph   Limit  Measured
============ ====== ========
1            316    273
2            197    160
============ ====== ========

Verification
------------

The unit bench (``dv/unit/enc_ldpc``) drives the info buffers and the circular-buffer
buffers through two ``bt_enc_hand`` instances. Its expected words come from py3gpp's
``nrLDPCEncode``, and every model codeword also passes a parity check built in NumPy from
the shift table. For base graph 2 with ``K`` up to 640, ``nrLDPCEncode`` derives a smaller
``Kb`` and possibly another set from ``K``, so the bench calls py3gpp's row-by-row encoder
with the block's set for those blocks.

================================ ==================================================================
Test                             Stimulus
================================ ==================================================================
``test_access_after_reset``      blocks pushed in the first cycle after reset, ``Zc = 2``
``test_every_lifting_size``      both base graphs at all 51 lifting sizes, back to back
``test_backpressure``            40 random blocks, gaps in the info writes, the next circular-buffer
                                 buffer held back for up to 400 cycles
``test_dropped_and_aborted``     dropped records and aborted jobs among encoded blocks
``test_reset_mid_block``         reset while a ``Zc = 384`` block is encoded, then new blocks
``test_encode_time``             the encode time at ``Zc = 384`` for both base graphs
================================ ==================================================================
