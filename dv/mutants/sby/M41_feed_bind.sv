`default_nettype none
module m41_feed_bound
  import bt_pkg::*;
#(
    localparam int unsigned COUNT_W = 8,
    // wide enough that no sum of the counts wraps
    localparam int unsigned SUM_W   = COUNT_W + 2,
    localparam int unsigned GROUP   = 8,
    localparam int unsigned GROUPS  = JOB_SLOTS / GROUP,
    localparam int unsigned EVENTS  = 3
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [JOB_SLOTS-1:0] free,
    input logic [JOB_SLOTS-1:0] free_next,
    input logic                 take,
    input job_id_t              take_id,
    input logic                 drop_valid,
    input job_id_t              drop_id,
    input logic [  COUNT_W-1:0] fetch_used,
    input logic                 parse_valid,
    input logic                 segment_busy,
    input logic                 enq_valid,
    input logic                 enq_ready,
    input logic                 pick_valid,
    input logic                 job_free_valid,
    input job_id_t              job_free_id
);

  logic                             started_r = 1'b0;
  logic    [COUNT_W-1:0]            scheduled_r;
  logic    [COUNT_W-1:0]            delivered_r;
  logic    [  SUM_W-1:0]            held;

  // allocated identifiers in each group and below each group's upper boundary
  logic    [GROUPS-1:0][COUNT_W-1:0] group_r;
  logic    [GROUPS-1:0][COUNT_W-1:0] group_next;
  logic    [GROUPS-1:0][COUNT_W-1:0] in_group;
  logic    [  GROUPS:1][COUNT_W-1:0] below_r;
  logic    [  GROUPS:1][COUNT_W-1:0] below_next;
  logic    [  GROUPS:0][COUNT_W-1:0] below;

  // this cycle's take, drop and return
  logic    [ EVENTS-1:0]            event_valid;
  job_id_t [ EVENTS-1:0]            event_id;
  logic    [ EVENTS-1:0]            gained;
  logic    [ EVENTS-1:0]            released;

  if (GROUPS * GROUP != JOB_SLOTS) begin : g_whole_groups
    $error("job slots must fill whole groups");
  end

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

  // The free list changes only at the identifiers of this cycle's events, so every count moves
  // by the changes at those identifiers alone. An identifier named twice in a cycle is counted
  // once.
  always_comb begin
    event_id[0] = take_id;
    event_id[1] = drop_id;
    event_id[2] = job_free_id;
    event_valid[0] = take;
    event_valid[1] = drop_valid && !(take && drop_id == take_id);
    event_valid[2] = job_free_valid && !(take && job_free_id == take_id)
        && !(drop_valid && job_free_id == drop_id);
    for (int index = 0; index < EVENTS; index++) begin
      gained[index] = event_valid[index] && free[event_id[index]] && !free_next[event_id[index]];
      released[index] = event_valid[index] && !free[event_id[index]] && free_next[event_id[index]];
    end

    for (int group = 0; group < GROUPS; group++) begin
      group_next[group] = group_r[group];
      for (int index = 0; index < EVENTS; index++) begin
        if (32'(event_id[index]) / GROUP == group) begin
          group_next[group] = group_next[group] + COUNT_W'(gained[index])
              - COUNT_W'(released[index]);
        end
      end
    end

    for (int boundary = 1; boundary <= GROUPS; boundary++) begin
      below_next[boundary] = below_r[boundary];
      for (int index = 0; index < EVENTS; index++) begin
        if (32'(event_id[index]) < boundary * GROUP) begin
          below_next[boundary] = below_next[boundary] + COUNT_W'(gained[index])
              - COUNT_W'(released[index]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      below_r <= '0;
    end else begin
      group_r <= group_next;
      below_r <= below_next;
    end
  end

  // the counts as the free list holds them
  always_comb begin
    below[0] = '0;
    for (int group = 0; group < GROUPS; group++) begin
      in_group[group] = '0;
      for (int job = group * GROUP; job < (group + 1) * GROUP; job++) begin
        in_group[group] = in_group[group] + COUNT_W'(!free[job]);
      end
      below[group+1] = below_r[group+1];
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

      // The counts of allocated identifiers keep the induction step local. Each compares
      // registers that move by the same events, so no step counts all the job slots at once.
      for (int group = 0; group < GROUPS; group++) begin
        assert (group_r[group] == in_group[group]);
        assert (below[group+1] - below[group] == group_r[group]);
        assert (32'(below[group+1]) <= (group + 1) * GROUP);
      end

      // every job held anywhere has an identifier of its own
      assert (held <= SUM_W'(below[GROUPS]));

      assert (!enq_valid || segment_busy);
      assert (!enq_valid || scheduled_r < COUNT_W'(JOB_SLOTS));
    end
  end

endmodule

bind bt_jobq m41_feed_bound u_m41_feed_bound (
    .i_clk,
    .i_rst_n,
    .free          (u_ids.free_r),
    .free_next     (u_ids.free_nxt),
    .take          (id_take),
    .take_id       (id_next),
    .drop_valid    (drop_valid),
    .drop_id       (drop_job),
    .fetch_used    (8'(u_fetch.used_r)),
    .parse_valid   (u_parse.valid_r),
    .segment_busy  (u_segment.state_r != '0),
    .enq_valid     (segmented_valid),
    .enq_ready     (segmented_ready),
    .pick_valid    (pick_valid),
    .job_free_valid(i_job_free_valid),
    .job_free_id   (i_job_free_id)
);
`default_nettype wire
