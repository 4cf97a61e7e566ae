`default_nettype none
module m137_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic info_re,
    input logic x1_valid,
    input logic x1_capture,
    input logic x1_reads_info,
    input logic x1_parity
);

  logic started_r = 1'b0;
  logic read_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    read_r <= info_re;
  end

  // the info word is used only in the cycle after its read
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && x1_valid && (x1_capture || (x1_reads_info && !x1_parity))) assert (read_r);
  end

endmodule

bind bt_enc_ldpc m137_check u_m137_check (
    .i_clk,
    .i_rst_n,
    .info_re,
    .x1_valid(x1_valid_r),
    .x1_capture(x1_capture_r),
    .x1_reads_info(x1_reads_info_r),
    .x1_parity(x1_tag_r.kind == STEP_PARITY_A || x1_tag_r.kind == STEP_PARITY_0)
);
`default_nettype wire
