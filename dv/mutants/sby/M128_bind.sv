`default_nettype none
module m128_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic drain
);

  logic started_r = 1'b0;
  logic reset_seen_r = 1'b1;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    reset_seen_r <= !i_rst_n;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && reset_seen_r) assert (!drain);
  end

endmodule

bind bt_enc_seg m128_check u_m128_check (
    .i_clk,
    .i_rst_n,
    .drain(state_r == DRAIN)
);
`default_nettype wire
