`default_nettype none
module bt_dec
  import bt_pkg::COL_W, bt_pkg::PACK_SLOTS, bt_pkg::job_id_t, bt_pkg::lane_slot_t, bt_pkg::llr_t;
  import bt_pkg::pack_log_t, bt_pkg::work_t;
  import bt_dec_pkg::*;
#(
    parameter int unsigned LANES = bt_pkg::LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // pack start
    input  logic  i_start_valid,
    output logic  o_start_ready,
    input  pack_t i_start,

    // input buffer, data two cycles after the request
    output logic             o_in_rd_valid,
    output logic             o_in_rd_buffer,
    output logic [COL_W-1:0] o_in_rd_col,
    input  llr_t [LANES-1:0] i_in_rd_data,

    // hard decisions as read, with the bank and write mask of each slot
    output logic                   o_hd_valid,
    output slot_mask_t             o_hd_bank,
    output slot_mask_t             o_hd_mask,
    output logic       [COL_W-1:0] o_hd_col,
    output logic       [LANES-1:0] o_hd_bits,

    // crc check of a slot's bank
    output logic       o_crc_req_valid,
    input  logic       i_crc_req_ready,
    output lane_slot_t o_crc_req_slot,
    output logic       o_crc_req_bank,
    input  logic       i_crc_done,
    input  logic       i_crc_ok,

    // end of each slot
    output logic     o_end_valid,
    input  logic     i_end_ready,
    output dec_end_t o_end,

    // abort
    input logic    i_abort_valid,
    input job_id_t i_abort_job,

    // shared base-graph rom
    output logic                        o_rom_req,
    output logic                        o_rom_bg2,
    output logic      [ROM_INDEX_W-1:0] o_rom_index,
    input  logic                        i_rom_gnt,
    input  logic                        i_rom_valid,
    input  rom_word_t                   i_rom_data,

    output logic  o_busy,
    output logic  o_iter_pulse,
    output work_t o_work_left
);

  localparam int unsigned COUNT_W = $clog2(LANES + 1);

  logic block_start;
  slot_shift_t zc;
  pack_log_t slots_log;
  alpha_t [PACK_SLOTS-1:0] alpha[2];
  logic read_valid;
  read_op_t read;
  logic write_valid;
  write_op_t write;
  logic load_valid;
  load_op_t load;
  logic layer_valid;
  slot_mask_t layer_update;
  logic layer_pass_last;
  logic [PACK_SLOTS-1:0][COUNT_W-1:0] layer_unsat;
  logic write_done_valid;
  logic write_pass_last;
  slot_mask_t write_changed;
  logic dpath_busy;

  bt_dsched #(
      .LANES(LANES)
  ) u_dsched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_valid    (i_start_valid),
      .o_start_ready    (o_start_ready),
      .i_start          (i_start),
      .o_end_valid      (o_end_valid),
      .i_end_ready      (i_end_ready),
      .o_end            (o_end),
      .i_abort_valid    (i_abort_valid),
      .i_abort_job      (i_abort_job),
      .o_crc_req_valid  (o_crc_req_valid),
      .i_crc_req_ready  (i_crc_req_ready),
      .o_crc_req_slot   (o_crc_req_slot),
      .o_crc_req_bank   (o_crc_req_bank),
      .i_crc_done       (i_crc_done),
      .i_crc_ok         (i_crc_ok),
      .o_rom_req        (o_rom_req),
      .o_rom_bg2        (o_rom_bg2),
      .o_rom_index      (o_rom_index),
      .i_rom_gnt        (i_rom_gnt),
      .i_rom_valid      (i_rom_valid),
      .i_rom_data       (i_rom_data),
      .o_in_rd_valid    (o_in_rd_valid),
      .o_in_rd_buffer   (o_in_rd_buffer),
      .o_in_rd_col      (o_in_rd_col),
      .o_block_start    (block_start),
      .o_zc             (zc),
      .o_slots_log      (slots_log),
      .o_alpha          (alpha),
      .o_read_valid     (read_valid),
      .o_read           (read),
      .o_write_valid    (write_valid),
      .o_write          (write),
      .o_load_valid     (load_valid),
      .o_load           (load),
      .i_layer_valid    (layer_valid),
      .i_layer_update   (layer_update),
      .i_layer_pass_last(layer_pass_last),
      .i_layer_unsat    (layer_unsat),
      .i_write_valid    (write_done_valid),
      .i_write_pass_last(write_pass_last),
      .i_write_changed  (write_changed),
      .i_dpath_busy     (dpath_busy),
      .o_busy           (o_busy),
      .o_iter_pulse     (o_iter_pulse),
      .o_work_left      (o_work_left)
  );

  bt_dpath #(
      .LANES(LANES)
  ) u_dpath (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_zc             (zc),
      .i_slots_log      (slots_log),
      .i_alpha          (alpha),
      .i_block_start    (block_start),
      .i_read_valid     (read_valid),
      .i_read           (read),
      .i_write_valid    (write_valid),
      .i_write          (write),
      .i_load_valid     (load_valid),
      .i_load           (load),
      .i_in_rd_data     (i_in_rd_data),
      .o_hd_valid       (o_hd_valid),
      .o_hd_bank        (o_hd_bank),
      .o_hd_mask        (o_hd_mask),
      .o_hd_col         (o_hd_col),
      .o_hd_bits        (o_hd_bits),
      .o_layer_valid    (layer_valid),
      .o_layer_update   (layer_update),
      .o_layer_pass_last(layer_pass_last),
      .o_layer_unsat    (layer_unsat),
      .o_write_valid    (write_done_valid),
      .o_write_pass_last(write_pass_last),
      .o_write_changed  (write_changed),
      .o_busy           (dpath_busy)
  );

endmodule
`default_nettype wire
