`default_nettype none
module m129_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic job_take,
    input logic idle,
    input logic info_push
);

  logic started_r = 1'b0;
  logic taken_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) taken_r <= 1'b0;
    else if (job_take) taken_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      assert (idle || taken_r);
      assert (!info_push || taken_r);
    end
  end

endmodule

bind bt_enc_seg m129_check u_m129_check (
    .i_clk,
    .i_rst_n,
    .job_take,
    .idle(state_r == IDLE),
    .info_push(o_info_push)
);
`default_nettype wire
