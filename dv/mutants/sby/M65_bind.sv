`default_nettype none
module m65_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic count_a_valid_r,
    input logic rf_valid_r
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assert (!count_a_valid_r || rf_valid_r);
  end

endmodule

bind bt_dpath m65_check u_m65_check (
    .i_clk,
    .i_rst_n,
    .count_a_valid_r,
    .rf_valid_r
);
`default_nettype wire
