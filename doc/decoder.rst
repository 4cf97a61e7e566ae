Decoder core
============

Each core decodes one pack of up to eight code blocks at a time with layered normalized
min-sum, reading one circulant per cycle for every block of the pack. The core (``bt_dec``)
consists of the scheduler ``bt_dsched``, which decides every cycle which circulant is read
and which column is written back, and the datapath ``bt_dpath``, which holds the LANES-wide
storage and arithmetic. The arithmetic follows the decoder arithmetic chapter bit for bit.
The shift values come from one base-graph ROM (``bt_bg_rom``) that the cores share.

A pack has S slots of W = LANES / S lanes, with S one of 1, 2, 4 and 8, and its block in slot
``g`` occupies lanes ``g * W`` onward. Every block of a pack has the same base graph, so the
pack runs the schedule of one block, and the iteration time does not depend on S. The
scheduler keeps the iteration control of every slot apart, so each block stops, and reports
its status and iterations, exactly as it would when decoded alone. A pack of one slot is the
decoder as it was before packing.

.. table:: Core storage (LANES = 384)

   ======================== ====================== ============ =====================
   Array                    Words x bits           Kind         Written / read
   ======================== ====================== ============ =====================
   APP                      68 x 3,072             1R1W RAM     write-back, load / read
   row messages             46 x 5,760             1R1W RAM     layer close / read
   message signs            316 x 384              1R1W RAM     write-back / read
   variable-to-check pool   38 x 3,456             1R1W RAM     read / write-back
   shift table              632 x 48               1R1W RAM     fill / read
   layer contexts           5 x 6,144              flops        layer close / write-back
   ======================== ====================== ============ =====================

A row-message word holds ``n1``, ``n2`` (5 bits each) and the position of ``jmin`` in the
layer (5 bits) for every lane. A sign word holds, for one circulant, the sign of the stored
message ``R'`` of every lane. A pool entry holds ``Q`` (8 bits) and the sign of the APP
value as read (1 bit) for every lane. A layer context holds ``n1``, ``n2``, the position of
``jmin`` and the sign product ``S`` for every lane.

Pipeline
--------

The scheduler decides a read in cycle ``t`` and a write-back in cycle ``w``. The operation is
registered and reaches the datapath one cycle later. Stages are named by the cycle in which
they work.

.. table:: Read pipeline

   ======= ======================================================================
   Cycle   Work
   ======= ======================================================================
   t       issue, with scoreboard, pool entry, context and factor checks
   t+1     APP, row-message and sign RAM reads
   t+2     write-to-read bypass, hard decisions, first shifter stage (shift bits
           8 to 4), old message rebuilt from ``n1``, ``n2``, position and sign
   t+3     second shifter stage (bits 3 to 0) and lane select
   t+4     ``Q = sat(L - R)``, syndrome parity of the layer
   t+5     pool write, running ``min1``, ``min2``, position and sign product
   t+6     normalization into the layer context and the row-message RAM, after
           the last column
   t+5..8  unsatisfied-check count of the layer (three adder stages)
   ======= ======================================================================

.. table:: Write-back pipeline

   ======= ======================================================================
   Cycle   Work
   ======= ======================================================================
   w       issue of the next column of the oldest closed layer, pool entry freed
   w+1     pool RAM read
   w+2     selection of ``n1`` or ``n2``, sign, ``sat(Q + R')``, sign change
   w+3     first inverse-shifter stage, message sign RAM write
   w+4     second inverse-shifter stage
   w+5     APP RAM write
   ======= ======================================================================

The shifter rotates the first Zc lanes of a column by ``V`` for ``V < Zc`` and clears the
lanes at and above Zc. It runs two logarithmic shifters side by side, one moving lanes down
by ``V`` and one moving them up by ``Zc - V``, and takes lane ``z`` from the first when
``z < Zc - V`` and from the second otherwise. The inverse shifter uses the same structure
with ``Zc - V`` (or zero for ``V = 0``). Both amounts come from the shift table, so no
modulo or wide subtraction sits on the datapath.

Slots of a pack
---------------

The datapath divides its lanes into eight banks of LANES / 8 lanes (48 at LANES = 384).
A pack of S slots gives slot ``g`` the banks ``8g / S`` to ``8(g + 1) / S - 1``, so slot
``g`` owns lanes ``g * W`` to ``g * W + W - 1`` with W = LANES / S. The APP, row-message
and sign RAMs are built as eight bank instances with their own write enables, because the
RAM wrappers write whole words. The pool RAM is written whole.

Each bank steers its lanes with the shift amounts of its own slot, and the lane select of
the shifter compares a lane's place within its slot with the slot's ``Zc - V`` and ``Zc``.
A lane below ``Zc - V`` comes from the downward path, which moves data by ``V`` lanes, and
the others from the upward path, which moves it by ``Zc - V``. Either way the data passes
only lanes of the same slot, so the full-width logarithmic shifters serve every S with
per-bank controls and no masks at slot edges. Both shifters keep their two stages, and the
hazard loop is unchanged. With S = 1 every bank takes the amounts of slot 0, and the
datapath computes exactly what it did for one block.

.. table:: Per-slot controls of the datapath

   ================ ===========================================================================
   Control          Effect in the slot's banks
   ================ ===========================================================================
   ``update`` clear No min search and no write of the row-message, sign and APP banks, so the
                    slot's APP values and messages stay as they were. Its parity still counts,
                    which makes its layer count that of a check pass.
   ``hard`` clear   Its lanes carry no hard decision (``o_hd_mask`` bit clear).
   ``bank``         Hard-decision bank of its lanes, and the parity that selects its factor.
   Zc               Lanes at and above Zc are loaded as zero and cleared by both shifters, so
                    they hold zero and add nothing to a count. An unused slot has Zc = 0.
   factor           ``i_alpha[bank][g]`` normalizes the layers of slot ``g``.
   ================ ===========================================================================

Every read of an update pass is written back with the update mask of its layer. A layer in
which no slot updates (every updating slot has stopped and only a check pass remains) still
takes pool entries and write-backs, and its write-backs write nothing. The write-to-read
bypass works bank by bank, so a bank that a write-back leaves alone is read from the RAM.
The unsatisfied-check count of a layer is summed over groups of eight lanes, then over each
bank and then over the banks of each slot, in the three stages of the single-block count.
The sign-change flag of a write-back is the OR over a slot's lanes, cleared for a slot that
does not update.

.. table:: bt_dpath ports (parameter LANES, default ``bt_pkg::LANES``; COUNT_W = clog2(LANES + 1))

   ================= ===== ======================== ===========================================
   Port              Dir   Type                     Description
   ================= ===== ======================== ===========================================
   i_clk, i_rst_n    in    logic                    clock, synchronous active-low reset
   i_zc              in    slot_shift_t             lifting size of each slot, 0 when unused
   i_slots_log       in    pack_log_t               log2 S
   i_alpha           in    alpha_t [PACK_SLOTS] [2] factor of each slot, by iteration parity
   i_block_start     in    logic                    start of a pack (testbench checks only)
   i_read_valid      in    logic                    circulant read
   i_read            in    read_op_t                per-slot shifts, update, hard and bank masks
   i_write_valid     in    logic                    column write-back
   i_write           in    write_op_t               per-slot inverse shifts and update mask
   i_load_valid      in    logic                    APP load of a column
   i_load            in    load_op_t                column, and zero for columns 0 and 1
   i_in_rd_data      in    llr_t [LANES]            input-buffer data, 2 cycles after the load
   o_hd_valid        out   logic                    hard decisions of a column, some slot's bit set
   o_hd_bank         out   slot_mask_t              bank of each slot
   o_hd_mask         out   slot_mask_t              slots whose lanes are to be written
   o_hd_col          out   [COL_W]                  base-graph column
   o_hd_bits         out   [LANES]                  sign of every APP value, in natural lane order
   o_layer_valid     out   logic                    end of a layer
   o_layer_update    out   slot_mask_t              slots that updated the layer
   o_layer_pass_last out   logic                    last layer of the pass
   o_layer_unsat     out   [PACK_SLOTS][COUNT_W]    unsatisfied checks of each slot in the layer
   o_write_valid     out   logic                    a write-back has computed its values
   o_write_pass_last out   logic                    write-back of the last layer of the pass
   o_write_changed   out   slot_mask_t              slots with a sign change in the column
   o_busy            out   logic                    an operation is in the pipeline
   ================= ===== ======================== ===========================================

Hazard loop
-----------

A layer's first write-back can be issued 5 cycles after its last read (``w = r + 5``),
because the normalized context is written at ``r + 6`` and used by the selection at
``w + 2``. A read issued at ``w + 3`` has its data cycle at ``w + 5``, the cycle of the APP
write, and takes the written value from the bypass. The hazard loop is therefore 8 cycles.
The bypass covers the write of the data cycle and the write of the cycle before it, because
the RAM returns the old word for a read and a write of one address in the same cycle.

Scoreboard
----------

The scoreboard holds one pending bit per column. An update read sets the bit of its column,
and a write-back clears it 2 cycles after its issue, so that the first read that sees the
bit clear meets the bypass. A read waits only while the bit of its own column is set. At the
start of a pack every column of the base graph is pending, and the APP load clears each
column as it is written, so the first layers read while the load is still running.

Pool and contexts
-----------------

Each update read takes a free pool entry, chosen lowest first from a 38-bit free list, and
records the entry, the column and the inverse rotation of every slot, packed as in the shift
table, for the write-back. The write-back of the column frees the entry in its issue cycle
and expands the rotations there. A context also holds the update mask of its layer, which
the write-backs of the layer carry. A layer takes one of five contexts at its
first read and returns it at its last write-back issue. The read of a layer's first column
waits when five layers are in flight, and any update read waits when no pool entry is free.
The order table is generated so that neither wait occurs once the APP load is complete.
During the load no write-back is issued, so the pool can run out then.

Write-backs follow the read order of the layers. Within a layer the order table gives the
column written in each slot, so that the columns that the next layers read first are
written first. One write-back is issued per cycle, starting 5 cycles after the layer's last
read or after the previous layer's last write-back, whichever is later.

The write-back issue takes three dependent look-ups (order table, slot table of the
context, pool entry), and only the last of them is made in the issue cycle. The order-table
entries (position, circulant and last flag) of the next two write-backs are held in
registers, and each write-back reads the entry two places ahead. The slot of the next
write-back is read from the slot table one cycle ahead, from the context and position that
the oldest closed layer will have after the current cycle. That slot is already final,
because a layer's slots are written at its reads and its first write-back comes at least 5
cycles after its last read. The schedule is unchanged by this.

The pool and slot tables are reset, because their entries select the pool entry that a
write-back frees and the scoreboard bit that it clears. The layer contexts of the lanes are
data and are not reset. A write-back selects only the context of its own layer, which has
been normalized by then, and a testbench assertion checks this. The context index has 3
bits, so the update masks of the five contexts are read through a copy padded with zero
masks to eight, as the slot table is, and assertions check that the read and write-back
contexts stay below five.

Order table
-----------

``gen/order_table.py`` writes the layer order (``gen/layer_order.csv``, read by the model as
well) and ``rtl/pkg/bt_order_pkg.sv``. It simulates the issue rules above cycle by cycle
(hazard loop, single APP write port, 38 pool entries, five contexts and the factor rule
below) over several iterations and searches the layer order by simulated annealing with
fixed seeds. The column read order of a layer puts the columns written longest ago first,
and the write order puts the columns needed soonest first, so the layer order alone fixes
the package. The package holds one constant array per field (layer, column, read position,
last read, row-major index, write position and written circulant), each with one entry per
circulant in read order. ``python3 gen/order_table.py --check`` rebuilds the package from the CSV,
compares it with the committed file, prints the expected cycles per iteration and fails if
the pool or the contexts would overflow or make a read wait.

.. table:: Cycles per layered iteration at Zc = 384

   ============ ========== ====== =========== ========
   Base graph   Circulants Target Order model Measured
   ============ ========== ====== =========== ========
   BG1          316        379    348         348
   BG2          197        236    232         232
   ============ ========== ====== =========== ========

The measured figures are the gaps between iteration pulses of a block with early
termination off, from the core testbench node
``dv/unit/dec/test_dec.py::test_full_size``, which ``make test`` runs. The schedule does not
depend on Zc, so every lifting size takes the same number of cycles per iteration. The
scheduler testbench node ``dv/unit/dsched/test_dsched.py::test_dsched[iteration_time]``,
which ``make test`` also runs, measures the same figures for packs of 1, 2, 4 and 8 slots on
both base graphs with a stand-in for the datapath.

Shift table and base-graph ROM
------------------------------

The shift values ``V = P mod Zc`` of a pack are computed for every slot in one pass over the
ROM, into one half of a two-half shift table, so the next pack fills while the current one
decodes. Each ROM word holds one circulant's value ``P`` for all eight sets, and the core
fetches 316 (BG1) or 197 (BG2) words in read order. Every slot selects the value of its own
set and reduces it modulo its own Zc in a ``bt_shift_mod`` pipeline of four stages with two
conditional subtractions each, so one word per cycle is reduced. Unused slots reduce zero.

A table word holds the shifts of one circulant for the slots of the pack, packed by S, so
that the table is 48 bits wide.

.. table:: Shift-table word layout

   === ============= ==================
   S   Bits per slot Slot ``g`` at bits
   === ============= ==================
   1   9             8 to 0
   2   8             ``8g + 7`` to ``8g``
   4   7             ``7g + 6`` to ``7g``
   8   6             ``6g + 5`` to ``6g``
   === ============= ==================

The front end expands a word into the per-slot ``down`` amounts and forms ``up = Zc - down``
for every slot. A pack can start while its own table is still being filled. Its first pass
then reads a word only after the fill has written it in an earlier cycle, so a pack that
arrives at an idle core waits for the first words of its fill rather than for the whole
table. The fill of the next pack starts once the current fill is complete.

``bt_bg_rom`` builds its table at elaboration from ``bt_bg_pkg`` and the order package and
serves one word per cycle to the cores in round-robin order. Data returns 2 cycles after the
grant.

Iteration control
-----------------

Every slot runs the iteration control of a block decoded alone, with its own iteration
limit, early-termination and adaptive options and factor table. The slots of a pack start
together, and each slot counts the passes that it takes. A slot that has taken ``i`` passes
runs its iteration ``i`` in the next one it takes, or its check pass when ``i`` equals its
limit, and the parity of ``i`` selects both its hard-decision bank and its factor.

The normalization factor of iteration ``i + 1`` is computed one cycle after the
unsatisfied-check count ``u_i`` of the slot is complete. It is ``table[min(i + 1, 15)]`` of
the slot's table, or in adaptive mode the previous factor lowered by one (never below 1)
when ``i >= 1`` and ``u_i >= u_(i-1)``. The first layer of an iteration normalizes at least 10
cycles after the last read of the previous iteration, because a layer-closing read waits until
4 cycles after that read. The two factors in use are held by iteration parity, one for every
slot.

An iteration of a slot is clean when its unsatisfied-check count is zero and no write-back
changed the sign of an APP value in the slot's lanes. With early termination, or in the last
iteration, a clean iteration requests a CRC check of the slot's bank. A matching CRC with early
termination, or the end of the last iteration, stops the slot. When the last iteration is not
clean, the CRC of the check pass's bank is requested once the check pass has ended.

Every running slot chooses its role when a pass starts, at the pass's first read:

* below its limit, it updates in the pass once its iterations up to ``i - 2`` are resolved,
  so that a bank under a CRC check is never written,
* at its limit, it takes the pass as its check pass under the same condition, without
  waiting for the decision of its last iteration,
* otherwise it sits the pass out, with its update and hard-decision bits clear, so its
  lanes, messages and banks stay as they were.

A pass starts as soon as some slot has a role in it, so a slot that waits for a CRC or for
its last iteration's result delays only itself and never stretches the pass of another. A
pack of one slot waits for its CRC as before, because no pass starts while its only slot has
no role. When the last iteration turns out clean, that iteration's own bank is checked and the
check pass is left unused.

A pass in which some slot updates issues write-backs for every layer, and the slots without
an update bit leave their lanes unchanged. A pass in which the slots only check reads every
layer without write-backs. The results of a slot are taken from the layer ends and the last
write-back of its update passes in order, and its check counts from the layer ends of the pass
that it took as its check pass, which the scheduler finds by its pass index. The counts of
passes that it sat out are ignored.

The CRC requests of the slots share one engine in ``bt_chk``. The requests are offered in
round-robin order, one at a time, each with its lane slot and bank, and the next iteration
continues while they wait.

A slot stops after its result, or at the next layer boundary after an abort of its job. Its
reads then carry no update or hard-decision bit, and its end record is offered once its last
hard decision is written and any CRC request in progress has completed. The other slots go
on. Once every slot has stopped, no further layer starts, the layers in flight complete their
write-backs, and the last end record, with ``pack_last``, is posted.

``o_work_left`` gives the largest number of iterations left to a running slot (its limit
minus the iterations it has finished) times ``ITER_CYCLES_BG1`` or ``ITER_CYCLES_BG2``, and 0
with no slot running. It is registered and follows a slot's iteration count within three
cycles. ``o_iter_pulse`` pulses once for every
iteration of the pack, when the first slot has the iteration's result, which is once per
iteration used for a pack of one slot.

Hard decisions
--------------

Every read of a column below the slot's ``kb`` sets the slot's hard-decision bit, and the
datapath writes the signs of the APP values as read, in natural lane order, into the bank of
the read. In a clean iteration every read of a column gives its final sign and every
information column is read, so the bank of a clean iteration, or of the check pass, holds the
final hard decisions. The end record names that bank. A stopped slot has no hard-decision bit,
so neither of its banks is written again.

Pack sequencing
---------------

The core accepts the next pack while one decodes and fills its shift table at once. The next
pack starts when the last end record of the current one has been accepted and its fill has
started. The results of the last pass of every slot are cleared when the next pack is
promoted, because a pass of a stopped slot can still complete while the pack drains. The APP
load reads input-buffer columns 0 to 65 (BG1) or 0 to 49 (BG2) at one per cycle, writes zeros
to APP columns 0 and 1, and clears the lanes at and above each slot's Zc.

An abort names a job. It stops the slots of that job in the decoding pack at the next layer
boundary, marks the slots of that job in a waiting next pack, which then end without
decoding, and is held for a slot of the job in the pack that waits at the start port. The end
record of an aborted slot has ``aborted`` set and ``pass`` clear, and its iteration count is
the number of iterations completed. An abort that arrives once the end record is offered
leaves the record unchanged, and ``bt_chk`` applies it instead. A pack whose every slot is
aborted before it starts does not decode and posts its end records at once.

Ports
-----

.. table:: bt_dec ports (parameter LANES, default ``bt_pkg::LANES``)

   ======================= ===== ================== ==================================================
   Port                    Dir   Type               Description
   ======================= ===== ================== ==================================================
   i_clk, i_rst_n          in    logic              clock, synchronous active-low reset
   i_start_valid           in    logic              a closed pack whose blocks are all loaded
   o_start_ready           out   logic              the core has room for the next pack
   i_start                 in    pack_t             buffer, base graph, S, used slots, fields of each slot
   o_in_rd_valid           out   logic              input-buffer read request
   o_in_rd_buffer          out   logic              buffer of the request
   o_in_rd_col             out   [COL_W]            input-buffer column (base-graph column minus 2)
   i_in_rd_data            in    llr_t [LANES]      data exactly 2 cycles after the request
   o_hd_valid              out   logic              hard decisions of one column as read
   o_hd_bank               out   slot_mask_t        bank of each slot (its iteration's parity)
   o_hd_mask               out   slot_mask_t        slots whose lanes are to be written
   o_hd_col                out   [COL_W]            base-graph column
   o_hd_bits               out   [LANES]            lane ``z`` = sign of APP value ``z``, zero at and above a slot's Zc
   o_crc_req_valid         out   logic              check the CRC of a slot's bank
   i_crc_req_ready         in    logic              request accepted
   o_crc_req_slot          out   lane_slot_t        slot to check
   o_crc_req_bank          out   logic              bank to check
   i_crc_done              in    logic              one-cycle pulse with the result
   i_crc_ok                in    logic              remainder zero, valid with ``i_crc_done``
   o_end_valid             out   logic              end record valid
   i_end_ready             in    logic              end record accepted
   o_end                   out   dec_end_t          one per used slot, the last with ``pack_last``
   i_abort_valid           in    logic              abort the slots of a job
   i_abort_job             in    job_id_t           job to abort
   o_rom_req               out   logic              ROM word wanted
   o_rom_bg2               out   logic              base graph of the word
   o_rom_index             out   [ROM_INDEX_W]      circulant index in read order
   i_rom_gnt               in    logic              request taken this cycle
   i_rom_valid, i_rom_data in    logic, rom_word_t  the circulant's shift for every set, in request order
   o_busy                  out   logic              a pack is being decoded
   o_iter_pulse            out   logic              one pulse per finished update iteration
   o_work_left             out   work_t             remaining work of the running pack, from ``bt_dsched``
   ======================= ===== ================== ==================================================

The core holds ``o_start_ready`` low while a next pack is waiting. ``i_start`` must stay
stable while ``i_start_valid`` is high and ``o_start_ready`` low, and the same holds for
``o_end``, ``o_crc_req_slot`` and ``o_crc_req_bank``. The core writes no hard decision of a
pack before the last end record of the previous pack has been accepted, and writes no hard
decision into a slot's bank whose CRC is being checked or whose end record has been
offered.

.. table:: bt_bg_rom ports (parameter NUM_CORES)

   =========== ===== ============================= ==========================================
   Port        Dir   Type                          Description
   =========== ===== ============================= ==========================================
   i_clk       in    logic                         clock
   i_rst_n     in    logic                         synchronous active-low reset
   i_req       in    [NUM_CORES]                   request per core
   i_bg2       in    [NUM_CORES]                   base graph per request
   i_index     in    [NUM_CORES][ROM_INDEX_W]      circulant index in read order per request
   o_gnt       out   [NUM_CORES]                   one-hot grant, combinational, round robin
   o_valid     out   [NUM_CORES]                   word for that core, 2 cycles after the grant
   o_data      out   rom_word_t                    the circulant's value ``P`` of sets 0 to 7
   =========== ===== ============================= ==========================================

The scheduler's ports towards the datapath are listed below. Its start, end, abort, CRC and
ROM ports are those of ``bt_dec`` with the same names. Arrays of slots are packed with slot 0
in the lowest bits.

.. table:: bt_dsched ports towards bt_dpath (parameter LANES, COUNT_W = clog2(LANES + 1))

   ================== ===== ========================== ==============================================
   Port               Dir   Type                       Description
   ================== ===== ========================== ==============================================
   o_block_start      out   logic                      pack start, one cycle before the APP load
   o_zc               out   slot_shift_t               lifting size of each slot, 0 for an unused slot
   o_slots_log        out   pack_log_t                 log2 S
   o_alpha            out   alpha_t [8], two           factor of each slot, by iteration parity
   o_read_valid       out   logic                      circulant read
   o_read             out   read_op_t                  with per-slot shifts and update, hard and bank bits
   o_write_valid      out   logic                      column write-back
   o_write            out   write_op_t                 with per-slot inverse shifts and update bits
   o_load_valid       out   logic                      APP load of one column
   o_load             out   load_op_t                  column, zero for columns 0 and 1
   i_layer_valid      in    logic                      end of a layer's count
   i_layer_update     in    slot_mask_t                update bit of the layer in each slot
   i_layer_pass_last  in    logic                      last layer of a pass
   i_layer_unsat      in    [8][COUNT_W]               unsatisfied checks of the layer in each slot
   i_write_valid      in    logic                      write-back done
   i_write_pass_last  in    logic                      last write-back of a pass
   i_write_changed    in    slot_mask_t                a hard decision changed in each slot
   i_dpath_busy       in    logic                      operations in the datapath pipeline
   o_work_left        out   work_t                     cycles of work left, registered
   ================== ===== ========================== ==============================================
