`default_nettype none
module bt_jobq_ids
  import bt_pkg::*;
#(
    parameter  int unsigned JOB_COUNT = JOB_SLOTS,
    localparam int unsigned ID_W      = $clog2(JOB_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation at fetch
    input  logic                 i_take,
    input  ring_t                i_take_ring,
    input  logic    [RIDX_W-1:0] i_take_index,
    output logic                 o_avail,
    output job_id_t              o_id,

    // descriptor arrived and handed to the parser
    input logic    i_live_valid,
    input job_id_t i_live_job,

    // returns
    input logic    i_drop_valid,
    input job_id_t i_drop_job,
    input logic    i_job_free_valid,
    input job_id_t i_job_free_id,

    // header issued by bt_out, the job is complete
    input logic    i_hdr_issue_valid,
    input job_id_t i_hdr_issue_job,

    // ring enabled again
    input logic [NUM_RINGS-1:0] i_ring_restart,

    // abort lookup
    input  logic                 i_abort_req_valid,
    input  ring_t                i_abort_req_ring,
    input  logic    [RIDX_W-1:0] i_abort_req_index,
    output logic                 o_abort_rsp_valid,
    output logic                 o_abort_rsp_found,
    output logic                 o_abort_valid,
    output job_id_t              o_abort_job,

    output logic [JOB_COUNT-1:0] o_live,
    output logic                 o_idle
);

  logic    [JOB_COUNT-1:0]             free_r;
  logic    [JOB_COUNT-1:0]             free_nxt;
  logic    [JOB_COUNT-1:0]             live_r;
  logic    [JOB_COUNT-1:0]             live_nxt;
  logic    [JOB_COUNT-1:0]             complete_r;
  logic    [JOB_COUNT-1:0]             current_r;
  logic    [JOB_COUNT-1:0]             current_nxt;
  logic    [NUM_RINGS-1:0]             restart_r;
  logic                                restarting;
  ring_t   [JOB_COUNT-1:0]             ring_r;
  logic    [JOB_COUNT-1:0][RIDX_W-1:0] index_r;

  // identifiers within this queue's own count
  typedef logic [ID_W-1:0] id_t;
  id_t take_id;
  id_t live_id;
  id_t drop_id;
  id_t free_id;
  id_t issue_id;

  // the three lowest identifiers of a set, and how many it holds up to three
  localparam int unsigned PICKS = 3;
  typedef struct packed {
    logic [1:0] count;
    id_t [PICKS-1:0] pick;
  } lowest_t;

  logic                                abort_valid_r;
  logic    [JOB_COUNT-1:0]             match;
  logic    [JOB_COUNT-1:0]             match_r;
  lowest_t                             lowest           [ID_W+1][JOB_COUNT];
  lowest_t                             found;
  logic    [          2:0]             sum;
  logic    [    PICKS-2:0]             removed;
  id_t                                 chosen;

  assign take_id  = id_t'(o_id);
  assign live_id  = id_t'(i_live_job);
  assign drop_id  = id_t'(i_drop_job);
  assign free_id  = id_t'(i_job_free_id);
  assign issue_id = id_t'(i_hdr_issue_job);

  // lowest free identifier
  always_comb begin
    o_id = '0;
    for (int job = JOB_COUNT - 1; job >= 0; job--) begin
      if (free_r[job]) begin
        o_id = job_id_t'(job);
      end
    end
  end

  assign o_avail = (free_r != '0);
  assign o_idle  = (free_r == '1);
  assign o_live  = live_r;

  always_comb begin
    free_nxt = free_r;
    live_nxt = live_r;
    if (i_take) begin
      free_nxt[take_id] = 1'b0;
    end
    if (i_live_valid) begin
      live_nxt[live_id] = 1'b1;
    end
    if (i_drop_valid) begin
      free_nxt[drop_id] = 1'b1;
    end
    if (i_job_free_valid) begin
      free_nxt[free_id] = 1'b1;
      live_nxt[free_id] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      live_r <= '0;
      abort_valid_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
      live_r <= live_nxt;
      abort_valid_r <= i_abort_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= '0;
    end else begin
      if (i_take) complete_r[take_id] <= 1'b0;
      if (i_hdr_issue_valid) complete_r[issue_id] <= 1'b1;
    end
  end

  // Ring periods. A take marks its identifier current, and a restart marks every identifier
  // of its ring earlier. The restart is applied a cycle late from restart_r, so that the port
  // does not fan out to every identifier. The fetch takes nothing for a ring in its restart
  // cycle, so a take in the cycle after it still wins.
  always_comb begin
    for (int job = 0; job < JOB_COUNT; job++) begin
      current_nxt[job] = current_r[job] && !restart_r[ring_r[job]];
    end
    if (i_take) begin
      current_nxt[take_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
      restart_r <= '0;
    end else begin
      current_r <= current_nxt;
      restart_r <= i_ring_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      ring_r[take_id]  <= i_take_ring;
      index_r[take_id] <= i_take_index;
    end
  end

  // Abort lookup. The request is matched against the jobs that will be live, not complete
  // and current in the answer cycle, and the matches are registered. A restart of the ring in
  // the request cycle or the one before has not reached current_r yet, and every job of the
  // ring that can be live by then was taken before it. The answer cycle finds the three
  // lowest matches. A return and a header issue in that cycle can each remove one of them,
  // so the lowest one left is named, and the ports of the answer cycle only reach the last
  // choice.
  assign restarting = i_ring_restart[i_abort_req_ring] || restart_r[i_abort_req_ring];

  always_comb begin
    for (int job = 0; job < JOB_COUNT; job++) begin
      match[job] = i_abort_req_valid && live_nxt[job] && current_r[job] && !restarting
          && !complete_r[job] && !(i_hdr_issue_valid && issue_id == id_t'(job))
          && ring_r[job] == i_abort_req_ring && index_r[job] == i_abort_req_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= match;
    end
  end

  // lowest identifiers, merged in pairs level by level with the lower half first
  always_comb begin
    sum = '0;
    for (int job = 0; job < JOB_COUNT; job++) begin
      lowest[0][job].count = {1'b0, match_r[job]};
      lowest[0][job].pick = match_r[job] ? {PICKS{id_t'(job)}} : '0;
    end
    for (int level = 1; level <= ID_W; level++) begin
      for (int node = 0; node < JOB_COUNT; node++) begin
        lowest[level][node] = '0;
        if (node < (JOB_COUNT >> level)) begin
          lowest[level][node] = lowest[level-1][2*node];
          for (int pick = 0; pick < PICKS; pick++) begin
            for (int taken = 0; taken <= pick; taken++) begin
              if (lowest[level-1][2*node].count == 2'(taken)) begin
                lowest[level][node].pick[pick] = lowest[level-1][2*node+1].pick[pick-taken];
              end
            end
          end
          sum = 3'(lowest[level-1][2*node].count) + 3'(lowest[level-1][2*node+1].count);
          lowest[level][node].count = (sum > 3'(PICKS)) ? 2'(PICKS) : sum[1:0];
        end
      end
    end
  end

  assign found = lowest[ID_W][0];

  // returns and header issues of the answer cycle, which can remove the lower two
  always_comb begin
    for (int pick = 0; pick < PICKS - 1; pick++) begin
      removed[pick] = (i_job_free_valid && free_id == found.pick[pick])
          || (i_hdr_issue_valid && issue_id == found.pick[pick]);
    end
  end

  // With three matches one is always left. The identifier counts only with o_abort_valid.
  // The answer's found bit takes abort_valid_r as well, which changes nothing because
  // match_r is clear without a request, but gives each output a gate of its own instead
  // of a buffer behind the other on this port-to-port path.
  assign o_abort_rsp_valid = abort_valid_r;
  assign o_abort_valid = (found.count != '0 && !removed[0])
      || (found.count > 2'd1 && !removed[1]) || (found.count == 2'(PICKS));
  assign o_abort_rsp_found = abort_valid_r && o_abort_valid;
  assign chosen = !removed[0] ? found.pick[0] : !removed[1] ? found.pick[1] : found.pick[2];
  assign o_abort_job = job_id_t'(chosen);

`ifndef SYNTHESIS
  take_free_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail)
  else $error("job identifier taken with none free");

  drop_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_valid |-> !free_r[drop_id] && !live_r[drop_id])
  else $error("dropped job identifier %0d is already free or live", i_drop_job);

  job_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_free_valid |-> !free_r[free_id] && live_r[free_id])
  else $error("job identifier %0d returned while not in flight", i_job_free_id);

  frees_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_valid && i_job_free_valid |-> i_drop_job != i_job_free_id)
  else $error("job identifier returned twice in one cycle");

  live_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_live_valid |-> !free_r[live_id] && !live_r[live_id])
  else $error("job identifier %0d made live twice", i_live_job);

  header_of_live_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_issue_valid |-> live_r[issue_id] && !complete_r[issue_id])
  else $error("header issued for job identifier %0d, which is not in flight", i_hdr_issue_job);

  ids_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_live_valid || 32'(i_live_job) < JOB_COUNT) && (!i_drop_valid || 32'(i_drop_job) < JOB_COUNT)
      && (!i_job_free_valid || 32'(i_job_free_id) < JOB_COUNT)
      && (!i_hdr_issue_valid || 32'(i_hdr_issue_job) < JOB_COUNT))
  else $error("job identifier beyond the queue's count");

  take_outside_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !i_ring_restart[i_take_ring])
  else $error("identifier taken for ring %0d in its restart cycle", i_take_ring);

  live_is_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r & free_r) == '0)
  else $error("a live job identifier is on the free list");

`endif

endmodule
`default_nettype wire
