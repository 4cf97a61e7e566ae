`default_nettype none
module tb_dsched
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                       i_start_valid,
    output logic                       o_start_ready,
    input  logic [  $bits(pack_t)-1:0] i_start,
    output logic                       o_end_valid,
    input  logic                       i_end_ready,
    output logic [$bits(dec_end_t)-1:0] o_end,
    input  logic                       i_abort_valid,
    input  logic [          JOB_W-1:0] i_abort_job,

    output logic              o_crc_req_valid,
    input  logic              i_crc_req_ready,
    output logic [PACK_W-1:0] o_crc_req_slot,
    output logic              o_crc_req_bank,
    input  logic              i_crc_done,
    input  logic              i_crc_ok,

    output logic             o_in_rd_valid,
    output logic             o_in_rd_buffer,
    output logic [COL_W-1:0] o_in_rd_col,

    output logic                                o_block_start,
    output logic [   $bits(slot_shift_t)-1:0]   o_zc,
    output logic [         PACK_LOG_W-1:0]      o_slots_log,
    output logic [PACK_SLOTS*ALPHA_W-1:0]       o_alpha_even,
    output logic [PACK_SLOTS*ALPHA_W-1:0]       o_alpha_odd,
    output logic                                o_read_valid,
    output logic [     $bits(read_op_t)-1:0]    o_read,
    output logic                                o_write_valid,
    output logic [    $bits(write_op_t)-1:0]    o_write,
    output logic                                o_load_valid,
    output logic [     $bits(load_op_t)-1:0]    o_load,

    input logic                          i_layer_valid,
    input logic [        PACK_SLOTS-1:0] i_layer_update,
    input logic                          i_layer_pass_last,
    input logic [PACK_SLOTS*COUNT_W-1:0] i_layer_unsat,
    input logic                          i_write_valid,
    input logic                          i_write_pass_last,
    input logic [        PACK_SLOTS-1:0] i_write_changed,
    input logic                          i_dpath_busy,

    output logic              o_busy,
    output logic              o_iter_pulse,
    output logic [WORK_W-1:0] o_work_left,

    // a second requester on the shared rom
    input logic                   i_other_req,
    input logic                   i_other_bg2,
    input logic [ROM_INDEX_W-1:0] i_other_index
);

  logic [1:0] rom_req;
  logic [1:0] rom_gnt;
  logic [1:0] rom_valid;
  logic [1:0] rom_bg2;
  logic [1:0][ROM_INDEX_W-1:0] rom_index;
  rom_word_t rom_data;
  logic dsched_rom_req;
  logic dsched_rom_bg2;
  logic [ROM_INDEX_W-1:0] dsched_rom_index;
  alpha_t [PACK_SLOTS-1:0] alpha[2];
  pack_t start;
  dec_end_t end_record;
  slot_shift_t zc;
  read_op_t read;
  write_op_t write;
  load_op_t load;

  assign start = pack_t'(i_start);
  assign o_end = end_record;
  assign o_zc = zc;
  assign o_read = read;
  assign o_write = write;
  assign o_load = load;
  assign o_alpha_even = alpha[0];
  assign o_alpha_odd = alpha[1];

  assign rom_req = {i_other_req, dsched_rom_req};
  assign rom_bg2 = {i_other_bg2, dsched_rom_bg2};
  assign rom_index = {i_other_index, dsched_rom_index};

  bt_bg_rom #(
      .NUM_CORES(2)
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

  bt_dsched #(
      .LANES(LANES)
  ) u_dsched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_valid    (i_start_valid),
      .o_start_ready    (o_start_ready),
      .i_start          (start),
      .o_end_valid      (o_end_valid),
      .i_end_ready      (i_end_ready),
      .o_end            (end_record),
      .i_abort_valid    (i_abort_valid),
      .i_abort_job      (i_abort_job),
      .o_crc_req_valid  (o_crc_req_valid),
      .i_crc_req_ready  (i_crc_req_ready),
      .o_crc_req_slot   (o_crc_req_slot),
      .o_crc_req_bank   (o_crc_req_bank),
      .i_crc_done       (i_crc_done),
      .i_crc_ok         (i_crc_ok),
      .o_rom_req        (dsched_rom_req),
      .o_rom_bg2        (dsched_rom_bg2),
      .o_rom_index      (dsched_rom_index),
      .i_rom_gnt        (rom_gnt[0]),
      .i_rom_valid      (rom_valid[0]),
      .i_rom_data       (rom_data),
      .o_in_rd_valid    (o_in_rd_valid),
      .o_in_rd_buffer   (o_in_rd_buffer),
      .o_in_rd_col      (o_in_rd_col),
      .o_block_start    (o_block_start),
      .o_zc             (zc),
      .o_slots_log      (o_slots_log),
      .o_alpha          (alpha),
      .o_read_valid     (o_read_valid),
      .o_read           (read),
      .o_write_valid    (o_write_valid),
      .o_write          (write),
      .o_load_valid     (o_load_valid),
      .o_load           (load),
      .i_layer_valid    (i_layer_valid),
      .i_layer_update   (i_layer_update),
      .i_layer_pass_last(i_layer_pass_last),
      .i_layer_unsat    (i_layer_unsat),
      .i_write_valid    (i_write_valid),
      .i_write_pass_last(i_write_pass_last),
      .i_write_changed  (i_write_changed),
      .i_dpath_busy     (i_dpath_busy),
      .o_busy           (o_busy),
      .o_iter_pulse     (o_iter_pulse),
      .o_work_left      (o_work_left)
  );

  // the other requester's words are not checked here
  logic other_unused;
  assign other_unused = rom_gnt[1] ^ rom_valid[1];

endmodule
`default_nettype wire
