Interface
=========

Batam-LDPC decodes 5G NR uplink shared-channel transport blocks. Software places one
64-byte descriptor per transport block in one of four rings in system memory and writes
the ring's tail register. The block fetches the descriptor, decodes every code block on
one of four layered min-sum cores with rate recovery and HARQ soft combining, and writes
the decoded bits, a status record and the ring head back to system memory. Soft-buffer
memory is reached through a port of its own. The arithmetic of every step is given in the
chapter on decoder arithmetic.

Ports
-----

All ports belong to one clock and one reset. AXI signals not listed (AxLOCK, AxCACHE,
AxPROT, AxQOS, AxREGION, xUSER) are not present and must be tied by the integrator to the
values the interconnect expects for normal, non-secure data accesses.

========================= ====== ===== =====================================================
Port                      Dir    Width Description
========================= ====== ===== =====================================================
i_clk                     in     1     clock, 400 MHz target
i_rst_n                   in     1     synchronous reset, active low
i_apb_psel                in     1     APB4 select
i_apb_penable             in     1     APB4 enable
i_apb_pwrite              in     1     APB4 write
i_apb_paddr               in     16    APB4 byte address
i_apb_pwdata              in     32    APB4 write data
i_apb_pstrb               in     4     APB4 write strobes
i_apb_pprot               in     3     APB4 protection, ignored
o_apb_pready              out    1     APB4 ready
o_apb_prdata              out    32    APB4 read data
o_apb_pslverr             out    1     APB4 error
o_sys_ar*                 out          system port read address: arid (4), araddr (40),
                                       arlen (8), arsize (3), arburst (2), arvalid
i_sys_arready             in     1
i_sys_r*                  in           rid (4), rdata (256), rresp (2), rlast, rvalid
o_sys_rready              out    1
o_sys_aw*                 out          awid (4), awaddr (40), awlen, awsize, awburst, awvalid
i_sys_awready             in     1
o_sys_w*                  out          wdata (256), wstrb (32), wlast, wvalid
i_sys_wready              in     1
i_sys_b*                  in           bid (4), bresp (2), bvalid
o_sys_bready              out    1
o_harq_ar*, i_harq_r*     \            HARQ port, the same channel set with 512-bit data and
o_harq_aw*, o_harq_w*     \            64-bit strobes
i_harq_b*                 \
o_irq                     out    1     interrupt, level, active high
========================= ====== ===== =====================================================

Bursts are INCR with the full data width (ARSIZE and AWSIZE 5 on the system port, 6 on the
HARQ port) and never cross a 4 KB boundary. Every read burst is issued only when the space
for all of its beats is reserved, so RREADY never stalls a read. RREADY and BREADY are low
while reset is asserted and in the first cycle after it is released, because they are
driven from registers, and high from the second cycle on. The system port uses ARID 0 for
descriptor reads and ARID 1 for soft-bit reads, and AWID 0 for every write. The HARQ port
uses ID 0 on both channels. The block accepts responses in any legal AXI order but relies
on the ordering that AXI gives within one ID.

Clock and reset
---------------

The block has one clock and one reset domain. While ``i_rst_n`` is low the block drives
no AXI request valid, holds RREADY, BREADY and PREADY low and accepts no transfer. Reset
abandons every outstanding transaction on both AXI ports, so the memory subordinates must
be reset with the block. It returns every register to its reset value, empties every
queue, sets every ring's pointers to 0 and every HARQ slot to INVALID at generation 0.
Soft-buffer memory keeps its contents but is no longer trusted. The first APB access in
the cycle after reset is released completes normally. The HARQ unit sets its slot table in
the 256 cycles after reset is released, and a slot clear written in that time waits for it
(section Registers).

Rings and jobs
--------------

Each ring ``i`` is an array of ``RING_SIZE`` descriptors of 64 bytes at ``RING_BASE``.
Software writes descriptors at the tail and then writes the new tail index to
``RING_TAIL`` (the doorbell). The block fetches descriptors from its fetch pointer up to
the tail, at most four reads in flight, round robin over the enabled rings that have work
and queue space. A fetched job is parsed, range checked, split into code blocks and placed
in the priority queue of its ring.

The scheduler serves the highest ring number first (ring 3 highest), unless the head job
of a lower ring has waited more than ``AGE_LIMIT`` cycles since it was queued, in which case
the oldest such head goes first. All code blocks of a job are started, in order
``r = 0 .. C-1``, before the next job's first block. Jobs from one ring therefore
complete in ring order, and jobs from different rings complete in the order they were
scheduled.

A job completes when its output data, block status words and job header are written and
their write responses have arrived. ``RING_HEAD`` then advances past it, and the new head
index is written as a 32-bit word to ``RING_WB`` when write-back is enabled. A completion
counts towards the ring's interrupt only after the write response of the head write that
covers it (or, without head write-back, after the header's write response), so software
that takes the interrupt always finds the new head in memory.

Descriptor
----------

The descriptor is 64 bytes, little endian, 64-byte aligned. Reserved fields are ignored.
The soft-buffer format and scale occupy bits that were reserved before version 1.1 (see
``VERSION``), so software written for release 1.0 must write them as 0.

====== ====== ================= ===========================================================
Offset Bits   Field             Meaning
====== ====== ================= ===========================================================
0x00   15:0   tag               returned in the job header
0x00   23:16  harq_slot         HARQ process slot, 0 to 255
0x00   24     bg2               0 base graph 1, 1 base graph 2
0x00   25     new_data          1 for a new transport block (no combining)
0x00   26     harq_en           1 to read and write the soft buffer
0x00   27     et_en             1 for early termination
0x00   28     adapt_en          1 for adaptive normalization
0x04   23:0   tbs               transport block size ``A`` in bits
0x08   31:0   g                 rate-matched bits ``G`` for the whole transport block
0x0C   3:0    qm                modulation order 1, 2, 4, 6 or 8
0x0C   6:4    layers            layer count ``NL``, 1 to 4
0x0C   9:8    rv                redundancy version
0x0C   20:16  iter_limit        iteration limit ``T``, 1 to 31
0x0C   25:24  harq_fmt          soft-buffer format: 0 8-bit, 1 6-bit, 2 4-bit, 3 reserved
0x0C   30:28  harq_scale        soft-buffer scale ``k``, 0 to 4, for formats 1 and 2
0x10   31:0   tbs_lbrm          ``TBS_LBRM`` for limited-buffer rate matching, 0 disables
0x18   39:0   soft_addr         first soft bit, any byte alignment
0x20   39:0   out_addr          decoded bits, 32-byte aligned
0x28   39:0   status_addr       status record, 32-byte aligned
0x30   39:0   harq_addr         block 0's soft buffer, 64-byte aligned
0x38   63:0   norm              16 normalization factors, entry ``i`` in bits
                                ``4i+3:4i`` holding the factor minus one (1 to 16)
====== ====== ================= ===========================================================

Address bits 63:40 are ignored. A descriptor that breaks a rule of the decoder arithmetic
chapter, or an alignment above, completes with the descriptor-error status, is not
decoded and touches no HARQ state. ``harq_fmt = 3``, and ``harq_scale`` above 4 with
format 1 or 2, are such errors whether or not ``harq_en`` is set. Format 0 takes the scale
as 0 wherever the scale is used or recorded, whatever ``harq_scale`` holds.

Data in memory
--------------

Soft bits are 8-bit two's complement, one byte per rate-matched bit, a positive value
favouring bit 0. Block ``r`` starts at ``soft_addr + E_0 + ... + E_(r-1)``. A byte of
-128 is read as -127.

Soft buffers are stored in one of three formats, chosen per job by ``harq_fmt``. Each
position holds a ``b``-bit two's complement code, and the codes are grouped in storage
units of ``P`` positions in ``B`` beats of 64 bytes:

====== ===== ===== ===== ================
Format ``b`` ``P`` ``B`` Code range
====== ===== ===== ===== ================
0      8     64    1     -127 to 127
1      6     256   3     -31 to 31
2      4     128   1     -7 to 7
====== ===== ===== ===== ================

Block ``r``'s soft buffer occupies ``S = ceil(Ncb / P) * B * 64`` bytes from
``harq_addr + r * S``. Its reads and write-backs move ``ceil(Ncb / P) * B`` beats, its
storage beats. Unit ``u`` of the buffer starts at byte ``64 * B * u``. Position
``P * u + i`` occupies bits ``b * i`` to ``b * i + b - 1`` of the unit, where bit ``n``
of the unit is bit ``n mod 8`` of the unit's byte ``floor(n / 8)``, so the code's least
significant bit comes first. In format 0 byte ``k`` therefore holds position ``k``, as in
release 1.0. In format 1 positions 85 and 170 of each unit straddle a beat boundary
(bits 510 to 515 and 1020 to 1025).

Each position holds the compressed combined value of the decoder arithmetic chapter.
Filler positions hold the code of 127 (127 in format 0) and positions ``Ncb`` to the end
of the last unit hold 0.

Decoded bits ``a_0 .. a_(A-1)`` are written from ``out_addr``, most significant bit first,
so ``a_k`` is bit ``7 - (k mod 8)`` of byte ``floor(k / 8)``. Exactly ``A / 8`` bytes are
written. The transport-block CRC and every code-block CRC and filler bit are removed. The
bits are the final hard decisions whether or not the block passed.

Status record
-------------

The status record at ``status_addr`` holds a 32-byte job header at offset 0 and one 32-bit
word per code block at offset ``32 + 4r``. The block words are written as blocks complete
and the header is written last, only after the write responses for every output and block
word of the job have arrived. A descriptor-error job writes the header only, at
``status_addr`` with its low five bits taken as 0.

Block status word:

======= ============= ==========================================================
Bits    Field         Meaning
======= ============= ==========================================================
4:0     iterations    update iterations run, 0 for a block that was not decoded
8       pass          the block passed (decoder arithmetic chapter)
9       crc_ok        the CRC of the final hard decisions matched
10      syndrome_ok   every check satisfied in the final hard decisions
11      check_pass    the check pass after the limit ran and decided ``pass``
12      combined      stored soft bits were combined
13      restarted     a combining job found no matching soft buffer and started anew
                      (every block of the job)
14      aborted       the block was aborted
15      bus_err       an error response on a soft-bit read of this block
16      harq_rd_err   an error response on a HARQ read of this block
18      desc_err      always 0 in a block word
31:24   r             the block index
======= ============= ==========================================================

Job header:

====== ====== ============= ==========================================================
Offset Bits   Field         Meaning
====== ====== ============= ==========================================================
0x00   15:0   tag           the descriptor's tag
0x00   16     done          always 1
0x00   17     tb_pass       every block passed and the transport-block CRC matched
0x00   18     tb_crc_ok     the transport-block CRC matched
0x00   19     desc_err      descriptor error, nothing decoded
0x00   20     aborted       the job was aborted
0x00   21     bus_err       an error response on a soft-bit read or an output write
0x00   22     harq_rd_err   an error response on a HARQ read
0x00   23     restarted     the job started a new soft buffer although it combines
0x04   7:0    c             code blocks
0x04   15:8   passed        code blocks that passed
0x04   20:16  max_iter      largest iteration count of the job's blocks
0x08   15:0   ring_index    the descriptor's index in its ring
0x08   17:16  ring          the ring
0x0C   31:0   iter_sum      iterations summed over the job's blocks
0x10   7:0    harq_slot     the descriptor's slot
0x10   14:8   generation    the slot generation the job ran under
====== ====== ============= ==========================================================

``tb_crc_ok`` is the block's own CRC result when ``C = 1``. A descriptor-error job reports
``c`` and ``generation`` as 0, and a job without HARQ reports ``generation`` 0. The
remaining bytes of the header are written as 0.

HARQ soft buffer
----------------

The block keeps a table of 256 slots (``HARQ_SLOTS``). Each holds a generation number, a
record of the ``C``, ``Ncb``, format and scale of its soft buffer with a valid bit, a bitmap of the code
blocks whose soft bits are stored, and a state for software (EMPTY, HELD, DONE, INVALID). Every
combining decision is taken in one in-order stage of the HARQ unit, the read stage, which
every dispatched block of a HARQ-enabled job passes in dispatch order.

* When the first block of a job reaches the read stage, a new-data job, or a combining
  job whose slot has no valid record, a record with another ``C``, ``Ncb``, format or
  scale, or the state INVALID, increments the generation, clears the bitmap, writes the
  record and sets the state to HELD. A combining job that takes this path is restarted and combines nothing.
  Otherwise the generation is kept and the state set to HELD. The job runs under the
  resulting generation.
* A combining block waits at the read stage until no older write of an overlapping
  address range is active. It then combines when its bitmap bit is set, and reads its
  storage beats. Younger blocks wait behind it, so reads are issued in dispatch order.
* When a block finishes decoding, its write-back starts when no older read or write of an
  overlapping range is active. A job with ``C = 1`` whose block passed cancels its
  write-back instead. Every block of a job with ``C > 1`` is written back unless the job is
  aborted.
* A write-back applies its result when its last write response arrives, and only if its
  generation is still the slot's. When every response is OKAY it sets the block's bitmap
  bit, and any error response makes the slot INVALID. A cancel clears the bit under the
  same rule.
* At job end, when the job header is written, a job whose generation is still the slot's
  and whose slot is not INVALID sets the state to DONE if the transport block passed and
  HELD otherwise. Job ends go to the slot table ahead of every other slot operation, and
  a ``SLOT_INFO`` read whose access phase ends 7 cycles after the cycle in which the
  header's write response is taken shows the new state, however the write responses of
  either port are held or bunched, so it can follow ``RING_HEAD`` by a few cycles.
* INVALID clears the record valid bit and the bitmap. It holds until the next generation.
* An error response on a HARQ read gives 0 for the stored value of every position with any
  bit in that beat (64 positions in format 0, 128 in format 2, and in format 1 the 86
  positions that the beat touches, positions 85 and 170 of a unit included in both beats
  they straddle) and flags the block. It, and an error response on a soft-bit read of a block, make
  the slot INVALID when that block's last beat is combined, which is after the block has
  left the read stage, under the generation rule.
* An abort makes the slot INVALID once every dispatched block of the job has left the read
  stage and every write burst issued for the job has completed, under the generation
  rule. A dispatched first block still takes its generation at the read stage first. A
  job aborted before any of its blocks was dispatched leaves the slot untouched. Because a
  job's identifier is reused once its header is written, an abort still waiting for write
  bursts at that point takes effect at the job end, which gives the same final state.
  Section Abort gives the write-backs that an abort stops.

Because a new generation is taken at the read stage, in dispatch order, an older
combining block always decides before a younger job can clear the bitmap, and an older
write-back that retires after a younger job's new generation is dropped. A job that
changes a process's format or scale therefore restarts it and never reads the older
job's codes: when the older job's write-back is still in flight, the younger job's
write-back of an overlapping region is issued after it, so the buffer ends in the new
format, and the older retire is dropped. Two write-backs of
one region are issued in dispatch order. Regions of different slots may overlap by
software's choice of addresses, and the address compare keeps them ordered all the same.

A slot clear from software sets the state to EMPTY, increments the generation, and clears
the record and bitmap in one step, when it is applied (section Registers). Updates of jobs already past the read stage on that slot are
then dropped. A job that reaches the read stage after the clear finds no valid record, so it
takes a new generation, and a combining job restarts.
Software must not clear a slot more than 64 times (``JOB_SLOTS``, the number of jobs in
flight) while a job that uses it is in flight, because the generation counter could then
wrap.

Abort
-----

A write to ``ABORT`` names a ring and a descriptor index. A job is complete once its header
write has been issued, whether or not its response has arrived. An abort of a job that is
not yet fetched or already complete finds nothing. ``ABORT_STATUS.found`` then reads 0 and
nothing changes. After a ring is enabled again, an abort of that ring names only a job
fetched since that enable. A job fetched before it is not found by its index and completes
normally.

Otherwise ``found`` reads 1 and every block of the job whose result the output unit has not
yet accepted is reported as aborted. This includes a decoded block that waits at its core
to hand over its result. A core decoding one of these blocks stops at the next layer
boundary, and the slot becomes INVALID under the rules above. No write-back of the job starts once ``ABORT_STATUS.done`` reads 1, whether
or not its block is reported aborted, and one already under way completes. The job still
completes in order with ``aborted`` set in its header. Output
bytes after the byte that holds the first bit of the first aborted block are not written,
and that byte itself is unspecified.

Errors
------

============================================ ================================================
Case                                         Result
============================================ ================================================
descriptor field out of range                header with desc_err, nothing else written
reserved harq_fmt, or harq_scale above 4     header with desc_err, nothing else written
error response on a descriptor read          ring halted, RING_STATUS.desc_rd_err, interrupt
error response on a soft-bit read            block decoded from the bytes as returned,
                                             bus_err in block and header, slot INVALID
error response on a HARQ read                stored value 0 for every position with a
                                             bit in that beat, harq_rd_err, slot INVALID
error response on a HARQ write               slot INVALID, HARQ_ERR and interrupt (the job's
                                             status may already be written)
error response on an output, status or head  bus_err in the header where it is not yet
write                                        written, ring halted, RING_STATUS.wr_err,
                                             interrupt
doorbell tail not below RING_SIZE            write ignored, RING_STATUS.tail_err, interrupt
APB access to an unmapped address            PSLVERR, no effect
============================================ ================================================

A halted ring fetches no further descriptors. Jobs already fetched complete normally.
Disabling and re-enabling the ring clears the halt.

Registers
---------

Registers are 32 bits wide at word-aligned offsets. Reads of write-only fields return 0.
Partial writes use PSTRB. Every access completes with PREADY in the first cycle of its
access phase (no wait states), except a write to ``SLOT_CMD`` and a read of ``SLOT_INFO`` or
``SLOT_RECORD``, which can take wait states. A read returns the register as it stands in the
access's setup phase, except ``SLOT_INFO`` and ``SLOT_RECORD``, which show the selected slot
as the HARQ unit reports it in the last cycle of the access phase. A write takes effect at
the end of its access phase, so a read of a read-write register in the next transfer sees
the written value.

A slot clear is applied in a cycle in which the HARQ unit's slot table has no other
operation to take, and none is taken in the 256 cycles after reset. At most four clears wait
to be applied. A write to ``SLOT_CMD`` waits while four do, and a read of ``SLOT_INFO`` or
``SLOT_RECORD`` waits until every clear written before it has been applied, so no clear is
lost and a read that follows a clear shows it. With no job in flight and the slot table set,
a read right after a ``SLOT_CMD`` write waits 6 cycles.

Global registers:

====== ============ ====== ============================================================
Offset Name         Access Fields
====== ============ ====== ============================================================
0x000  ID           RO     0x4254_4C44
0x004  VERSION      RO     0x0001_0001, [31:16] major, [15:0] minor (1.1, soft-buffer
                           formats)
0x008  CTRL         RW     [0] enable, descriptors are fetched while set (reset 0)
0x00C  STATUS       RO     [0] idle (no job in flight), [7:4] ring halted
0x010  AGE_LIMIT    RW     [31:0] cycles a lower ring's head may wait (reset 4096)
0x014  IRQ_STATUS   W1C    [3:0] ring completion, [7:4] ring error, [8] HARQ write error
0x018  IRQ_ENABLE   RW     same bits as IRQ_STATUS (reset 0)
0x01C  HARQ_ERR     W1C    [0] HARQ write error seen, [15:8] slot of the first one
0x020  ABORT        WO     [15:0] descriptor index, [17:16] ring, [31] start
0x024  ABORT_STATUS RO     [0] busy, [1] found, [2] done
0x028  SLOT_SEL     RW     [7:0] HARQ slot shown by SLOT_INFO and SLOT_RECORD
0x02C  SLOT_INFO    RO     [1:0] state, [14:8] generation, [16] record valid
0x030  SLOT_RECORD  RO     [7:0] record C, [9:8] record format, [14:12] record scale,
                           [30:16] record Ncb
0x034  SLOT_CMD     WO     [0] clear the selected slot
0x038  CNT_CTRL     WO     [0] clear every counter
0x03C  PACK_CTRL    RW     [0] enable packing (reset 1), [5:4] most slots in a pack as
                           log2 (0 to 3 for 1, 2, 4 and 8, reset 3)
====== ============ ====== ============================================================

``o_irq`` is driven from a register. It is high in the cycle after any bit of
``IRQ_STATUS & IRQ_ENABLE`` is set, and low in the cycle after the last such bit is
cleared. Slot states are encoded as EMPTY 0, HELD 1, DONE 2 and INVALID 3.

Per-core counters at ``0x080 + 0x10 * core``, wrapping, cleared by ``CNT_CTRL``:

====== ============ ====== ============================================================
Offset Name         Access Fields
====== ============ ====== ============================================================
+0x0   BUSY_CYCLES  RO     cycles in which the core was decoding a pack
+0x4   ITERATIONS   RO     update iterations of the core's packs, each counted as it ends
+0x8   BLOCKS       RO     blocks finished
+0xC   PACKS        RO     packs started
====== ============ ====== ============================================================

Per-ring registers at ``0x100 + 0x40 * ring``:

====== ============ ====== ============================================================
Offset Name         Access Fields
====== ============ ====== ============================================================
+0x00  RING_BASE_LO RW     [31:6] base address bits 31:6
+0x04  RING_BASE_HI RW     [7:0] base address bits 39:32
+0x08  RING_SIZE    RW     [15:0] descriptors in the ring, 1 to 65535
+0x0C  RING_TAIL    RW     [15:0] tail index, the doorbell
+0x10  RING_HEAD    RO     [15:0] index of the oldest job fetched since the ring was
                           enabled that is not yet complete
+0x14  RING_WB_LO   RW     [31:2] head write-back address bits 31:2
+0x18  RING_WB_HI   RW     [7:0] head write-back address bits 39:32
+0x1C  RING_CTRL    RW     [0] enable, [1] head write-back enable
+0x20  RING_STATUS  W1C    [0] halted (RO), [1] tail_err, [2] desc_rd_err, [3] wr_err
+0x24  IRQ_COUNT    RW     [7:0] completions per interrupt, 0 and 1 both mean every one
+0x28  IRQ_TIMER    RW     [31:0] cycles from the first pending completion to an
                           interrupt, 0 disables the timer
====== ============ ====== ============================================================

Setting ``RING_CTRL.enable`` from 0 to 1 sets the ring's tail, head and fetch pointer to
0 and clears the halt. ``RING_BASE``, ``RING_SIZE`` and ``RING_WB`` must only be changed
while the ring is disabled. Clearing ``enable`` stops fetching. Jobs already fetched
complete normally, and they still do after the ring is enabled again. Such a job writes its
output, block status and header, but moves neither ``RING_HEAD`` nor the head write-back and
is not counted towards the ring's interrupt, which follow only the jobs fetched since the
last enable. An error response on one of its writes still sets ``wr_err``, halts the ring
and sets its error bit of ``IRQ_STATUS``. A head write issued up to the cycle of the enable
still writes the earlier head, and the new period's first head write follows it. A ring completion bit of ``IRQ_STATUS`` is set when the count of
completions not yet signalled reaches ``IRQ_COUNT``, or when ``IRQ_TIMER`` cycles have
passed since the first of them. Setting the bit resets that count and the timer. The count
is compared as completions are added, so a lower ``IRQ_COUNT`` takes effect at the next
completion.

Code-block packing
------------------

A core can decode several small code blocks of one base graph at once, each in its own
group of lanes. Packing is invisible in every output: the decoded bits, the block status
words, the iterations used, the job header and the HARQ soft buffer of every block are the
same whether the block is decoded alone or in a pack with any other blocks, and the same
for every value of ``PACK_CTRL``. Only the timing changes. Blocks of a pack decode side by
side, so a block can complete later than it would alone, while it waits for the pack to
close or for its pack's core, and a stream of small blocks completes far sooner. Completion
order is by dispatch as before.

``PACK_CTRL`` is read when a pack opens, so a write takes effect from the next pack. With
``enable`` clear every pack holds one block. A pack holds at most ``2 ** max_log`` blocks,
and fewer when its first block's lifting size needs more lanes (at most 8 for Zc up to 48,
4 up to 96 and 2 up to 192). ``PACKS`` counts packs as they start, ``BLOCKS`` counts
blocks, and ``BUSY_CYCLES`` and ``ITERATIONS`` count the cycles and update iterations of
packs, so one iteration of a pack of eight blocks counts once.

Where requests meet
-------------------

================================================ ==========================================
Requests                                         Outcome
================================================ ==========================================
doorbell write and a fetch of the same ring in   the fetch sees the old or the new tail, the
one cycle                                        new one from the next cycle on
ABORT for a job that completes in that cycle     found reads 0, the job completes normally
two ABORT writes while busy                      the second is ignored, busy stays set
slot clear and a write-back retire on that slot  the clear wins, the retire is dropped
in one cycle
slot clear and a read-stage decision on that     the decision sees the slot before the clear
slot in one cycle
job end and a write-back error on its slot in    INVALID wins
one cycle
HARQ regions of two jobs that overlap            accesses ordered by dispatch, as above
a job that changes a process's format or scale   the younger job restarts, its write-back
while the older write-back is in flight          follows the older one, whose retire is
                                                 dropped
output or status regions of two jobs that        contents free, because a younger job's data
overlap                                          may be written before an older job's header
two cores finishing in one cycle                 order free, the output order is by dispatch
APB write to a counter's CNT_CTRL and a count    the clear wins
in one cycle
completion and IRQ_STATUS write of 1 to the same the new completion is counted after the
bit in one cycle                                 clear
HARQ write error and a HARQ_ERR write of 1 to    the new error is kept, with its slot
bit 0 in one cycle
================================================ ==========================================
