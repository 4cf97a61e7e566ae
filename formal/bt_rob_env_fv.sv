module bt_rob_env_fv
  import bt_pkg::*;
  import bt_out_pkg::*;
#(
    parameter bit          READY_PORT     = 1'b0,
    parameter bit          CHECK_PROGRESS = 1'b0,
    parameter int unsigned PROGRESS_BOUND = ROB_WORDS + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // task fields left free
    input logic                i_task_valid,
    input job_id_t             i_task_job,
    input logic                i_task_desc_err,
    input logic                i_task_harq_en,
    input logic                i_task_new_data,
    input logic    [      1:0] i_task_c,
    input logic    [      1:0] i_task_r,
    input logic    [TBS_W-1:0] i_task_a,
    input logic    [  K_W-1:0] i_task_kp,
    input logic    [      6:0] i_task_out_line,
    input logic    [      6:0] i_task_status_line,

    input logic    i_abort_valid,
    input job_id_t i_abort_job,

    // receivers
    input logic                 i_ingest_blk_ready,
    input logic                 i_rrec_blk_ready,
    input logic                 i_harq_blk_ready,
    input logic [NUM_CORES-1:0] i_core_blk_ready,

    // cores and the HARQ unit
    input logic       [NUM_CORES-1:0] i_done_valid,
    input core_done_t [NUM_CORES-1:0] i_done,
    input logic                       i_wb_ready,
    input logic                       i_release_valid,
    input core_t                      i_release_core,
    input logic                       i_release_buffer,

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

  // room for the four words in the drain pipeline, the one issued and the held beat
  localparam int unsigned DRAIN_ROOM = 6;

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  // task image
  task_t task_info;
  always_comb begin
    task_info = '0;
    task_info.job.job = i_task_job;
    task_info.job.desc_err = i_task_desc_err;
    task_info.job.harq_en = i_task_harq_en;
    task_info.job.new_data = i_task_new_data;
    task_info.job.c = cb_t'(i_task_c);
    task_info.job.a = i_task_a;
    task_info.job.kp = i_task_kp;
    task_info.job.out_addr = ADDR_W'({i_task_out_line, 5'd0});
    task_info.job.status_addr = ADDR_W'({i_task_status_line, 5'd0});
    task_info.r = cb_t'(i_task_r);
    task_info.first = i_task_r == '0;
    task_info.last = i_task_desc_err || i_task_r == i_task_c - 1'b1;
    task_info.e = E_W'(1);
  end

  // design under proof
  logic task_ready;
  blk_t blk;
  logic ingest_blk_valid;
  logic rrec_blk_valid;
  logic harq_blk_valid;
  logic [NUM_CORES-1:0] core_blk_valid;
  logic out_blk_valid;
  logic out_blk_ready;
  logic out_blk_skip;
  logic rob_free_valid;
  logic [NUM_CORES-1:0] done_ready;
  logic status_valid;
  logic status_ready;
  rob_t status_rob;
  cb_status_t status;
  logic wb_valid;
  rob_t wb_rob;
  core_t wb_core;
  logic wb_buffer;
  logic wb_cancel;
  logic wb_aborted;
  logic job_free_valid;
  job_id_t job_free_id;
  logic hwb_ready;
  logic job_done_valid;
  logic sys_awvalid;
  logic sys_wvalid;
  logic sys_wlast;
  logic sys_bready;

  bt_disp u_disp (
      .i_clk,
      .i_rst_n,
      .i_task_valid,
      .o_task_ready(task_ready),
      .i_task(task_info),
      .i_abort_valid,
      .i_abort_job,
      .i_job_free_valid(job_free_valid),
      .i_job_free_id(job_free_id),
      .o_abort_mask(),
      .o_blk(blk),
      .o_ingest_blk_valid(ingest_blk_valid),
      .i_ingest_blk_ready,
      .o_rrec_blk_valid(rrec_blk_valid),
      .i_rrec_blk_ready,
      .o_harq_blk_valid(harq_blk_valid),
      .i_harq_blk_ready,
      .o_core_blk_valid(core_blk_valid),
      .i_core_blk_ready,
      .o_out_blk_valid(out_blk_valid),
      .i_out_blk_ready(out_blk_ready),
      .o_out_blk_skip(out_blk_skip),
      .i_rob_free_valid(rob_free_valid),
      .i_release_valid,
      .i_release_core,
      .i_release_buffer,
      .i_done_valid,
      .o_done_ready(done_ready),
      .i_done,
      .o_status_valid(status_valid),
      .i_status_ready(status_ready),
      .o_status_rob(status_rob),
      .o_status(status),
      .o_wb_valid(wb_valid),
      .i_wb_ready,
      .o_wb_rob(wb_rob),
      .o_wb_core(wb_core),
      .o_wb_buffer(wb_buffer),
      .o_wb_cancel(wb_cancel),
      .o_wb_aborted(wb_aborted)
  );

  // hard-bit words and HARQ flags carry data only, so they stay idle here
  bt_out u_out (
      .i_clk,
      .i_rst_n,
      .i_blk_valid(out_blk_valid),
      .o_blk_ready(out_blk_ready),
      .i_blk(blk),
      .i_blk_skip(out_blk_skip),
      .i_rob_valid('0),
      .o_rob_ready(),
      .i_rob_slot('0),
      .i_rob_word('0),
      .i_rob_data('0),
      .i_status_valid(status_valid),
      .o_status_ready(status_ready),
      .i_status_rob(status_rob),
      .i_status(status),
      .i_flags_valid(1'b0),
      .i_flags_rob('0),
      .i_flags('0),
      .i_gen_valid(1'b0),
      .i_gen_job('0),
      .i_gen('0),
      .i_abort_valid,
      .i_abort_job,
      .i_abort_lookup(1'b0),
      .o_rob_free_valid(rob_free_valid),
      .o_job_done_valid(job_done_valid),
      .o_job_done(),
      .o_job_free_valid(job_free_valid),
      .o_job_free_id(job_free_id),
      .o_jobend_valid(),
      .o_jobend_job(),
      .o_jobend_pass(),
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
      .CHECK_PROGRESS(CHECK_PROGRESS),
      .PROGRESS_BOUND(PROGRESS_BOUND)
  ) rob_fv (
      .i_clk,
      .i_rst_n,
      .i_task_valid,
      .i_task_ready(task_ready),
      .i_task_desc_err,
      .i_alloc_valid(out_blk_valid && out_blk_ready),
      .i_alloc_rob(blk.rob),
      .i_alloc_skip(out_blk_skip),
      .i_status_valid(status_valid && status_ready),
      .i_status_rob(status_rob),
      .i_status(status),
      .i_head_valid(u_out.blk_head_valid),
      .i_head_rob(u_out.blk_head.rob),
      .i_head_skip(u_out.blk_head.skip),
      .i_drain_start(u_out.drain.start),
      .i_drain_status(u_out.head_status),
      .i_drain_held(u_out.drain.state_r != 2'd0 && !u_out.drain.space_ok),
      .i_free_valid(rob_free_valid),
      .i_unseen(2'd0)
  );

  // job stream: blocks of one job in order, identifiers unique while in flight
  logic dispatch;
  logic in_job_r;
  job_id_t job_r;
  logic [1:0] c_r;
  logic [1:0] r_r;
  logic desc_err_r;
  logic harq_en_r;
  logic new_data_r;
  logic [TBS_W-1:0] a_r;
  logic [K_W-1:0] kp_r;
  logic [6:0] out_line_r;
  logic [6:0] status_line_r;
  logic [JOB_SLOTS-1:0] job_live_r;

  assign dispatch = i_task_valid && task_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_job_r   <= 1'b0;
      job_live_r <= '0;
    end else begin
      if (dispatch) in_job_r <= !task_info.last;
      if (job_free_valid) job_live_r[job_free_id] <= 1'b0;
      if (dispatch && task_info.first) job_live_r[i_task_job] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch) begin
      job_r <= i_task_job;
      c_r <= i_task_c;
      r_r <= i_task_r;
      desc_err_r <= i_task_desc_err;
      harq_en_r <= i_task_harq_en;
      new_data_r <= i_task_new_data;
      a_r <= i_task_a;
      kp_r <= i_task_kp;
      out_line_r <= i_task_out_line;
      status_line_r <= i_task_status_line;
    end
  end

  always_comb begin
    assume (i_task_c != '0 && i_task_r < i_task_c);
    assume (!i_task_desc_err || (i_task_c == 2'd1 && i_task_r == '0));
    assume (i_task_a >= TBS_W'(24));
    assume (i_task_c != 2'd1 || i_task_a <= TBS_W'(K_MAX - 24));
    assume (i_task_kp > K_W'(24) && i_task_kp <= K_W'(K_MAX));
    if (i_task_valid) begin
      if (in_job_r) begin
        assume (i_task_job == job_r && i_task_r == r_r + 1'b1 && i_task_c == c_r);
        assume (i_task_desc_err == desc_err_r && i_task_harq_en == harq_en_r);
        assume (i_task_new_data == new_data_r && i_task_a == a_r && i_task_kp == kp_r);
        assume (i_task_out_line == out_line_r && i_task_status_line == status_line_r);
      end else begin
        assume (i_task_r == '0 && !job_live_r[i_task_job]);
      end
    end
  end

  // an offered task stays until taken
  logic  task_held_r;
  task_t task_held_info_r;
  always_ff @(posedge i_clk) begin
    task_held_r <= i_rst_n && i_task_valid && !task_ready;
    task_held_info_r <= task_info;
  end
  always_comb begin
    if (task_held_r) assume (i_task_valid && task_info == task_held_info_r);
  end

  // cores finish only blocks they hold, each once
  logic [ROB_SLOTS-1:0] on_core_r;
  core_t [ROB_SLOTS-1:0] core_of_r;
  logic [ROB_SLOTS-1:0] buffer_of_r;
  job_id_t [ROB_SLOTS-1:0] job_of_r;
  logic [NUM_CORES-1:0][1:0] wb_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_core_r <= '0;
      wb_open_r <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_done_valid[core] && done_ready[core]) on_core_r[i_done[core].rob] <= 1'b0;
      end
      if (core_blk_valid != '0) on_core_r[blk.rob] <= 1'b1;
      if (i_release_valid) wb_open_r[i_release_core][i_release_buffer] <= 1'b0;
      if (wb_valid) wb_open_r[wb_core][wb_buffer] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (core_blk_valid != '0) begin
      core_of_r[blk.rob] <= blk.core;
      buffer_of_r[blk.rob] <= blk.buffer;
      job_of_r[blk.rob] <= blk.task_info.job.job;
    end
  end

  logic [NUM_CORES-1:0] done_held_r;
  core_done_t [NUM_CORES-1:0] done_held_info_r;
  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      done_held_r[core] <= i_rst_n && i_done_valid[core] && !done_ready[core];
    end
    done_held_info_r <= i_done;
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (i_done_valid[core]) begin
        assume (on_core_r[i_done[core].rob] && core_of_r[i_done[core].rob] == core_t'(core));
        assume (i_done[core].core == core_t'(core));
        assume (i_done[core].buffer == buffer_of_r[i_done[core].rob]);
        assume (i_done[core].job == job_of_r[i_done[core].rob]);
      end
      if (done_held_r[core]) begin
        assume (i_done_valid[core] && i_done[core] == done_held_info_r[core]);
      end
    end
    if (i_release_valid) assume (wb_open_r[i_release_core][i_release_buffer]);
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

  // lemmas that tie the design state to the reference ring, for induction
  localparam int unsigned PTR_W = $clog2(ROB_SLOTS);

  // the queue index of a block equals its slot, because both run in dispatch order
  function automatic out_blk_t fifo_entry(input int unsigned slot);
    return out_blk_t'(u_out.blk_fifo.storage_r[slot]);
  endfunction

  always_comb begin
    if (i_rst_n) begin
      l_alloc : assert (u_disp.alloc_r == rob_fv.alloc_r);
      l_used : assert (u_disp.used_r == rob_fv.count_r);
      l_ring : assert (rob_fv.alloc_r == rob_fv.oldest_r + rob_t'(rob_fv.count_r));
      l_count : assert (32'(rob_fv.count_r) <= ROB_SLOTS);
      l_fifo_count : assert (u_out.blk_fifo.count_r == rob_fv.count_r);
      l_fifo_read : assert (u_out.blk_fifo.read_ptr_r == rob_fv.oldest_r);
      l_fifo_write : assert (u_out.blk_fifo.write_ptr_r == rob_fv.alloc_r);
      l_done : assert (u_out.rob.done_r == rob_fv.status_r);
      l_drain :
      assert (u_out.drain.state_r == 2'd0
              || (rob_fv.oldest_complete && u_out.drain.blk_r.rob == rob_fv.oldest_r
                  && u_out.drain.blk_r.skip == rob_fv.skip_r[rob_fv.oldest_r]));
    end
  end

  for (genvar slot = 0; slot < ROB_SLOTS; slot++) begin : g_slot_lemma
    always_comb begin
      if (i_rst_n) begin
        l_slot_used :
        assert (rob_fv.used_r[slot] == (32'(rob_t'(rob_t'(slot) - rob_fv.oldest_r)) < 32'(rob_fv.count_r)));
        l_slot_status : assert (!rob_fv.status_r[slot] || rob_fv.used_r[slot]);
        l_slot_skip :
        assert (!rob_fv.skip_r[slot] || (rob_fv.used_r[slot] && !rob_fv.status_r[slot]));
        l_slot_core :
        assert (on_core_r[slot]
                == (rob_fv.used_r[slot] && !rob_fv.skip_r[slot] && !rob_fv.status_r[slot]));
        l_slot_entry :
        assert (!rob_fv.used_r[slot] || (fifo_entry(
            slot
        ).rob == rob_t'(slot) && fifo_entry(
            slot
        ).skip == rob_fv.skip_r[slot]));
        l_slot_size :
        assert (!rob_fv.used_r[slot] || (fifo_entry(
            slot
        ).c != '0 && fifo_entry(
            slot
        ).kp > K_W'(24) && fifo_entry(
            slot
        ).kp <= K_W'(K_MAX) && fifo_entry(
            slot
        ).a >= TBS_W'(24) && (fifo_entry(
            slot
        ).c != cb_t'(1) || fifo_entry(
            slot
        ).a <= TBS_W'(K_MAX - 24))));
        l_slot_posted :
        assert (!rob_fv.status_r[slot] || rob_fv.keep(
            u_out.rob.status_r[slot]
        ) == rob_fv.posted_r[slot]);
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
        l_wait_open : assert (rob_fv.oldest_complete || wait_cycles == '0);
        l_last_word : assert (state == 2'd0 || 32'(last_word) < ROB_WORDS);
        l_word : assert (state != 2'd1 || (word <= last_word && 32'(wait_cycles) == 32'(word) + 1));
        l_wait_flush : assert (state != 2'd2 || 32'(wait_cycles) <= 32'(last_word) + 2);
        l_wait_status : assert (state != 2'd3 || 32'(wait_cycles) <= 32'(last_word) + 3);
      end
    end
  end

`endif

endmodule
