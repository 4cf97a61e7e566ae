`default_nettype none
module tb_core_pack
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    blk_valid,
    output logic                                                    blk_ready,
    input  logic [              JOB_W-1:0]                          blk_job,
    input  logic [              ROB_W-1:0]                          blk_rob,
    input  logic [               ZC_W-1:0]                          blk_zc,
    input  logic [              ILS_W-1:0]                          blk_ils,
    input  logic [               KB_W-1:0]                          blk_kb,
    input  logic [                K_W-1:0]                          blk_kp,
    input  logic [               CB_W-1:0]                          blk_c,
    input  logic                                                    blk_crc16,
    input  logic [             ITER_W-1:0]                          blk_iter_limit,
    input  logic                                                    blk_et_en,
    input  logic                                                    blk_adapt_en,
    input  logic [NORM_ENTRIES*NORM_W-1:0]                          blk_norm,
    input  logic                                                    blk_bg2,
    input  logic [              NCB_W-1:0]                          blk_ncb,
    input  logic                                                    blk_buffer,
    input  logic [             PACK_W-1:0]                          blk_lane_slot,
    input  logic [         PACK_LOG_W-1:0]                          blk_slots_log,
    input  logic                                                    blk_first,
    input  logic                                                    close_valid,
    output logic                                                    close_ready,
    input  logic [              ROB_W-1:0]                          close_rob,
    input  logic                                                    close_buffer,
    input  logic [       PACK_COUNT_W-1:0]                          close_count,
    input  logic                                                    abort_valid,
    input  logic [              JOB_W-1:0]                          abort_job,
    input  logic [          JOB_SLOTS-1:0]                          abort_mask,
    output logic                                                    load_valid,
    input  logic                                                    load_ready,
    output logic [               ZC_W-1:0]                          load_zc,
    output logic                                                    load_bg2,
    output logic [              NCB_W-1:0]                          load_ncb,
    output logic                                                    load_buffer,
    output logic [             PACK_W-1:0]                          load_lane_slot,
    output logic [         PACK_LOG_W-1:0]                          load_slots_log,
    output logic                                                    load_first,
    output logic                                                    start_valid,
    input  logic                                                    start_ready,
    output logic                                                    start_buffer,
    output logic                                                    start_bg2,
    output logic [         PACK_LOG_W-1:0]                          start_slots_log,
    output logic [         PACK_SLOTS-1:0]                          start_used,
    output logic [         PACK_SLOTS-1:0][              JOB_W-1:0] start_job,
    output logic [         PACK_SLOTS-1:0][              ROB_W-1:0] start_rob,
    output logic [         PACK_SLOTS-1:0][               ZC_W-1:0] start_zc,
    output logic [         PACK_SLOTS-1:0][              ILS_W-1:0] start_ils,
    output logic [         PACK_SLOTS-1:0][               KB_W-1:0] start_kb,
    output logic [         PACK_SLOTS-1:0][                K_W-1:0] start_kp,
    output logic [         PACK_SLOTS-1:0][                    1:0] start_crc_kind,
    output logic [         PACK_SLOTS-1:0][             ITER_W-1:0] start_iter_limit,
    output logic [         PACK_SLOTS-1:0]                          start_et_en,
    output logic [         PACK_SLOTS-1:0]                          start_adapt_en,
    output logic [         PACK_SLOTS-1:0]                          start_aborted,
    output logic [         PACK_SLOTS-1:0][NORM_ENTRIES*NORM_W-1:0] start_norm,
    output logic                                                    pack_start,
    output logic                                                    pack_start_buffer
);

  localparam int unsigned CORE_ID = 2;

  blk_t        blk;
  pack_close_t close;
  blk_t        load_blk;
  pack_t       start;

  always_comb begin
    blk = '0;
    blk.task_info.job.job = blk_job;
    blk.task_info.job.zc = blk_zc;
    blk.task_info.job.ils = blk_ils;
    blk.task_info.job.kb = blk_kb;
    blk.task_info.job.kp = blk_kp;
    blk.task_info.job.c = blk_c;
    blk.task_info.job.crc16 = blk_crc16;
    blk.task_info.job.iter_limit = blk_iter_limit;
    blk.task_info.job.et_en = blk_et_en;
    blk.task_info.job.adapt_en = blk_adapt_en;
    blk.task_info.job.norm = blk_norm;
    blk.task_info.job.bg2 = blk_bg2;
    blk.task_info.job.ncb = blk_ncb;
    blk.rob = blk_rob;
    blk.core = core_t'(CORE_ID);
    blk.buffer = blk_buffer;
    blk.pack.lane_slot = blk_lane_slot;
    blk.pack.slots_log = blk_slots_log;
    blk.pack.first = blk_first;
    close = '0;
    close.rob = close_rob;
    close.core = core_t'(CORE_ID);
    close.buffer = close_buffer;
    close.count = close_count;
  end

  bt_core_pack #(
      .CORE_ID(CORE_ID)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_blk_valid        (blk_valid),
      .o_blk_ready        (blk_ready),
      .i_blk              (blk),
      .i_close_valid      (close_valid),
      .o_close_ready      (close_ready),
      .i_close            (close),
      .i_abort_valid      (abort_valid),
      .i_abort_job        (abort_job),
      .i_abort_mask       (abort_mask),
      .o_load_valid       (load_valid),
      .i_load_ready       (load_ready),
      .o_load_blk         (load_blk),
      .o_start_valid      (start_valid),
      .i_start_ready      (start_ready),
      .o_start            (start),
      .o_pack_start       (pack_start),
      .o_pack_start_buffer(pack_start_buffer)
  );

  always_comb begin
    load_zc = load_blk.task_info.job.zc;
    load_bg2 = load_blk.task_info.job.bg2;
    load_ncb = load_blk.task_info.job.ncb;
    load_buffer = load_blk.buffer;
    load_lane_slot = load_blk.pack.lane_slot;
    load_slots_log = load_blk.pack.slots_log;
    load_first = load_blk.pack.first;
    start_buffer = start.buffer;
    start_bg2 = start.bg2;
    start_slots_log = start.slots_log;
    start_used = start.used;
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      start_job[slot] = start.slot[slot].job;
      start_rob[slot] = start.slot[slot].rob;
      start_zc[slot] = start.slot[slot].zc;
      start_ils[slot] = start.slot[slot].ils;
      start_kb[slot] = start.slot[slot].kb;
      start_kp[slot] = start.slot[slot].kp;
      start_crc_kind[slot] = start.slot[slot].crc_kind;
      start_iter_limit[slot] = start.slot[slot].iter_limit;
      start_et_en[slot] = start.slot[slot].et_en;
      start_adapt_en[slot] = start.slot[slot].adapt_en;
      start_aborted[slot] = start.slot[slot].aborted;
      start_norm[slot] = start.slot[slot].norm;
    end
  end

endmodule
`default_nettype wire
