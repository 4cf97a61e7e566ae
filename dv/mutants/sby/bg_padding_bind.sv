module bg_padding_check #(
    parameter int unsigned CIRC_W = 9
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              lookup_valid_r,
    input logic [CIRC_W-1:0] lookup_circulant_r,
    input logic [CIRC_W-1:0] last_circulant
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && lookup_valid_r) assert (lookup_circulant_r <= last_circulant);
  end

endmodule

bind bt_dsched_front bg_padding_check #(
    .CIRC_W(CIRC_W)
) u_padding_check (
    .i_clk,
    .i_rst_n,
    .lookup_valid_r,
    .lookup_circulant_r,
    .last_circulant
);
