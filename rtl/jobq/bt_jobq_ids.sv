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
  ring_t   [JOB_COUNT-1:0]             ring_r;
  logic    [JOB_COUNT-1:0][RIDX_W-1:0] index_r;

  logic                                abort_valid_r;
  ring_t                               abort_ring_r;
  logic    [   RIDX_W-1:0]             abort_index_r;
  logic    [JOB_COUNT-1:0]             match;
  logic    [JOB_COUNT-1:0]             leaving;
  logic    [JOB_COUNT-1:0]             completing;
  job_id_t                             match_job;

  // identifiers within this queue's own count
  typedef logic [ID_W-1:0] id_t;
  id_t take_id;
  id_t live_id;
  id_t drop_id;
  id_t free_id;
  id_t issue_id;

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

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      ring_r[take_id]  <= i_take_ring;
      index_r[take_id] <= i_take_index;
    end
    if (i_abort_req_valid) begin
      abort_ring_r  <= i_abort_req_ring;
      abort_index_r <= i_abort_req_index;
    end
  end

  // abort lookup over the live jobs. a job whose header is issued in the answer cycle or before
  // is complete and not found, because the header image has already taken its abort bit. a job
  // returned in the answer cycle is not found either, so the broadcast never names a free
  // identifier.
  always_comb begin
    leaving = '0;
    completing = '0;
    if (i_job_free_valid) begin
      leaving[free_id] = 1'b1;
    end
    if (i_hdr_issue_valid) begin
      completing[issue_id] = 1'b1;
    end
    for (int job = 0; job < JOB_COUNT; job++) begin
      match[job] = live_r[job] && !complete_r[job] && !completing[job] && !leaving[job]
          && ring_r[job] == abort_ring_r && index_r[job] == abort_index_r;
    end
    match_job = '0;
    for (int job = JOB_COUNT - 1; job >= 0; job--) begin
      if (match[job]) begin
        match_job = job_id_t'(job);
      end
    end
  end

  assign o_abort_rsp_valid = abort_valid_r;
  assign o_abort_rsp_found = abort_valid_r && (match != '0);
  assign o_abort_valid = abort_valid_r && (match != '0);
  assign o_abort_job = match_job;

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

  live_is_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r & free_r) == '0)
  else $error("a live job identifier is on the free list");

`endif

endmodule
`default_nettype wire
