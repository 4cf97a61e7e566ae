`default_nettype none
module m41_feed_bound
  import bt_pkg::*;
#(
    localparam int unsigned COUNT_W = 8,
    // wide enough that no sum of the counts wraps
    localparam int unsigned SUM_W   = COUNT_W + 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [JOB_SLOTS-1:0] free,
    input logic [  COUNT_W-1:0] fetch_used,
    input logic                 parse_valid,
    input logic                 segment_busy,
    input logic                 enq_valid,
    input logic                 enq_ready,
    input logic                 pick_valid,
    input logic                 job_free_valid
);

  logic             started_r = 1'b0;
  logic [COUNT_W-1:0] scheduled_r;
  logic [COUNT_W-1:0] delivered_r;
  logic [SUM_W-1:0] allocated;
  logic [SUM_W-1:0] held;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // jobs in the scheduler, counted at its ports, and jobs it delivered that are not yet returned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scheduled_r <= '0;
      delivered_r <= '0;
    end else begin
      scheduled_r <= scheduled_r + COUNT_W'(enq_valid && enq_ready) - COUNT_W'(pick_valid);
      delivered_r <= delivered_r + COUNT_W'(pick_valid) - COUNT_W'(job_free_valid);
    end
  end

  // every job held anywhere has an identifier of its own
  always_comb begin
    allocated = '0;
    for (int job = 0; job < JOB_SLOTS; job++) begin
      allocated = allocated + SUM_W'(!free[job]);
    end
    held = SUM_W'(fetch_used) + SUM_W'(parse_valid) + SUM_W'(segment_busy) + SUM_W'(scheduled_r)
        + SUM_W'(delivered_r);
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n) begin
      // the scheduler delivers only jobs it holds (proved with M41_sched.sby), and the output
      // unit returns only jobs that were delivered
      if (pick_valid) assume (scheduled_r != '0);
      if (job_free_valid) assume (delivered_r != '0);

      assert (held <= allocated);
      assert (!enq_valid || segment_busy);
      assert (!enq_valid || scheduled_r < COUNT_W'(JOB_SLOTS));
    end
  end

endmodule

bind bt_jobq m41_feed_bound u_m41_feed_bound (
    .i_clk,
    .i_rst_n,
    .free          (u_ids.free_r),
    .fetch_used    (8'(u_fetch.used_r)),
    .parse_valid   (u_parse.valid_r),
    .segment_busy  (u_segment.state_r != '0),
    .enq_valid     (segmented_valid),
    .enq_ready     (segmented_ready),
    .pick_valid    (pick_valid),
    .job_free_valid(i_job_free_valid)
);
`default_nettype wire
