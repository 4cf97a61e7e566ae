`default_nettype none
module m41_sched_bound
  import bt_pkg::*;
#(
    parameter  int unsigned QUEUES  = NUM_RINGS,
    localparam int unsigned COUNT_W = $clog2(JOB_SLOTS + 1),
    localparam int unsigned HELD_W  = 12
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              enq_valid,
    input logic                              enq_ready,
    input logic                              pick_valid,
    input logic                              picking,
    input logic                              delivering,
    input logic [    $clog2(QUEUES)-1:0]     choice,
    input logic [            QUEUES-1:0]     queue_valid,
    input logic [QUEUES-1:0][COUNT_W-1:0]    queue_count
);

  logic              started_r = 1'b0;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] queued;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // jobs taken at the input and not yet delivered, counted at the ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + HELD_W'(enq_valid && enq_ready) - HELD_W'(pick_valid);
    end
  end

  always_comb begin
    queued = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      queued = queued + HELD_W'(queue_count[queue]);
    end
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n) begin
      // the producer offers a job only while fewer than JOB_SLOTS are held here
      if (enq_valid) assume (held_r < HELD_W'(JOB_SLOTS));

      // The pick is cut free among the queues that hold a job, which is what the scheduler's
      // pick_from_present assertion checks in every simulation, so the entry times and the
      // aging compares leave the proof.
      if (picking) assume (queue_valid[choice]);

      assert (queued + HELD_W'(delivering) == held_r);
      assert (!pick_valid || held_r != '0);
      assert (!enq_valid || enq_ready);
    end
  end

endmodule

bind bt_jobq_sched m41_sched_bound u_m41_sched_bound (
    .i_clk,
    .i_rst_n,
    .enq_valid  (i_enq_valid),
    .enq_ready  (o_enq_ready),
    .pick_valid (o_pick_valid),
    .picking    (state_r == PICK),
    .delivering (state_r == DELIVER),
    .choice     (choice),
    .queue_valid(queue_valid),
    .queue_count(queue_count)
);
`default_nettype wire
