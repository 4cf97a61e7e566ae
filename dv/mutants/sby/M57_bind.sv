`default_nettype none
module m57_check #(
    parameter int unsigned COL_BITS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                flush,
    input logic                plan_valid,
    input logic                merge_valid_r,
    input logic [COL_BITS-1:0] assembly_r
);

  logic started_r = 1'b0;
  logic flush_r;
  logic later_flush;
  logic op_later_r;
  logic merge_later_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // a flush column after the phase's first, the ops whose first flag the row changes
  assign later_flush = flush && flush_r;

  always_ff @(posedge i_clk) begin
    flush_r <= i_rst_n && flush;
    if (plan_valid) op_later_r <= later_flush;
    merge_later_r <= op_later_r;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n && merge_valid_r && merge_later_r) assert (assembly_r == '0);
  end

endmodule

bind bt_load m57_check #(
    .COL_BITS(COL_BITS)
) u_m57_check (
    .i_clk,
    .i_rst_n,
    .flush(fill_state_r == FILL_FLUSH),
    .plan_valid,
    .merge_valid_r,
    .assembly_r
);
`default_nettype wire
