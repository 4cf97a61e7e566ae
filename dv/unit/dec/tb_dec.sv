module tb_dec #(
    parameter int unsigned LANES = bt_pkg::LANES,
    parameter int unsigned ROM_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                           i_start_valid,
    output logic                                           o_start_ready,
    input  logic                                           i_bg2,
    input  logic [                       bt_pkg::ZC_W-1:0] i_zc,
    input  logic [                      bt_pkg::ILS_W-1:0] i_ils,
    input  logic [                       bt_pkg::KB_W-1:0] i_kb,
    input  logic [                        bt_pkg::K_W-1:0] i_kp,
    input  logic [                     bt_pkg::ITER_W-1:0] i_iter_limit,
    input  logic                                           i_et_en,
    input  logic                                           i_adapt_en,
    input  logic [bt_pkg::NORM_ENTRIES*bt_pkg::NORM_W-1:0] i_norm,
    input  logic [                      bt_pkg::JOB_W-1:0] i_job,
    input  logic [                       bt_pkg::CB_W-1:0] i_c,
    input  logic                                           i_crc16,
    input  logic                                           i_buffer,
    input  logic [                      bt_pkg::ROB_W-1:0] i_rob,

    output logic                     o_in_rd_valid,
    output logic                     o_in_rd_buffer,
    output logic [bt_pkg::COL_W-1:0] o_in_rd_col,
    input  logic [      LANES*8-1:0] i_in_rd_data,

    output logic                     o_hd_valid,
    output logic                     o_hd_bank,
    output logic [bt_pkg::COL_W-1:0] o_hd_col,
    output logic [        LANES-1:0] o_hd_bits,

    output logic o_crc_req_valid,
    input  logic i_crc_req_ready,
    output logic o_crc_req_bank,
    input  logic i_crc_done,
    input  logic i_crc_ok,

    output logic                      o_end_valid,
    input  logic                      i_end_ready,
    output logic                      o_end_bank,
    output logic [bt_pkg::ITER_W-1:0] o_end_iterations,
    output logic                      o_end_pass,
    output logic                      o_end_crc_ok,
    output logic                      o_end_syndrome_ok,
    output logic                      o_end_check_pass,
    output logic                      o_end_aborted,
    output logic [ bt_pkg::JOB_W-1:0] o_end_job,
    output logic [ bt_pkg::ROB_W-1:0] o_end_rob,
    output logic                      o_end_buffer,

    input logic                     i_abort_valid,
    input logic [bt_pkg::JOB_W-1:0] i_abort_job,

    // a second requester on the shared rom
    input logic                               i_other_req,
    input logic [bt_dec_pkg::ROM_INDEX_W-1:0] i_other_index,

    output logic o_busy,
    output logic o_iter_pulse
);

  bt_pkg::blk_t start;
  bt_dec_pkg::dec_end_t end_record;
  bt_pkg::llr_t [LANES-1:0] in_rd_data;

  always_comb begin
    start = '0;
    start.task_info.job.bg2 = i_bg2;
    start.task_info.job.zc = i_zc;
    start.task_info.job.ils = i_ils;
    start.task_info.job.kb = i_kb;
    start.task_info.job.kp = i_kp;
    start.task_info.job.iter_limit = i_iter_limit;
    start.task_info.job.et_en = i_et_en;
    start.task_info.job.adapt_en = i_adapt_en;
    start.task_info.job.norm = i_norm;
    start.task_info.job.job = i_job;
    start.task_info.job.c = i_c;
    start.task_info.job.crc16 = i_crc16;
    start.buffer = i_buffer;
    start.rob = i_rob;
  end

  assign in_rd_data = i_in_rd_data;

  logic [ROM_PORTS-1:0] rom_req;
  logic [ROM_PORTS-1:0] rom_bg2;
  logic [ROM_PORTS-1:0][bt_pkg::ILS_W-1:0] rom_ils;
  logic [ROM_PORTS-1:0][bt_dec_pkg::ROM_INDEX_W-1:0] rom_index;
  logic [ROM_PORTS-1:0] rom_gnt;
  logic [ROM_PORTS-1:0] rom_valid;
  bt_dec_pkg::rom_word_t rom_data;

  bt_dec #(
      .LANES(LANES)
  ) u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start_valid  (i_start_valid),
      .o_start_ready  (o_start_ready),
      .i_start        (start),
      .o_in_rd_valid  (o_in_rd_valid),
      .o_in_rd_buffer (o_in_rd_buffer),
      .o_in_rd_col    (o_in_rd_col),
      .i_in_rd_data   (in_rd_data),
      .o_hd_valid     (o_hd_valid),
      .o_hd_bank      (o_hd_bank),
      .o_hd_col       (o_hd_col),
      .o_hd_bits      (o_hd_bits),
      .o_crc_req_valid(o_crc_req_valid),
      .i_crc_req_ready(i_crc_req_ready),
      .o_crc_req_bank (o_crc_req_bank),
      .i_crc_done     (i_crc_done),
      .i_crc_ok       (i_crc_ok),
      .o_end_valid    (o_end_valid),
      .i_end_ready    (i_end_ready),
      .o_end          (end_record),
      .i_abort_valid  (i_abort_valid),
      .i_abort_job    (i_abort_job),
      .o_rom_req      (rom_req[0]),
      .o_rom_bg2      (rom_bg2[0]),
      .o_rom_ils      (rom_ils[0]),
      .o_rom_index    (rom_index[0]),
      .i_rom_gnt      (rom_gnt[0]),
      .i_rom_valid    (rom_valid[0]),
      .i_rom_data     (rom_data),
      .o_busy         (o_busy),
      .o_iter_pulse   (o_iter_pulse)
  );

  for (genvar p = 1; p < ROM_PORTS; p++) begin : g_other
    assign rom_req[p]   = i_other_req;
    assign rom_bg2[p]   = 1'b0;
    assign rom_ils[p]   = '0;
    assign rom_index[p] = i_other_index;
  end

  bt_bg_rom #(
      .NUM_CORES(ROM_PORTS)
  ) u_rom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (rom_req),
      .i_bg2  (rom_bg2),
      .i_ils  (rom_ils),
      .i_index(rom_index),
      .o_gnt  (rom_gnt),
      .o_valid(rom_valid),
      .o_data (rom_data)
  );

  // a port just served waits while another port asks
  for (genvar p = 0; p < ROM_PORTS; p++) begin : g_rom_turn
    rom_turn_passes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(rom_gnt[p]) && (rom_req & ~(ROM_PORTS'(1) << p)) != '0 |-> !rom_gnt[p])
    else $error("rom port %0d served twice in a row while another port asked", p);
  end

  assign o_end_bank = end_record.bank;
  assign o_end_iterations = end_record.iterations;
  assign o_end_pass = end_record.pass;
  assign o_end_crc_ok = end_record.crc_ok;
  assign o_end_syndrome_ok = end_record.syndrome_ok;
  assign o_end_check_pass = end_record.check_pass;
  assign o_end_aborted = end_record.aborted;
  assign o_end_job = end_record.blk.task_info.job.job;
  assign o_end_rob = end_record.blk.rob;
  assign o_end_buffer = end_record.blk.buffer;

endmodule
