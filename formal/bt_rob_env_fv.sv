`default_nettype none
module bt_rob_env_fv
  import bt_pkg::*;
  import bt_out_pkg::*;
#(
    parameter  bit          READY_PORT     = 1'b0,
    parameter  bit          CHECK_PROGRESS = 1'b0,
    parameter  int unsigned PROGRESS_BOUND = ROB_WORDS + 3,
    // reorder slots and blocks per pack of the proof, smaller than the design's
    parameter  int unsigned SLOTS          = 4,
    parameter  int unsigned PACK           = 2,
    localparam int unsigned BLOCKS         = SLOTS * PACK
) (
    input logic i_clk,
    input logic i_rst_n,

    // block fields left free
    input logic                    i_blk_valid,
    input logic                    i_blk_skip,
    input pack_log_t               i_pack_log,
    input pack_count_t             i_pack_size,
    input job_id_t                 i_task_job,
    input logic                    i_task_desc_err,
    input logic                    i_task_harq_en,
    input logic        [      1:0] i_task_c,
    input logic        [      1:0] i_task_r,
    input logic        [TBS_W-1:0] i_task_a,
    input logic        [  K_W-1:0] i_task_kp,
    input logic        [      6:0] i_task_out_line,
    input logic        [      6:0] i_task_status_line,

    // pack closes and block status
    input logic                    i_close_valid,
    input logic                    i_status_valid,
    input rob_t                    i_status_rob,
    input lane_slot_t              i_status_lane,
    input logic       [ITER_W-1:0] i_status_iterations,
    input logic       [       4:0] i_status_flags,

    input logic    i_abort_valid,
    input job_id_t i_abort_job,

    // ring head writes
    input logic       i_hwb_valid,
    input logic [6:0] i_hwb_line,

    // system write port
    input logic       i_sys_awready,
    input logic       i_sys_wready,
    input logic       i_sys_bvalid,
    input logic [1:0] i_sys_bresp
);

  localparam int unsigned OPEN_W = $clog2(WR_OUTSTANDING + 4);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned LANE_IDX_W = $clog2(PACK);
  localparam int unsigned BLOCK_W = SLOT_IDX_W + LANE_IDX_W;

  // room for the four words in the drain pipeline, the one issued and the held beat
  localparam int unsigned DRAIN_ROOM = 6;

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  // packs of the dispatch model
  logic [SLOT_IDX_W-1:0] alloc_r;
  logic [SLOT_IDX_W-1:0] last_r;
  logic [SLOT_IDX_W-1:0] close_r;
  logic [COUNT_W-1:0] packs_r;
  logic [COUNT_W-1:0] open_r;
  logic [SLOTS-1:0] used_r;
  pack_log_t [SLOTS-1:0] log_r;
  pack_count_t [SLOTS-1:0] size_r;
  pack_count_t [SLOTS-1:0] arrived_r;
  logic pending;
  logic new_pack;
  logic close_new;
  logic dispatch;
  logic rob_free_valid;

  assign pending   = packs_r != '0 && arrived_r[last_r] < size_r[last_r];
  assign dispatch  = i_blk_valid;
  assign new_pack  = dispatch && !pending;
  assign close_new = i_close_valid && !pending && close_r == alloc_r && packs_r == open_r;

  // block image
  blk_t blk;
  always_comb begin
    blk = '0;
    blk.task_info.job.job = i_task_job;
    blk.task_info.job.desc_err = i_task_desc_err;
    blk.task_info.job.harq_en = i_task_harq_en;
    blk.task_info.job.c = cb_t'(i_task_c);
    blk.task_info.job.a = i_task_a;
    blk.task_info.job.kp = i_task_kp;
    blk.task_info.job.out_addr = ADDR_W'({i_task_out_line, 5'd0});
    blk.task_info.job.status_addr = ADDR_W'({i_task_status_line, 5'd0});
    blk.task_info.r = cb_t'(i_task_r);
    blk.task_info.first = i_task_r == '0;
    blk.task_info.last = i_task_desc_err || i_task_r == i_task_c - 1'b1;
    blk.task_info.e = E_W'(1);
    if (pending) begin
      blk.rob = rob_t'(last_r);
      blk.pack.lane_slot = lane_slot_t'(arrived_r[last_r]);
      blk.pack.slots_log = log_r[last_r];
    end else begin
      blk.rob = rob_t'(alloc_r);
      blk.pack.lane_slot = '0;
      blk.pack.slots_log = i_pack_log;
    end
    blk.pack.first = blk.pack.lane_slot == '0;
  end

  blkid_t alloc_blk;
  assign alloc_blk.rob = blk.rob;
  assign alloc_blk.lane_slot = blk.pack.lane_slot;

  pack_close_t close;
  always_comb begin
    close = '0;
    close.rob = rob_t'(close_r);
    close.count = close_new ? i_pack_size : size_r[close_r];
  end

  blkid_t status_blk;
  cb_status_t status;
  always_comb begin
    status_blk.rob = i_status_rob;
    status_blk.lane_slot = i_status_lane;
    status = '0;
    status.iterations = i_status_iterations;
    {status.pass, status.crc_ok, status.syndrome_ok, status.check_pass, status.aborted} =
        i_status_flags;
  end

  // design under proof
  logic out_blk_ready;
  logic close_ready;
  logic status_ready;
  logic job_free_valid;
  job_id_t job_free_id;
  logic hwb_ready;
  logic job_done_valid;
  logic sys_awvalid;
  logic sys_wvalid;
  logic sys_wlast;
  logic sys_bready;

  // hard-bit words and HARQ flags carry data only, so they stay idle here
  bt_out #(
      .SLOTS(SLOTS),
      .PACK (PACK)
  ) u_out (
      .i_clk,
      .i_rst_n,
      .i_blk_valid(dispatch),
      .o_blk_ready(out_blk_ready),
      .i_blk(blk),
      .i_blk_skip(i_blk_skip),
      .i_rob_valid('0),
      .o_rob_ready(),
      .i_rob_slot('0),
      .i_rob_word('0),
      .i_rob_data('0),
      .i_status_valid,
      .o_status_ready(status_ready),
      .i_status_blk(status_blk),
      .i_status(status),
      .i_flags_valid(1'b0),
      .i_flags_blk('0),
      .i_flags('0),
      .i_gen_valid(1'b0),
      .i_gen_job('0),
      .i_gen('0),
      .i_abort_valid,
      .i_abort_job,
      .i_abort_lookup(1'b0),
      .i_close_valid,
      .o_close_ready(close_ready),
      .i_close(close),
      .o_rob_free_valid(rob_free_valid),
      .o_job_done_valid(job_done_valid),
      .o_job_done(),
      .o_job_free_valid(job_free_valid),
      .o_job_free_id(job_free_id),
      .o_jobend_valid(),
      .o_jobend_job(),
      .o_jobend_pass(),
      .o_hdr_issue_valid(),
      .o_hdr_issue_job(),
      .i_hwb_valid,
      .o_hwb_ready(hwb_ready),
      .i_hwb_addr(ADDR_W'({i_hwb_line, 5'd0})),
      .i_hwb_data('0),
      .o_hwb_done_valid(),
      .o_hwb_done_err(),
      .o_wr_err_valid(),
      .o_wr_err_ring(),
      .o_sys_awid(),
      .o_sys_awaddr(),
      .o_sys_awlen(),
      .o_sys_awsize(),
      .o_sys_awburst(),
      .o_sys_awvalid(sys_awvalid),
      .i_sys_awready,
      .o_sys_wdata(),
      .o_sys_wstrb(),
      .o_sys_wlast(sys_wlast),
      .o_sys_wvalid(sys_wvalid),
      .i_sys_wready,
      .i_sys_bid(AWID_SYS),
      .i_sys_bresp,
      .i_sys_bvalid,
      .o_sys_bready(sys_bready)
  );

  // properties
  bt_rob_fv #(
      .SLOTS(SLOTS),
      .PACK(PACK),
      .CHECK_PROGRESS(CHECK_PROGRESS),
      .PROGRESS_BOUND(PROGRESS_BOUND)
  ) rob_fv (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid(dispatch && out_blk_ready),
      .i_alloc_blk(alloc_blk),
      .i_alloc_first(blk.pack.first),
      .i_alloc_skip(i_blk_skip),
      .i_close_valid(i_close_valid && close_ready),
      .i_close(close),
      .i_status_valid(i_status_valid && status_ready),
      .i_status_blk(status_blk),
      .i_status(status),
      .i_head_valid(u_out.blk_head_valid),
      .i_head_blk(u_out.head_blk),
      .i_head_skip(u_out.blk_head.skip),
      .i_drain_start(u_out.drain.start),
      .i_drain_status(u_out.head_status),
      .i_drain_held(u_out.drain.state_r != 2'd0 && !u_out.drain.space_ok),
      .i_drained(u_out.blk_pop),
      .i_free_valid(rob_free_valid)
  );

  // packs in dispatch order, each declared with its size when it opens, by its first block or
  // by a close that comes before its blocks; closes in pack order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      last_r  <= '0;
      close_r <= '0;
      packs_r <= '0;
      open_r  <= '0;
      used_r  <= '0;
    end else begin
      if (new_pack || close_new) begin
        alloc_r <= alloc_r + 1'b1;
        last_r <= alloc_r;
        used_r[alloc_r] <= 1'b1;
      end
      if (i_close_valid) close_r <= close_r + 1'b1;
      if (rob_free_valid) used_r[rob_fv.oldest_r] <= 1'b0;
      packs_r <= packs_r + COUNT_W'(new_pack || close_new) - COUNT_W'(rob_free_valid);
      open_r  <= open_r + COUNT_W'(new_pack || close_new) - COUNT_W'(i_close_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n) begin
        arrived_r[slot] <= '0;
      end else if ((new_pack || close_new) && alloc_r == SLOT_IDX_W'(slot)) begin
        arrived_r[slot] <= pack_count_t'(new_pack);
        size_r[slot] <= i_pack_size;
        log_r[slot] <= i_pack_log;
      end else if (dispatch && pending && last_r == SLOT_IDX_W'(slot)) begin
        arrived_r[slot] <= arrived_r[slot] + 1'b1;
      end
    end
  end

  always_comb begin
    assume (32'(i_pack_log) <= LANE_IDX_W);
    assume (i_pack_size != '0 && i_pack_size <= pack_count_t'(1 << i_pack_log));
    if (new_pack || close_new) assume (32'(packs_r) < SLOTS);
    if (close_new) assume (!dispatch);
    if (i_close_valid) assume (open_r != '0 || close_new);
  end

  // job stream: blocks of one job in order, identifiers unique while in flight
  logic in_job_r;
  job_id_t job_r;
  logic [1:0] c_r;
  logic [1:0] r_r;
  logic desc_err_r;
  logic harq_en_r;
  logic [TBS_W-1:0] a_r;
  logic [K_W-1:0] kp_r;
  logic [6:0] out_line_r;
  logic [6:0] status_line_r;
  logic [JOB_SLOTS-1:0] job_live_r;
  logic [K_W-1:0] blk_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_job_r   <= 1'b0;
      job_live_r <= '0;
    end else begin
      if (dispatch) in_job_r <= !blk.task_info.last;
      if (job_free_valid) job_live_r[job_free_id] <= 1'b0;
      if (dispatch && blk.task_info.first) job_live_r[i_task_job] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch) begin
      job_r <= i_task_job;
      c_r <= i_task_c;
      r_r <= i_task_r;
      desc_err_r <= i_task_desc_err;
      harq_en_r <= i_task_harq_en;
      a_r <= i_task_a;
      kp_r <= i_task_kp;
      out_line_r <= i_task_out_line;
      status_line_r <= i_task_status_line;
    end
  end

  assign blk_bits = (i_task_c == 2'd1) ? K_W'(i_task_a) : i_task_kp - K_W'(24);

  always_comb begin
    assume (i_task_c != '0 && i_task_r < i_task_c);
    assume (!i_task_desc_err || (i_task_c == 2'd1 && i_task_r == '0 && i_blk_skip));
    assume (i_task_a >= TBS_W'(24));
    assume (i_task_c != 2'd1 || i_task_a <= TBS_W'(K_MAX - 24));
    assume (i_task_kp > K_W'(24) && i_task_kp <= K_W'(K_MAX));
    if (dispatch) begin
      assume (((blk_bits - 1'b1) >> SHIFT_W) < K_W'(ROB_WORDS >> blk.pack.slots_log));
      if (in_job_r) begin
        assume (i_task_job == job_r && i_task_r == r_r + 1'b1 && i_task_c == c_r);
        assume (i_task_desc_err == desc_err_r && i_task_harq_en == harq_en_r);
        assume (i_task_a == a_r && i_task_kp == kp_r);
        assume (i_task_out_line == out_line_r && i_task_status_line == status_line_r);
      end else begin
        assume (i_task_r == '0 && !job_live_r[i_task_job]);
      end
    end
  end

  // a core posts the status of a block it holds, once
  logic [ BLOCKS-1:0] on_core_r;
  logic [BLOCK_W-1:0] alloc_block;
  logic [BLOCK_W-1:0] status_block;
  assign alloc_block  = {blk.rob[SLOT_IDX_W-1:0], blk.pack.lane_slot[LANE_IDX_W-1:0]};
  assign status_block = {i_status_rob[SLOT_IDX_W-1:0], i_status_lane[LANE_IDX_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_core_r <= '0;
    end else begin
      if (i_status_valid) on_core_r[status_block] <= 1'b0;
      if (dispatch && !i_blk_skip) on_core_r[alloc_block] <= 1'b1;
    end
  end

  always_comb begin
    if (i_status_valid) begin
      assume (32'(i_status_rob) < SLOTS && 32'(i_status_lane) < PACK && on_core_r[status_block]);
      assume (!i_status_flags[0] || !i_status_flags[4]);
    end
  end

  // write port, modelled only where progress is checked
  if (READY_PORT) begin : g_port

    // at most one head write per completed job, held until taken
    logic [JOB_W:0] hwb_credit_r;
    logic hwb_held_r;
    logic [6:0] hwb_line_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) hwb_credit_r <= '0;
      else if (i_hwb_valid && hwb_ready)
        hwb_credit_r <= hwb_credit_r - 1'b1 + (JOB_W + 1)'(job_done_valid);
      else if (job_done_valid && hwb_credit_r != '1) hwb_credit_r <= hwb_credit_r + 1'b1;
      hwb_held_r <= i_rst_n && i_hwb_valid && !hwb_ready;
      hwb_line_r <= i_hwb_line;
    end
    always_comb begin
      if (hwb_credit_r == '0) assume (!i_hwb_valid);
      if (hwb_held_r) assume (i_hwb_valid && i_hwb_line == hwb_line_r);
    end

    // ready address and data channels, and a response as soon as a write is complete
    logic [OPEN_W-1:0] aw_open_r;
    logic [OPEN_W-1:0] w_open_r;
    logic aw_done;
    logic w_done;
    logic b_done;
    logic b_allowed;
    assign aw_done = sys_awvalid && i_sys_awready;
    assign w_done = sys_wvalid && i_sys_wready && sys_wlast;
    assign b_done = i_sys_bvalid && sys_bready;
    assign b_allowed = sys_bready && aw_open_r != '0 && w_open_r != '0;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_open_r <= '0;
        w_open_r  <= '0;
      end else begin
        aw_open_r <= aw_open_r + OPEN_W'(aw_done) - OPEN_W'(b_done);
        w_open_r  <= w_open_r + OPEN_W'(w_done) - OPEN_W'(b_done);
      end
    end
    always_comb begin
      assume (i_sys_awready && i_sys_wready && i_sys_bvalid == b_allowed);
    end

    // the drain never waits for queue room while the port keeps up
    always_comb begin
      if (i_rst_n) begin
        l_room : assert (u_out.space >= SPACE_W'(DRAIN_ROOM));
        c_job_done : cover (job_done_valid);
        c_head_write : cover (i_hwb_valid && hwb_ready);
        c_room_used : cover (u_out.space < SPACE_W'(28));
      end
    end

  end

`ifdef FORMAL

  // lemmas that tie the design state to the reference, for induction
  logic unopened;
  assign unopened = packs_r != '0 && arrived_r[last_r] == '0;

  // packs from the oldest one to a slot, modulo the ring
  function automatic int unsigned age(input logic [SLOT_IDX_W-1:0] slot);
    logic [SLOT_IDX_W-1:0] distance;
    distance = slot - rob_fv.oldest_r;
    return 32'(distance);
  endfunction

  function automatic out_blk_t fifo_entry(input int unsigned index);
    return out_blk_t'(u_out.g_flop_queue.blk_fifo.storage_r[index]);
  endfunction

  always_comb begin
    if (i_rst_n) begin
      l_alloc : assert (rob_fv.alloc_r == alloc_r - SLOT_IDX_W'(unopened));
      l_packs : assert (rob_fv.count_r == packs_r - COUNT_W'(unopened));
      l_last :
      assert (packs_r == '0 || rob_fv.count_r == '0 || unopened || rob_fv.last_r == last_r);
      l_last_slot : assert (packs_r == '0 || last_r == alloc_r - 1'b1);
      l_ring : assert (alloc_r == rob_fv.oldest_r + SLOT_IDX_W'(packs_r));
      l_count : assert (32'(packs_r) <= SLOTS && open_r <= packs_r);
      l_close_ring : assert (close_r == alloc_r - SLOT_IDX_W'(open_r));
      l_free : assert (u_out.rob.free_r == rob_fv.oldest_r);
      l_done : assert (u_out.rob.done_r == rob_fv.status_r);
      l_drain :
      assert (u_out.drain.state_r == 2'd0
              || (rob_fv.head_complete && u_out.drain.blk_r.rob == rob_t'(rob_fv.expect_rob)
                  && u_out.drain.blk_r.lane_slot == lane_slot_t'(rob_fv.drained_r[rob_fv.expect_rob])
                  && u_out.drain.blk_r.skip == rob_fv.skip_r[rob_fv.expect_block]));
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_lemma
    always_comb begin
      if (i_rst_n) begin
        l_slot_used : assert (used_r[slot] == (age(SLOT_IDX_W'(slot)) < 32'(packs_r)));
        l_slot_opened : assert (rob_fv.used_r[slot] == (used_r[slot] && (arrived_r[slot] != '0)));
        l_slot_arrived : assert (!used_r[slot] || rob_fv.arrived_r[slot] == arrived_r[slot]);
        l_slot_size :
        assert (!used_r[slot] || (size_r[slot] != '0 && arrived_r[slot] <= size_r[slot]
                                  && size_r[slot] <= pack_count_t'(1 << log_r[slot])
                                  && 32'(log_r[slot]) <= LANE_IDX_W));
        l_slot_closed :
        assert (rob_fv.closed_r[slot] == (used_r[slot] && age(
            SLOT_IDX_W'(slot)
        ) < 32'(packs_r - open_r)));
        l_slot_design_closed : assert (u_out.rob.closed_r[slot] == rob_fv.closed_r[slot]);
        l_slot_design_count :
        assert (!rob_fv.closed_r[slot] || (u_out.rob.count_r[slot] == size_r[slot]
                                           && rob_fv.size_r[slot] == size_r[slot]));
        l_slot_drained :
        assert (u_out.rob.drained_r[slot] == rob_fv.drained_r[slot]
                && rob_fv.drained_r[slot] <= rob_fv.arrived_r[slot]);
        // packs drain one after the other
        l_slot_drain_order :
        assert (!used_r[slot] || (rob_fv.expect_head ? (age(
            SLOT_IDX_W'(slot)
        ) < age(
            rob_fv.expect_rob
        ) ? rob_fv.drained_r[slot] == arrived_r[slot] : age(
            SLOT_IDX_W'(slot)
        ) > age(
            rob_fv.expect_rob
        ) ? rob_fv.drained_r[slot] == '0 : 1'b1) : rob_fv.drained_r[slot] == arrived_r[slot]));
        l_slot_full :
        assert (!used_r[slot] || SLOT_IDX_W'(slot) == last_r || arrived_r[slot] == size_r[slot]);
        l_slot_idle :
        assert (used_r[slot] || (rob_fv.arrived_r[slot] == '0 && rob_fv.drained_r[slot] == '0));
      end
    end
  end

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block_lemma
    localparam int unsigned SLOT = block / PACK;
    localparam int unsigned LANE = block % PACK;
    logic live;
    assign live = used_r[SLOT] && pack_count_t'(LANE) >= rob_fv.drained_r[SLOT]
        && pack_count_t'(LANE) < arrived_r[SLOT];
    always_comb begin
      if (i_rst_n) begin
        l_block_status : assert (!rob_fv.status_r[block] || (live && !rob_fv.skip_r[block]));
        l_block_skip : assert (!rob_fv.skip_r[block] || live);
        l_block_core :
        assert (on_core_r[block] == (live && !rob_fv.skip_r[block] && !rob_fv.status_r[block]));
        l_block_posted :
        assert (!rob_fv.status_r[block]
                || u_out.rob.status_r[block] == kept_status_t'(rob_fv.posted_r[block]));
      end
    end
  end

  // the queue holds the live blocks in dispatch order
  logic [$clog2(BLOCKS+1)-1:0] live_blocks;
  always_comb begin
    live_blocks = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (used_r[slot])
        live_blocks = live_blocks + ($clog2(BLOCKS + 1))'(arrived_r[slot] - rob_fv.drained_r[slot]);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      l_fifo_count : assert (u_out.g_flop_queue.blk_fifo.count_r == live_blocks);
      l_fifo_write :
      assert (u_out.g_flop_queue.blk_fifo.write_ptr_r
              == u_out.g_flop_queue.blk_fifo.read_ptr_r + $clog2(
          BLOCKS
      )'(live_blocks));
    end
  end

  for (genvar index = 0; index < BLOCKS; index++) begin : g_entry_lemma
    out_blk_t entry;
    logic [$clog2(BLOCKS)-1:0] offset;
    logic [SLOT_IDX_W-1:0] slot;
    assign entry  = fifo_entry(index);
    assign offset = $clog2(BLOCKS)'(index) - u_out.g_flop_queue.blk_fifo.read_ptr_r;
    assign slot   = entry.rob[SLOT_IDX_W-1:0];
    always_comb begin
      if (i_rst_n && 32'(offset) < 32'(live_blocks)) begin
        l_entry_block :
        assert (32'(entry.rob) < SLOTS && used_r[slot] && pack_count_t'(entry.lane_slot) >= rob_fv.drained_r[slot]
                && pack_count_t'(entry.lane_slot) < arrived_r[slot] && entry.slots_log == log_r[slot]
                && entry.skip == rob_fv.skip_r[{slot, entry.lane_slot[LANE_IDX_W-1:0]}]);
        l_entry_size :
        assert (entry.c != '0 && entry.kp > K_W'(24) && entry.kp <= K_W'(K_MAX) && entry.a >= TBS_W'(24)
                && (entry.c != cb_t'(1) || entry.a <= TBS_W'(K_MAX - 24))
                && (entry.skip || entry.desc_err || (((entry.c == cb_t'(1) ? K_W'(entry.a) : entry.kp - K_W'(24))
                    - 1'b1) >> SHIFT_W) < K_W'(ROB_WORDS >> entry.slots_log)));
        // the entry at offset k is the k-th live block counted from the oldest pack
        l_entry_order :
        assert (age(
            slot
        ) < 32'(packs_r) && (offset == '0 ? (slot == rob_fv.expect_rob && pack_count_t
                                             '(entry.lane_slot) == rob_fv.drained_r[slot]) : 1'b1));
      end
    end
    // consecutive entries: the next lane of the same pack or lane 0 of a later pack
    begin : g_pair
      out_blk_t previous;
      assign previous = fifo_entry((index + BLOCKS - 1) % BLOCKS);
      always_comb begin
        if (i_rst_n && 32'(offset) < 32'(live_blocks) && offset != '0) begin
          l_entry_next :
          assert ((previous.rob == entry.rob && entry.lane_slot == previous.lane_slot + 1'b1)
                  || (entry.lane_slot == '0 && entry.rob[SLOT_IDX_W-1:0] == previous.rob[SLOT_IDX_W-1:0] + 1'b1
                      && arrived_r[previous.rob[SLOT_IDX_W-1:0]] == pack_count_t'(previous.lane_slot) + 1'b1));
        end
      end
    end
  end

  // drain timing: one word per cycle from the start, less the cycles held for room
  if (CHECK_PROGRESS) begin : g_drain_lemma
    logic [1:0] state;
    logic [ROBW_W-1:0] word;
    logic [ROBW_W-1:0] last_word;
    logic [$clog2(PROGRESS_BOUND + 1)-1:0] wait_cycles;
    assign state = u_out.drain.state_r;
    assign word = u_out.drain.word_r;
    assign last_word = u_out.drain.last_word_r;
    assign wait_cycles = rob_fv.wait_r;

    always_comb begin
      if (i_rst_n) begin
        l_wait_idle : assert (state != 2'd0 || wait_cycles == '0);
        l_wait_open : assert (rob_fv.head_complete || wait_cycles == '0);
        l_last_word : assert (state == 2'd0 || 32'(last_word) < ROB_WORDS);
        l_word : assert (state != 2'd1 || (word <= last_word && 32'(wait_cycles) == 32'(word) + 1));
        l_wait_flush : assert (state != 2'd2 || 32'(wait_cycles) <= 32'(last_word) + 2);
        l_wait_status : assert (state != 2'd3 || 32'(wait_cycles) <= 32'(last_word) + 3);
      end
    end
  end

`endif

endmodule
`default_nettype wire
