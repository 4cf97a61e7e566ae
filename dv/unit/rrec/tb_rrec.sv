`default_nettype none
module tb_rrec
  import bt_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_blk_valid,
    output logic                         o_blk_ready,
    input  logic [             QM_W-1:0] i_qm,
    input  logic [            NCB_W-1:0] i_ncb,
    input  logic [            NCB_W-1:0] i_k0,
    input  logic [              K_W-1:0] i_kp,
    input  logic [             ZC_W-1:0] i_zc,
    input  logic                         i_bg2,
    input  logic [              K_W-1:0] i_f,
    input  logic [              E_W-1:0] i_e,
    input  logic [                 63:0] i_noise,
    input  logic                         i_llr_valid,
    output logic                         o_llr_ready,
    input  logic [$bits(llr_beat_t)-1:0] i_llr,
    input  logic [                  5:0] i_llr_count,
    input  logic                         i_llr_last,
    input  logic                         i_llr_err,
    output logic                         o_sum_valid,
    input  logic                         i_sum_ready,
    output logic [$bits(acc_beat_t)-1:0] o_sum,
    output logic                         o_sum_last,
    output logic                         o_sum_err
);

  localparam int unsigned NOISE_COPIES = ($bits(blk_t) + 63) / 64;

  // fields the unit must ignore carry a pattern from the bench
  blk_t blk;

  always_comb begin
    blk = blk_t'({NOISE_COPIES{i_noise}});
    blk.task_info.job.qm = i_qm;
    blk.task_info.job.ncb = i_ncb;
    blk.task_info.job.k0 = i_k0;
    blk.task_info.job.kp = i_kp;
    blk.task_info.job.zc = i_zc;
    blk.task_info.job.bg2 = i_bg2;
    blk.task_info.job.f = i_f;
    blk.task_info.e = i_e;
  end

  bt_rrec u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_blk_valid(i_blk_valid),
      .o_blk_ready(o_blk_ready),
      .i_blk      (blk),
      .i_llr_valid(i_llr_valid),
      .o_llr_ready(o_llr_ready),
      .i_llr      (i_llr),
      .i_llr_count(i_llr_count),
      .i_llr_last (i_llr_last),
      .i_llr_err  (i_llr_err),
      .o_sum_valid(o_sum_valid),
      .i_sum_ready(i_sum_ready),
      .o_sum      (o_sum),
      .o_sum_last (o_sum_last),
      .o_sum_err  (o_sum_err)
  );

endmodule
`default_nettype wire
