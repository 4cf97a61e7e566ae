module m41_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic enq_valid,
    input logic enq_ready
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n && enq_valid) assert (enq_ready);
  end

endmodule

bind bt_jobq_sched m41_check u_m41_check (
    .i_clk,
    .i_rst_n,
    .enq_valid(i_enq_valid),
    .enq_ready(o_enq_ready)
);
