`default_nettype none
module bt_enc_jobq
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // rings
    input  logic                              i_enable,
    input  logic  [NUM_RINGS-1:0]             i_ring_enable,
    input  addr_t [NUM_RINGS-1:0]             i_ring_base,
    input  logic  [NUM_RINGS-1:0][RIDX_W-1:0] i_ring_size,
    input  logic  [NUM_RINGS-1:0][RIDX_W-1:0] i_ring_tail,
    input  logic  [NUM_RINGS-1:0]             i_ring_halted,
    input  logic  [NUM_RINGS-1:0]             i_ring_restart,
    input  logic  [  STAMP_W-1:0]             i_age_limit,
    output logic                              o_desc_rd_err_valid,
    output ring_t                             o_desc_rd_err_ring,
    output logic                              o_idle,
    output logic  [NUM_RINGS-1:0]             o_read_start,
    output logic  [NUM_RINGS-1:0]             o_read_job,
    output logic  [NUM_RINGS-1:0]             o_read_drop,

    // descriptor reads through bt_ingest
    output logic                   o_desc_req_valid,
    input  logic                   i_desc_req_ready,
    output addr_t                  o_desc_req_addr,
    input  logic                   i_desc_rsp_valid,
    input  logic  [SYS_DATA_W-1:0] i_desc_rsp_data,
    input  logic                   i_desc_rsp_last,
    input  logic                   i_desc_rsp_err,

    // transport-block reads through bt_ingest
    output logic                   o_tb_req_valid,
    input  logic                   i_tb_req_ready,
    output addr_t                  o_tb_req_addr,
    output logic  [TB_BYTES_W-1:0] o_tb_req_bytes,

    // jobs to the segmenter
    output logic     o_job_valid,
    input  logic     i_job_ready,
    output enc_job_t o_job,

    // header issued by the output unit, which frees the job identifier
    input logic    i_hdr_issue_valid,
    input job_id_t i_hdr_issue_job,

    // abort
    input  logic                  i_abort_req_valid,
    input  ring_t                 i_abort_req_ring,
    input  logic  [   RIDX_W-1:0] i_abort_req_index,
    output logic                  o_abort_rsp_valid,
    output logic                  o_abort_rsp_found,
    output logic  [JOB_SLOTS-1:0] o_aborted
);

  logic                 id_avail;
  job_id_t              id_next;
  logic                 id_take;
  ring_t                take_ring;
  logic    [RIDX_W-1:0] take_index;
  logic                 drop_valid;
  job_id_t              drop_job;
  localparam int unsigned ENC_JOB_W = $clog2(ENC_JOB_SLOTS);

  logic     [ENC_JOB_SLOTS-1:0] live;
  logic     [ENC_JOB_SLOTS-1:0] aborted;
  logic                         abort_valid;
  job_id_t                      abort_job;

  logic                         fetched_valid;
  logic                         fetched_ready;
  fetched_t                     fetched;

  logic                         parsed_valid;
  logic                         parsed_ready;
  job_t                         parsed_job;
  seg_in_t                      parsed_seg;
  logic                         parsed_err;

  logic                         segmented_valid;
  logic                         segmented_ready;
  queued_t                      segmented;

  logic                         pick_valid;
  logic                         pick_ready;
  queued_t                      pick;

  bt_jobq_fetch u_fetch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_ring_enable      (i_ring_enable),
      .i_ring_base        (i_ring_base),
      .i_ring_size        (i_ring_size),
      .i_ring_tail        (i_ring_tail),
      .i_ring_halted      (i_ring_halted),
      .i_ring_restart     (i_ring_restart),
      .o_desc_req_valid   (o_desc_req_valid),
      .i_desc_req_ready   (i_desc_req_ready),
      .o_desc_req_addr    (o_desc_req_addr),
      .i_desc_rsp_valid   (i_desc_rsp_valid),
      .i_desc_rsp_data    (i_desc_rsp_data),
      .i_desc_rsp_last    (i_desc_rsp_last),
      .i_desc_rsp_err     (i_desc_rsp_err),
      .o_desc_rd_err_valid(o_desc_rd_err_valid),
      .o_desc_rd_err_ring (o_desc_rd_err_ring),
      .i_id_avail         (id_avail),
      .i_id               (id_next),
      .o_id_take          (id_take),
      .o_take_ring        (take_ring),
      .o_take_index       (take_index),
      .o_drop_valid       (drop_valid),
      .o_drop_job         (drop_job),
      .o_fetched_valid    (fetched_valid),
      .i_fetched_ready    (fetched_ready),
      .o_fetched          (fetched)
  );

  // Descriptor reads by ring, which the ring registers count to tell one period from the
  // next. They leave from registers, because the take is decided late in the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_start <= '0;
      o_read_job   <= '0;
      o_read_drop  <= '0;
    end else begin
      o_read_start <= id_take ? NUM_RINGS'(1) << take_ring : '0;
      o_read_job   <= (fetched_valid && fetched_ready) ? NUM_RINGS'(1) << fetched.ring : '0;
      o_read_drop  <= drop_valid ? NUM_RINGS'(1) << fetched.ring : '0;
    end
  end

  // the header issue completes the job and returns its identifier in the same cycle
  bt_jobq_ids #(
      .JOB_COUNT(ENC_JOB_SLOTS)
  ) u_ids (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_take           (id_take),
      .i_take_ring      (take_ring),
      .i_take_index     (take_index),
      .o_avail          (id_avail),
      .o_id             (id_next),
      .i_live_valid     (fetched_valid && fetched_ready),
      .i_live_job       (fetched.job),
      .i_drop_valid     (drop_valid),
      .i_drop_job       (drop_job),
      .i_job_free_valid (i_hdr_issue_valid),
      .i_job_free_id    (i_hdr_issue_job),
      .i_hdr_issue_valid(i_hdr_issue_valid),
      .i_hdr_issue_job  (i_hdr_issue_job),
      .i_ring_restart   (i_ring_restart),
      .i_abort_req_valid(i_abort_req_valid),
      .i_abort_req_ring (i_abort_req_ring),
      .i_abort_req_index(i_abort_req_index),
      .o_abort_rsp_valid(o_abort_rsp_valid),
      .o_abort_rsp_found(o_abort_rsp_found),
      .o_abort_valid    (abort_valid),
      .o_abort_job      (abort_job),
      .o_live           (live),
      .o_idle           (o_idle)
  );

  bt_jobq_parse #(
      .ENCODER(1'b1)
  ) u_parse (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fetched_valid(fetched_valid),
      .o_fetched_ready(fetched_ready),
      .i_fetched      (fetched),
      .o_valid        (parsed_valid),
      .i_ready        (parsed_ready),
      .o_job          (parsed_job),
      .o_seg          (parsed_seg),
      .o_field_err    (parsed_err)
  );

  bt_jobq_segment u_segment (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (parsed_valid),
      .o_ready    (parsed_ready),
      .i_job      (parsed_job),
      .i_seg      (parsed_seg),
      .i_field_err(parsed_err),
      .o_valid    (segmented_valid),
      .i_ready    (segmented_ready),
      .o_queued   (segmented)
  );

  bt_jobq_sched #(
      .JOB_COUNT(ENC_JOB_SLOTS)
  ) u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_limit (i_age_limit),
      .i_enq_valid (segmented_valid),
      .o_enq_ready (segmented_ready),
      .i_enq       (segmented),
      .i_pick_ready(pick_ready),
      .o_pick_valid(pick_valid),
      .o_pick      (pick)
  );

  bt_enc_jobq_emit u_emit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (pick_valid),
      .i_pick           (pick),
      .o_pick_ready     (pick_ready),
      .i_abort_valid    (abort_valid),
      .i_abort_job      (abort_job),
      .i_hdr_issue_valid(i_hdr_issue_valid),
      .i_hdr_issue_job  (i_hdr_issue_job),
      .o_aborted        (aborted),
      .o_tb_req_valid   (o_tb_req_valid),
      .i_tb_req_ready   (i_tb_req_ready),
      .o_tb_req_addr    (o_tb_req_addr),
      .o_tb_req_bytes   (o_tb_req_bytes),
      .o_job_valid      (o_job_valid),
      .i_job_ready      (i_job_ready),
      .o_job            (o_job)
  );

  // identifiers above the encoder's own count are never issued
  assign o_aborted = JOB_SLOTS'(aborted);

`ifndef SYNTHESIS
  job_of_live_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid |-> 32'(o_job.queued.job.job) < ENC_JOB_SLOTS
          && live[o_job.queued.job.job[ENC_JOB_W-1:0]])
  else $error("job %0d leaves the queue while not in flight", o_job.queued.job.job);

  flags_of_live_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (aborted & ~live) == '0)
  else $error("aborted flag on a job identifier that is not in flight");

  abort_found_is_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort_valid == (o_abort_rsp_valid && o_abort_rsp_found))
  else $error("abort broadcast disagrees with the answer");

  idle_without_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_job_valid && live == '0)
  else $error("idle while a job is in flight");
`endif

endmodule
`default_nettype wire
