// Gold and gate both take the offer gated by the scheduler's ready. The scheduler's
// enqueue_has_room assertion holds that an offer always finds room, so the gate changes nothing.
module bt_jobq_sched_room
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic    [STAMP_W-1:0] i_age_limit,
    input  logic                  i_enq_valid,
    output logic                  o_enq_ready,
    input  queued_t               i_enq,
    input  logic                  i_pick_ready,
    output logic                  o_pick_valid,
    output queued_t               o_pick
);

  bt_jobq_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_limit (i_age_limit),
      .i_enq_valid (i_enq_valid && o_enq_ready),
      .o_enq_ready (o_enq_ready),
      .i_enq       (i_enq),
      .i_pick_ready(i_pick_ready),
      .o_pick_valid(o_pick_valid),
      .o_pick      (o_pick)
  );

endmodule
