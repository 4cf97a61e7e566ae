module m41_count
  import bt_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_RINGS,
    localparam int unsigned COUNT_W = $clog2(JOB_SLOTS + 1),
    localparam int unsigned SUM_W = 12
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [JOB_SLOTS-1:0]            free,
    input logic [                   7:0]   fetch_used,
    input logic                            parse_valid,
    input logic                            segment_busy,
    input logic [   QUEUES-1:0][COUNT_W-1:0] queue_count,
    input logic [   QUEUES-1:0]            queue_valid,
    input logic [   QUEUES-1:0]            queue_pop,
    input logic                            enq_valid,
    input logic                            enq_ready,
    input logic                            job_free_valid
);

  logic             started_r = 1'b0;
  logic [      7:0] delivered_r;
  logic [SUM_W-1:0] allocated;
  logic [SUM_W-1:0] held;
  logic [SUM_W-1:0] popped;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // jobs taken out of the queues and not yet returned
  always_comb begin
    popped = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      popped = popped + SUM_W'(queue_pop[queue] && queue_valid[queue]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_r <= '0;
    end else begin
      delivered_r <= delivered_r + 8'(popped) - 8'(job_free_valid);
    end
  end

  // every job held anywhere has its own identifier
  always_comb begin
    allocated = '0;
    for (int job = 0; job < JOB_SLOTS; job++) begin
      allocated = allocated + SUM_W'(!free[job]);
    end
    held = SUM_W'(fetch_used) + SUM_W'(parse_valid) + SUM_W'(segment_busy) + SUM_W'(delivered_r);
    for (int queue = 0; queue < QUEUES; queue++) begin
      held = held + SUM_W'(queue_count[queue]);
    end
  end

  // the output unit returns only jobs that the scheduler delivered
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n && job_free_valid) assume (delivered_r != '0);
    if (started_r && i_rst_n) assert (held <= allocated);
    if (started_r && i_rst_n && enq_valid) assert (enq_ready);
  end

endmodule

bind bt_jobq m41_count u_m41_count (
    .i_clk,
    .i_rst_n,
    .free          (u_ids.free_r),
    .fetch_used    (8'(u_fetch.used_r)),
    .parse_valid   (u_parse.valid_r),
    .segment_busy  (u_segment.state_r != '0),
    .queue_count   (u_sched.queue_count),
    .queue_valid   (u_sched.queue_valid),
    .queue_pop     (u_sched.queue_pop),
    .enq_valid     (u_sched.i_enq_valid),
    .enq_ready     (u_sched.o_enq_ready),
    .job_free_valid(i_job_free_valid)
);
