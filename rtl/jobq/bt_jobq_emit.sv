`default_nettype none
module bt_jobq_emit
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_pick_valid,
    input  queued_t i_pick,
    output logic    o_idle,

    output logic  o_task_valid,
    input  logic  i_task_ready,
    output task_t o_task
);

  localparam int unsigned STRIDE_W = HBEAT_W + 6;

  queued_t                job_r;
  logic                   valid_r;
  cb_t                    r_r;
  logic                   first_r;
  logic                   last_r;
  logic    [     E_W-1:0] e_r;
  addr_t                  soft_addr_r;
  addr_t                  harq_addr_r;

  logic                   advance;
  cb_t                    r_next;
  logic    [STRIDE_W-1:0] stride;

  assign advance = valid_r && i_task_ready;
  assign r_next  = r_r + 1'b1;
  assign stride  = {job_r.job.harq_beats, 6'b0};

  function automatic logic [E_W-1:0] block_length(input queued_t job, input cb_t r);
    if (job.job.desc_err) begin
      return '0;
    end
    return (r < job.job.r_split) ? job.job.e_lo : job.e_hi;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      r_r <= '0;
      first_r <= 1'b0;
      last_r <= 1'b0;
    end else if (i_pick_valid) begin
      valid_r <= 1'b1;
      r_r <= '0;
      first_r <= 1'b1;
      last_r <= i_pick.job.desc_err || (i_pick.job.c <= cb_t'(1));
    end else if (advance) begin
      if (last_r) begin
        valid_r <= 1'b0;
      end else begin
        r_r <= r_next;
        first_r <= 1'b0;
        last_r <= (r_next == job_r.job.c - 1'b1);
      end
    end
  end

  // The job, the length and the addresses are data, read only while valid_r is set
  // (task_held and length_nonzero check them there). Block r's soft bits follow block r-1's,
  // and its soft buffer lies one stride further.
  always_ff @(posedge i_clk) begin
    if (i_pick_valid) begin
      job_r <= i_pick;
      e_r <= block_length(i_pick, '0);
      soft_addr_r <= i_pick.job.soft_addr;
      harq_addr_r <= i_pick.job.harq_addr;
    end else if (advance && !last_r) begin
      e_r <= block_length(job_r, r_next);
      soft_addr_r <= soft_addr_r + addr_t'(e_r);
      harq_addr_r <= harq_addr_r + addr_t'(stride);
    end
  end

  assign o_idle = !valid_r;
  assign o_task_valid = valid_r;
  assign o_task.job = job_r.job;
  assign o_task.r = r_r;
  assign o_task.first = first_r;
  assign o_task.last = last_r;
  assign o_task.e = e_r;
  assign o_task.soft_addr = soft_addr_r;
  assign o_task.harq_addr = harq_addr_r;

`ifndef SYNTHESIS
  task_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_task_valid && !i_task_ready |=> o_task_valid && $stable(
      o_task
  ))
  else $error("task changed while stalled");

  pick_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> !valid_r)
  else $error("job delivered to a busy emitter");

  block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !last_r |=> o_task_valid && o_task.r == $past(
      r_r
  ) + 1'b1 && !o_task.first && o_task.job.job == $past(
      o_task.job.job
  ))
  else $error("code-block tasks out of order");

  first_and_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_task_valid |-> (o_task.first == (o_task.r == '0))
      && (o_task.last == (o_task.job.desc_err || o_task.r == o_task.job.c - 1'b1 || o_task.job.c == '0)))
  else $error("first or last flag wrong");

  length_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_task_valid && !o_task.job.desc_err |-> o_task.e != '0 && o_task.r < o_task.job.c)
  else $error("task without soft bits");
`endif

endmodule
`default_nettype wire
