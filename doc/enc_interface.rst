Encoder interface
=================

``bt_enc_top`` is the downlink companion of the decoder. It encodes 5G NR shared-channel
transport blocks for the scrambler. Software places one 64-byte descriptor per transport
block in one of four rings in system memory and writes the ring's tail register. The
encoder fetches the descriptor, reads the transport block, attaches its CRC, segments it
into code blocks, LDPC-encodes and rate-matches every block, and writes the concatenated
rate-matched bits, a job header and the ring head back to system memory. It has its own
file list (``rtl/bt_enc_top.f``), ports and register map, and shares no state with the
decoder.

The coding chain is that of 3GPP TS 38.212 ("Multiplexing and channel coding"), sections
7.2.1 to 7.2.6 for the downlink shared channel, which use the procedures of sections 5.1,
5.2.2, 5.3.2, 5.4.2 and 5.5. Every job parameter is derived exactly as the Decoder
arithmetic chapter (section Job parameters) gives it. Where this chapter and the standard
could be read two ways, this chapter decides.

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
o_sys_ar*                 out          read address: arid (4), araddr (40), arlen (8),
                                       arsize (3), arburst (2), arvalid
i_sys_arready             in     1
i_sys_r*                  in           rid (4), rdata (256), rresp (2), rlast, rvalid
o_sys_rready              out    1
o_sys_aw*                 out          awid (4), awaddr (40), awlen, awsize, awburst, awvalid
i_sys_awready             in     1
o_sys_w*                  out          wdata (256), wstrb (32), wlast, wvalid
i_sys_wready              in     1
i_sys_b*                  in           bid (4), bresp (2), bvalid
o_sys_bready              out    1
o_irq                     out    1     interrupt, level, active high
========================= ====== ===== =====================================================

Bursts are INCR with the full data width (ARSIZE and AWSIZE 5) and never cross a 4 KB
boundary. Every read burst is issued only when the space for all of its beats is reserved,
so RREADY never stalls a read. RREADY and BREADY are low while reset is asserted and in the
first cycle after it is released, because they are driven from registers. The encoder uses
ARID 0 for descriptor reads, ARID 1 for transport-block reads and AWID 0 for every write.
It accepts responses in any legal AXI order but relies on the ordering that AXI gives
within one ID.

Clock and reset
---------------

The encoder has one clock and one reset domain. While ``i_rst_n`` is low it drives no AXI
request valid, holds RREADY, BREADY and PREADY low and accepts no transfer. Reset abandons
every outstanding transaction, so the memory subordinate must be reset with the encoder.
It returns every register to its reset value, empties every queue and buffer and sets every
ring's pointers to 0. The first APB access in the cycle after reset is released completes
normally, and a doorbell written then is taken.

Rings and jobs
--------------

Rings, doorbells, descriptor fetch, the priority queues with aging and the ring head
write-back follow the decoder's rules (Interface chapter, section Rings and jobs), with
jobs in place of code blocks: the encoder works on one job at a time, in the order the
scheduler picks them, and the blocks of a job in order ``r = 0 .. C-1``. Jobs therefore
complete in the order they were scheduled, and jobs of one ring in ring order.

A job completes when its output bytes and its job header are written and their write
responses have arrived. The header is issued only after the write response of the job's
last output burst. ``RING_HEAD`` then advances past the job and, when write-back is
enabled, the new head index is written as a 32-bit word to ``RING_WB``. A completion counts
towards the ring's interrupt only after the write response of the head write that covers
it, or of the header without head write-back.

Descriptor
----------

The descriptor is 64 bytes, little endian, 64-byte aligned. It keeps the decoder's offsets
for every field the two share. Reserved fields are ignored.

====== ====== ================= ===========================================================
Offset Bits   Field             Meaning
====== ====== ================= ===========================================================
0x00   15:0   tag               returned in the job header
0x00   24     bg2               0 base graph 1, 1 base graph 2
0x04   23:0   tbs               transport block size ``A`` in bits
0x08   31:0   g                 rate-matched bits ``G`` for the whole transport block
0x0C   3:0    qm                modulation order 1, 2, 4, 6 or 8
0x0C   6:4    layers            layer count ``NL``, 1 to 4
0x0C   9:8    rv                redundancy version
0x10   31:0   tbs_lbrm          ``TBS_LBRM`` for limited-buffer rate matching, 0 disables
0x18   39:0   in_addr           first byte of the transport block, any byte alignment
0x20   39:0   out_addr          rate-matched bits, 32-byte aligned
0x28   39:0   status_addr       job header, 32-byte aligned
====== ====== ================= ===========================================================

Address bits 63:40 are ignored. A descriptor is rejected with ``desc_err`` under the rules
of the Decoder arithmetic chapter (section Job parameters), except the rules on the
iteration limit and the soft-buffer format, which the encoder does not have. ``G`` at or above 2^26 and an
``out_addr`` or ``status_addr`` that is not 32-byte aligned are rejected as well. A
rejected job reads nothing and writes only its header, at ``status_addr`` with its low five
bits taken as 0.

Encoding
--------

The transport block ``a_0 .. a_(A-1)`` gets the CRC of its size (CRC24A for ``A > 3824``,
otherwise CRC16) appended. The result ``b_0 .. b_(B-1)`` is split into ``C`` code blocks
of ``K' - L`` bits each, in order, and each block gets CRC24B when ``C > 1`` (``L = 24``,
otherwise ``L = 0``). Bits ``K'`` to ``K - 1`` of every block are filler bits, taken as 0
for encoding.

Each block ``c_0 .. c_(K-1)`` is encoded by the base graph of the job at lifting size
``Zc`` with the shift set ``iLS``, to the codeword whose parity part satisfies every check
of the base graph (38.212 section 5.3.2). The circular buffer is
``d_k = c_(k + 2 Zc)`` for ``0 <= k < N``, taking bits of the codeword from column 2 on.
Its filler positions are ``K' - 2 Zc`` to ``K - 2 Zc - 1``.

Block ``r`` selects ``E_r`` bits from the buffer (38.212 section 5.4.2.1). Starting at
``k0``, the positions ``k0, k0 + 1, ...`` are read in order modulo ``Ncb``, filler
positions are skipped, and each other position gives the next bit ``e_j``. When ``E_r``
exceeds ``Ncb - F`` the selection wraps and repeats positions. The bits are then
interleaved by rows (38.212 section 5.4.2.2): with ``R = E_r / Qm``,
``f_(i + j Qm) = e_(i R + j)`` for ``0 <= i < Qm`` and ``0 <= j < R``. The blocks' outputs
are concatenated in order into ``g_0 .. g_(G-1)``, block ``r`` from bit
``E_0 + ... + E_(r-1)`` on (38.212 section 5.5).

Data in memory
--------------

The transport block is ``A / 8`` bytes from ``in_addr``. Bit ``a_k`` is bit
``7 - (k mod 8)`` of byte ``floor(k / 8)``, the decoder's order for decoded bits. The data of
a read beat that ends with an error response are encoded as they arrive.

The output is ``g_0 .. g_(G-1)`` in the same bit order from ``out_addr``. Exactly
``ceil(G / 8)`` bytes are written, and the bits past ``g_(G-1)`` in the last byte are 0.

Job header
----------

The status record is a 32-byte job header at ``status_addr``, written after every output
write response of the job has arrived. It keeps the decoder's offsets for every field the
two share. Fields not listed are written as 0.

====== ====== ============= ==========================================================
Offset Bits   Field         Meaning
====== ====== ============= ==========================================================
0x00   15:0   tag           the descriptor's tag
0x00   16     done          always 1
0x00   19     desc_err      descriptor error, nothing read or encoded
0x00   20     aborted       an abort found the job
0x00   21     bus_err       an error response on a transport-block read or an output
                            write of the job
0x04   7:0    c             code blocks, 0 for a descriptor error
0x08   15:0   ring_index    the descriptor's index in its ring
0x08   17:16  ring          the ring
====== ====== ============= ==========================================================

Abort
-----

A write to ``ABORT`` names a ring and a descriptor index. A job is complete once its header
write has been issued, whether or not its response has arrived. An abort of a job that is
not yet fetched or already complete finds nothing. ``ABORT_STATUS.found`` then reads 0 and
nothing changes. After a ring is enabled again, an abort of that ring names only a job
fetched since that enable. A job fetched before it is not found by its index and completes
normally.

Otherwise ``found`` reads 1 and the job's header is written in order with ``aborted`` set.
A found job whose first block has not started segmentation writes only its header. A job
in progress stops at the next block boundary of each stage, so some of its first blocks
may still be written and the rest are dropped. Its output bytes before the byte that holds
the first bit of the first dropped block are written as the model gives them, that byte
itself is unspecified, and no later byte of the job is written. When no block was dropped
the output is complete. The whole transport block of a job whose read was issued is still
read, aborted or not, and the next job is encoded from its own bytes.

Errors
------

============================================ ================================================
Case                                         Result
============================================ ================================================
descriptor field out of range                header with desc_err, nothing else written
error response on a descriptor read          ring halted, RING_STATUS.desc_rd_err, interrupt
error response on a transport-block read     job encoded from the bytes as returned, bus_err
                                             in the header
error response on an output, header or head  bus_err in the header where it is not yet
write                                        written, ring halted, RING_STATUS.wr_err,
                                             interrupt
doorbell tail not below RING_SIZE            write ignored, RING_STATUS.tail_err, interrupt
APB access to an unmapped address            PSLVERR, no effect
============================================ ================================================

A halted ring fetches no further descriptors. Jobs already fetched complete normally.
Disabling and re-enabling the ring clears the halt. A job fetched before the ring was last
enabled writes its output and header but moves neither ``RING_HEAD`` nor the head
write-back and is not counted towards the ring's interrupt. An error response on one of its
writes still sets ``wr_err``, halts the ring and sets its error bit of ``IRQ_STATUS``.

Registers
---------

The register rules of the decoder apply (Interface chapter, section Registers): 32-bit
registers at word offsets, PSTRB for partial writes, no wait states, reads of write-only
fields return 0, and a write takes effect at the end of its access phase. Reserved bits read
0 and ignore writes. Every register resets to 0 unless its table gives another value, so a
doorbell in the first cycle after reset finds ``RING_SIZE`` at 0 and sets ``tail_err``.
Every offset not listed below is unmapped and answers with PSLVERR.

Global registers:

====== ============ ====== ============================================================
Offset Name         Access Fields
====== ============ ====== ============================================================
0x000  ID           RO     0x4254_454E
0x004  VERSION      RO     0x0001_0000, [31:16] major, [15:0] minor
0x008  CTRL         RW     [0] enable, descriptors are fetched while set (reset 0)
0x00C  STATUS       RO     [0] idle (no job in flight), [7:4] ring halted
0x010  AGE_LIMIT    RW     [31:0] cycles a lower ring's head may wait (reset 4096)
0x014  IRQ_STATUS   W1C    [3:0] ring completion, [7:4] ring error
0x018  IRQ_ENABLE   RW     same bits as IRQ_STATUS (reset 0)
0x020  ABORT        WO     [15:0] descriptor index, [17:16] ring, [31] start
0x024  ABORT_STATUS RO     [0] busy, [1] found, [2] done
0x038  CNT_CTRL     WO     [0] clear every counter
0x080  BUSY_CYCLES  RO     cycles in which a code block was in the data path
0x084  JOBS         RO     jobs completed
0x088  BLOCKS       RO     code blocks whose last bit reached the output unit
====== ============ ====== ============================================================

``o_irq`` is driven from a register. It is high in the cycle after any bit of
``IRQ_STATUS & IRQ_ENABLE`` is set, and low in the cycle after the last such bit is
cleared. The counters wrap and are cleared by ``CNT_CTRL``. A job counts in ``JOBS`` when
the write response of its header arrives. A dropped block does not count in ``BLOCKS``.

Per-ring registers at ``0x100 + 0x40 * ring`` are those of the decoder, with the same
offsets, fields and rules (Interface chapter, section Registers): ``RING_BASE_LO``,
``RING_BASE_HI``, ``RING_SIZE``, ``RING_TAIL``, ``RING_HEAD``, ``RING_WB_LO``,
``RING_WB_HI``, ``RING_CTRL``, ``RING_STATUS``, ``IRQ_COUNT`` and ``IRQ_TIMER``.

Where requests meet
-------------------

================================================ ==========================================
Requests                                         Outcome
================================================ ==========================================
doorbell write and a fetch of the same ring in   the fetch sees the old or the new tail, the
one cycle                                        new one from the next cycle on
ABORT for a job whose header is issued in that   found reads 0, the job completes normally
cycle
two ABORT writes while busy                      the second is ignored, busy stays set
abort and the end of a block at one stage        the block is written or dropped, either is
                                                 allowed, and later blocks are dropped
output or status regions of two jobs that        contents free, because a younger job's data
overlap                                          may be written before an older job's header
input region that overlaps a pending job's       contents free, because the read may be
output or status region                          issued before the older write
APB write to CNT_CTRL and a count in one cycle   the clear wins
completion and IRQ_STATUS write of 1 to the same the new completion is counted after the
bit in one cycle                                 clear
================================================ ==========================================
