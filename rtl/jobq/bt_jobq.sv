`default_nettype none
module bt_jobq
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // rings
    input  logic                                i_enable,
    input  logic    [NUM_RINGS-1:0]             i_ring_enable,
    input  addr_t   [NUM_RINGS-1:0]             i_ring_base,
    input  logic    [NUM_RINGS-1:0][RIDX_W-1:0] i_ring_size,
    input  logic    [NUM_RINGS-1:0][RIDX_W-1:0] i_ring_tail,
    input  logic    [NUM_RINGS-1:0]             i_ring_halted,
    input  logic    [NUM_RINGS-1:0]             i_ring_restart,
    input  logic    [  STAMP_W-1:0]             i_age_limit,
    output logic                                o_desc_rd_err_valid,
    output ring_t                               o_desc_rd_err_ring,
    output logic                                o_fetch_valid,
    output ring_t                               o_fetch_ring,
    output logic    [   RIDX_W-1:0]             o_fetch_index,
    output job_id_t                             o_fetch_job,
    output logic                                o_idle,
    output logic    [NUM_RINGS-1:0]             o_read_start,
    output logic    [NUM_RINGS-1:0]             o_read_job,
    output logic    [NUM_RINGS-1:0]             o_read_drop,

    // descriptor reads through bt_ingest
    output logic                   o_desc_req_valid,
    input  logic                   i_desc_req_ready,
    output addr_t                  o_desc_req_addr,
    input  logic                   i_desc_rsp_valid,
    input  logic  [SYS_DATA_W-1:0] i_desc_rsp_data,
    input  logic                   i_desc_rsp_last,
    input  logic                   i_desc_rsp_err,

    // job identifiers returned by bt_out
    input logic    i_job_free_valid,
    input job_id_t i_job_free_id,
    input logic    i_hdr_issue_valid,
    input job_id_t i_hdr_issue_job,

    // code-block tasks
    output logic  o_task_valid,
    input  logic  i_task_ready,
    output task_t o_task,

    // abort
    input  logic                 i_abort_req_valid,
    input  ring_t                i_abort_req_ring,
    input  logic    [RIDX_W-1:0] i_abort_req_index,
    output logic                 o_abort_rsp_valid,
    output logic                 o_abort_rsp_found,
    output logic                 o_abort_valid,
    output job_id_t              o_abort_job
);

  logic                     id_avail;
  job_id_t                  id_next;
  logic                     id_take;
  ring_t                    take_ring;
  logic     [   RIDX_W-1:0] take_index;
  logic                     drop_valid;
  job_id_t                  drop_job;
  logic     [JOB_SLOTS-1:0] live;

  logic                     fetched_valid;
  logic                     fetched_ready;
  fetched_t                 fetched;

  logic                     parsed_valid;
  logic                     parsed_ready;
  job_t                     parsed_job;
  seg_in_t                  parsed_seg;
  logic                     parsed_err;

  logic                     segmented_valid;
  logic                     segmented_ready;
  queued_t                  segmented;

  logic                     pick_valid;
  queued_t                  pick;
  logic                     emit_idle;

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

  bt_jobq_ids u_ids (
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
      .i_job_free_valid (i_job_free_valid),
      .i_job_free_id    (i_job_free_id),
      .i_hdr_issue_valid(i_hdr_issue_valid),
      .i_hdr_issue_job  (i_hdr_issue_job),
      .i_ring_restart   (i_ring_restart),
      .i_abort_req_valid(i_abort_req_valid),
      .i_abort_req_ring (i_abort_req_ring),
      .i_abort_req_index(i_abort_req_index),
      .o_abort_rsp_valid(o_abort_rsp_valid),
      .o_abort_rsp_found(o_abort_rsp_found),
      .o_abort_valid    (o_abort_valid),
      .o_abort_job      (o_abort_job),
      .o_live           (live),
      .o_idle           (o_idle)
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

  assign o_fetch_valid = fetched_valid && fetched_ready;
  assign o_fetch_ring  = fetched.ring;
  assign o_fetch_index = fetched.index;
  assign o_fetch_job   = fetched.job;

  bt_jobq_parse u_parse (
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

  bt_jobq_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_limit (i_age_limit),
      .i_enq_valid (segmented_valid),
      .o_enq_ready (segmented_ready),
      .i_enq       (segmented),
      .i_pick_ready(emit_idle),
      .o_pick_valid(pick_valid),
      .o_pick      (pick)
  );

  bt_jobq_emit u_emit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pick_valid(pick_valid),
      .i_pick      (pick),
      .o_idle      (emit_idle),
      .o_task_valid(o_task_valid),
      .i_task_ready(i_task_ready),
      .o_task      (o_task)
  );

`ifndef SYNTHESIS
  task_of_live_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_task_valid |-> live[o_task.job.job])
  else $error("task of job %0d, which is not in flight", o_task.job.job);

  abort_found_is_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort_valid == (o_abort_rsp_valid && o_abort_rsp_found))
  else $error("abort broadcast disagrees with the answer");
`endif

endmodule
`default_nettype wire
