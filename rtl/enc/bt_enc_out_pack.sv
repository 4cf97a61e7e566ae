`default_nettype none
module bt_enc_out_pack #(
    parameter  int unsigned IN_W    = 64,
    parameter  int unsigned OUT_W   = 256,
    parameter  int unsigned SIDE_W  = 1,
    localparam int unsigned COUNT_W = $clog2(IN_W + 1),
    localparam int unsigned FILL_W  = $clog2(OUT_W),
    localparam int unsigned STRB_W  = OUT_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_valid,
    output logic               o_ready,
    input  logic               i_flush,
    input  logic [   IN_W-1:0] i_data,
    input  logic [COUNT_W-1:0] i_count,
    input  logic [ SIDE_W-1:0] i_side,
    output logic               o_wrap,

    output logic              o_valid,
    input  logic              i_ready,
    output logic [ OUT_W-1:0] o_data,
    output logic [STRB_W-1:0] o_strb,
    output logic              o_last,
    output logic [SIDE_W-1:0] o_side,
    output logic              o_empty
);

  localparam int unsigned SPREAD_W = OUT_W + IN_W;

  logic [   OUT_W-1:0] acc_r;
  logic [  FILL_W-1:0] fill_r;
  logic                out_valid_r;
  logic                out_sealed_r;
  logic [   OUT_W-1:0] out_data_r;
  logic [  STRB_W-1:0] out_strb_r;
  logic                out_last_r;
  logic [  SIDE_W-1:0] out_side_r;

  logic [   OUT_W-1:0] acc_nxt;
  logic [  FILL_W-1:0] fill_nxt;
  logic                out_valid_nxt;
  logic                out_sealed_nxt;
  logic                out_last_nxt;
  logic                out_load;
  logic [   OUT_W-1:0] out_data_nxt;
  logic [  STRB_W-1:0] out_strb_nxt;

  logic [    IN_W-1:0] masked;
  logic [SPREAD_W-1:0] spread;
  logic [    FILL_W:0] sum;
  logic                wraps;
  logic                flush_word;
  logic                out_free;
  logic                accept;
  logic                take;
  logic [    FILL_W:0] flush_bytes;
  logic [  STRB_W-1:0] flush_strb;

  // new bits placed behind the held ones
  always_comb begin
    for (int i = 0; i < IN_W; i++) masked[i] = i_data[i] && (COUNT_W'(i) < i_count);
  end

  assign spread = SPREAD_W'(masked) << fill_r;
  assign sum = (FILL_W + 1)'(fill_r) + (FILL_W + 1)'(i_count);
  assign wraps = !i_flush && sum[FILL_W];
  assign flush_word = i_flush && fill_r != '0;

  // a word may only be made while the output register is free or leaving
  assign o_valid = out_valid_r && out_sealed_r;
  assign take = o_valid && i_ready;
  assign out_free = !out_valid_r || take;
  assign o_ready = !(wraps || flush_word) || out_free;
  assign accept = i_valid && o_ready;
  assign o_wrap = accept && wraps;

  assign flush_bytes = (fill_r + (FILL_W + 1)'(7)) >> 3;
  always_comb begin
    for (int b = 0; b < STRB_W; b++) flush_strb[b] = (FILL_W + 1)'(b) < flush_bytes;
  end

  always_comb begin
    acc_nxt = acc_r;
    fill_nxt = fill_r;
    out_valid_nxt = out_valid_r && !take;
    out_sealed_nxt = out_sealed_r;
    out_last_nxt = out_last_r;
    out_load = 1'b0;
    out_data_nxt = acc_r;
    out_strb_nxt = flush_strb;

    if (accept && !i_flush) begin
      if (wraps) begin
        out_load = 1'b1;
        out_data_nxt = acc_r | spread[OUT_W-1:0];
        out_strb_nxt = '1;
        out_valid_nxt = 1'b1;
        out_last_nxt = 1'b0;
        // a word that ends exactly on the new bits may still be the job's last
        out_sealed_nxt = sum[FILL_W-1:0] != '0;
        acc_nxt = OUT_W'(spread[SPREAD_W-1:OUT_W]);
        fill_nxt = sum[FILL_W-1:0];
      end else begin
        acc_nxt  = acc_r | spread[OUT_W-1:0];
        fill_nxt = sum[FILL_W-1:0];
        if (out_valid_r && !out_sealed_r) begin
          out_sealed_nxt = 1'b1;
          out_last_nxt   = 1'b0;
        end
      end
    end

    if (accept && i_flush) begin
      if (flush_word) begin
        out_load = 1'b1;
        out_valid_nxt = 1'b1;
        out_sealed_nxt = 1'b1;
        out_last_nxt = 1'b1;
        acc_nxt = '0;
        fill_nxt = '0;
      end else if (out_valid_r && !out_sealed_r) begin
        out_sealed_nxt = 1'b1;
        out_last_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      fill_r <= '0;
      out_valid_r <= 1'b0;
      out_sealed_r <= 1'b0;
      out_last_r <= 1'b0;
    end else begin
      acc_r <= acc_nxt;
      fill_r <= fill_nxt;
      out_valid_r <= out_valid_nxt;
      out_sealed_r <= out_sealed_nxt;
      out_last_r <= out_last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= out_data_nxt;
      out_strb_r <= out_strb_nxt;
      out_side_r <= i_side;
    end
  end

  assign o_data  = out_data_r;
  assign o_strb  = out_strb_r;
  assign o_last  = out_last_r;
  assign o_side  = out_side_r;
  assign o_empty = fill_r == '0 && !out_valid_r;

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_flush |-> i_count != '0 && 32'(i_count) <= IN_W)
  else $error("data beat without bits or past the input width");

  a_unsealed_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !out_sealed_r |-> fill_r == '0)
  else $error("unsealed word with bits behind it");

  a_clean_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (acc_r >> fill_r) == '0)
  else $error("bits held past the fill");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      {o_data, o_strb, o_last, o_side}
  ))
  else $error("packed word changed while stalled");
`endif

endmodule
`default_nettype wire
