bt_enc_csr
==========

``bt_enc_csr`` is the encoder's APB4 subordinate. It holds the register map of the Encoder
interface chapter, drives the ring configuration of ``bt_enc_jobq``, keeps each ring's head,
requests the head writes that ``bt_enc_out`` performs, coalesces completions into the
interrupt and counts the data path's activity. Every function it shares with the decoder
comes from the decoder's modules, so both blocks follow the same register rules.

Submodules
----------

================= ==========================================================================
Module            Function
================= ==========================================================================
``bt_enc_csr``    encoder parameters, interrupt events, ring and counter instances
``bt_csr_regs``   APB decode and access rules, global registers, interrupt status and
                  enable, the level interrupt, the abort command and the counter clear
``bt_csr_ring``   four instances: ring registers, head pointer, halt, head write state,
                  interrupt count and timer
``bt_csr_hwb``    head-write request register shared by the rings, response routing
``bt_csr_count``  one group of three counters
================= ==========================================================================

``bt_csr_regs`` is built with the encoder's ID (0x4254_454E), ``IRQ_BITS`` of 8 and one
counter group. Its ``GLOBAL_MAP`` of 0x437F maps ID, VERSION, CTRL, STATUS, AGE_LIMIT,
IRQ_STATUS, IRQ_ENABLE, ABORT, ABORT_STATUS and CNT_CTRL. The decoder's HARQ offsets (0x01C
and 0x028 to 0x034) are therefore unmapped, as are the counter words from 0x08C on.

APB access
----------

Every access completes in its access phase. PADDR is decoded in every cycle and the decode
is registered, so a write uses the decode of its setup phase, and PADDR must not change
between the two phases. Read data and PSLVERR are registered in the setup phase, so a read
returns the register values of that cycle. PREADY is a register that is low in reset and in
the first cycle after reset is released, which is the earliest setup phase, and the encoder
top also gates it with the reset. An access is mapped when PADDR is word aligned and names a
register of the map. Every other access completes with PSLVERR, reads 0 and has no effect.
Writes merge PWDATA into the register by PSTRB, writes to read-only registers have no
effect, and unlisted bits read 0.

Reset values are 0 except ``AGE_LIMIT`` (4096), ``ID``, ``VERSION`` and ``STATUS.idle``,
which follows ``i_idle`` from ``bt_enc_jobq``.

Rings
-----

A doorbell write to ``RING_TAIL`` is taken when the merged value is below ``RING_SIZE``.
Otherwise the tail is kept, ``RING_STATUS.tail_err`` is set and the ring's error bit of
``IRQ_STATUS`` is raised. The ring is not halted. Setting ``RING_CTRL.enable`` from 0 to 1
sets the tail and head to 0, clears the halt and the ring's pending completions, and pulses
``o_ring_restart`` in the next cycle. A descriptor read error (``i_desc_rd_err_valid``), an
error response on one of the ring's output or header writes (``i_wr_err_valid``) and an
error response on its head write each set their ``RING_STATUS`` bit, halt the ring and
raise its error bit. The halt stays until the next enable.

Each completion (``i_job_done_valid``, in ring order) advances ``RING_HEAD`` by one, to 0
after ``RING_SIZE - 1``. Only the ring of ``i_job_done`` is used. A completion of a job
fetched before the ring's last enable moves neither the head nor its write-back and is not
counted towards the interrupt. The rings tell those jobs apart by counting the descriptor
reads and jobs of the job queue (``i_read_*``), as the decoder's register unit does
(``bt_csr`` chapter, section Rings). A job identifier of the encoder returns when the
header is issued, before the completion, so a ring can have up to ``ENC_JOB_SLOTS +
JOB_SLOTS`` (80) jobs counted, which sizes its counts.

Head write-back and interrupts
------------------------------

With ``RING_CTRL`` bit 1 set, a ring has at most one head write in flight. Completions that
arrive meanwhile are counted as unwritten, and when the write returns one new write of the
current head covers all of them. ``bt_csr_hwb`` loads one request at a time from the rings
that have unwritten completions and no write in flight, in turn, and holds it until
``i_hwb_ready``. The write is the head index as one 32-bit word at ``RING_WB``. Responses
(``i_hwb_done_valid``) return in request order.

Completions count towards a ring's interrupt once the response of the head write that covers
them has arrived, an error response included, or as they arrive when write-back is
disabled. The count is registered. The ring's completion bit of ``IRQ_STATUS`` is set when
the count reaches ``IRQ_COUNT`` (0 and 1 both mean every completion), or when the count is
nonzero and ``IRQ_TIMER`` cycles have passed since it left 0. Setting the bit clears the
count and the timer. A write of 1 to an ``IRQ_STATUS`` bit in the cycle an event sets it
leaves the bit set. ``o_irq`` is registered and rises one cycle after
``IRQ_STATUS & IRQ_ENABLE`` becomes nonzero.

================= ======== =========================================================
``IRQ_STATUS``    Bits     Event
================= ======== =========================================================
ring completion   3:0      coalesced completions of the ring
ring error        7:4      tail error, descriptor read error, write error of the ring
================= ======== =========================================================

Abort and counters
------------------

A write to ``ABORT`` with bit 31 set while ``ABORT_STATUS.busy`` is clear stores the ring and
index, sets busy, clears found and done, and pulses ``o_abort_req_valid`` in the next cycle.
A write while busy is ignored. ``i_abort_rsp_valid`` clears busy, sets done and loads found.

The counters wrap at 32 bits. ``BUSY_CYCLES`` counts the cycles with ``i_busy`` set, ``JOBS``
the pulses of ``i_job_pulse`` and ``BLOCKS`` those of ``i_block_pulse``. A write of 1 to
``CNT_CTRL`` bit 0 clears all three, and a count in that cycle is lost. The clear reaches
the counters a cycle later, and a read whose setup phase falls in that cycle returns 0.

The C header ``sw/bt_enc_regs.h`` gives every offset with the shift and mask of every field.

Ports
-----

====================== ====== ============= ===============================================
Port                   Dir    Width         Description
====================== ====== ============= ===============================================
i_clk, i_rst_n         in     1             clock, synchronous reset (active low)
i_apb_*                in                   APB4 request, ``i_apb_pprot`` ignored
o_apb_pready           out    1
o_apb_prdata           out    32
o_apb_pslverr          out    1
o_enable               out    1             ``CTRL.enable``
o_age_limit            out    32
o_ring_enable          out    4
o_ring_restart         out    4             one-cycle pulse after an enable rises
o_ring_base            out    4 x 40
o_ring_size            out    4 x 16
o_ring_tail            out    4 x 16
o_ring_halted          out    4
i_desc_rd_err_valid    in     1             descriptor read error
i_desc_rd_err_ring     in     2
i_idle                 in     1             no job in flight
i_read_start           in     4             a descriptor read of the ring started
i_read_job             in     4             a read of the ring became a job
i_read_drop            in     4             a read of the ring was dropped
o_abort_req_valid      out    1             one-cycle pulse
o_abort_req_ring       out    2
o_abort_req_index      out    16
i_abort_rsp_valid      in     1
i_abort_rsp_found      in     1
i_job_done_valid       in     1             job completion, only the ring is used
i_job_done             in     job_done_t
i_wr_err_valid         in     1             error response on a job's write
i_wr_err_ring          in     2
o_hwb_valid            out    1             head write request
i_hwb_ready            in     1
o_hwb_addr             out    40
o_hwb_data             out    32
i_hwb_done_valid       in     1             its response
i_hwb_done_err         in     1
i_busy                 in     1             a block is in the data path
i_block_pulse          in     1             a block's last bit reached the output unit
i_job_pulse            in     1             a job completed
o_irq                  out    1
====================== ====== ============= ===============================================

Timing
------

``make synth-enc_csr`` builds the unit in 7,218 cells, 1,437 of them registers. At the slow
corner the estimate of synthesis leaves 336 ps and the netlist's timing with fan-out wire
loads 259 ps, and the netlist meets setup at WC by 397 ps. The estimate is set by a head
write's response on its way to a ring's completion count (``counted_r``) through 21 cells,
most of them the ripple chain of ``bt_csr_ring`` that sums the covered and unwritten
completions, and the wire-load figure by a write's byte strobes on their way to a ring's
count of unwritten completions.

``make equiv-run EQUIV_UNIT=enc_csr`` proves the netlist equal to the RTL. ``make pnr-run
PNR_UNIT=enc_csr`` lays the unit out clean in 8,338 cells on a core of 2,172 µm², with setup
slack of 438 ps at WC and 941 ps at BC and hold slack of 40 ps and 20 ps, and ``make
equiv-routed EQUIV_ROUTED_UNITS=enc_csr`` proves the routed netlist equal to the RTL. After
reset from unknown state every output of the netlist is known (``make gate-reset-run
GATE_UNIT=enc_csr``).

Verification
------------

The unit bench ``dv/unit/enc_csr`` (``python3 -m pytest -n 2 dv/unit/enc_csr``) drives the
APB port with the ``cocotbext-apb`` master and every other port from a testbench peer that
plays the job queue, the output unit and the head-write path. Its expected values are the
register tables of the interface chapter and the peer's own count of the events it drove.
The peer gives every completion a descriptor read that became a job, and checks every head
write against its model of the ring's periods and head.

============================= ===============================================================
Test                          Checks
============================= ===============================================================
test_reset_values             every register's reset value, ``STATUS.idle`` following
                              ``i_idle``
test_access_types             read-write registers at 0, all ones and a random value, partial
                              writes, read-only and write-only registers, W1C of
                              ``RING_STATUS`` and ``IRQ_STATUS``
test_pslverr                  PSLVERR, read data 0 and no effect at the decoder's HARQ
                              offsets, the unused counter words, gaps and unaligned addresses
test_doorbell_range           tail below, at and above the size on every ring, the interrupt
                              and its clear
test_coalescing_count         ``IRQ_COUNT`` on every ring, head wrap, ``IRQ_COUNT`` 0, a
                              completion meeting a clear of its bit
test_coalescing_timer         ``IRQ_TIMER`` on every ring, within two cycles
test_head_write_back          head writes of all four rings with 300-cycle responses and
                              random ready, each interrupt after its covering response, a
                              failing head write
test_ring_enable_and_errors   descriptor read and write errors, halt, restart pulse, re-enable
test_abort_command            request, busy, ignored second write, found and not found
test_counters                 the three counters under random pulses, clears under counting
test_reset_mid_traffic        reset with completions, head writes and counts in flight, every
                              register back to reset, the rings usable again
test_first_cycle_after_reset  writes, a read and an unmapped access in the first cycle after
                              reset
test_ring_periods             completions around two re-enables of every ring with reads and
                              jobs of earlier periods in flight, ``RING_HEAD``, head writes and
                              the completion bit against the ring model, an earlier job's write
                              error
test_head_write_at_enable     an earlier completion swept across the enable with the head
                              write-back kept on, counted for neither period
============================= ===============================================================

``dv/unit/regs/test_enc_regs_header.py`` compiles ``sw/bt_enc_regs.h`` and compares its
offsets, shifts, masks and values with the register tables of the two interface chapters.
