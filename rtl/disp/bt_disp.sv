module bt_disp
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tasks in job order
    input  logic  i_task_valid,
    output logic  o_task_ready,
    input  task_t i_task,

    // abort broadcast, and the identifier of a job that has completed
    input logic    i_abort_valid,
    input job_id_t i_abort_job,
    input logic    i_job_free_valid,
    input job_id_t i_job_free_id,
    output logic [JOB_SLOTS-1:0] o_abort_mask,

    // dispatched block, one valid per receiver, raised only when every receiver is ready
    output blk_t                 o_blk,
    output logic                 o_ingest_blk_valid,
    input  logic                 i_ingest_blk_ready,
    output logic                 o_rrec_blk_valid,
    input  logic                 i_rrec_blk_ready,
    output logic                 o_harq_blk_valid,
    input  logic                 i_harq_blk_ready,
    output logic [NUM_CORES-1:0] o_core_blk_valid,
    input  logic [NUM_CORES-1:0] i_core_blk_ready,
    output logic                 o_out_blk_valid,
    input  logic                 i_out_blk_ready,
    output logic                 o_out_blk_skip,

    // reorder slots return in order, buffers return after write-back
    input logic  i_rob_free_valid,
    input logic  i_release_valid,
    input core_t i_release_core,
    input logic  i_release_buffer,

    // completion routing
    input  logic       [NUM_CORES-1:0] i_done_valid,
    output logic       [NUM_CORES-1:0] o_done_ready,
    input  core_done_t [NUM_CORES-1:0] i_done,
    output logic                       o_status_valid,
    input  logic                       i_status_ready,
    output rob_t                       o_status_rob,
    output cb_status_t                 o_status,
    output logic                       o_wb_valid,
    input  logic                       i_wb_ready,
    output rob_t                       o_wb_rob,
    output core_t                      o_wb_core,
    output logic                       o_wb_buffer,
    output logic                       o_wb_cancel,
    output logic                       o_wb_aborted
);

  localparam int unsigned COUNT_W = $clog2(ROB_SLOTS + 1);

  rob_t alloc_r;
  logic [COUNT_W-1:0] used_r;
  logic [NUM_CORES-1:0][1:0] busy_r;
  logic [JOB_SLOTS-1:0] abort_r;

  logic slot_free;
  logic aborted;
  logic short_path;
  logic front_ready;
  logic [NUM_CORES-1:0] idle_req;
  logic [NUM_CORES-1:0] free_req;
  logic [NUM_CORES-1:0] idle_grant;
  logic [NUM_CORES-1:0] free_grant;
  logic [NUM_CORES-1:0] core_grant;
  logic [NUM_CORES-1:0] low_busy;
  core_t idle_core;
  core_t free_core;
  logic use_idle;
  core_t core;
  logic buffer;
  logic normal_ok;
  logic dispatch;
  logic dispatch_normal;

  logic free_valid;
  core_t free_done_core;
  logic free_done_buffer;

  // an abort in this cycle already counts
  assign aborted = abort_r[i_task.job.job] || (i_abort_valid && i_abort_job == i_task.job.job);

  // resources
  assign slot_free = used_r != COUNT_W'(ROB_SLOTS);
  assign short_path = i_task.job.desc_err || aborted;
  assign front_ready = i_ingest_blk_ready && i_rrec_blk_ready && i_harq_blk_ready;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      idle_req[c] = busy_r[c] == 2'b00 && i_core_blk_ready[c];
      free_req[c] = busy_r[c] != 2'b11 && i_core_blk_ready[c];
      low_busy[c] = busy_r[c][0];
    end
  end

  // an idle core first, then any core with a free buffer, each in turn
  bt_rr_arb #(
      .N(NUM_CORES)
  ) idle_arb (
      .i_clk,
      .i_rst_n,
      .i_req(idle_req),
      .i_accept(dispatch_normal && use_idle),
      .o_grant(idle_grant),
      .o_grant_index(idle_core)
  );

  bt_rr_arb #(
      .N(NUM_CORES)
  ) free_arb (
      .i_clk,
      .i_rst_n,
      .i_req(free_req),
      .i_accept(dispatch_normal && !use_idle),
      .o_grant(free_grant),
      .o_grant_index(free_core)
  );

  // An idle core has buffer 0 free. Otherwise the one-hot grant picks the owner bit of buffer
  // 0, which keeps the core index off this path.
  assign use_idle = |idle_req;
  assign core = use_idle ? idle_core : free_core;
  assign core_grant = use_idle ? idle_grant : free_grant;
  assign buffer = !use_idle && |(free_grant & low_busy);
  assign normal_ok = front_ready && |free_req;

  assign o_task_ready = slot_free && i_out_blk_ready && (short_path || normal_ok);
  assign dispatch = i_task_valid && o_task_ready;
  assign dispatch_normal = i_task_valid && slot_free && i_out_blk_ready && normal_ok && !short_path;

  // A skipped block reaches bt_out alone, which ignores the core, buffer and harq_read
  // fields, so they are left unmasked to keep the abort check off them.
  always_comb begin
    o_blk = '0;
    o_blk.task_info = i_task;
    o_blk.rob = alloc_r;
    o_blk.core = core;
    o_blk.buffer = buffer;
    o_blk.harq_read = i_task.job.harq_en && !i_task.job.new_data;
  end

  assign o_out_blk_valid = dispatch;
  assign o_out_blk_skip = short_path;
  assign o_ingest_blk_valid = dispatch_normal;
  assign o_rrec_blk_valid = dispatch_normal;
  assign o_harq_blk_valid = dispatch_normal;
  assign o_core_blk_valid = dispatch_normal ? core_grant : '0;

  assign o_abort_mask = abort_r;

  // slot count and buffer ownership
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      used_r  <= '0;
      busy_r  <= '0;
      abort_r <= '0;
    end else begin
      if (dispatch) alloc_r <= alloc_r + 1'b1;
      used_r <= used_r + COUNT_W'(dispatch) - COUNT_W'(i_rob_free_valid);

      if (i_release_valid) busy_r[i_release_core][i_release_buffer] <= 1'b0;
      if (free_valid) busy_r[free_done_core][free_done_buffer] <= 1'b0;
      if (dispatch_normal) busy_r[core][buffer] <= 1'b1;

      if (i_abort_valid) abort_r[i_abort_job] <= 1'b1;
      if (i_job_free_valid) abort_r[i_job_free_id] <= 1'b0;
    end
  end

  bt_disp_done done_route (
      .i_clk,
      .i_rst_n,
      .i_buffer_write(dispatch_normal),
      .i_buffer_core(core),
      .i_buffer(buffer),
      .i_buffer_harq_en(i_task.job.harq_en),
      .i_buffer_single(i_task.job.c == cb_t'(1)),
      .i_abort_mask(abort_r),
      .i_abort_valid,
      .i_abort_job,
      .i_done_valid,
      .o_done_ready,
      .i_done,
      .o_status_valid,
      .i_status_ready,
      .o_status_rob,
      .o_status,
      .o_wb_valid,
      .i_wb_ready,
      .o_wb_rob,
      .o_wb_core,
      .o_wb_buffer,
      .o_wb_cancel,
      .o_wb_aborted,
      .o_free_valid(free_valid),
      .o_free_core(free_done_core),
      .o_free_buffer(free_done_buffer)
  );

`ifndef SYNTHESIS
  a_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_task_valid && !o_task_ready |=> i_task_valid && $stable(
      i_task
  ));
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= ROB_SLOTS);
  a_slot_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rob_free_valid |-> used_r != '0);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> busy_r[i_release_core][i_release_buffer]);
  a_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_valid |-> busy_r[free_done_core][free_done_buffer]);
  a_dispatch_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_normal |-> !busy_r[core][buffer]);
  a_release_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && free_valid
      |-> i_release_core != free_done_core || i_release_buffer != free_done_buffer);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_normal |-> $onehot(
      core_grant
  ) && core_grant[core]);
  a_buffer_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_normal |-> buffer == busy_r[core][0]);
  a_same_cycle_valids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ingest_blk_valid |-> o_rrec_blk_valid && o_harq_blk_valid && o_out_blk_valid && $onehot(
      o_core_blk_valid
  ));
`endif

endmodule
