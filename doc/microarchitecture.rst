Microarchitecture
=================

The block is built from the units below, connected in ``bt_top``. Every unit runs on
``i_clk`` with the synchronous reset ``i_rst_n``. Types and widths come from ``bt_pkg``.
Unless a row says otherwise, a stream is a valid/ready handshake in which data is held
stable while valid is high and ready is low.

::

   APB ── bt_csr ──────────────────────────────────────────────────────── o_irq
             │ rings, abort, slot commands           ▲ completions, head write
   sys AR/R ─┼─ bt_ingest ◄── descriptor reads ── bt_jobq ── tasks ── bt_disp
             │      │ 32 LLRs                                  │ blocks, in dispatch order
             │   bt_rrec ── 64 sums ── bt_harq ── 64 values ── bt_core x4
   HARQ port ────────────────────────────┘  ▲ write-back read-out ─┘   │ hard bits, done
   sys AW/W/B ── bt_out ◄── reorder buffer ◄─────────────────────────────┘

Units
-----

============ ===========================================================================
Unit         Function
============ ===========================================================================
bt_csr       APB registers, ring pointers and doorbells, abort command, slot inspection,
             head write-back requests, interrupt coalescing, per-core counters
bt_jobq      descriptor fetch, parse, range check, segmentation with one sequential
             divider, job identifiers, four priority queues with aging, code-block tasks
bt_disp      in-order dispatch with reorder-slot, input-buffer and hazard-room checks,
             completion routing, buffer release, short-circuit of error and aborted jobs
bt_ingest    descriptor and soft-bit reads on the system read port, realignment,
             32 LLRs per cycle
bt_rrec      de-interleaving and circular-buffer placement into double-buffered staging,
             read-out of 64 exact sums per cycle
bt_harq      slot table, hazard table, in-order read stage, HARQ reads with landing
             buffer, combining, write-back engine
bt_core      one per core: bt_load, bt_dec (bt_dsched and bt_dpath) and bt_chk
bt_load      two input buffers per core, 64-position to column assembly, write-back
             read-out
bt_dec       layered min-sum decoder: scheduler, datapath, iteration control
bt_chk       hard-decision banks, code-block CRC, packing into the reorder buffer
bt_bg_rom    base-graph ROM shared by the cores
bt_out       reorder buffer, in-order drain, transport-block CRC, output, status and
             header writes, job completion
============ ===========================================================================

Identifiers
-----------

A job receives a job identifier (``job_id_t``) when its descriptor is fetched and returns
it when its header has completed. ``bt_jobq`` owns the free list, so at most
``JOB_SLOTS`` jobs are in flight. Reorder slots (``rob_t``) are allocated by ``bt_disp``
in a circular order and drained by ``bt_out`` in the same order, so the number in use is
the difference of two counters. Hazard-table entries are allocated and freed inside
``bt_harq``. An abort is resolved by ``bt_jobq`` from ring and descriptor index to a job
identifier and broadcast as ``abort_valid`` with ``abort_job`` to every unit that holds
blocks.

Interfaces between units
------------------------

Job and block flow:

==================== ================= ======================================================
From, to             Signals           Content
==================== ================= ======================================================
bt_csr, bt_jobq      ring_base,        base address, size, tail, enable and halt of each
                     ring_size,        ring, the global enable and ``AGE_LIMIT``, and
                     ring_tail, ...    ``abort_req`` (ring, index), with ``desc_rd_err``,
                                       ``idle`` and ``abort_rsp`` (found) back
bt_jobq, bt_ingest   desc_req_*,       descriptor read request (address, valid/ready) and
                     desc_rsp_*        response beats (256 bits, last, error), in order
bt_jobq, bt_disp     task_*            ``task_t`` stream, one per code block, a descriptor-
                                       error job as one task with ``desc_err`` set
bt_out, bt_jobq      job_free_*        job identifier returned at job completion
bt_out, bt_disp      job_free_*        the same identifier, which clears the job's bit of
                                       the abort mask
bt_disp, units       blk_*             ``blk_t`` pushed in the same cycle to bt_ingest,
                                       bt_rrec, bt_harq, bt_out and the chosen bt_core, each
                                       of which keeps its own command queue
bt_ingest, bt_rrec   llr_*             ``llr_beat_t``, count of valid LLRs (1 to 32), last
                                       beat of the block, error flag on the last beat
bt_rrec, bt_harq     sum_*             ``acc_beat_t`` of positions ``64b .. 64b+63``, last,
                                       and the soft-bit error flag on the last beat, with
                                       positions at or above ``Ncb`` at 0
bt_harq, bt_core     fill_*            ``pos_beat_t`` of combined values and last, valid
                                       to the target core and ready from it
bt_harq, bt_out      flags_*           ``blk_flags_t`` for a reorder slot
bt_harq, bt_out      gen_*             slot generation of a HARQ job, for its header
==================== ================= ======================================================

Completion and write-back:

==================== ================= ======================================================
From, to             Signals           Content
==================== ================= ======================================================
bt_core, bt_out      rob_*             reorder-buffer write of slot, word index and 256
                                       data bits (bit ``i`` of word ``w`` is hard bit
                                       ``256w + i``), every word before the block's done
bt_core, bt_disp     done_*            ``core_done_t``, per core
bt_disp, bt_out      status_*          reorder slot and ``cb_status_t`` fields of the core
bt_disp, bt_harq     wb_*              write-back request with reorder slot, core, buffer,
                                       cancel and aborted, offered in the cycle the done is
                                       taken, together with the status
bt_harq, bt_core     wbrd_*            start (buffer, beat count) and a ``pos_beat_t``
                                       read-out stream of the buffer, last
bt_harq, bt_disp     release_*         core and buffer free again
bt_out, bt_harq      jobend_*          job identifier and transport-block pass at header
bt_out, bt_csr       job_done_*        ``job_done_t`` after the header's write response
bt_out, bt_jobq      hdr_issue_*       job identifier when the write port accepts the
                                       job's header, after which an abort no longer finds it
bt_csr, bt_out       hwb_*             head write request (address, 32-bit value) and its
                                       response (done, error)
bt_out, bt_csr       wr_err_*          ring of an error response on a job's write
bt_csr, bt_harq      slot_*            selected slot and its state, generation and record,
                                       and a slot clear
bt_harq, bt_csr      harq_wr_err_*     slot of an error response on a HARQ write
bt_core, bt_csr      busy, iter_pulse  counter inputs, with a block pulse at each accepted
                                       done
bt_disp, bt_harq,    abort_mask        jobs aborted and not yet returned, for blocks that
bt_core                                arrive after their job's abort
bt_jobq, bt_out      abort_lookup      abort lookup running, which holds job headers
==================== ================= ======================================================

Inside a core, ``bt_load`` holds the two input buffers (66 columns of ``LANES`` values
each). ``bt_dec`` reads them one column per request with a read latency of two cycles, and
reports hard decisions, CRC requests and the block end to ``bt_chk``, whose ports the
decoder chapter lists.

Unit boundaries
---------------

Every signal from one unit to another leaves a register of the sending unit, or passes a
register slice or a pipeline register in ``bt_top``, so that no path runs through the logic
of two units. Every valid/ready stream between units (tasks, descriptor requests,
dispatched blocks to each receiver, LLRs, sums, the combined stream, write-back starts and
read-out, reorder-buffer words, dones, status, write-back requests, head writes and
base-graph ROM requests) passes a ``bt_reg_slice``, which keeps one transfer per cycle and
adds a cycle of latency. Pulses and levels (descriptor beats, the abort broadcast and the
lookup answer, job free, header issue, job end, job done, slot returns, head-write and
write-error responses, the job queue's idle level and the counter inputs) pass one
register each.

The extra cycles change three orders that the units relied on:

- A core's done is taken only once its last reorder-buffer word has left the slice into
  ``bt_out``, because the status, which follows the done, lets the drain read the slot.
- The abort broadcast reaches every unit in the same cycle, one cycle after the lookup.
  ``bt_out`` holds job headers in the lookup cycle and the next, so that a header issued
  in that window cannot miss an abort that the lookup found.
- A block can be dispatched before its job's abort and reach ``bt_harq`` or its core
  after it. Both then take the abort from the dispatch abort mask.

The software view of a HARQ slot leaves ``bt_harq`` from a register, and ``bt_csr`` writes
``SLOT_SEL`` in the setup phase of its transfer, so a read right after the write still
sees the new slot without a wait state.

Ordering inside the front end
-----------------------------

``bt_ingest``, ``bt_rrec`` and ``bt_harq`` each process blocks strictly in dispatch order.
``bt_rrec`` fills one staging buffer while ``bt_harq`` streams the other. A block's HARQ
reads start when it passes the read stage, which can be while ``bt_rrec`` is still filling
its staging buffer, and land in a 512-beat buffer whose space is reserved in dispatch
order. ``bt_load`` writes the combined stream into the buffer that ``bt_disp`` assigned,
and the core starts the block once the buffer is complete. A buffer belongs to its block
from dispatch until its write-back has completed or been cancelled, so the write-back
source is always present.

Top-level ports
---------------

``bt_top`` holds every ready and valid of its ports low while ``i_rst_n`` is low. Its
assertions check, outside reset, that every AXI channel of the system read port, the
system write port and the HARQ port keeps VALID and its payload stable until READY, in
both directions, so the memory models are checked as well. On APB they check that an
access phase completes with PREADY in its first cycle and that PSLVERR is raised only in
that cycle. In reset they check that no handshake signal is offered.

Code-block packing
------------------

A core decodes a pack of up to ``PACK_SLOTS`` (8) code blocks at once. A pack has S slots
of W = ``LANES`` / S lanes, with S one of 1, 2, 4 and 8, and block ``g`` of the pack uses
lanes ``g * W`` to ``g * W + Zc - 1`` of every column of the input buffer, the APP memory,
the message store and the hard-decision banks. Every pack runs the schedule of its base
graph once per pass, one circulant per cycle for all slots, so its iteration time is that
of one block. The only operation that moves data between lanes is the cyclic shift, which
rotates the first Zc lanes of each slot by that slot's own shift. Each block's bits,
status, iterations used and HARQ contents are those it gets when decoded alone.

``pack_pos_t`` in ``blk_t`` gives a block's place: ``lane_slot`` (g), ``slots_log``
(log2 S) and ``first``, set on the block that opens a pack. ``blkid_t`` (reorder slot and
lane slot) names a block in flight wherever a unit used to name it by its reorder slot.

Forming packs
~~~~~~~~~~~~~

``bt_disp`` forms one pack at a time from consecutive tasks. The first task of a pack sets
S from its lifting size (8 for Zc up to 48, 4 up to 96, 2 up to 192, else 1), limited by
``PACK_CTRL.MAX_SLOTS``, and takes a reorder slot, an input buffer and the lane slot 0. A
later task joins the open pack, in the next lane slot, when packing is enabled, it has the
same base graph and its Zc is at most W. The pack closes:

- when it holds S blocks,
- when the next task cannot join it,
- when the next task's HARQ read overlaps the HARQ write region of a block in the open
  pack, because that write waits for the pack's decode and the pack waits for the read,
- when another core has a free input buffer, no pack decoding and no closed pack assigned
  (loaded or loading), or when the open pack's own core has neither a pack decoding nor such
  a closed pack.

An open pack is placed on an idle core's free buffer first, otherwise on the free buffer
of the core with the least work. A core's work is the ``work_left`` of its running pack
(below) plus, for every closed pack assigned to it that the core does not count yet,
loaded or loading, that pack's largest iteration limit times ``ITER_CYCLES_BG1`` or
``ITER_CYCLES_BG2``. A closed pack starts once every block that joined it is loaded and
its core is free. Every block
still reserves its hazard entries in dispatch order, and its task enters the front end at
dispatch as before, so a pack's blocks are loaded in dispatch order.

Packing interfaces
~~~~~~~~~~~~~~~~~~

==================== ================= ======================================================
From, to             Signals           Content
==================== ================= ======================================================
bt_csr, bt_disp      pack_enable,      ``PACK_CTRL`` fields, sampled when a pack opens
                     pack_max_log
bt_disp, bt_core,    close_*           ``pack_close_t`` (reorder slot, core, buffer, block
bt_out                                 count), once per pack after its last block's
                                       dispatch, valid raised when both are ready; a
                                       receiver may see the close before the pack's blocks
bt_core, bt_disp     pack_start        pulse when the core's decoder accepts a pack, with its
                                       buffer
bt_core, bt_disp     busy              level, a pack decoding (the same signal as the
                                       counter input)
bt_core, bt_disp     work_left         ``work_t``, registered: the largest remaining
                                       iteration limit among the running pack's slots that
                                       have not stopped, times ``ITER_CYCLES_BG1`` or
                                       ``ITER_CYCLES_BG2``; 0 with no pack decoding
bt_core, bt_disp     done_*            ``core_done_t`` with ``lane_slot``, one per block
bt_disp, bt_out      status_*          ``blkid_t`` and ``cb_status_t``
bt_disp, bt_harq     wb_*              write-back request named by ``blkid_t``
bt_harq, bt_out      flags_*           ``blk_flags_t`` named by ``blkid_t``
bt_harq, bt_core     wbrd_*            start with buffer, beat count, ``lane_slot`` and
                                       ``slots_log``; the read-out carries the block's own
                                       lanes only
bt_harq, bt_disp     release_*         one release per block (core, buffer); the buffer is
                                       free once every block of its pack is released
bt_core, bt_out      rob_*             word index 0 to 39; block ``g`` of a pack of S
                                       slots writes words ``g * 40 / S`` onward
bt_core, bt_csr      pack_start        counter input of ``PACKS``
==================== ================= ======================================================

``bt_disp`` releases a reorder slot to the next pack only after ``bt_out`` has drained
every block of its pack, which it learns from the close's count. The hazard table of
``bt_harq`` holds ``HAZ_ENTRIES`` (64) entries shared by reads and writes, and its block
input is not ready while it lacks room for a block's entries. ``JOB_SLOTS`` is 64 in the
decoder, so that enough one-block jobs are in flight to fill packs behind four busy
cores; the encoder's job queue keeps 16.

Inside a core
~~~~~~~~~~~~~

``bt_core`` keeps its dispatched blocks in a command queue of 16, one per lane slot of
each input buffer, and assembles each buffer's pack from its blocks and its close into a
``pack_t``: buffer, base graph, S, the mask of used slots and a ``slot_cfg_t`` per slot
(job, reorder slot, Zc, set, Kb, K', CRC kind, iteration limit, early termination,
adaptive normalization, abort and normalization table). The pack is offered to the
decoder once it is closed and every block is loaded. ``bt_load`` writes a block's
positions into its own lanes only and reads a block's lanes back for write-back.

==================== ================= ======================================================
From, to             Signals           Content
==================== ================= ======================================================
bt_core, bt_dsched,  start_*           ``pack_t``, valid/ready; bt_chk takes it in the cycle
bt_chk                                 the decoder accepts it
bt_dsched, bt_dpath  zc, alpha,        per slot: ``shift_t [PACK_SLOTS]`` lifting sizes (0
                     slots_log         for an unused slot), ``alpha_t [PACK_SLOTS]`` factors
                                       by each slot's iteration parity, and S
bt_dsched, bt_dpath  read_*, write_*   ``read_op_t`` and ``write_op_t`` with per-slot
                                       ``down`` and ``up`` shifts and per-slot ``update``,
                                       ``hard`` and ``bank`` masks
bt_dpath, bt_dsched  layer_*, write_*  per-slot unsatisfied-check counts and update flags
                                       at each layer end, and per-slot sign-change flags at
                                       each write
bt_dpath, bt_chk     hd_*              a hard-decision column, its per-slot bank and write
                                       mask
bt_dsched, bt_chk    crc_req_*,        one CRC request at a time, for a lane slot and its
                     crc_done, crc_ok  bank
bt_dsched, bt_chk    end_*             ``dec_end_t``, one per used slot in any order, the
                                       last with ``pack_last``, after the datapath has
                                       drained
bt_dsched, bt_bg_rom rom_*             circulant index in read order; the word holds that
                                       circulant's shift for every set
==================== ================= ======================================================

A slot whose ``update`` bit is clear in a read leaves its lanes' APP values and messages
as they were, and its counts at the layer end belong to a check pass. A slot whose
``hard`` bit is clear writes no hard decisions. A stopped slot has both bits clear. Lanes
of a slot at or above its Zc hold zero and take no part in any count.

A slot stops after a clean iteration whose CRC matched, with early termination enabled,
after the check pass at its own iteration limit, or at the next layer boundary after an
abort of its job. Its end record is offered once its last hard decisions are written and
its bank is no longer written. The decoder accepts the next pack while the running one
decodes, so that the next pack's shift table is filled in time, and starts it after the last
end record of the running pack. ``pack_start`` marks the acceptance.
