bt_harq
=======

``bt_harq`` owns the HARQ slot table and the address-hazard table, reads stored soft
buffers, combines them with the recovered sums of ``bt_rrec``, streams the result to the
block's core and writes each finished block's input buffer back to HARQ memory. Every
block of every dispatched job passes through it in dispatch order, whether HARQ is enabled
or not, because every block's sums are combined here.

Structure
---------

============== ==============================================================================
Module         Function
============== ==============================================================================
bt_harq        block queue, in-order read stage, job generation and abort bookkeeping
bt_harq_slot   slot table in a RAM wrapper (generation, record of ``C``, ``Ncb``, format and
               scale, bitmap, state), one update per cycle with forwarding, a copy for
               software, and a sweep after reset
bt_harq_haz    ``HAZ_ENTRIES`` (64) hazard entries shared by reads and writes, address-range
               compare at allocation
bt_harq_read   HARQ read bursts in dispatch order, 512-beat landing buffer with space
               reserved per burst, 32 bursts outstanding, the error response of each block
bt_harq_unpack unpacking gearbox and decompression, 64 stored values per cycle in every
               storage format
bt_harq_comb   saturating combine at 64 positions per cycle, filler and ``Ncb`` rules
bt_harq_wb     write-back requests, core read-out, 16-beat bursts, response counting,
               entry retirement and buffer release
============== ==============================================================================

Operation
---------

A block in flight is named by its ``blkid_t``, the reorder slot of its pack and its lane
slot. Every HARQ-enabled block takes a write entry, and a block that is not new data takes
a read entry as well. The entries come from one pool of ``HAZ_ENTRIES`` (64) and are taken
in dispatch order. A block is accepted from ``bt_disp`` when the stage queue has room and
the pool holds its entries. A room counter is lowered at acceptance by the entries the
block needs and raised at every retire, so the block input is not ready while the table is
full and a block without HARQ is never held by it.

One cycle after acceptance the entries are allocated. The two lowest entries that are free
after the allocation of the cycle before are found a cycle ahead, the first for the read and
the second for the write, or the first for the write of a block that reads nothing. The room
counted at acceptance leaves enough of them, because only an allocation takes an entry.
Both entries store the block's address range ``[addr, addr + S)`` in storage beats, whose end
is summed when the block is accepted. At allocation each
entry records which older active entries overlap that range: a read waits for older writes,
and a write waits for older reads and writes, its own block's read included. These wait bits
clear as the older entries retire, so a blocked check is one OR over ``HAZ_ENTRIES`` bits.
The write entry of each block is kept in a table indexed by ``blkid_t``, through which its
write-back request finds it.

The read stage takes one block at a time. At a job's first block it reads the slot and
takes the generation decision of the interface chapter, in which the record's ``C``,
``Ncb``, format and scale must all match for the block to combine. The stage forms its slot
operation a cycle before it offers it, which is safe because a wait only clears and only the
stage itself fills the queues behind it. A combining block waits until its read entry no
longer waits on any write, reads its bitmap bit, and either issues its storage beats of
reads in bursts of up to 16 beats that never cross 4 KB, or reads nothing. Reads are issued
in the order blocks leave the read stage, and landing space is reserved before each burst,
so ``RREADY`` never stalls. A read entry retires on the last R beat of its block, or at the
read stage when it reads nothing.

The combine stage pairs each sum beat with a group of 64 stored values from the gearbox (or
zeros), saturates to -127 .. 127, forces filler positions to 127 and positions at or above
``Ncb`` to 0. Its flags for the block (combined, restarted, HARQ read error, soft-bit error)
go to ``bt_out`` with the last beat.

A write-back request arrives with the core's done. A cancel or an aborted block retires its
write entry without traffic. An abort also marks every write entry of its job that has not
started, so a decoded block that still waits at its core when the abort arrives issues no
write-back. Otherwise, once the entry waits on nothing, the block's lanes of the core's input buffer are
read out and written in 16-beat bursts. The read-out start carries the buffer, the beat count
and the block's ``lane_slot`` and ``slots_log``. At the last write response the slot update
is queued under the generation rule and the block's release goes to ``bt_disp``, once per
block, which frees the buffer when every block of its pack is released.

Compressed read
---------------

A block is described by two counts. Its storage beats, ``ceil(Ncb / P) * B`` for a unit of
``P`` positions in ``B`` beats, size its reads, its hazard range and its read entry. Its
position groups, ``ceil(Ncb / 64)``, size the sum stream, the combine and the fill. Both
counts, the format and the scale (0 in format 0, whatever the descriptor holds) are taken
from the task at acceptance and travel with the block through the stage queue.

All storage beats of a combining block are read, but only those that hold a position below
``Ncb`` are landed, ``ceil(G * b / 8)`` of them for ``G`` groups of ``b``-bit codes. In
format 1 the last unit can end in one or two beats of padding codes only, which are read for
their responses and dropped. Each landed beat keeps its error bit in the landing buffer, and
``bt_harq_read`` keeps one more bit per block, set by an error response on any of its beats,
landed or not, in a queue of 16 blocks. That bit is the block's HARQ read-error flag.

``bt_harq_unpack`` holds a window of three landed beats, refilled from the landing buffer
whenever fewer than three are held or on their way, so the refill depends on registers
only. It gives one group of 64 codes a cycle from the first two beats of the window:

====== ============= ============================================================================
Format Groups a unit Bits of a group
====== ============= ============================================================================
0      1             the whole beat, which is released after it
1      4             group 0 bits 0 to 383 of beat 0, group 1 bits 384 to 511 of beat 0 and 0 to
                     255 of beat 1, group 2 bits 256 to 511 of beat 1 and 0 to 127 of beat 2,
                     group 3 bits 128 to 511 of beat 2; a beat is released after the last group
                     that uses it
2      2             the low half, then the high half, after which the beat is released
====== ============= ============================================================================

The block's last group releases every beat of its last unit still in the window and returns
the phase to the start of a unit, so the next block starts clean and the codes of the last
unit past the last group are never given. Codes from ``Ncb`` to the end of the last group are
given and set to 0 by the combine. A code is 0 when its beat failed, and in format 1
positions 85 and 170 of a unit (lane 21 of group 1 and lane 42 of group 2) are 0 when either
of their beats failed.

The gearbox has two register stages before the combine, and the combine one of its own:

=========== ================================== =====================================================
Stage       Register                           Work
=========== ================================== =====================================================
select      64 codes of 8 bits, scale, last    codes of the group picked from the window and
            group, read-error flag             sign-extended, 0 for a failed beat
decompress  output queue of 3 groups           ``min(127, |c| << k)`` with the sign of ``c``, so a
                                               stored -128 reads as -127 in format 0
combine     sums and stored values, then the   saturated sum, filler and ``Ncb`` rules
            fill slice
=========== ================================== =====================================================

The select stage fires only while the output queue has a place that no group in flight has
claimed, so no stage between the window and the queue ever stalls, and the combine's ready
reaches neither the window nor the landing buffer. A beat read from the landing buffer in
cycle ``t`` is in the window at ``t + 2``. Its first group is selected at ``t + 2``, can be
taken by the combine at ``t + 4`` and leaves for the core at ``t + 6``, four cycles later than
a beat was combined in release 1.0. The gearbox keeps 64 positions a cycle in every format:
a 4-bit block takes a landed beat every second cycle and a 6-bit block three in four. A
block with ``Ncb`` = 25,344 combined 396 groups in 396 cycles in each format without stalls
(HARQ bench, test ``stream_rate``, run by ``make test``).

Compressed write-back
---------------------

A write-back stores the block in its job's soft-buffer format. Each write entry keeps the
block's storage beats, position groups (``ceil(Ncb / 64)``), format and scale from
allocation. The read-out start asks the core for the position groups, and ``bt_harq_pack``
compresses them and packs the codes into the block's storage beats, which go out in bursts
of up to 16 beats that never cross 4 KB. Burst lengths and addresses come from the storage
beats. The engine loads the block's counts, the gearbox's settings and the read-out start
one cycle after it selects the entry, from the entry itself, so the selection does not
reach them, and the read-out start leaves from registers.

The gearbox takes one group of 64 positions a cycle and gives at most one beat a cycle.
It has three register stages:

=========== ============================== ==================================================
Stage       Register                       Work
=========== ============================== ==================================================
input       two entries of sign and        ``|x|`` shifted right by ``k``, with the bit below
            shifted magnitude              it kept for rounding
compression group word, 512 bits           positions at or above ``Ncb`` set to 0, rounding,
                                           saturation to ``M``, sign, and the codes placed at
                                           bits ``b * i`` of the word
packing     output slice, two 513-bit      the word merged with the bits held from earlier
            entries                        groups of the unit into one beat
=========== ============================== ==================================================

The scale is applied in the input stage because its fan-out takes about as long as the
read-out data takes to arrive. The input stage has a second entry, so the ready to the
read-out is a register (no second entry held) and a count of groups still to come. Its
registers load whenever they have room, so the read-out's valid drives no enable.

A 4-bit group fills half a beat and a 6-bit group three quarters, so the packing stage
keeps a phase within the unit and a hold register of 384 bits:

====== ============= ======================================================================
Format Unit          Beat given
====== ============= ======================================================================
0      1 group       at every group
1      4 groups      at groups 1, 2 and 3 of the unit (group 0 is only held)
2      2 groups      at group 1 of the unit
====== ============= ======================================================================

In format 1 the beat at group 1 holds the 384 bits of group 0 and the low 128 bits of
group 1, the beat at group 2 the remaining 256 bits of group 1 and the low 256 bits of
group 2, and the beat at group 3 the last 128 bits of group 2 and all of group 3. After the
last group of the read-out, zero groups complete the last unit (up to three in format 1,
one in format 2), so the padding codes are 0 and the gearbox is empty at the end of every
block. Filler positions arrive from the core as 127 and are compressed like any other
value.

A group taken from the read-out at cycle ``t`` is in the input stage at ``t + 1`` and in
the group register at ``t + 2``, and the beat it completes is offered on W from ``t + 3``.
The ready to the read-out depends on registers of the input stage only, so neither
``WREADY`` nor the packing stage reaches it. W beats are offered only while an
address of their burst has been issued, and ``WLAST`` comes from a register of the beats
left in the burst, loaded before the burst's first beat. The engine ends when the block's
last storage beat has been taken on W, which leaves the gearbox empty for the next block.

The gearbox takes a read-out beat every cycle in every format while W takes its beats, and
gives 396, 297 and 198 beats in formats 0, 1 and 2 for ``Ncb`` = 25,344, at 63.5 positions
a cycle from the first group taken to the last beat given (``dv/unit/harq_pack``, test
``throughput``).

Synthesis of ``bt_harq_pack`` alone at the slow corner and 2,500 ps (``make synth-run``
with ``SYNTH_TOP=bt_harq_pack``) met setup and hold with 16,061 cells, 3,249 of them
registers. The least slack is 227 ps by the layout estimate and 691 ps by timing, on the
path from the output slice's skid bit through the packing stage's ready and the
compression to the group register.

The bench in ``dv/unit/harq_pack`` (run by ``make test``) drives the gearbox alone and
compares every storage beat with a reference of the compression rule and the storage layout
written from the decoder arithmetic chapter (Soft-buffer compression) and the interface
chapter (Data in memory). Lanes at or above ``Ncb`` of the last group carry random values,
which must not reach memory.

======================= =========================================================================
Test                    Case
======================= =========================================================================
every_format_and_scale  every format at scales 0 to 4, values at each rounding half and saturation
                        edge, 0, ±127 and runs of filler, and format 0 with a scale field of 7
ncb_not_a_unit_multiple ``Ncb`` = 1,400 in every format and scale, and last units of one to four
                        groups (``Ncb`` from 1 to 25,000) in formats 1 and 2
back_to_back_formats    40 blocks of changing format, scale and size, each started as soon as the
                        gearbox is idle
random_backpressure     gaps on the read-out and on the beats at 10, 50 and 80 %
throughput              ``Ncb`` = 25,344 in every format without gaps
reset_mid_block         a reset while a block streams leaves the gearbox clean for the next block
======================= =========================================================================

Ports
-----

================================= ====== =====================================================
Port group                        Dir    Content
================================= ====== =====================================================
``i_blk*``, ``o_blk_ready``       in     dispatched blocks, ready low during the reset sweep
``i_sum_*``, ``o_sum_ready``      in     recovered sums from ``bt_rrec``
``o_fill_*``, ``i_fill_ready``    out    combined values to the block's core
``o_flags_*``                     out    per-block status flags to ``bt_out``, named by
                                         ``o_flags_blk``
``o_gen_*``                       out    generation of each HARQ job, for its header
``i_wb_*``, ``o_wb_ready``        in     write-back requests from ``bt_disp``, named by
                                         ``i_wb_blk``
``o_wbrd_start_*``, ``i_wbrd_*``  both   input-buffer read-out of each core, the start
                                         with ``o_wbrd_start_slot`` and
                                         ``o_wbrd_start_slots_log``
``o_release_*``                   out    block release to ``bt_disp``
``i_jobend_*``                    in     job end from ``bt_out``
``i_abort_*``                     in     abort broadcast and the dispatch abort mask
``i_slot_sel``, ``o_slot_*``      both   software view of one slot (state, generation,
                                         record valid, ``C``, ``Ncb``, format and scale),
                                         ``i_slot_clear_*``, and ``o_slot_clear_done``
                                         for each clear the view holds
``o_harq_wr_err_*``               out    HARQ write error, to ``HARQ_ERR``
``o_harq_*``, ``i_harq_*``        both   512-bit AXI4 port, ID 0
================================= ====== =====================================================

Notes
-----

The slot table takes one operation per cycle in the order job end, retire, invalidation,
read-stage decision, software clear. A decision in the same cycle as a clear therefore sees
the slot before the clear, and a job end, retire or invalidation served before a clear of
its slot ends as if dropped. A write entry is freed only when the slot table takes its
retire, so a decision blocked by it always sees the retire's update.

Job ends come from ``bt_out`` without back-pressure, at most one a cycle. Each is held in
one register, loaded with the job's slot, generation and live bit as it arrives, and the
slot table takes it in the next cycle. No job is live in the sweep after reset, so the
table never refuses a job end and no second register is needed. The state shows on
``o_slot_*`` five cycles after ``i_jobend_valid`` under any traffic, which with the
response register of ``bt_out`` and the register in ``bt_top`` gives the 7 cycles of the
interface chapter. Served before a retire or an invalidation, a job end leaves the same
final state as after it. A job end changes only the state unless it makes the slot INVALID,
a retire changes only the bitmap unless it makes the slot INVALID, and only a new
generation leaves INVALID. A job's end follows its decision, and no decision is taken while
a retire waits, so a retire waits behind at most 64 job ends (``JOB_SLOTS``). The retire
queue holds one result for each active write entry, so a write response always finds room
in it.

After reset the slot table is swept for 256 cycles, one slot per cycle. Blocks are refused
meanwhile, and the software view shows every slot not yet swept as INVALID at generation 0.
Software clears wait in a queue of ``SLOT_CLEARS`` (4) entries, which ``bt_csr`` never
overfills, because it holds a ``SLOT_CMD`` write while four clears are unanswered. Each
clear is answered by ``o_slot_clear_done`` five cycles after the slot table takes it, the
first cycle in which ``o_slot_*`` shows the cleared slot when it is selected.
The view is registered before ``o_slot_*``, so it shows the slot selected two cycles
earlier. A job's first block takes the job's abort from the dispatch abort mask
(``i_abort_mask``) or from a broadcast in the cycle it is accepted, because the abort can
reach the unit while the block is still on its way from dispatch.
Soft-bit and HARQ read errors make the slot INVALID when the block's last beat is combined,
which is after its read stage. An abort whose job still has writes in flight marks the
slot INVALID at job end, because the job's identifier can be reused once its header is
written. The final state equals the one the interface chapter gives.

The ordering rules are model-checked in Murphi (see the chapter on the HARQ ordering
models), and each counterexample of the models is a directed test of the unit's bench.

Timing
------

``make synth-harq`` builds the unit in 160,384 cells, 36,274 of them registers, with its three
arrays in 44 ``fakeregfile_128x64`` macros and without the buffer trees of synthesis
(Implementation, section Synthesis). At the slow corner the estimate of synthesis leaves
3 ps and the netlist's timing with fan-out wire loads -140 ps, short of the 125 ps margin
asked of the unit, and the netlist meets setup at WC by 276 ps. Both figures are set by the
search for the two lowest free hazard entries. The entries that an allocation takes are
decoded and cleared from the 64 free bits, and the next two are found by borrow chains and
encoded back into ``first_entry_r`` and ``second_entry_r`` in the same cycle, 48 cells deep
with wire loads. The job-end register's paths into the slot table keep 360 ps or more.

``make equiv-run EQUIV_UNIT=harq`` proves the netlist equal to the RTL from reset, with an
unknown of the RTL taken as any value (Implementation, section Equivalence). ``make pnr-run
PNR_UNIT=harq`` lays the unit out clean in 228,172 cells on a core of 77,836 µm², with 6 µm
beside the macros' pins and hold repaired to 40 ps beyond the check, setup slack of 158 ps at
WC and 293 ps at BC and hold slack of 43 ps and 4 ps. With 4 µm, global routing overflowed by
three M8 tracks over the pin edge of one ``reads.land_ram`` macro, and with a hold margin of
20 ps a slot-table macro's write address missed hold by 2 ps at BC. ``make equiv-routed EQUIV_ROUTED_UNITS=harq`` proves the routed
netlist under the same rule. After reset from unknown state every control output of the
netlist is known, ``o_slot_clear_done`` included (``make gate-reset-run GATE_UNIT=harq``).

Verification
------------

The bench in ``dv/unit/harq`` (run by ``make test``) drives ``bt_harq`` in place of the
dispatcher, the cores and the output unit, with a HARQ memory model that answers after 300
cycles and stalls 10% of cycles on every channel and stream. A read with an error response
returns a fixed pattern, so the unit must clear the failed beat's values itself. Expected
values come from the model's ``combine`` and from the bench's own reference of the storage
formats and the compression rule (``harq_store.py``), written from the interface chapter
(Data in memory) and the decoder arithmetic chapter (Soft-buffer compression). Every test
checks the fill of each block, and the tests that write back compare the stored buffers
byte for byte.

===================================== ==========================================================
Test                                  Case
===================================== ==========================================================
reset_state                           every slot INVALID at generation 0 after reset
combine_and_cancel                    new data written back, then combined, and a passing
                                      retransmission cancels its write-back
r8_two_blocks                         both blocks of a two-block job written back and combined
r1_retransmission_behind_writeback    a retransmission dispatched while the write-back is in
                                      flight combines it
r2_r3_reuse_and_mismatch              slot reuse with another size, a mismatched retransmission
errors                                HARQ read, HARQ write and soft-bit errors
read_error_last_beat                  a read error on a block's last beat flags that block and
                                      not the next
r4_abort_vs_jobend                    a job end after an abort leaves the slot INVALID
j0_j1_j2_same_slot                    a reader combines although a younger job takes a new
                                      generation behind it
slot_clear                            a clear drops a later retire of the old generation
unrelated_region_passes               a reader waits only for overlapping writes
reader_after_adjacent_writeback       a region that starts where an older write-back ends
younger_abort_behind_reader           a younger job's abort leaves a waiting reader's bitmap
younger_soft_error_behind_reader      a younger soft-bit error waits for the reader's decision
mismatched_job_behind_reader          a younger job of another size restarts behind the reader
clear_while_reader_waits              a clear reaches a waiting reader, which restarts
abort_while_done_waits                decoded blocks waiting at their core when their job is
                                      aborted issue no write-back, and their slots end INVALID
two_block_jobs_behind_restart         blocks of two-block jobs behind a restarted reader
pack_table_full_waits                 32 writes and 16 waiting reads fill the 64 entries, a
                                      HARQ block waits at dispatch until a write-back retires
                                      and a block without HARQ passes it
pack_lane_slots_two, _four, _eight    blocks sharing a reorder slot in 2, 4 and 8 lane slots
                                      read and write back, each read after the write it
                                      combines, read-out starts with the block's lane slot
pack_random_one, _two, _four, _eight  40 random one-block jobs on six HARQ slots in packs of
                                      up to 1, 2, 4 and 8, every block against the sequential
                                      model
stream_rate                           ``Ncb`` = 25,344 in formats 0, 1 and 2 without stalls,
                                      one fill beat a cycle
gearbox_restart                       back-to-back combining blocks in formats 1 and 2 with
                                      ``Ncb`` of 1,400, 1,300, 1,200 and 396, whose buffers hold
                                      nonzero padding codes
read_error_straddle                   format 1 read errors on beats 1, 2, 3 and 5, which clear
                                      both sides of positions 85 and 170, and on a beat of
                                      padding only, which flags the block and clears nothing
restart_on_format_change              a scale change, a format change to 4 bits and to 8 bits
                                      restart, the same format and scale combine, each
                                      dispatched while the older write-back is in flight
format0_scale_field                   format 0 with scale fields 5, 0 and 7 combines, and the
                                      record shows scale 0
compressed_every_scale                formats 1 and 2 at every scale and format 0, written
                                      back and combined, across a 64 KB boundary
backpressure_formats                  random jobs in every format with 30% stalls on every
                                      AXI channel and every stream
hazard_room_last_entry                63 held write entries, and a new-data block that takes the
                                      last free entry without waiting for a retire
slot_clear_answer                     each clear answered on ``o_slot_clear_done`` five cycles
                                      after the slot table takes it, the view on the slot EMPTY
                                      at the new generation then: alone, back to back on four
                                      slots, and in a stream behind two jobs' slot operations
clears_in_reset_sweep                 clears written in the sweep after reset, at most four
                                      unanswered, all taken in order after its 256 cycles
jobends_during_retires                50 job ends back to back while 32 held write-backs retire
                                      one a cycle, each slot DONE or HELD as its job passed,
                                      the state of one shown five cycles after its job end
===================================== ==========================================================

The bench's dispatcher forms packs of consecutive blocks and closes a pack before a block
whose read overlaps the write region of a block already in it, as ``bt_disp`` does. The
hazard-table proofs (``make -C formal haz_order haz_order_cover haz_bound haz_table
haz_pair``) check the ordering rules on the unit with a few blocks in flight, and on the
table alone at every entry through the pair proof.

The bench's top (``tb_harq.sv``) holds three covergroups, which the coverage build records:
``cg_harq_store`` (each format and scale that a block reads, 11 bins), ``cg_harq_straddle``
(the failed beat on either side of positions 85 and 170, 4 bins) and ``cg_harq_restart``
(a restart on a format change and one on a scale change).
