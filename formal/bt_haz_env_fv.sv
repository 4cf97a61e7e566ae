`default_nettype none
module bt_haz_env_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
#(
    parameter bit          CHECK_BOUND = 1'b0,
    // reorder slots and lane slots the blocks may take
    parameter int unsigned SLOTS_USED  = 2,
    parameter int unsigned LANES_USED  = 2,
    parameter int unsigned UNIT_BITS   = 3,
    parameter int unsigned MAX_BEATS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // block fields left free
    input logic                    i_blk_valid,
    input blkid_t                  i_blk_id,
    input job_id_t                 i_blk_job,
    input slot_t                   i_blk_slot,
    input logic                    i_blk_first,
    input logic                    i_blk_harq_en,
    input logic                    i_blk_new_data,
    input logic    [UNIT_BITS-1:0] i_blk_unit,
    input logic    [  HBEAT_W-1:0] i_blk_beats,
    input logic                    i_blk_leave,
    input blkid_t                  i_blk_leave_id,

    // completions from the cores
    input logic   i_wb_valid,
    input blkid_t i_wb_blk,
    input core_t  i_wb_core,
    input logic  i_wb_buffer,
    input logic  i_wb_cancel,
    input logic  i_wb_aborted,

    input logic [NUM_CORES-1:0] i_wbrd_start_ready,
    input logic [NUM_CORES-1:0] i_wbrd_valid,
    input logic [NUM_CORES-1:0] i_wbrd_last,

    input logic    i_jobend_valid,
    input job_id_t i_jobend_job,
    input logic    i_jobend_pass,
    input logic    i_abort_valid,
    input job_id_t i_abort_job,
    input logic    i_slot_clear,
    input slot_t   i_slot_clear_slot,

    // HARQ port
    input logic       i_harq_arready,
    input logic       i_harq_rvalid,
    input logic       i_harq_rlast,
    input logic [1:0] i_harq_rresp,
    input logic       i_harq_awready,
    input logic       i_harq_wready,
    input logic       i_harq_bvalid,
    input logic [1:0] i_harq_bresp
);

  localparam int unsigned OPEN_W = $clog2(WRITE_BURSTS + READ_BURSTS + 4);

  localparam int unsigned RETIRE_BOUND = HAZ_ENTRIES + 2;
  localparam int unsigned BLOCK_IDS = ROB_SLOTS * PACK_SLOTS;

  // ranges stay below one 4 KB page, so every access is one burst
  localparam unit_t UNIT_LIMIT = unit_t'(2 ** UNIT_BITS);

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  // block image
  blk_t blk;
  always_comb begin
    blk = '0;
    blk.rob = i_blk_id.rob;
    blk.pack.lane_slot = i_blk_id.lane_slot;
    blk.pack.first = i_blk_id.lane_slot == '0;
    blk.task_info.job.job = i_blk_job;
    blk.task_info.job.slot = i_blk_slot;
    blk.task_info.job.harq_en = i_blk_harq_en;
    blk.task_info.job.new_data = i_blk_new_data;
    blk.task_info.job.c = cb_t'(1);
    blk.task_info.job.harq_beats = i_blk_beats;
    blk.task_info.job.harq_groups = i_blk_beats;
    blk.task_info.first = i_blk_first;
    blk.task_info.last = 1'b1;
    blk.task_info.harq_addr = ADDR_W'({i_blk_unit, 6'd0});
    blk.harq_read = i_blk_harq_en && !i_blk_new_data;
  end

  // design under proof
  logic blk_ready;
  logic wb_ready;
  logic harq_arvalid;
  logic harq_rready;
  logic harq_awvalid;
  logic harq_wvalid;
  logic harq_wlast;
  logic harq_bready;

  bt_harq u_harq (
      .i_clk,
      .i_rst_n,
      .i_blk_valid,
      .o_blk_ready(blk_ready),
      .i_blk(blk),
      .i_sum_valid(1'b0),
      .o_sum_ready(),
      .i_sum('0),
      .i_sum_last(1'b0),
      .i_sum_err(1'b0),
      .o_fill_valid(),
      .o_fill_core(),
      .i_fill_ready(1'b1),
      .o_fill_data(),
      .o_fill_last(),
      .o_flags_valid(),
      .o_flags_blk(),
      .o_flags(),
      .o_gen_valid(),
      .o_gen_job(),
      .o_gen(),
      .i_wb_valid,
      .o_wb_ready(wb_ready),
      .i_wb_blk,
      .i_wb_core,
      .i_wb_buffer,
      .i_wb_cancel,
      .i_wb_aborted,
      .o_wbrd_start_valid(),
      .i_wbrd_start_ready,
      .o_wbrd_start_buffer(),
      .o_wbrd_start_beats(),
      .o_wbrd_start_slot(),
      .o_wbrd_start_slots_log(),
      .i_wbrd_valid,
      .o_wbrd_ready(),
      .i_wbrd_data('0),
      .i_wbrd_last,
      .o_release_valid(),
      .o_release_core(),
      .o_release_buffer(),
      .i_jobend_valid,
      .i_jobend_job,
      .i_jobend_pass,
      .i_abort_valid,
      .i_abort_job,
      .i_abort_mask('0),
      .i_slot_sel('0),
      .o_slot_state(),
      .o_slot_gen(),
      .o_slot_rec_valid(),
      .o_slot_rec_c(),
      .o_slot_rec_ncb(),
      .o_slot_rec_fmt(),
      .o_slot_rec_scale(),
      .i_slot_clear,
      .i_slot_clear_slot,
      .o_slot_clear_done(),
      .o_harq_wr_err_valid(),
      .o_harq_wr_err_slot(),
      .o_harq_arid(),
      .o_harq_araddr(),
      .o_harq_arlen(),
      .o_harq_arsize(),
      .o_harq_arburst(),
      .o_harq_arvalid(harq_arvalid),
      .i_harq_arready,
      .i_harq_rid(ID_HARQ),
      .i_harq_rdata('0),
      .i_harq_rresp,
      .i_harq_rlast,
      .i_harq_rvalid,
      .o_harq_rready(harq_rready),
      .o_harq_awid(),
      .o_harq_awaddr(),
      .o_harq_awlen(),
      .o_harq_awsize(),
      .o_harq_awburst(),
      .o_harq_awvalid(harq_awvalid),
      .i_harq_awready,
      .o_harq_wdata(),
      .o_harq_wstrb(),
      .o_harq_wlast(harq_wlast),
      .o_harq_wvalid(harq_wvalid),
      .i_harq_wready,
      .i_harq_bid(ID_HARQ),
      .i_harq_bresp,
      .i_harq_bvalid,
      .o_harq_bready(harq_bready)
  );

  // events of the table and of its users
  logic write_pick;
  logic write_start;
  logic write_drop;

  assign write_pick  = u_harq.writes.pick_fire;
  assign write_start = u_harq.writes.engine_start;
  assign write_drop  = write_pick && u_harq.writes.aborted_r[u_harq.writes.pick];

  bt_haz_fv #(
      .CHECK_BOUND (CHECK_BOUND),
      .RETIRE_BOUND(RETIRE_BOUND)
  ) haz_fv (
      .i_clk,
      .i_rst_n,
      .i_focus('1),
      .i_alloc_valid(u_harq.hazards.i_alloc_valid),
      .i_alloc_read(u_harq.hazards.i_alloc_read),
      .i_alloc_read_entry(u_harq.hazards.i_alloc_read_entry),
      .i_alloc_write(u_harq.hazards.i_alloc_write),
      .i_alloc_write_entry(u_harq.hazards.i_alloc_write_entry),
      .i_alloc_start(u_harq.hazards.i_alloc_start),
      .i_alloc_end(u_harq.hazards.i_alloc_end),
      .i_read_grant(u_harq.stage_op_take && u_harq.needs_order),
      .i_read_grant_entry(u_harq.stage_cmd.read_entry),
      .i_read_issue(u_harq.reads.load),
      .i_read_issue_entry(u_harq.reads.cur_entry_r),
      .i_read_done(u_harq.reads.burst_done && u_harq.reads.burst_head.last),
      .i_read_done_entry(u_harq.reads.burst_head.entry),
      .i_read_skip(u_harq.stage_pop && u_harq.stage_cmd.harq_read && !u_harq.stage_comb.combine),
      .i_read_skip_entry(u_harq.stage_cmd.read_entry),
      .i_read_retire(u_harq.hazards.i_read_retire),
      .i_write_start(write_start),
      .i_write_cancel(write_pick && !write_start && !write_drop),
      .i_write_drop(write_drop),
      .i_write_entry(u_harq.writes.pick),
      .i_write_done(u_harq.writes.b_retire),
      .i_write_done_entry(u_harq.writes.bq_head.entry),
      .i_write_retire(u_harq.hazards.i_write_retire),
      .i_retire_held(u_harq.jobend_op_valid)
  );

  // a few reorder and lane slots and narrow ranges: a few units, one to MAX_BEATS beats
  function automatic logic used_id(input blkid_t id);
    return 32'(id.rob) < SLOTS_USED && 32'(id.lane_slot) < LANES_USED;
  endfunction

  always_comb begin
    assume (used_id(i_blk_id));
    assume (i_blk_beats != '0 && 32'(i_blk_beats) <= MAX_BEATS);
  end

  // a block's place is used again only after the block has left the core
  logic [BLOCK_IDS-1:0] live_r;
  logic [BLOCK_IDS-1:0] harq_r;
  logic [BLOCK_IDS-1:0] passed_r;
  logic [BLOCK_IDS-1:0] requested_r;
  logic accept;
  assign accept = i_blk_valid && blk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      passed_r <= '0;
      requested_r <= '0;
    end else begin
      if (u_harq.stage_pop) passed_r[u_harq.stage_cmd.blk] <= 1'b1;
      if (i_wb_valid && wb_ready) begin
        requested_r[i_wb_blk] <= 1'b1;
        live_r[i_wb_blk] <= 1'b0;
      end
      if (i_blk_leave) live_r[i_blk_leave_id] <= 1'b0;
      if (accept) begin
        live_r[i_blk_id] <= 1'b1;
        passed_r[i_blk_id] <= 1'b0;
        requested_r[i_blk_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) harq_r[i_blk_id] <= i_blk_harq_en;
  end

  // the block that owns each entry, and the read entry of each block
  blkid_t [HAZ_ENTRIES-1:0] owner_r;
  haz_t [BLOCK_IDS-1:0] read_entry_r;
  logic [BLOCK_IDS-1:0] reads_r;
  always_ff @(posedge i_clk) begin
    if (u_harq.hazards.i_alloc_valid) begin
      owner_r[u_harq.hazards.i_alloc_write_entry] <= u_harq.alloc_cmd_r.blk;
      if (u_harq.hazards.i_alloc_read) begin
        owner_r[u_harq.hazards.i_alloc_read_entry] <= u_harq.alloc_cmd_r.blk;
        read_entry_r[u_harq.alloc_cmd_r.blk] <= u_harq.hazards.i_alloc_read_entry;
      end
    end
    if (!i_rst_n) reads_r <= '0;
    else if (u_harq.alloc_valid_r) reads_r[u_harq.alloc_cmd_r.blk] <= u_harq.alloc_cmd_r.harq_read;
  end

  // a block held at the input stays until taken
  logic blk_held_r;
  blk_t blk_held_r_info;
  always_ff @(posedge i_clk) begin
    blk_held_r <= i_rst_n && i_blk_valid && !blk_ready;
    blk_held_r_info <= blk;
  end

  // A place is taken again once its block has left, while the block's write-back may still
  // hold its entry, so the entries in use are bounded here rather than by the places.
  localparam int unsigned ENTRIES_USED = 2 * SLOTS_USED * LANES_USED;

  function automatic int unsigned held_entries();
    int unsigned count = 0;
    for (int e = 0; e < ENTRIES_USED; e++) begin
      count += 32'(u_harq.read_active[e] || u_harq.write_active[e]);
    end
    return count;
  endfunction

  always_comb begin
    if (i_blk_valid) begin
      assume (held_entries() + (u_harq.alloc_valid_r ? 32'(u_harq.alloc_cmd_r.harq_en)
              + 32'(u_harq.alloc_cmd_r.harq_read) : 0) + 32'(i_blk_harq_en)
              + 32'(i_blk_harq_en && !i_blk_new_data) <= ENTRIES_USED);
    end
  end

  // the core finishes a block only after its combined data, so after its read
  always_comb begin
    if (i_blk_valid) assume (!live_r[i_blk_id]);
    if (blk_held_r) assume (i_blk_valid && blk == blk_held_r_info);
    if (i_blk_leave) begin
      assume (live_r[i_blk_leave_id] && !harq_r[i_blk_leave_id] && passed_r[i_blk_leave_id]);
    end
    if (i_wb_valid) begin
      assume (live_r[i_wb_blk] && harq_r[i_wb_blk] && passed_r[i_wb_blk]);
      assume (!requested_r[i_wb_blk]
              && !(reads_r[i_wb_blk] && u_harq.read_active[read_entry_r[i_wb_blk]]));
    end
  end

  // the slot table and the combiner are cut away: results only for a waiting block, and
  // landed beats taken only once they are there
  always_comb begin
    if (u_harq.result_valid) assume (u_harq.stage_state_r == 2'd1);
    if (u_harq.land_take) assume (u_harq.land_valid);
  end

  // responses only for transfers that were issued
  logic [OPEN_W-1:0] ar_open_r;
  logic [OPEN_W-1:0] aw_open_r;
  logic [OPEN_W-1:0] w_open_r;
  logic r_done;
  logic b_done;
  assign r_done = i_harq_rvalid && harq_rready && i_harq_rlast;
  assign b_done = i_harq_bvalid && harq_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_open_r <= '0;
      aw_open_r <= '0;
      w_open_r  <= '0;
    end else begin
      ar_open_r <= ar_open_r + OPEN_W'(harq_arvalid && i_harq_arready) - OPEN_W'(r_done);
      aw_open_r <= aw_open_r + OPEN_W'(harq_awvalid && i_harq_awready) - OPEN_W'(b_done);
      w_open_r  <= w_open_r + OPEN_W'(harq_wvalid && i_harq_wready && harq_wlast) - OPEN_W'(b_done);
    end
  end

  always_comb begin
    if (i_harq_rvalid) assume (ar_open_r != '0);
    if (i_harq_bvalid) assume (aw_open_r != '0 && w_open_r != '0);
  end

  // for the bound, the slot table takes an operation in every cycle, as it does after its
  // reset sweep
  if (CHECK_BOUND) begin : g_bound_env
    always_comb assume (u_harq.op_ready);
  end

`ifdef FORMAL

  // lemmas that tie the design state to the reference table, for induction
  localparam int unsigned STAGE_DEPTH = ROB_SLOTS + 2;
  localparam int unsigned BLOCKS_USED = SLOTS_USED * LANES_USED;

  typedef logic [HAZ_ENTRIES-1:0] mask_t;

  mask_t ra;
  mask_t wa;
  mask_t rg;
  mask_t wg;
  mask_t we;
  assign ra = haz_fv.read_active_r;
  assign wa = haz_fv.write_active_r;
  assign rg = haz_fv.read_granted_r;
  assign wg = haz_fv.write_granted_r;
  assign we = haz_fv.write_effect_r;

  // the blocks the environment may use, in a fixed order
  function automatic blkid_t block_of(input int unsigned index);
    return '{rob: rob_t'(index / LANES_USED), lane_slot: lane_slot_t'(index % LANES_USED)};
  endfunction

  function automatic logic [BLOCK_IDS-1:0] used_blocks();
    logic [BLOCK_IDS-1:0] result = '0;
    for (int index = 0; index < BLOCKS_USED; index++) result[block_of(index)] = 1'b1;
    return result;
  endfunction

  function automatic int unsigned wrap(input int unsigned index, input int unsigned depth);
    return (index >= depth) ? index - depth : index;
  endfunction

  // queue entries hold the block's command in their low bits
  function automatic stage_cmd_t stage_entry(input int unsigned offset);
    return stage_cmd_t'(u_harq.stage_fifo.storage_r[
        wrap(32'(u_harq.stage_fifo.read_ptr_r)+offset, STAGE_DEPTH)][$bits(stage_cmd_t)-1:0]);
  endfunction

  function automatic read_cmd_t read_entry(input int unsigned offset);
    return read_cmd_t'(u_harq.read_fifo.storage_r[
        wrap(32'(u_harq.read_fifo.read_ptr_r)+offset, ROB_SLOTS)][$bits(read_cmd_t)-1:0]);
  endfunction

  // bursts as {entry, last}, below the beats to land
  function automatic logic [HAZ_W:0] read_burst(input int unsigned offset);
    return u_harq.reads.burst_fifo.storage_r[
        wrap(32'(u_harq.reads.burst_fifo.read_ptr_r)+offset, READ_BURSTS)][HAZ_W:0];
  endfunction

  function automatic logic [HAZ_W:0] write_burst(input int unsigned offset);
    return u_harq.writes.burst_fifo.storage_r[
        wrap(32'(u_harq.writes.burst_fifo.read_ptr_r)+offset, WRITE_BURSTS)];
  endfunction

  function automatic retire_t retire_entry(input int unsigned offset);
    return retire_t'(u_harq.writes.retire_fifo.storage_r[
                     wrap(32'(u_harq.writes.retire_fifo.read_ptr_r)+offset, HAZ_ENTRIES)]);
  endfunction

  function automatic mask_t in_the_way(input int unsigned q);
    mask_t result;
    for (int p = 0; p < ENTRIES_USED; p++) begin
      result[p] = {1'b0, haz_fv.start_r[p]} < haz_fv.end_r[q]
          && {1'b0, haz_fv.start_r[q]} < haz_fv.end_r[p];
    end
    for (int p = ENTRIES_USED; p < HAZ_ENTRIES; p++) result[p] = 1'b0;
    return result & haz_fv.older_r[q];
  endfunction

  function automatic logic one_at_most(input mask_t bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic int unsigned entries_held();
    int unsigned count = 0;
    for (int e = 0; e < ENTRIES_USED; e++) count += 32'(ra[e] || wa[e]);
    return count;
  endfunction

  // the table itself, and the room counted for it
  always_comb begin
    if (i_rst_n) begin
      l_read_active : assert (u_harq.hazards.read_active_r == ra);
      l_write_active : assert (u_harq.hazards.write_active_r == wa);
      l_unused :
      assert (((ra | wa | u_harq.writes.requested_r | u_harq.writes.issued_r
                | u_harq.write_retire) >> ENTRIES_USED) == '0
              && (live_r & ~used_blocks()) == '0);
      l_kinds : assert ((ra & wa) == '0 && (ra & wg) == '0 && (wa & rg) == '0);
      l_write_granted : assert ((we & ~wg) == '0);
      l_room :
      assert (32'(u_harq.room_r) + (u_harq.alloc_valid_r ? 32'(u_harq.alloc_cmd_r.harq_en)
                                    + 32'(u_harq.alloc_cmd_r.harq_read) : 0)
              == HAZ_ENTRIES - entries_held());
    end
  end

  for (genvar q = 0; q < ENTRIES_USED; q++) begin : g_entry_lemma
    always_comb begin
      if (i_rst_n) begin
        l_older_self : assert (!(ra[q] || wa[q]) || !haz_fv.older_r[q][q]);
        l_older_used : assert (!(ra[q] || wa[q]) || (haz_fv.older_r[q] >> ENTRIES_USED) == '0);
        l_range :
        assert (!(ra[q] || wa[q])
                || (u_harq.hazards.start_r[q] == haz_fv.start_r[q]
                    && u_harq.hazards.end_r[q] == haz_fv.end_r[q]));
        l_read_row : assert (!ra[q] || u_harq.hazards.wait_r[q] == (wa & in_the_way(q)));
        l_write_row : assert (!wa[q] || u_harq.hazards.wait_r[q] == ((ra | wa) & in_the_way(q)));
        l_read_clear : assert (!(ra[q] && rg[q]) || (wa & in_the_way(q)) == '0);
        l_write_clear : assert (!(wa[q] && wg[q] && we[q]) || ((ra | wa) & in_the_way(q)) == '0);
        for (int p = 0; p < ENTRIES_USED; p++) begin
          if (p != q && (ra[p] || wa[p]) && (ra[q] || wa[q])) begin
            assert (haz_fv.older_r[q][p] != haz_fv.older_r[p][q]);
          end
        end

        // owners: a read entry belongs to a live HARQ block, whose write entry is younger
        l_reads_live :
        assert (!ra[q] || (used_id(owner_r[q]) && live_r[owner_r[q]] && harq_r[owner_r[q]]
                           && reads_r[owner_r[q]] && read_entry_r[owner_r[q]] == haz_t'(q)
                           && wa[u_harq.blk_write_entry_r[owner_r[q]]]
                           && owner_r[u_harq.blk_write_entry_r[owner_r[q]]] == owner_r[q]
                           && haz_fv.older_r[u_harq.blk_write_entry_r[owner_r[q]]][q]));
        // a place can take a new block once the write-back is requested, so only an entry
        // not yet requested is still named by its block
        l_write_owner :
        assert (!wa[q] || u_harq.writes.requested_r[q] || wg[q]
                || (used_id(owner_r[q]) && live_r[owner_r[q]] && harq_r[owner_r[q]]
                    && u_harq.blk_write_entry_r[owner_r[q]] == haz_t'(q)));

        // write-back engine
        l_write_shape :
        assert (!wa[q]
                || (u_harq.writes.beats_r[q] != '0 && 32'(u_harq.writes.beats_r[q]) <= MAX_BEATS
                    && u_harq.writes.start_r[q] < UNIT_LIMIT));
        l_requested : assert (!u_harq.writes.requested_r[q] || wa[q]);
        l_issued :
        assert (u_harq.writes.issued_r[q] == (wa[q] && wg[q] && !u_harq.write_retire[q]));
        l_issued_requested : assert (!u_harq.writes.issued_r[q] || u_harq.writes.requested_r[q]);
        l_retiring :
        assert (!u_harq.write_retire[q] || (wa[q] && wg[q] && !u_harq.writes.requested_r[q]));
        l_not_requested :
        assert (!(wa[q] && wg[q]) || u_harq.writes.requested_r[q] || u_harq.write_retire[q]);
      end
    end
  end

  // a block in flight and its entries
  for (genvar index = 0; index < BLOCKS_USED; index++) begin : g_block_lemma
    localparam blkid_t B = block_of(index);
    haz_t write_entry;
    assign write_entry = u_harq.blk_write_entry_r[B];
    always_comb begin
      if (i_rst_n) begin
        l_live_write :
        assert (!(live_r[B] && harq_r[B])
                || (wa[write_entry] && owner_r[write_entry] == B
                    && !u_harq.writes.requested_r[write_entry] && !wg[write_entry]
                    && 32'(write_entry) < ENTRIES_USED)
                || (u_harq.alloc_valid_r && u_harq.alloc_cmd_r.blk == B));
        l_requested_block :
        assert (!requested_r[B] || !harq_r[B] || !wa[write_entry] || owner_r[write_entry] != B
                || u_harq.writes.requested_r[write_entry] || wg[write_entry]);
      end
    end
  end

  function automatic logic pointers_agree(input int unsigned read_ptr, input int unsigned write_ptr,
                                          input int unsigned count, input int unsigned depth);
    return write_ptr == wrap(read_ptr + count, depth) && read_ptr < depth;
  endfunction

  // The write-back engine from its start until its burst is issued. Its counts load a cycle
  // after the start, so in that cycle the entry is named while the counts are still zero.
  logic engine_load;
  logic engine_loading;
  assign engine_load = u_harq.writes.eng_load_r;
  assign engine_loading = u_harq.writes.eng_valid_r
      && (engine_load || u_harq.writes.aw_left_r != '0);

  // blocks between acceptance and the read stage
  always_comb begin
    if (i_rst_n) begin
      l_queue_pointers :
      assert (pointers_agree(
          32'(u_harq.stage_fifo.read_ptr_r),
          32'(u_harq.stage_fifo.write_ptr_r),
          32'(u_harq.stage_fifo.count_r),
          STAGE_DEPTH
      ) && pointers_agree(
          32'(u_harq.read_fifo.read_ptr_r),
          32'(u_harq.read_fifo.write_ptr_r),
          32'(u_harq.read_fifo.count_r),
          ROB_SLOTS
      ) && pointers_agree(
          32'(u_harq.reads.burst_fifo.read_ptr_r),
          32'(u_harq.reads.burst_fifo.write_ptr_r),
          32'(u_harq.reads.burst_fifo.count_r),
          READ_BURSTS
      ) && pointers_agree(
          32'(u_harq.writes.burst_fifo.read_ptr_r),
          32'(u_harq.writes.burst_fifo.write_ptr_r),
          32'(u_harq.writes.burst_fifo.count_r),
          WRITE_BURSTS
      ) && pointers_agree(
          32'(u_harq.writes.retire_fifo.read_ptr_r),
          32'(u_harq.writes.retire_fifo.write_ptr_r),
          32'(u_harq.writes.retire_fifo.count_r),
          HAZ_ENTRIES
      ));
      l_alloc_block :
      assert (!u_harq.alloc_valid_r
              || (used_id(u_harq.alloc_cmd_r.blk) && live_r[u_harq.alloc_cmd_r.blk]
                  && !passed_r[u_harq.alloc_cmd_r.blk]
                  && harq_r[u_harq.alloc_cmd_r.blk] == u_harq.alloc_cmd_r.harq_en));
      l_alloc_read :
      assert (!u_harq.alloc_valid_r
                             || u_harq.alloc_cmd_r.harq_read
                                == (u_harq.alloc_cmd_r.harq_en && !u_harq.alloc_cmd_r.new_data));
      l_stage_count : assert (32'(u_harq.stage_count) <= BLOCKS_USED);
      l_stage_state :
      assert (u_harq.stage_state_r == 2'd0
              || (u_harq.stage_count != '0 && u_harq.stage_state_r != 2'd3));
      l_read_count : assert (32'(u_harq.read_fifo.count_r) <= BLOCKS_USED);
      l_read_bursts :
      assert (32'(u_harq.reads.burst_fifo.count_r) <= BLOCKS_USED
              && 32'(u_harq.reads.burst_fifo.count_r) == 32'(ar_open_r) + 32'(u_harq.reads.ar_valid_r));
      l_write_bursts :
      assert (32'(u_harq.writes.burst_fifo.count_r) <= ENTRIES_USED
              && 32'(u_harq.writes.burst_fifo.count_r)
                 == 32'(aw_open_r) + 32'(u_harq.writes.aw_valid_r));
      l_retire_count : assert (32'(u_harq.writes.retire_fifo.count_r) <= ENTRIES_USED);
      l_read_cur :
      assert (!u_harq.reads.cur_valid_r
              || (32'(u_harq.reads.cur_entry_r) < ENTRIES_USED && ra[u_harq.reads.cur_entry_r]
                  && rg[u_harq.reads.cur_entry_r] && passed_r[owner_r[u_harq.reads.cur_entry_r]]
                  && u_harq.reads.cur_left_r != '0
                  && 32'(u_harq.reads.cur_left_r) <= MAX_BEATS
                  && u_harq.reads.cur_unit_r < UNIT_LIMIT
                  && u_harq.reads.length_r
                     == burst_beats(u_harq.reads.cur_unit_r[5:0], u_harq.reads.cur_left_r)
                  && u_harq.reads.final_r
                     == (u_harq.reads.cur_left_r == beats_t'(u_harq.reads.length_r))));
      // the entries found a cycle ahead are free for the block that takes them
      l_entries_free :
      assert (!(u_harq.alloc_valid_r && u_harq.alloc_cmd_r.harq_en)
              || (32'(u_harq.first_entry_r) < ENTRIES_USED
                  && !(ra[u_harq.first_entry_r] || wa[u_harq.first_entry_r])
                  && (!u_harq.alloc_cmd_r.harq_read
                      || (32'(u_harq.second_entry_r) < ENTRIES_USED
                          && u_harq.second_entry_r != u_harq.first_entry_r
                          && !(ra[u_harq.second_entry_r] || wa[u_harq.second_entry_r])))));
      // a head past its slot operation needed one, and reads only if it is a reading block
      l_stage_taken :
      assert (u_harq.stage_state_r == 2'd0 || (u_harq.stage_valid && u_harq.needs_op));
      l_stage_combine :
      assert (!(u_harq.stage_state_r == 2'd2 && u_harq.stage_combine_r) || u_harq.stage_cmd.harq_read);
      // a slot operation formed a cycle ahead is offered only while its head may take it
      l_stage_op :
      assert (!u_harq.stage_op_ready_r
              || (u_harq.stage_valid && u_harq.stage_state_r == 2'd0 && u_harq.needs_op
                  && !(u_harq.needs_order && u_harq.blocked[u_harq.stage_cmd.read_entry])));
      l_retire_stage :
      assert ((u_harq.read_retire_stage & ~ra) == '0 && one_at_most(u_harq.read_retire_stage));
      l_retire_data :
      assert ((u_harq.read_retire_data & ~ra) == '0 && one_at_most(
          u_harq.read_retire_data
      ) && (u_harq.read_retire_data & u_harq.read_retire_stage) == '0);
      l_write_retire : assert (one_at_most(u_harq.write_retire));
      l_engine_idle :
      assert (u_harq.writes.eng_valid_r || (!engine_load && u_harq.writes.aw_left_r == '0));
      l_engine_load :
      assert (!engine_load || (u_harq.writes.aw_left_r == '0 && !u_harq.writes.eng_started_r));
      l_engine :
      assert (!engine_loading
              || (32'(u_harq.writes.eng_entry_r) < ENTRIES_USED
                  && u_harq.writes.issued_r[u_harq.writes.eng_entry_r]
                  && we[u_harq.writes.eng_entry_r] && !u_harq.write_retire[u_harq.writes.eng_entry_r]
                  && (engine_load
                      || (32'(u_harq.writes.aw_left_r) <= MAX_BEATS
                          && u_harq.writes.aw_unit_r < UNIT_LIMIT))));
    end
  end

  // blocks in the stage and read queues, write entries in the write queues
  for (genvar offset = 0; offset < ENTRIES_USED; offset++) begin : g_queue_lemma
    stage_cmd_t stage;
    read_cmd_t read;
    assign stage = stage_entry(offset);
    assign read = read_entry(offset);
    always_comb begin
      if (i_rst_n) begin
        if (offset < 32'(u_harq.stage_count)) begin
          l_stage_block :
          assert (used_id(stage.blk) && live_r[stage.blk] && !passed_r[stage.blk]
                  && harq_r[stage.blk] == stage.harq_en && reads_r[stage.blk] == stage.harq_read);
          l_stage_kind : assert (stage.harq_read == (stage.harq_en && !stage.new_data));
          l_stage_read :
          assert (!stage.harq_read
                  || (ra[stage.read_entry] && owner_r[stage.read_entry] == stage.blk
                      && read_entry_r[stage.blk] == stage.read_entry
                      && 32'(stage.read_entry) < ENTRIES_USED));
          l_stage_write :
          assert (!stage.harq_en
                  || (wa[stage.write_entry] && !wg[stage.write_entry]
                      && owner_r[stage.write_entry] == stage.blk
                      && u_harq.blk_write_entry_r[stage.blk] == stage.write_entry
                      && 32'(stage.write_entry) < ENTRIES_USED));
          l_stage_granted :
          assert (!stage.harq_read
                  || rg[stage.read_entry] == (offset == 0 && u_harq.stage_state_r != 2'd0));
          l_stage_retire :
          assert (!stage.harq_read
                  || (!u_harq.read_retire_stage[stage.read_entry]
                      && !u_harq.read_retire_data[stage.read_entry]));
          l_stage_range :
          assert (stage.beats != '0 && 32'(stage.beats) <= MAX_BEATS && stage.start < UNIT_LIMIT);
          for (int other = 0; other < offset; other++) begin
            assert (stage_entry(other).blk != stage.blk);
          end
        end
        if (offset < 32'(u_harq.read_fifo.count_r)) begin
          l_read_entry :
          assert (32'(read.entry) < ENTRIES_USED && ra[read.entry] && rg[read.entry]
                  && passed_r[owner_r[read.entry]] && read.beats != '0
                  && 32'(read.beats) <= MAX_BEATS && read.start < UNIT_LIMIT
                  && !(u_harq.reads.cur_valid_r && u_harq.reads.cur_entry_r == read.entry)
                  && !u_harq.read_retire_data[read.entry]);
          for (int other = 0; other < offset; other++) begin
            assert (read_entry(other).entry != read.entry);
          end
        end
        if (offset < 32'(u_harq.reads.burst_fifo.count_r)) begin
          l_read_burst :
          assert (read_burst(
              offset
          ) [0] && 32'(read_burst(
              offset
          ) [HAZ_W:1]) < ENTRIES_USED && ra[read_burst(
              offset
          ) [HAZ_W:1]] && rg[read_burst(
              offset
          ) [HAZ_W:1]] && passed_r[owner_r[read_burst(
              offset
          ) [HAZ_W:1]]] && !u_harq.read_retire_data[read_burst(
              offset
          ) [HAZ_W:1]] && !(u_harq.reads.cur_valid_r && u_harq.reads.cur_entry_r == read_burst(
              offset
          ) [HAZ_W:1]));
          for (int other = 0; other < offset; other++) begin
            assert (read_burst(other) [HAZ_W:1] != read_burst(offset) [HAZ_W:1]);
          end
          for (int entry = 0; entry < BLOCKS_USED; entry++) begin
            if (entry < 32'(u_harq.read_fifo.count_r)) begin
              assert (read_entry(entry).entry != read_burst(offset) [HAZ_W:1]);
            end
          end
        end
        if (offset < 32'(u_harq.writes.burst_fifo.count_r)) begin
          l_write_burst :
          assert (write_burst(
              offset
          ) [0] && 32'(write_burst(
              offset
          ) [HAZ_W:1]) < ENTRIES_USED && u_harq.writes.issued_r[write_burst(
              offset
          ) [HAZ_W:1]] && we[write_burst(
              offset
          ) [HAZ_W:1]]);
          for (int other = 0; other < offset; other++) begin
            assert (write_burst(other) [HAZ_W:1] != write_burst(offset) [HAZ_W:1]);
          end
          l_write_burst_engine :
          assert (!engine_loading || u_harq.writes.eng_entry_r != write_burst(offset) [HAZ_W:1]);
        end
        if (offset < 32'(u_harq.writes.retire_fifo.count_r)) begin
          l_retire_entry :
          assert (32'(retire_entry(
              offset
          ).entry) < ENTRIES_USED && u_harq.writes.issued_r[retire_entry(
              offset
          ).entry]);
          l_retire_engine :
          assert (!engine_loading || u_harq.writes.eng_entry_r != retire_entry(offset).entry);
          l_retire_kind :
          assert ((retire_entry(offset).kind == RET_NONE) == !we[retire_entry(offset).entry]);
          for (int other = 0; other < offset; other++) begin
            assert (retire_entry(other).entry != retire_entry(offset).entry);
          end
          for (int burst = 0; burst < ENTRIES_USED; burst++) begin
            if (burst < 32'(u_harq.writes.burst_fifo.count_r)) begin
              assert (retire_entry(offset).entry != write_burst(burst) [HAZ_W:1]);
            end
          end
        end
      end
    end
  end

  // time to retire: a read at once, a write-back after the entries ahead of it in the
  // retire queue, one per cycle
  if (CHECK_BOUND) begin : g_bound_lemma
    function automatic logic queued(input int unsigned entry, input int unsigned wait_cycles);
      logic found;
      found = 1'b0;
      for (int offset = 0; offset < ENTRIES_USED; offset++) begin
        if (offset < 32'(u_harq.writes.retire_fifo.count_r) && 32'(retire_entry(
                offset
            ).entry) == entry && wait_cycles + offset < RETIRE_BOUND - 1) begin
          found = 1'b1;
        end
      end
      return found;
    endfunction

    always_comb begin
      if (i_rst_n) begin
        l_read_done : assert (haz_fv.read_done_r == u_harq.hazards.i_read_retire);
      end
    end

    for (genvar e = ENTRIES_USED; e < HAZ_ENTRIES; e++) begin : g_unused
      always_comb begin
        if (i_rst_n) begin
          l_unused_wait :
          assert (!haz_fv.read_done_r[e] && !haz_fv.write_done_r[e]
                  && haz_fv.read_wait_r[e] == '0 && haz_fv.write_wait_r[e] == '0);
        end
      end
    end

    for (genvar e = 0; e < ENTRIES_USED; e++) begin : g_entry
      always_comb begin
        if (i_rst_n) begin
          l_read_wait : assert (haz_fv.read_wait_r[e] == '0);
          l_write_wait :
          assert (!haz_fv.write_done_r[e]
                  || (u_harq.write_retire[e] ? 32'(haz_fv.write_wait_r[e]) < RETIRE_BOUND
                      : queued(
              e, 32'(haz_fv.write_wait_r[e])
          )));
          l_write_queued : assert (haz_fv.write_done_r[e] || !queued(e, 0));
          l_write_pulse : assert (!u_harq.write_retire[e] || haz_fv.write_done_r[e]);
        end
      end
    end
  end

`endif

endmodule
`default_nettype wire
