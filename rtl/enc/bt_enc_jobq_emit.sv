`default_nettype none
module bt_enc_jobq_emit
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the scheduler's pick, taken in the cycle it is offered
    input  logic    i_pick_valid,
    input  queued_t i_pick,
    output logic    o_pick_ready,

    // aborted flags per job identifier
    input  logic                        i_abort_valid,
    input  job_id_t                     i_abort_job,
    input  logic                        i_hdr_issue_valid,
    input  job_id_t                     i_hdr_issue_job,
    output logic    [ENC_JOB_SLOTS-1:0] o_aborted,

    // transport-block reads
    output logic                   o_tb_req_valid,
    input  logic                   i_tb_req_ready,
    output addr_t                  o_tb_req_addr,
    output logic  [TB_BYTES_W-1:0] o_tb_req_bytes,

    // jobs to the segmenter
    output logic     o_job_valid,
    input  logic     i_job_ready,
    output enc_job_t o_job
);

  localparam int unsigned JOB_BITS = $bits(enc_job_t);
  localparam int unsigned COUNT_W = $clog2(ENC_JOB_DEPTH + 1);
  localparam int unsigned ENC_JOB_W = $clog2(ENC_JOB_SLOTS);

  logic     [ENC_JOB_SLOTS-1:0] aborted_r;
  logic     [ENC_JOB_SLOTS-1:0] aborted_nxt;
  logic                         tb_valid_r;
  addr_t                        tb_addr_r;
  logic     [   TB_BYTES_W-1:0] tb_bytes_r;

  logic                         read;
  enc_job_t                     pushed;
  logic                         queue_ready;
  logic     [      COUNT_W-1:0] queue_count;

  // aborted flags
  always_comb begin
    aborted_nxt = aborted_r;
    if (i_abort_valid) aborted_nxt[ENC_JOB_W'(i_abort_job)] = 1'b1;
    if (i_hdr_issue_valid) aborted_nxt[ENC_JOB_W'(i_hdr_issue_job)] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aborted_r <= '0;
    else aborted_r <= aborted_nxt;
  end

  assign o_aborted = aborted_r;

  // a job has its read unless it failed its checks or an abort found it while queued
  assign read = !i_pick.job.desc_err && !aborted_r[ENC_JOB_W'(i_pick.job.job)];

  always_comb begin
    pushed.queued = i_pick;
    pushed.read   = read;
  end

  bt_fifo #(
      .WIDTH(JOB_BITS),
      .DEPTH(ENC_JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pick_valid),
      .o_ready(queue_ready),
      .i_data (pushed),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job),
      .o_count(queue_count)
  );

  // The scheduler commits to a pick four cycles before it delivers it. Room only grows until
  // the next delivery, so the ready seen at its start still holds at delivery.
  assign o_pick_ready = queue_ready && !tb_valid_r;

  // read request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_valid_r <= 1'b0;
    end else if (i_pick_valid) begin
      tb_valid_r <= read;
    end else if (i_tb_req_ready) begin
      tb_valid_r <= 1'b0;
    end
  end

  // address and length are data, read only while tb_valid_r is set
  always_ff @(posedge i_clk) begin
    if (i_pick_valid) begin
      tb_addr_r  <= i_pick.job.soft_addr;
      tb_bytes_r <= TB_BYTES_W'(i_pick.job.a >> 3);
    end
  end

  assign o_tb_req_valid = tb_valid_r;
  assign o_tb_req_addr  = tb_addr_r;
  assign o_tb_req_bytes = tb_bytes_r;

`ifndef SYNTHESIS
  pick_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> o_pick_ready)
  else $error("job delivered to a full emitter");

  queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= ENC_JOB_DEPTH)
  else $error("emitter queue over its depth");

  tb_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tb_req_valid && !i_tb_req_ready |=> o_tb_req_valid && $stable(
      {o_tb_req_addr, o_tb_req_bytes}
  ))
  else $error("transport-block read changed while stalled");

  job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ))
  else $error("job changed while stalled");

  read_needs_good_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && o_job.read |-> !o_job.queued.job.desc_err && o_job.queued.job.c != '0)
  else $error("read flag on a job with a descriptor error");

  read_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_req_valid |-> o_tb_req_bytes != '0)
  else $error("transport-block read of no bytes");

  flag_set_and_clear_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort_valid && i_hdr_issue_valid |-> i_abort_job != i_hdr_issue_job)
  else $error("abort and header issue of job %0d in one cycle", i_abort_job);
`endif

endmodule
`default_nettype wire
