module tb_chk
  import bt_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_valid,
    input  logic [      ZC_W-1:0] start_zc,
    input  logic [       K_W-1:0] start_kp,
    input  logic [      CB_W-1:0] start_c,
    input  logic                  start_crc16,
    input  logic                  hd_valid,
    input  logic                  hd_bank,
    input  logic [     COL_W-1:0] hd_col,
    input  logic [     LANES-1:0] hd_bits,
    input  logic                  crc_req_valid,
    output logic                  crc_req_ready,
    input  logic                  crc_req_bank,
    output logic                  crc_done,
    output logic                  crc_ok,
    input  logic                  end_valid,
    output logic                  end_ready,
    input  logic [      ZC_W-1:0] end_zc,
    input  logic [       K_W-1:0] end_kp,
    input  logic [     ROB_W-1:0] end_rob,
    input  logic [    CORE_W-1:0] end_core,
    input  logic                  end_buffer,
    input  logic [     JOB_W-1:0] end_job,
    input  logic                  end_bank,
    input  logic [    ITER_W-1:0] end_iterations,
    input  logic                  end_pass,
    input  logic                  end_crc_ok,
    input  logic                  end_syndrome_ok,
    input  logic                  end_check_pass,
    input  logic                  end_aborted,
    input  logic                  abort_valid,
    input  logic [     JOB_W-1:0] abort_job,
    output logic                  rob_valid,
    input  logic                  rob_ready,
    output logic [     ROB_W-1:0] rob_slot,
    output logic [    ROBW_W-1:0] rob_word,
    output logic [ROB_WORD_W-1:0] rob_data,
    output logic                  done_valid,
    input  logic                  done_ready,
    output logic [     ROB_W-1:0] done_rob,
    output logic [    CORE_W-1:0] done_core,
    output logic                  done_buffer,
    output logic [     JOB_W-1:0] done_job,
    output logic [    ITER_W-1:0] done_iterations,
    output logic                  done_pass,
    output logic                  done_crc_ok,
    output logic                  done_syndrome_ok,
    output logic                  done_check_pass,
    output logic                  done_aborted
);

  blk_t start_blk;
  blk_t end_blk;
  core_done_t done;

  always_comb begin
    start_blk = '0;
    start_blk.task_info.job.zc = start_zc;
    start_blk.task_info.job.kp = start_kp;
    start_blk.task_info.job.c = start_c;
    start_blk.task_info.job.crc16 = start_crc16;
    end_blk = '0;
    end_blk.task_info.job.zc = end_zc;
    end_blk.task_info.job.kp = end_kp;
    end_blk.task_info.job.job = end_job;
    end_blk.rob = end_rob;
    end_blk.core = end_core;
    end_blk.buffer = end_buffer;
  end

  assign done_rob = done.rob;
  assign done_core = done.core;
  assign done_buffer = done.buffer;
  assign done_job = done.job;
  assign done_iterations = done.iterations;
  assign done_pass = done.pass;
  assign done_crc_ok = done.crc_ok;
  assign done_syndrome_ok = done.syndrome_ok;
  assign done_check_pass = done.check_pass;
  assign done_aborted = done.aborted;

  bt_chk u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start_valid    (start_valid),
      .i_start_blk      (start_blk),
      .i_hd_valid       (hd_valid),
      .i_hd_bank        (hd_bank),
      .i_hd_col         (hd_col),
      .i_hd_bits        (hd_bits),
      .i_crc_req_valid  (crc_req_valid),
      .o_crc_req_ready  (crc_req_ready),
      .i_crc_req_bank   (crc_req_bank),
      .o_crc_done       (crc_done),
      .o_crc_ok         (crc_ok),
      .i_end_valid      (end_valid),
      .o_end_ready      (end_ready),
      .i_end_blk        (end_blk),
      .i_end_bank       (end_bank),
      .i_end_iterations (end_iterations),
      .i_end_pass       (end_pass),
      .i_end_crc_ok     (end_crc_ok),
      .i_end_syndrome_ok(end_syndrome_ok),
      .i_end_check_pass (end_check_pass),
      .i_end_aborted    (end_aborted),
      .i_abort_valid    (abort_valid),
      .i_abort_job      (abort_job),
      .o_rob_valid      (rob_valid),
      .i_rob_ready      (rob_ready),
      .o_rob_slot       (rob_slot),
      .o_rob_word       (rob_word),
      .o_rob_data       (rob_data),
      .o_done_valid     (done_valid),
      .i_done_ready     (done_ready),
      .o_done           (done)
  );

endmodule
