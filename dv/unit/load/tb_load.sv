`default_nettype none
module tb_load
  import bt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      blk_valid,
    output logic                      blk_ready,
    input  logic [          ZC_W-1:0] blk_zc,
    input  logic                      blk_bg2,
    input  logic [         NCB_W-1:0] blk_ncb,
    input  logic                      blk_buffer,
    input  logic [        PACK_W-1:0] blk_lane_slot,
    input  logic [    PACK_LOG_W-1:0] blk_slots_log,
    input  logic                      blk_first,
    input  logic                      done_ready,
    input  logic                      fill_valid,
    output logic                      fill_ready,
    input  logic [POS_PER_BEAT*8-1:0] fill_data,
    input  logic                      fill_last,
    input  logic                      rd_valid,
    input  logic                      rd_buffer,
    input  logic [         COL_W-1:0] rd_col,
    output logic [       LANES*8-1:0] rd_data,
    input  logic                      wbrd_start_valid,
    output logic                      wbrd_start_ready,
    input  logic                      wbrd_start_buffer,
    input  logic [        PACK_W-1:0] wbrd_start_lane_slot,
    input  logic [    PACK_LOG_W-1:0] wbrd_start_slots_log,
    input  logic [       HBEAT_W-1:0] wbrd_start_beats,
    output logic                      wbrd_valid,
    input  logic                      wbrd_ready,
    output logic [POS_PER_BEAT*8-1:0] wbrd_data,
    output logic                      wbrd_last
);

  blk_t blk;

  always_comb begin
    blk = '0;
    blk.task_info.job.zc = blk_zc;
    blk.task_info.job.bg2 = blk_bg2;
    blk.task_info.job.ncb = blk_ncb;
    blk.buffer = blk_buffer;
    blk.pack.lane_slot = blk_lane_slot;
    blk.pack.slots_log = blk_slots_log;
    blk.pack.first = blk_first;
  end

  bt_load u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_blk_valid           (blk_valid),
      .o_blk_ready           (blk_ready),
      .i_blk                 (blk),
      .i_done_ready          (done_ready),
      .i_fill_valid          (fill_valid),
      .o_fill_ready          (fill_ready),
      .i_fill_data           (fill_data),
      .i_fill_last           (fill_last),
      .i_rd_valid            (rd_valid),
      .i_rd_buffer           (rd_buffer),
      .i_rd_col              (rd_col),
      .o_rd_data             (rd_data),
      .i_wbrd_start_valid    (wbrd_start_valid),
      .o_wbrd_start_ready    (wbrd_start_ready),
      .i_wbrd_start_buffer   (wbrd_start_buffer),
      .i_wbrd_start_lane_slot(wbrd_start_lane_slot),
      .i_wbrd_start_slots_log(wbrd_start_slots_log),
      .i_wbrd_start_beats    (wbrd_start_beats),
      .o_wbrd_valid          (wbrd_valid),
      .i_wbrd_ready          (wbrd_ready),
      .o_wbrd_data           (wbrd_data),
      .o_wbrd_last           (wbrd_last)
  );

endmodule
`default_nettype wire
