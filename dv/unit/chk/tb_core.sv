`default_nettype none
module tb_core
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           blk_valid,
    output logic                           blk_ready,
    input  logic                           blk_bg2,
    input  logic [               ZC_W-1:0] blk_zc,
    input  logic [              ILS_W-1:0] blk_ils,
    input  logic [               KB_W-1:0] blk_kb,
    input  logic [                K_W-1:0] blk_kp,
    input  logic [               CB_W-1:0] blk_c,
    input  logic                           blk_crc16,
    input  logic [              NCB_W-1:0] blk_ncb,
    input  logic [             ITER_W-1:0] blk_iter_limit,
    input  logic                           blk_et_en,
    input  logic                           blk_adapt_en,
    input  logic [NORM_ENTRIES*NORM_W-1:0] blk_norm,
    input  logic [              JOB_W-1:0] blk_job,
    input  logic [              ROB_W-1:0] blk_rob,
    input  logic                           blk_buffer,
    input  logic                           blk_first,
    input  logic [         PACK_LOG_W-1:0] blk_slots_log,
    input  logic [             PACK_W-1:0] blk_lane_slot,
    input  logic                           close_valid,
    output logic                           close_ready,
    input  logic [              ROB_W-1:0] close_rob,
    input  logic                           close_buffer,
    input  logic [       PACK_COUNT_W-1:0] close_count,
    input  logic                           fill_valid,
    output logic                           fill_ready,
    input  logic [     POS_PER_BEAT*8-1:0] fill_data,
    input  logic                           fill_last,
    input  logic                           wbrd_start_valid,
    output logic                           wbrd_start_ready,
    input  logic                           wbrd_start_buffer,
    input  logic [            HBEAT_W-1:0] wbrd_start_beats,
    input  logic [             PACK_W-1:0] wbrd_start_lane_slot,
    input  logic [         PACK_LOG_W-1:0] wbrd_start_slots_log,
    output logic                           wbrd_valid,
    input  logic                           wbrd_ready,
    output logic [     POS_PER_BEAT*8-1:0] wbrd_data,
    output logic                           wbrd_last,
    output logic                           rob_valid,
    input  logic                           rob_ready,
    output logic [              ROB_W-1:0] rob_slot,
    output logic [             ROBW_W-1:0] rob_word,
    output logic [         ROB_WORD_W-1:0] rob_data,
    output logic                           done_valid,
    input  logic                           done_ready,
    output logic [              ROB_W-1:0] done_rob,
    output logic [             PACK_W-1:0] done_lane_slot,
    output logic [             CORE_W-1:0] done_core,
    output logic                           done_buffer,
    output logic [              JOB_W-1:0] done_job,
    output logic [             ITER_W-1:0] done_iterations,
    output logic                           done_pass,
    output logic                           done_crc_ok,
    output logic                           done_syndrome_ok,
    output logic                           done_check_pass,
    output logic                           done_aborted,
    input  logic                           abort_valid,
    input  logic [              JOB_W-1:0] abort_job,
    output logic                           busy,
    output logic                           iter_pulse,
    output logic                           pack_start,
    output logic                           pack_start_buffer,
    output logic [             WORK_W-1:0] work_left
);

  blk_t blk;
  pack_close_t close;
  core_done_t done;
  logic rom_req;
  logic rom_bg2;
  logic [ROM_INDEX_W-1:0] rom_index;
  logic rom_gnt;
  logic rom_valid;
  rom_word_t rom_data;

  always_comb begin
    blk = '0;
    blk.task_info.job.bg2 = blk_bg2;
    blk.task_info.job.zc = blk_zc;
    blk.task_info.job.ils = blk_ils;
    blk.task_info.job.kb = blk_kb;
    blk.task_info.job.kp = blk_kp;
    blk.task_info.job.c = blk_c;
    blk.task_info.job.crc16 = blk_crc16;
    blk.task_info.job.ncb = blk_ncb;
    blk.task_info.job.iter_limit = blk_iter_limit;
    blk.task_info.job.et_en = blk_et_en;
    blk.task_info.job.adapt_en = blk_adapt_en;
    blk.task_info.job.norm = blk_norm;
    blk.task_info.job.job = blk_job;
    blk.rob = blk_rob;
    blk.core = '0;
    blk.buffer = blk_buffer;
    blk.pack.first = blk_first;
    blk.pack.slots_log = blk_slots_log;
    blk.pack.lane_slot = blk_lane_slot;
  end

  always_comb begin
    close = '0;
    close.rob = close_rob;
    close.core = '0;
    close.buffer = close_buffer;
    close.count = close_count;
  end

  assign done_rob = done.rob;
  assign done_lane_slot = done.lane_slot;
  assign done_core = done.core;
  assign done_buffer = done.buffer;
  assign done_job = done.job;
  assign done_iterations = done.iterations;
  assign done_pass = done.pass;
  assign done_crc_ok = done.crc_ok;
  assign done_syndrome_ok = done.syndrome_ok;
  assign done_check_pass = done.check_pass;
  assign done_aborted = done.aborted;

  bt_core #(
      .CORE_ID(0)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_blk_valid           (blk_valid),
      .o_blk_ready           (blk_ready),
      .i_blk                 (blk),
      .i_close_valid         (close_valid),
      .o_close_ready         (close_ready),
      .i_close               (close),
      .i_fill_valid          (fill_valid),
      .o_fill_ready          (fill_ready),
      .i_fill_data           (fill_data),
      .i_fill_last           (fill_last),
      .i_wbrd_start_valid    (wbrd_start_valid),
      .o_wbrd_start_ready    (wbrd_start_ready),
      .i_wbrd_start_buffer   (wbrd_start_buffer),
      .i_wbrd_start_beats    (wbrd_start_beats),
      .i_wbrd_start_lane_slot(wbrd_start_lane_slot),
      .i_wbrd_start_slots_log(wbrd_start_slots_log),
      .o_wbrd_valid          (wbrd_valid),
      .i_wbrd_ready          (wbrd_ready),
      .o_wbrd_data           (wbrd_data),
      .o_wbrd_last           (wbrd_last),
      .o_rob_valid           (rob_valid),
      .i_rob_ready           (rob_ready),
      .o_rob_slot            (rob_slot),
      .o_rob_word            (rob_word),
      .o_rob_data            (rob_data),
      .o_done_valid          (done_valid),
      .i_done_ready          (done_ready),
      .o_done                (done),
      .i_abort_valid         (abort_valid),
      .i_abort_job           (abort_job),
      .i_abort_mask          ('0),
      .o_rom_req             (rom_req),
      .o_rom_bg2             (rom_bg2),
      .o_rom_index           (rom_index),
      .i_rom_gnt             (rom_gnt),
      .i_rom_valid           (rom_valid),
      .i_rom_data            (rom_data),
      .o_busy                (busy),
      .o_iter_pulse          (iter_pulse),
      .o_pack_start          (pack_start),
      .o_pack_start_buffer   (pack_start_buffer),
      .o_work_left           (work_left)
  );

  bt_bg_rom #(
      .NUM_CORES(1)
  ) u_rom (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (rom_req),
      .i_bg2  (rom_bg2),
      .i_index(rom_index),
      .o_gnt  (rom_gnt),
      .o_valid(rom_valid),
      .o_data (rom_data)
  );

endmodule
`default_nettype wire
