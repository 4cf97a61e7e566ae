`default_nettype none
module tb_chk
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start_valid,
    input  logic [      PACK_LOG_W-1:0] start_slots_log,
    input  logic [      PACK_SLOTS-1:0] start_used,
    input  logic [ PACK_SLOTS*ZC_W-1:0] start_zc,
    input  logic [  PACK_SLOTS*K_W-1:0] start_kp,
    input  logic [    PACK_SLOTS*2-1:0] start_kind,
    input  logic [PACK_SLOTS*JOB_W-1:0] start_job,
    input  logic [PACK_SLOTS*ROB_W-1:0] start_rob,
    input  logic                        hd_valid,
    input  logic [      PACK_SLOTS-1:0] hd_bank,
    input  logic [      PACK_SLOTS-1:0] hd_mask,
    input  logic [           COL_W-1:0] hd_col,
    input  logic [           LANES-1:0] hd_bits,
    input  logic                        crc_req_valid,
    output logic                        crc_req_ready,
    input  logic [          PACK_W-1:0] crc_req_slot,
    input  logic                        crc_req_bank,
    output logic                        crc_done,
    output logic                        crc_ok,
    input  logic                        end_valid,
    output logic                        end_ready,
    input  logic [          PACK_W-1:0] end_lane_slot,
    input  logic                        end_pack_last,
    input  logic                        end_buffer,
    input  logic                        end_bank,
    input  logic [          ITER_W-1:0] end_iterations,
    input  logic                        end_pass,
    input  logic                        end_crc_ok,
    input  logic                        end_syndrome_ok,
    input  logic                        end_check_pass,
    input  logic                        end_aborted,
    input  logic                        abort_valid,
    input  logic [           JOB_W-1:0] abort_job,
    output logic                        rob_valid,
    input  logic                        rob_ready,
    output logic [           ROB_W-1:0] rob_slot,
    output logic [          ROBW_W-1:0] rob_word,
    output logic [      ROB_WORD_W-1:0] rob_data,
    output logic                        done_valid,
    input  logic                        done_ready,
    output logic [           ROB_W-1:0] done_rob,
    output logic [          PACK_W-1:0] done_lane_slot,
    output logic [          CORE_W-1:0] done_core,
    output logic                        done_buffer,
    output logic [           JOB_W-1:0] done_job,
    output logic [          ITER_W-1:0] done_iterations,
    output logic                        done_pass,
    output logic                        done_crc_ok,
    output logic                        done_syndrome_ok,
    output logic                        done_check_pass,
    output logic                        done_aborted
);

  pack_t start;
  dec_end_t slot_end;
  core_done_t done;

  always_comb begin
    start = '0;
    start.slots_log = start_slots_log;
    start.used = start_used;
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      start.slot[slot].zc = start_zc[slot*ZC_W+:ZC_W];
      start.slot[slot].kp = start_kp[slot*K_W+:K_W];
      start.slot[slot].crc_kind = crc_kind_e'(start_kind[slot*2+:2]);
      start.slot[slot].job = start_job[slot*JOB_W+:JOB_W];
      start.slot[slot].rob = start_rob[slot*ROB_W+:ROB_W];
    end
    slot_end.buffer = end_buffer;
    slot_end.lane_slot = end_lane_slot;
    slot_end.pack_last = end_pack_last;
    slot_end.bank = end_bank;
    slot_end.iterations = end_iterations;
    slot_end.pass = end_pass;
    slot_end.crc_ok = end_crc_ok;
    slot_end.syndrome_ok = end_syndrome_ok;
    slot_end.check_pass = end_check_pass;
    slot_end.aborted = end_aborted;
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

  bt_chk u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start_valid  (start_valid),
      .i_start        (start),
      .i_hd_valid     (hd_valid),
      .i_hd_bank      (hd_bank),
      .i_hd_mask      (hd_mask),
      .i_hd_col       (hd_col),
      .i_hd_bits      (hd_bits),
      .i_crc_req_valid(crc_req_valid),
      .o_crc_req_ready(crc_req_ready),
      .i_crc_req_slot (crc_req_slot),
      .i_crc_req_bank (crc_req_bank),
      .o_crc_done     (crc_done),
      .o_crc_ok       (crc_ok),
      .i_end_valid    (end_valid),
      .o_end_ready    (end_ready),
      .i_end          (slot_end),
      .i_abort_valid  (abort_valid),
      .i_abort_job    (abort_job),
      .o_rob_valid    (rob_valid),
      .i_rob_ready    (rob_ready),
      .o_rob_slot     (rob_slot),
      .o_rob_word     (rob_word),
      .o_rob_data     (rob_data),
      .o_done_valid   (done_valid),
      .i_done_ready   (done_ready),
      .o_done         (done)
  );

endmodule
`default_nettype wire
