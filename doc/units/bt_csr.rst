bt_csr
======

``bt_csr`` is the APB4 subordinate that holds the register map of the interface chapter.
It drives the ring configuration of ``bt_jobq``, keeps each ring's head, requests the head
writes that ``bt_out`` performs, coalesces completions into interrupts, and counts the
cores' activity.

Submodules
----------

================= ==========================================================================
Module            Function
================= ==========================================================================
``bt_csr``        HARQ registers and slot commands, ring and counter instances
``bt_csr_regs``   APB decode and access rules, global registers, interrupt status and
                  enable, the level interrupt, the abort command and the counter clear
``bt_csr_ring``   one per ring: ring registers, head pointer, halt, head write state,
                  interrupt count and timer
``bt_csr_hwb``    head-write request register shared by the rings, response routing
``bt_csr_count``  busy, iteration, block and pack counters per core
================= ==========================================================================

APB access
----------

Every access completes in the first cycle of its access phase, except the slot accesses
below. PADDR is decoded in every cycle and the decode is registered, so a write uses the
decode of its setup phase, and PADDR must not change until the transfer ends. Read data and
PSLVERR are registered in the setup phase (PSEL high, PENABLE low), so a read returns the
register values of that cycle. The exception is ``SLOT_INFO`` and ``SLOT_RECORD``, whose
fields are taken from ``i_slot_*`` in the last cycle of the access phase. PREADY is low in
reset and in the first cycle after reset is released, which is the earliest setup phase,
and in a cycle in which the enclosing unit holds the access (``i_hold`` of
``bt_csr_regs``). A held access has no effect until the cycle PREADY is high. An access is mapped when PADDR is word
aligned and names a register of the map, and every other access completes with PSLVERR,
reads 0 and has no effect. Writes merge PWDATA into the register by PSTRB, and a write to
a read-only register has no effect. Unlisted bits read 0.

Reset values are 0 except ``AGE_LIMIT`` (4096), ``PACK_CTRL`` (0x31), ``ID`` and
``VERSION``. ``STATUS.idle``
follows ``i_idle`` from ``bt_jobq``, and ``SLOT_INFO`` and ``SLOT_RECORD`` show the slot
inputs of ``bt_harq``.

Rings
-----

A doorbell write to ``RING_TAIL`` is taken when the merged value is below ``RING_SIZE``.
Otherwise the tail is kept, ``RING_STATUS.tail_err`` is set and the ring's error bit of
``IRQ_STATUS`` is raised. Setting ``RING_CTRL.enable`` from 0 to 1 sets the tail and head
to 0, clears the halt, clears the pending completions of the ring, and pulses
``o_ring_restart`` in the next cycle so that ``bt_jobq`` resets its fetch pointer and drops
the ring's reads still in flight. A
descriptor read error, an error response on one of the ring's output writes, and an error
response on its head write each set their ``RING_STATUS`` bit, halt the ring and raise the
ring's error bit. The halt stays until the next enable.

The doorbell's compare is made in every cycle on PWDATA and PSTRB merged into the current
tail, and the access phase uses the result of the cycle before it, its setup phase, so the
write data does not pass the compare on its way to the tail. This relies on the APB rule
that PWDATA and PSTRB hold from the setup phase to the end of the transfer, and on the tail
and size changing only in the access phase of a write.

Each completion (``i_job_done_valid``, in ring order) advances ``RING_HEAD`` by one, to 0
after ``RING_SIZE - 1``, unless the job was fetched before the ring's last enable.

To tell those jobs apart, each ring counts its descriptor reads in flight, from their start
(``i_read_start``) until they become a job (``i_read_job``) or are dropped
(``i_read_drop``), and its jobs in flight, from ``i_read_job`` until their completion. At an
enable these counts, with the events of that cycle, are kept as the earlier period's. Reads
leave ``bt_jobq`` in the order they started and a ring's jobs complete in ring order, so
the next read ends and the next completions after the enable are the earlier period's,
until its counts reach 0. A completion of the earlier period, and one in the cycle of the
enable, moves neither the head nor the head write state and is not counted towards the
interrupt. Its write errors set ``wr_err`` and halt the ring as any other. The read events
come from ``bt_jobq`` through a register, so none of a new period arrives before the third
cycle after the enable, and none of the old period after the enable itself, because a
disable and the next enable are two cycles apart at least.

Head write-back and interrupts
------------------------------

With ``RING_CTRL`` bit 1 set, a ring has at most one head write in flight. Completions
that arrive meanwhile are counted as unwritten, and when the write returns one new write of
the current head covers all of them. ``bt_csr_hwb`` loads one request at a time from the
rings that have unwritten completions and no write in flight, in turn, and holds it stable
until ``bt_out`` accepts it. The write is one 32-bit word, the head index, at ``RING_WB``.
Responses return in request order.

Completions count towards the ring's interrupt once the response of the head write that
covers them has arrived, an error response included, or as they arrive when write-back is
disabled. The count is registered, so they reach it in the following cycle. The ring's
completion bit of ``IRQ_STATUS`` is set when the count reaches ``IRQ_COUNT`` (0 and 1 both
mean every completion), or when the count is nonzero and ``IRQ_TIMER`` cycles have passed
since it left 0. In the timer case the bit is set in the cycle ``IRQ_TIMER`` cycles after
the completion reached the count and reads 1 from the next. Setting the bit clears the
count and the timer. An ``IRQ_STATUS`` write that clears a bit in the cycle an event sets
it leaves the bit set. ``o_irq`` is registered, one cycle after
``IRQ_STATUS & IRQ_ENABLE`` becomes nonzero.

Other registers
---------------

A write to ``ABORT`` with bit 31 set while ``ABORT_STATUS.busy`` is clear stores the ring
and index, sets busy, clears found and done, and pulses ``o_abort_req_valid`` in the next
cycle. A write while busy is ignored. ``i_abort_rsp_valid`` clears busy, sets done and
loads found.

``SLOT_SEL`` drives ``o_slot_sel``. It is written in the setup phase of its write, and
``bt_harq`` must present the selected slot's state on ``i_slot_*`` within two cycles of a
change, the shortest time to the access phase of the next read. A write
of 1 to ``SLOT_CMD`` bit 0 pulses ``o_slot_clear_valid`` for the selected slot in the
next cycle. ``bt_harq`` answers each clear with ``i_slot_clear_done`` once its slot view
holds it, and the unit counts the clears not yet answered. A ``SLOT_CMD`` write is held
while that count is ``SLOT_CLEARS`` (4), the depth of the clear queue of ``bt_harq``, and
a read of ``SLOT_INFO`` or ``SLOT_RECORD`` is held while it is not 0. The hold is formed
from registers alone (the registered decode, a registered PWRITE and the count), so PREADY
leaves no combinational path from the APB inputs. ``HARQ_ERR`` keeps the slot of the first HARQ write error until bit 0 is
cleared, and every HARQ write error sets ``IRQ_STATUS`` bit 8.

``PACK_CTRL`` drives ``o_pack_enable`` from bit 0 and ``o_pack_max_log`` from bits 5:4, both
from registers. ``bt_disp`` samples them when a pack opens.

``SLOT_INFO`` carries the slot state in bits 1:0, the generation (``gen_t``, 7 bits) in
bits 14:8 and the record-valid bit in bit 16. ``SLOT_RECORD`` carries the record's ``C``,
soft-buffer format, scale and ``Ncb`` from ``i_slot_rec_c``, ``i_slot_rec_fmt``,
``i_slot_rec_scale`` and ``i_slot_rec_ncb``, in the fields of the interface chapter.

``VERSION`` reads 0x0001_0001 (release 1.1, which added the soft-buffer formats). The
value is ``VERSION_VALUE`` of ``bt_csr_pkg``, and the encoder passes its own.

The counters wrap at 32 bits. ``BUSY_CYCLES`` counts the cycles with ``i_core_busy`` set,
``ITERATIONS`` and ``BLOCKS`` count the pulses of the core, and ``PACKS`` counts the pulses of
``i_pack_start``, one for each pack a core starts. A write of 1 to ``CNT_CTRL``
bit 0 clears every counter, and a count in that cycle is lost. The clear is registered and
reaches the counters a cycle later, and a read whose setup phase falls in that cycle
returns 0.

The C header ``sw/bt_regs.h`` gives every offset with the shift and mask of every field.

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
o_slot_sel             out    8
i_slot_state           in     slot_state_e
i_slot_gen             in     7
i_slot_rec_valid       in     1
i_slot_rec_c           in     8
i_slot_rec_ncb         in     15
i_slot_rec_fmt         in     harq_fmt_e    record format, 2 bits
i_slot_rec_scale       in     3             record scale
o_slot_clear_valid     out    1             one-cycle pulse
o_slot_clear_slot      out    8
i_slot_clear_done      in     1             a clear is shown by ``i_slot_*``
i_harq_err_valid       in     1             HARQ write error
i_harq_err_slot        in     8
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
i_core_busy            in     4
i_core_iter_pulse      in     4
i_core_block_pulse     in     4
i_pack_start           in     4             a core's decoder took a pack
o_pack_enable          out    1             ``PACK_CTRL.enable``
o_pack_max_log         out    2             ``PACK_CTRL`` bits 5:4, log2 of the most slots
o_irq                  out    1
====================== ====== ============= ===============================================

Shared modules
--------------

``bt_csr_regs``, ``bt_csr_ring``, ``bt_csr_hwb`` and ``bt_csr_count`` also serve the
encoder's ``bt_enc_csr``. ``bt_csr_regs`` takes the ID and VERSION values, the map of
mapped global words (``GLOBAL_MAP``, one bit per word of 0x000 to 0x03C), the width of
``IRQ_STATUS`` (``IRQ_BITS``), the number of counter groups at 0x080 (``CNT_GROUPS``) and
the words of each group (``CNT_WORDS``, 4 for the decoder and 3 for the encoder) as
parameters. It decodes the ring and counter blocks and gives the enclosing unit the
registered decode of each write, the merged write data and the setup-phase offset. The
unit supplies the global words it owns on ``i_global_image``, the access-phase read data
on ``i_late_rdata`` and its wait states on ``i_hold``, which the encoder ties to 0.
``bt_csr_ring`` takes the most jobs a ring can have in flight as ``JOBS``, which sizes its
counts of the earlier period. ``bt_csr_count`` takes the number of counter groups as ``CORES`` and keeps the pack counter
only when ``PACKS`` is set, which the encoder clears.

Timing
------

``make synth-csr`` builds the unit in 9,448 cells, 1,882 of them registers. At the slow
corner the estimate of synthesis leaves 277 ps and the netlist's timing with fan-out wire
loads 243 ps, both above the 125 ps margin asked of the unit, and the netlist meets setup at
WC by 357 ps. The estimate is set by the slot view on its way to PRDATA, and the wire-load
figure by a head write's response on its way to a ring's completion count (``counted_r``),
whose sum of the covered and unwritten completions is a ripple chain. A new completion
joins the count from a register, as its carry in.

``make equiv-run EQUIV_UNIT=csr`` proves the netlist equal to the RTL. ``make pnr-run
PNR_UNIT=csr`` lays the unit out clean in 10,854 cells on a core of 2,904 µm², with setup
slack of 296 ps at WC and 362 ps at BC and hold slack of 34 ps and 22 ps, and ``make
equiv-routed EQUIV_ROUTED_UNITS=csr`` proves the routed netlist equal to the RTL. After
reset from unknown state every output of the netlist is known (``make gate-reset-run
GATE_UNIT=csr``).

Verification
------------

The unit bench ``dv/unit/csr`` (``python3 -m pytest dv/unit/csr``) uses the
``cocotbext-apb`` master and a testbench peer for every other port. It checks every
register's reset value and access type, partial writes, PSLVERR on unaligned and unmapped
addresses, wait states as below, the doorbell range error, coalescing by count and
by timer, that each interrupt follows the response of the head write covering its last
completion, a failing head write, ring enable and halt, the abort command, the counters
with a clear under counting, and an access whose setup phase is the first cycle after
reset. ``test_pack_ctrl`` checks the reset value of ``PACK_CTRL``, every field value with
the reserved bits written, the outputs, a write without its byte strobe and a counter
clear. ``test_pack_counters`` drives random pulses on every counter input of every core and
compares all 16 counters with the peer's count, then a clear in the cycle of a pack start.
A generation of 0x7F is read through ``SLOT_INFO``. ``test_slot_record_fields`` reads
``VERSION`` as release 1.1 and ``SLOT_RECORD`` for every format code and scale, each field
also at both ends of its range, with ``SLOT_INFO`` beside it. ``test_register_header``
compiles ``sw/bt_regs.h`` and compares its offsets, shifts and masks with the register
map. The peer answers each slot clear after a delay it can set or hold, and in every access
expects the wait states of ``SLOT_CMD``, ``SLOT_INFO`` and ``SLOT_RECORD`` from its answers
and no wait state elsewhere. It also checks every head write against its model of each
ring's periods and head. ``test_slot_cmd_wait`` holds the answers under five to eight
back-to-back ``SLOT_CMD`` writes: the fifth waits until the first answer and every clear is
pulsed. ``test_slot_view_wait`` reads ``SLOT_INFO`` and ``SLOT_RECORD`` behind one to four
unanswered clears, answered after 1 to 23 cycles or held, each completing in the cycle after
the last answer with the view then. ``test_ring_periods`` completes jobs around two
re-enables with reads and jobs of earlier periods in flight, and ``test_earlier_write_error``
has an earlier job's write error halt the ring. ``test_head_write_at_enable`` has an
earlier job's head write taken in the enable's cycle and checks that its response counts for
neither period. ``make test`` runs the nineteen cocotb tests and the header test.
