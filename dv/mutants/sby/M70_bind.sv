module m70_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic idle,
    input logic unpack_start_ready
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assert (!idle || unpack_start_ready);
  end

endmodule

bind bt_chk m70_check u_m70_check (
    .i_clk,
    .i_rst_n,
    .idle(state_r == CHK_IDLE),
    .unpack_start_ready
);
