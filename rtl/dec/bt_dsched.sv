`default_nettype none
module bt_dsched
  import bt_pkg::COL_W;
  import bt_pkg::ILS_W;
  import bt_pkg::ITER_W;
  import bt_pkg::KB_W;
  import bt_pkg::PACK_SLOTS;
  import bt_pkg::job_id_t;
  import bt_pkg::lane_slot_t;
  import bt_pkg::pack_log_t;
  import bt_pkg::work_t;
  import bt_dec_pkg::*;
  import bt_dsched_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pack start and slot ends
    input  logic     i_start_valid,
    output logic     o_start_ready,
    input  pack_t    i_start,
    output logic     o_end_valid,
    input  logic     i_end_ready,
    output dec_end_t o_end,
    input  logic     i_abort_valid,
    input  job_id_t  i_abort_job,

    // crc check
    output logic       o_crc_req_valid,
    input  logic       i_crc_req_ready,
    output lane_slot_t o_crc_req_slot,
    output logic       o_crc_req_bank,
    input  logic       i_crc_done,
    input  logic       i_crc_ok,

    // base-graph rom
    output logic                        o_rom_req,
    output logic                        o_rom_bg2,
    output logic      [ROM_INDEX_W-1:0] o_rom_index,
    input  logic                        i_rom_gnt,
    input  logic                        i_rom_valid,
    input  rom_word_t                   i_rom_data,

    // input buffer requests
    output logic             o_in_rd_valid,
    output logic             o_in_rd_buffer,
    output logic [COL_W-1:0] o_in_rd_col,

    // datapath
    output logic                         o_block_start,
    output slot_shift_t                  o_zc,
    output pack_log_t                    o_slots_log,
    output alpha_t      [PACK_SLOTS-1:0] o_alpha      [2],
    output logic                         o_read_valid,
    output read_op_t                     o_read,
    output logic                         o_write_valid,
    output write_op_t                    o_write,
    output logic                         o_load_valid,
    output load_op_t                     o_load,

    input logic                                     i_layer_valid,
    input slot_mask_t                               i_layer_update,
    input logic                                     i_layer_pass_last,
    input logic       [PACK_SLOTS-1:0][COUNT_W-1:0] i_layer_unsat,
    input logic                                     i_write_valid,
    input logic                                     i_write_pass_last,
    input slot_mask_t                               i_write_changed,
    input logic                                     i_dpath_busy,

    output logic  o_busy,
    output logic  o_iter_pulse,
    output work_t o_work_left
);

  localparam int unsigned PASS_W = ITER_W + 1;

  logic fill_start;
  logic fill_bg2;
  pack_log_t fill_slots_log;
  slot_mask_t fill_used;
  slot_shift_t fill_zc;
  logic [PACK_SLOTS-1:0][ILS_W-1:0] fill_ils;
  logic fill_half;
  logic fill_busy;
  logic fill_table_half;
  logic [CIRC_W:0] fill_count;
  logic bg2;
  logic [PACK_SLOTS-1:0][KB_W-1:0] kb;
  logic buffer;
  logic half;
  slot_mask_t running;
  slot_mask_t want_update;
  slot_mask_t want_check;
  slot_mask_t read_bank;
  logic pass_start;
  slot_mask_t pass_update;
  slot_mask_t pass_check;
  logic [PASS_W-1:0] pass_index;
  logic quiet;
  slot_mask_t slot_quiet;

  bt_dsched_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_start_valid          (i_start_valid),
      .o_start_ready          (o_start_ready),
      .i_start                (i_start),
      .i_abort_valid          (i_abort_valid),
      .i_abort_job            (i_abort_job),
      .o_end_valid            (o_end_valid),
      .i_end_ready            (i_end_ready),
      .o_end                  (o_end),
      .o_crc_req_valid        (o_crc_req_valid),
      .i_crc_req_ready        (i_crc_req_ready),
      .o_crc_req_slot         (o_crc_req_slot),
      .o_crc_req_bank         (o_crc_req_bank),
      .i_crc_done             (i_crc_done),
      .i_crc_ok               (i_crc_ok),
      .o_fill_start           (fill_start),
      .o_fill_bg2             (fill_bg2),
      .o_fill_slots_log       (fill_slots_log),
      .o_fill_used            (fill_used),
      .o_fill_zc              (fill_zc),
      .o_fill_ils             (fill_ils),
      .o_fill_half            (fill_half),
      .i_fill_busy            (fill_busy),
      .o_block_start          (o_block_start),
      .o_bg2                  (bg2),
      .o_slots_log            (o_slots_log),
      .o_zc                   (o_zc),
      .o_kb                   (kb),
      .o_buffer               (buffer),
      .o_half                 (half),
      .o_alpha                (o_alpha),
      .o_running              (running),
      .o_want_update          (want_update),
      .o_want_check           (want_check),
      .o_read_bank            (read_bank),
      .i_pass_start           (pass_start),
      .i_pass_update          (pass_update),
      .i_pass_check           (pass_check),
      .i_pass_index           (pass_index),
      .i_quiet                (quiet),
      .i_slot_quiet           (slot_quiet),
      .i_dpath_busy           (i_dpath_busy),
      .i_issue_write_valid    (o_write_valid),
      .i_issue_write_pass_last(o_write.pass_last),
      .i_issue_write_update   (o_write.update),
      .i_layer_valid          (i_layer_valid),
      .i_layer_update         (i_layer_update),
      .i_layer_pass_last      (i_layer_pass_last),
      .i_layer_unsat          (i_layer_unsat),
      .i_write_valid          (i_write_valid),
      .i_write_pass_last      (i_write_pass_last),
      .i_write_changed        (i_write_changed),
      .o_busy                 (o_busy),
      .o_iter_pulse           (o_iter_pulse),
      .o_work_left            (o_work_left)
  );

  // shift table, two halves so the next pack fills while this one decodes
  logic table_we;
  logic [SHIFT_ADDR_W-1:0] table_waddr;
  table_word_t table_wdata;
  logic table_re;
  logic [SHIFT_ADDR_W-1:0] table_raddr;
  table_word_t table_rdata;

  bt_dsched_fill u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (fill_start),
      .i_bg2        (fill_bg2),
      .i_slots_log  (fill_slots_log),
      .i_used       (fill_used),
      .i_zc         (fill_zc),
      .i_ils        (fill_ils),
      .i_half       (fill_half),
      .o_busy       (fill_busy),
      .o_half       (fill_table_half),
      .o_count      (fill_count),
      .o_rom_req    (o_rom_req),
      .o_rom_bg2    (o_rom_bg2),
      .o_rom_index  (o_rom_index),
      .i_rom_gnt    (i_rom_gnt),
      .i_rom_valid  (i_rom_valid),
      .i_rom_data   (i_rom_data),
      .o_table_we   (table_we),
      .o_table_waddr(table_waddr),
      .o_table_wdata(table_wdata)
  );

  bt_ram_1r1w #(
      .WIDTH(TABLE_W),
      .DEPTH(SHIFT_TABLE_DEPTH)
  ) u_shift_table (
      .i_clk  (i_clk),
      .i_we   (table_we),
      .i_waddr(table_waddr),
      .i_wdata(table_wdata),
      .i_re   (table_re),
      .i_raddr(table_raddr),
      .o_rdata(table_rdata)
  );

  // candidates in read order
  logic cand_valid;
  logic cand_ready;
  candidate_t cand;

  bt_dsched_front u_front (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (o_block_start),
      .i_enable     (o_busy),
      .i_bg2        (bg2),
      .i_slots_log  (o_slots_log),
      .i_zc         (o_zc),
      .i_half       (half),
      .i_fill_busy  (fill_busy),
      .i_fill_half  (fill_table_half),
      .i_fill_count (fill_count),
      .o_table_re   (table_re),
      .o_table_raddr(table_raddr),
      .i_table_rdata(table_rdata),
      .o_valid      (cand_valid),
      .i_ready      (cand_ready),
      .o_candidate  (cand)
  );

  // issue, scoreboard and write-back order
  bt_dsched_issue u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_block_start (o_block_start),
      .i_bg2         (bg2),
      .i_slots_log   (o_slots_log),
      .i_zc          (o_zc),
      .i_kb          (kb),
      .i_buffer      (buffer),
      .i_running     (running),
      .i_want_update (want_update),
      .i_want_check  (want_check),
      .i_read_bank   (read_bank),
      .o_pass_start  (pass_start),
      .o_pass_update (pass_update),
      .o_pass_check  (pass_check),
      .o_pass_index  (pass_index),
      .o_quiet       (quiet),
      .o_slot_quiet  (slot_quiet),
      .i_cand_valid  (cand_valid),
      .o_cand_ready  (cand_ready),
      .i_cand        (cand),
      .o_read_valid  (o_read_valid),
      .o_read        (o_read),
      .o_write_valid (o_write_valid),
      .o_write       (o_write),
      .o_load_valid  (o_load_valid),
      .o_load        (o_load),
      .o_in_rd_valid (o_in_rd_valid),
      .o_in_rd_buffer(o_in_rd_buffer),
      .o_in_rd_col   (o_in_rd_col)
  );

`ifndef SYNTHESIS
  read_only_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_ready |-> o_busy)
  else $error("circulant %0d read while no pack is decoding", cand.circulant);
`endif

endmodule
`default_nettype wire
