`default_nettype none
module tb_dec
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    parameter int unsigned LANES = bt_pkg::LANES,
    parameter int unsigned ROM_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // the pack, with each slot's fields side by side
    input  logic                                      i_start_valid,
    output logic                                      o_start_ready,
    input  logic                                      i_buffer,
    input  logic                                      i_bg2,
    input  logic [                    PACK_LOG_W-1:0] i_slots_log,
    input  logic [                    PACK_SLOTS-1:0] i_used,
    input  logic [               PACK_SLOTS*ZC_W-1:0] i_zc,
    input  logic [              PACK_SLOTS*ILS_W-1:0] i_ils,
    input  logic [               PACK_SLOTS*KB_W-1:0] i_kb,
    input  logic [                PACK_SLOTS*K_W-1:0] i_kp,
    input  logic [                  PACK_SLOTS*2-1:0] i_crc_kind,
    input  logic [             PACK_SLOTS*ITER_W-1:0] i_iter_limit,
    input  logic [                    PACK_SLOTS-1:0] i_et_en,
    input  logic [                    PACK_SLOTS-1:0] i_adapt_en,
    input  logic [                    PACK_SLOTS-1:0] i_aborted,
    input  logic [PACK_SLOTS*NORM_ENTRIES*NORM_W-1:0] i_norm,
    input  logic [              PACK_SLOTS*JOB_W-1:0] i_job,
    input  logic [              PACK_SLOTS*ROB_W-1:0] i_rob,

    output logic                     o_in_rd_valid,
    output logic                     o_in_rd_buffer,
    output logic [bt_pkg::COL_W-1:0] o_in_rd_col,
    input  logic [      LANES*8-1:0] i_in_rd_data,

    output logic                     o_hd_valid,
    output logic [   PACK_SLOTS-1:0] o_hd_bank,
    output logic [   PACK_SLOTS-1:0] o_hd_mask,
    output logic [bt_pkg::COL_W-1:0] o_hd_col,
    output logic [        LANES-1:0] o_hd_bits,

    output logic              o_crc_req_valid,
    input  logic              i_crc_req_ready,
    output logic [PACK_W-1:0] o_crc_req_slot,
    output logic              o_crc_req_bank,
    input  logic              i_crc_done,
    input  logic              i_crc_ok,

    output logic              o_end_valid,
    input  logic              i_end_ready,
    output logic              o_end_buffer,
    output logic [PACK_W-1:0] o_end_lane_slot,
    output logic              o_end_pack_last,
    output logic              o_end_bank,
    output logic [ITER_W-1:0] o_end_iterations,
    output logic              o_end_pass,
    output logic              o_end_crc_ok,
    output logic              o_end_syndrome_ok,
    output logic              o_end_check_pass,
    output logic              o_end_aborted,

    input logic             i_abort_valid,
    input logic [JOB_W-1:0] i_abort_job,

    // a second requester on the shared rom
    input logic                   i_other_req,
    input logic [ROM_INDEX_W-1:0] i_other_index,

    output logic              o_busy,
    output logic              o_iter_pulse,
    output logic [WORK_W-1:0] o_work_left
);

  pack_t start;
  dec_end_t end_record;
  llr_t [LANES-1:0] in_rd_data;

  always_comb begin
    start = '0;
    start.buffer = i_buffer;
    start.bg2 = i_bg2;
    start.slots_log = i_slots_log;
    start.used = i_used;
    for (int unsigned g = 0; g < PACK_SLOTS; g++) begin
      start.slot[g].zc = i_zc[g*ZC_W+:ZC_W];
      start.slot[g].ils = i_ils[g*ILS_W+:ILS_W];
      start.slot[g].kb = i_kb[g*KB_W+:KB_W];
      start.slot[g].kp = i_kp[g*K_W+:K_W];
      start.slot[g].crc_kind = crc_kind_e'(i_crc_kind[g*2+:2]);
      start.slot[g].iter_limit = i_iter_limit[g*ITER_W+:ITER_W];
      start.slot[g].et_en = i_et_en[g];
      start.slot[g].adapt_en = i_adapt_en[g];
      start.slot[g].aborted = i_aborted[g];
      start.slot[g].norm = i_norm[g*NORM_ENTRIES*NORM_W+:NORM_ENTRIES*NORM_W];
      start.slot[g].job = i_job[g*JOB_W+:JOB_W];
      start.slot[g].rob = i_rob[g*ROB_W+:ROB_W];
    end
  end

  assign in_rd_data = i_in_rd_data;

  logic [ROM_PORTS-1:0] rom_req;
  logic [ROM_PORTS-1:0] rom_bg2;
  logic [ROM_PORTS-1:0][ROM_INDEX_W-1:0] rom_index;
  logic [ROM_PORTS-1:0] rom_gnt;
  logic [ROM_PORTS-1:0] rom_valid;
  rom_word_t rom_data;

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
      .o_hd_mask      (o_hd_mask),
      .o_hd_col       (o_hd_col),
      .o_hd_bits      (o_hd_bits),
      .o_crc_req_valid(o_crc_req_valid),
      .i_crc_req_ready(i_crc_req_ready),
      .o_crc_req_slot (o_crc_req_slot),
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
      .o_rom_index    (rom_index[0]),
      .i_rom_gnt      (rom_gnt[0]),
      .i_rom_valid    (rom_valid[0]),
      .i_rom_data     (rom_data),
      .o_busy         (o_busy),
      .o_iter_pulse   (o_iter_pulse),
      .o_work_left    (o_work_left)
  );

  for (genvar p = 1; p < ROM_PORTS; p++) begin : g_other
    assign rom_req[p]   = i_other_req;
    assign rom_bg2[p]   = 1'b0;
    assign rom_index[p] = i_other_index;
  end

  bt_bg_rom #(
      .NUM_CORES(ROM_PORTS)
  ) u_rom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (rom_req),
      .i_bg2  (rom_bg2),
      .i_index(rom_index),
      .o_gnt  (rom_gnt),
      .o_valid(rom_valid),
      .o_data (rom_data)
  );

  // a port just served waits while another port asks
  for (genvar p = 0; p < ROM_PORTS; p++) begin : g_rom_turn
    rom_turn_passes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        rom_gnt[p]
    ) && (rom_req & ~(ROM_PORTS'(1) << p)) != '0 |-> !rom_gnt[p])
    else $error("rom port %0d served twice in a row while another port asked", p);
  end

  assign o_end_buffer = end_record.buffer;
  assign o_end_lane_slot = end_record.lane_slot;
  assign o_end_pack_last = end_record.pack_last;
  assign o_end_bank = end_record.bank;
  assign o_end_iterations = end_record.iterations;
  assign o_end_pass = end_record.pass;
  assign o_end_crc_ok = end_record.crc_ok;
  assign o_end_syndrome_ok = end_record.syndrome_ok;
  assign o_end_check_pass = end_record.check_pass;
  assign o_end_aborted = end_record.aborted;

endmodule
`default_nettype wire
