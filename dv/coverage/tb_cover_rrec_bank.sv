`default_nettype none
module tb_cover_rrec_bank
  import bt_pkg::*;
  import bt_rrec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       s2_valid,
    input logic       s2_buf,
    input stage_row_t s2_row,
    input lane_mask_t s2_mask,
    input logic       s3_valid,
    input logic       s3_buf,
    input stage_row_t s3_row,
    input lane_mask_t s3_mask,
    input logic       s4_valid,
    input logic       s4_buf,
    input stage_row_t s4_row,
    input logic       s5_valid,
    input logic       s5_buf,
    input stage_row_t s5_row
);

  // the bank keeps no mask past the add stage, so the testbench delays its own copy
  lane_mask_t s4_mask;
  lane_mask_t s5_mask;

  always @(posedge clk) begin
    s4_mask <= s3_mask;
    s5_mask <= s4_mask;
  end

  logic [2:0] repeated;

  assign repeated[0] = s3_valid && s3_buf == s2_buf && s3_row == s2_row && |(s3_mask & s2_mask);
  assign repeated[1] = s4_valid && s4_buf == s2_buf && s4_row == s2_row && |(s4_mask & s2_mask);
  assign repeated[2] = s5_valid && s5_buf == s2_buf && s5_row == s2_row && |(s5_mask & s2_mask);

  covergroup cg_repetition with function sample (int unsigned gap);
    cp_gap: coverpoint gap {bins one_cycle = {1}; bins two_cycles = {2}; bins three_cycles = {3};}
  endgroup

  cg_repetition repetition_cover = new;

  always @(posedge clk) begin
    if (rst_n && s2_valid) begin
      for (int stage = 0; stage < 3; stage++) begin
        if (repeated[stage]) repetition_cover.sample(stage + 1);
      end
    end
  end

endmodule

bind bt_rrec_bank tb_cover_rrec_bank u_cover (
    .clk(i_clk),
    .rst_n(i_rst_n),
    .s2_valid(s2_valid_r),
    .s2_buf(s2_buf_r),
    .s2_row(s2_row_r),
    .s2_mask(s2_mask_r),
    .s3_valid(s3_valid_r),
    .s3_buf(s3_buf_r),
    .s3_row(s3_row_r),
    .s3_mask(s3_mask_r),
    .s4_valid(s4_valid_r),
    .s4_buf(s4_buf_r),
    .s4_row(s4_row_r),
    .s5_valid(s5_valid_r),
    .s5_buf(s5_buf_r),
    .s5_row(s5_row_r)
);
`default_nettype wire
