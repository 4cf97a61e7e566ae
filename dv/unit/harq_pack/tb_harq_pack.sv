`default_nettype none
module tb_harq_pack
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic [               1:0] fmt,
    input  logic [       SCALE_W-1:0] scale,
    input  logic [         NCB_W-1:0] ncb,
    input  logic [       HBEAT_W-1:0] groups,
    output logic                      idle,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic [POS_PER_BEAT*8-1:0] in_data,
    input  logic                      in_last,
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic [   HARQ_DATA_W-1:0] out_data,
    output logic                      out_last
);

  bt_harq_pack u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_start (start),
      .i_fmt   (harq_fmt_e'(fmt)),
      .i_scale (scale),
      .i_ncb   (ncb),
      .i_groups(groups),
      .o_idle  (idle),
      .i_valid (in_valid),
      .o_ready (in_ready),
      .i_data  (in_data),
      .i_last  (in_last),
      .o_valid (out_valid),
      .i_ready (out_ready),
      .o_data  (out_data),
      .o_last  (out_last)
  );

endmodule
`default_nettype wire
