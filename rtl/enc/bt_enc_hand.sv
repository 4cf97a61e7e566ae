`default_nettype none
module bt_enc_hand #(
    parameter  int unsigned BUFS  = 2,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned BUF_W = (BUFS > 1) ? $clog2(BUFS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // producer
    output logic             o_free,
    output logic [BUF_W-1:0] o_wbuf,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_rec,

    // consumer
    output logic             o_full,
    output logic [BUF_W-1:0] o_rbuf,
    output logic [WIDTH-1:0] o_rec,
    output logic             o_next_full,
    output logic [BUF_W-1:0] o_next_buf,
    output logic [WIDTH-1:0] o_next_rec,
    input  logic             i_pop
);

  logic [ BUFS-1:0]            full_r;
  logic [ BUFS-1:0]            full_nxt;
  logic [BUF_W-1:0]            wptr_r;
  logic [BUF_W-1:0]            rptr_r;
  logic [BUF_W-1:0]            rptr_next;
  logic [ BUFS-1:0][WIDTH-1:0] rec_r;

  function automatic logic [BUF_W-1:0] advance(input logic [BUF_W-1:0] pointer);
    return (pointer == BUF_W'(BUFS - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign rptr_next = advance(rptr_r);

  assign o_free = !full_r[wptr_r];
  assign o_wbuf = wptr_r;
  assign o_full = full_r[rptr_r];
  assign o_rbuf = rptr_r;
  assign o_rec = rec_r[rptr_r];
  assign o_next_full = full_r[rptr_r] && full_r[rptr_next];
  assign o_next_buf = rptr_next;
  assign o_next_rec = rec_r[rptr_next];

  always_comb begin
    full_nxt = full_r;
    if (i_push) full_nxt[wptr_r] = 1'b1;
    if (i_pop) full_nxt[rptr_r] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      wptr_r <= '0;
      rptr_r <= '0;
    end else begin
      full_r <= full_nxt;
      if (i_push) wptr_r <= advance(wptr_r);
      if (i_pop) rptr_r <= rptr_next;
    end
  end

  // records are data, written with the hand-over
  always_ff @(posedge i_clk) begin
    if (i_push) rec_r[wptr_r] <= i_rec;
  end

`ifndef SYNTHESIS
  // hand-over rules
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_free)
  else $error("block pushed into a full buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_full)
  else $error("empty buffer popped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (full_r == '0) |-> (wptr_r == rptr_r))
  else $error("empty buffers with the pointers apart");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (full_r == '1) |-> (wptr_r == rptr_r))
  else $error("full buffers with the pointers apart");
`endif

endmodule
`default_nettype wire
