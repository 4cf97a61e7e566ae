RAM wrappers
============

Every RAM of the block is an instance of one of two wrappers in ``rtl/common``:
``bt_ram_1rw`` with one port, and ``bt_ram_1r1w`` with one read and one write port. An
array of up to 4,096 bits (``WIDTH`` x ``DEPTH``) is built of flops. A larger array is
built of the ASAP7 macros of the reference flow's platform, tiled by depth and width:
``fakeram`` macros for ``bt_ram_1rw`` and ``fakeregfile`` macros for ``bt_ram_1r1w``.

The choice between flops and macros is a generate branch on ``WIDTH`` and ``DEPTH``, so
synthesis and simulation build the same structure. Synthesis takes each macro from its
Liberty file, and simulation takes the macro models in ``rtl/macros``.
``rtl/common/ram.f`` lists the wrappers, their macro maps (``bt_ram_macro_1rw`` and
``bt_ram_macro_1r1w``) and the models. Every file list that builds a wrapper holds these
files, ``rtl/common/common.f`` among them.

Ports
-----

``ADDR_W`` is ``$clog2(DEPTH)``, or 1 for a depth of 1. Every signal is sampled at the
rising edge of ``i_clk``. The wrappers have no reset, and their contents are undefined until
written.

================ ========= ============== ===============================================
Port             Direction Width          Function
================ ========= ============== ===============================================
``i_clk``        input     1              clock
``i_en``         input     1              ``bt_ram_1rw``: access in this cycle
``i_we``         input     1              write (``bt_ram_1rw``: with ``i_en``)
``i_addr``       input     ``ADDR_W``     ``bt_ram_1rw``: word of the access
``i_waddr``      input     ``ADDR_W``     ``bt_ram_1r1w``: word written
``i_wdata``      input     ``WIDTH``      data written, always the whole word
``i_re``         input     1              ``bt_ram_1r1w``: read
``i_raddr``      input     ``ADDR_W``     ``bt_ram_1r1w``: word read
``o_rdata``      output    ``WIDTH``      read data
================ ========= ============== ===============================================

Read data are valid in the cycle after the read (``i_en`` and not ``i_we``, or ``i_re``)
and only in that cycle. The flop arrays hold ``o_rdata`` until the next read, but the macro
arrays do not, so a caller must register the word if it needs it later. In ``bt_ram_1r1w`` a
read and a write of the same word in the same cycle return the old word, and a read in the
cycle after a write returns the new one. An address at or past ``DEPTH`` is an error, which
an assertion reports.

Macros
------

The platform holds the shapes below, each with its LEF and Liberty file. Area is that of
the Liberty file. Each file has one corner, with read data 218 ps after the clock edge and a
setup and hold time of 50 ps on every input. A ``fakeregfile`` has the pins ``rclk``,
``wclk``, ``ren_in``, ``wen_in``, ``raddr_in``, ``waddr_in``, ``wdata_in``, ``wmask_in`` and
``rdata_out``, and a ``fakeram`` the pins ``clk``, ``ce_in``, ``we_in``, ``addr_in``,
``wd_in`` and ``rd_out``, with no write mask. The enables are active high. Area grows with
the bits provided, at about 0.042 µm² a bit for every shape, so an empty word costs as much
as a used one.

====================== ===== ===== ==== ======= =============
Macro                  Ports Words Bits     µm² Used
====================== ===== ===== ==== ======= =============
``fakeregfile_128x64`` 1R1W    128   64   275.2 488 instances
``fakeregfile_64x64``  1R1W     64   64   229.3 616 instances
``fakeregfile_32x46``  1R1W     32   46    82.4
``fakeram7_2048x39``   1RW   2,048   39 3,353.9
``fakeram7_256x256``   1RW     256  256 2,751.9
``fakeram7_64x256``    1RW      64  256 1,517.4
``fakeram_256x128``    1RW     256  128 1,375.9
``fakeram_256x64``     1RW     256   64   688.0
``fakeram7_256x34``    1RW     256   34   365.5
``fakeram7_128x64``    1RW     128   64   344.0 384 instances
``fakeram7_256x32``    1RW     256   32   344.0
``fakeram_512x8``      1RW     512    8   172.0
``fakeram7_64x28``     1RW      64   28    75.2
``fakeram7_64x25``     1RW      64   25    67.2
``fakeram_32x46``      1RW      32   46    61.8
``fakeram_64x22``      1RW      64   22    59.1
``fakeram7_64x21``     1RW      64   21    56.4
``fakeram_64x20``      1RW      64   20    53.7
====================== ===== ===== ==== ======= =============

Both wrappers may pick any shape of their kind, so every shape has a model, although the
design uses three. Used counts the instances of the block (section Tiling).
``bt_ram_1r1w`` runs both clocks of a ``fakeregfile`` from ``i_clk`` and ties ``wmask_in``
high.

Tiling
------

Each wrapper picks one shape for the whole array, the one that needs the fewest macros and,
among those, the least area. The array is then ``ROWS`` = ceil(``DEPTH`` / words) by
``COLUMNS`` = ceil(``WIDTH`` / bits) macros. The upper address bits select the row and the
lower bits the word within the macro. Column ``c`` stores bits ``c`` x bits to (``c`` + 1) x
bits - 1 of the word, and the bits past ``WIDTH`` in the last column are written as 0 and
never read.

Only the macros of the addressed row are enabled, for a read and for a write. The row of
the read address is registered in every cycle and selects the row's read data in the next
cycle, so the read path is the macro's output and a ``ROWS``-to-1 multiplexer. After a cycle
without a read this register may hold a row past the last, which selects row 0, and the
read data are undefined then in any case.

The instances of the design map as follows. Fill is the bits of the array over the bits of
its macros.

==================================================== ===== ===== ===== ================================= ====
Instance                                             Ports Depth Width Macros                            Fill
==================================================== ===== ===== ===== ================================= ====
``bt_dec u_dpath.g_app_bank[0..7].u_app_ram``        1R1W     68   384 1 x 6 ``fakeregfile_128x64`` each 53%
``bt_dec u_dpath.g_message_bank[0..7].u_row_ram``    1R1W     46   720 1 x 12 ``fakeregfile_64x64`` each 67%
``bt_dec u_dpath.g_message_bank[0..7].u_sign_ram``   1R1W    316    48 3 x 1 ``fakeregfile_128x64`` each 62%
``bt_dec u_dpath.u_pool_ram``                        1R1W     38 3,456 1 x 54 ``fakeregfile_64x64``       59%
``bt_dec u_dsched.u_shift_table``                    1R1W    632    48 5 x 1 ``fakeregfile_128x64``       74%
``bt_load g_buffer[0..1].g_bank[0..47].u_ram``       1RW      66    64 1 x 1 ``fakeram7_128x64`` each     52%
``bt_rrec g_bank[0..1].u_bank.g_buffer[0..1].u_ram`` 1R1W    396   384 4 x 6 ``fakeregfile_128x64`` each  77%
``bt_ingest u_stream.u_buffer``                      1R1W    512   256 4 x 4 ``fakeregfile_128x64``      100%
``bt_harq slots.slot_ram``                           1R1W    256   190 2 x 3 ``fakeregfile_128x64``       99%
``bt_harq slots.view_ram``                           1R1W    256    38 2 x 1 ``fakeregfile_128x64``       59%
``bt_harq reads.land_ram``                           1R1W    512   513 4 x 9 ``fakeregfile_128x64``       89%
``bt_out rob.ram``                                   1R1W    640   256 5 x 4 ``fakeregfile_128x64``      100%
``bt_out g_ram_queue.blk_fifo.u_ram``                1R1W    128   196 1 x 4 ``fakeregfile_128x64``       77%
``bt_out burst_former.wdata_fifo.u_ram``             1R1W     64   289 1 x 5 ``fakeregfile_64x64``        90%
``bt_out hdr.rec_fifo.u_ram``                        1R1W     64   129 1 x 3 ``fakeregfile_64x64``        67%
``bt_jobq u_sched.u_jobs``                           1R1W     64   480 1 x 8 ``fakeregfile_64x64``        94%
==================================================== ===== ===== ===== ================================= ====

The rows are given first. The figures are those of ``make synth-<unit>``. A core holds 323
macros (227 ``fakeregfile`` and 96 ``fakeram``), the four cores 1,292, and the block 1,488,
of about 407,000 µm² in all. The eight hard-decision banks
of ``bt_chk`` hold 2,112 bits each and are built of flops.

Fill
----

Most empty words lie in arrays that are wide and shallow, and a reshape would cost cycles
there. The decoder reads 5,760 bits of row messages, a word of ``u_pool_ram`` (3,456 bits)
and 3,072 bits of APP values for each circulant, which is in 316 of the 348 cycles of a
BG1 iteration. A macro gives 64 bits a cycle, so these arrays need at least 90, 54 and 48
macros whatever their depth. Folding two words into one macro word would halve the macros but take
two cycles for each read, and the ``fakeregfile`` shapes are no shallower than 64 words (the
32-word shape is 46 bits wide, which takes more macros). ``u_jobs`` and ``u_shift_table``
were once bound by their width in the same way, but with 64 job slots and the longer shift
table they fill 91% and 74% of their macros. The arrays were therefore left as they are.

The APP, row-message and sign RAMs of the datapath are split into eight banks of 48 lanes,
because a slot of a pack that does not update must leave its lanes unwritten and the
wrappers write whole words. A row-message bank of 720 bits takes 12 macros and a sign bank
of 48 bits a macro column of its own, so the banks cost 6 macros more in each of the two
arrays (96 instead of 90, and 24 instead of 18). The APP banks take 48 macros as before.

``bt_load`` reads 3,072 bits a cycle from each buffer. An unbanked buffer took 12
``fakeram7_256x256`` at a fill of 26%. Each buffer is now split into 48 banks of 64 bits, and
a bank of 66 words takes one ``fakeram7_128x64`` at 52%. The 96 macros of a core take
33,023 µm², half the area of the 24 larger macros, for four times as many macros to place.

Read and write of one word
--------------------------

A ``fakeregfile`` gives no defined read data when the word that it reads is written at the
same clock edge. ``bt_ram_1r1w`` therefore registers every write (``write_r``,
``write_addr_r``, ``write_data_r``) and performs it at the next edge, and compares each read
address with the registered write. The macros then hold every write but the most recent
one, which is the registered one.

- A read that does not hit the registered write reads the macros. The word is not written
  at that edge, so the macros return it, with every earlier write in place.
- A read that hits the registered write takes ``forward_r`` as ``o_rdata`` in the next
  cycle. ``forward_r`` loads ``write_data_r`` at every registered write, so that the read
  address does not reach its enable. The macros write and read the word at the same edge,
  and their data are not used.
- A write in the same cycle as a read is only registered at that edge, so the read returns
  the old word in both cases.

The macro write pins are driven from registers, so no read address or compare lies on the
path to them, and the caller's write data end at a register. The compare takes its own copy
of the write address (``compare_addr_r``), which loads in every cycle, so that it does not
load the address net of every macro. ``hit_r`` and the read row register also load in every
cycle, because their values are used only in the cycle after a read. ``i_re`` then drives
the macro read enables and nothing else. The cost is 2 x ``WIDTH`` + 2 x ``ADDR_W`` + 3
flops for each instance, a compare of ``ADDR_W`` bits, and a 2-to-1 multiplexer on the read
data. These flops have no reset. A registered write that powers up
valid stores an arbitrary word at an arbitrary address, whose contents are undefined
anyway, and ``write_r`` is 0 from the first edge at which the caller holds ``i_we`` low.

``bt_ram_1rw`` has one port, so a read and a write never meet in it.

Simulation models
-----------------

``rtl/macros`` holds one model for each macro, with the macro's name and pins. Each
instantiates ``bt_fakeram_model`` or ``bt_fakeregfile_model`` with its shape. The models
are written from the pin lists of the LEF and Liberty files and from the behaviour below,
which the wrappers rely on. The platform's own Verilog models of the ``fakeregfile`` shapes
have the pins of a one-port ``fakeram``, unlike their Liberty and LEF files, and are not
used.

- A write stores ``wd_in`` (``fakeram``) or the bits of ``wdata_in`` selected by
  ``wmask_in`` (``fakeregfile``) at the rising edge with the write enable.
- A read (``ce_in`` without ``we_in``, or ``ren_in``) puts the stored word on the output
  from that edge to the next.
- After a ``fakeram`` write, an idle cycle of either macro, or a ``fakeregfile`` read that
  meets a write of the same word, the output is undefined. The models then give a word that
  differs from the stored one. It is the inverse of the stored word on a collision, and
  otherwise the last output shifted left by one with its top bit inverted into bit 0. A caller that
  relies on held or colliding read data then fails its checks, also in a two-state
  simulator.
- A ``fakeregfile`` collision is taken as a read and a write at the same edge of ``rclk``,
  so the model is valid only with both clocks on one net, as the wrapper connects them.

Synthesis reads the model files too, and takes the library cell wherever a module has a
cell's name, so a model never becomes logic. A flow whose synthesis cannot do this must
leave ``rtl/macros`` out of its file list.

Hierarchy
---------

Scripts that reach into a wrapper, such as formal scripts that cut a memory free, must
follow these names.

============= ================================================================================
Branch        Storage
============= ================================================================================
flops         ``g_flops.memory_r``
macros        ``g_macros.g_row_macros[r].g_column[c].u_macro.g_<macro>.u_macro.u_model.memory_r``
============= ================================================================================

Checks
------

``test_ram_tiled`` in ``dv/unit/common``, which ``make test`` runs, checks the wrappers
against an array in Python. Its bench ``tb_ram`` holds one instance of each array of the
design above 4,096 bits, and five more that tile ``fakeram7_256x256`` in three rows or pick
``fakeram_256x64``, ``fakeram7_2048x39``, ``fakeram_256x128`` and ``fakeregfile_32x46``.
Each instance writes and reads back every word, then runs 3,000 cycles of random reads and
writes with idle gaps. It draws 30% of the addresses from the ends of the array and of the
macro rows, and in ``bt_ram_1r1w`` 30% of the reads are of the word written in the same
cycle. Read data are compared only in the cycle after a read.

Synthesis
---------

``make synth`` and ``make synth-<unit>`` build every wrapper with its macros
(``SYNTH_RAMS=macros``, the default), in ``build/syn/<unit>``, and the figures of the
implementation chapter come from that mode. ``SYNTH_RAMS=boxes`` leaves the wrappers as
black boxes and ``SYNTH_RAMS=mock`` cuts each large array to one word. Their results go to
``build/syn/<unit>_boxes`` and ``build/syn/<unit>_mock``.
