`default_nettype none
module bt_core
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // dispatched blocks
    input  logic                          i_blk_valid,
    output logic                          o_blk_ready,
    input  blk_t                          i_blk,
    // end of a pack's dispatch
    input  logic                          i_close_valid,
    output logic                          o_close_ready,
    input  pack_close_t                   i_close,
    // combined stream
    input  logic                          i_fill_valid,
    output logic                          o_fill_ready,
    input  pos_beat_t                     i_fill_data,
    input  logic                          i_fill_last,
    // write-back read-out
    input  logic                          i_wbrd_start_valid,
    output logic                          o_wbrd_start_ready,
    input  logic                          i_wbrd_start_buffer,
    input  lane_slot_t                    i_wbrd_start_lane_slot,
    input  pack_log_t                     i_wbrd_start_slots_log,
    input  logic        [    HBEAT_W-1:0] i_wbrd_start_beats,
    output logic                          o_wbrd_valid,
    input  logic                          i_wbrd_ready,
    output pos_beat_t                     o_wbrd_data,
    output logic                          o_wbrd_last,
    // reorder-buffer words
    output logic                          o_rob_valid,
    input  logic                          i_rob_ready,
    output rob_t                          o_rob_slot,
    output logic        [     ROBW_W-1:0] o_rob_word,
    output rob_word_t                     o_rob_data,
    // completion
    output logic                          o_done_valid,
    input  logic                          i_done_ready,
    output core_done_t                    o_done,
    // abort
    input  logic                          i_abort_valid,
    input  job_id_t                       i_abort_job,
    input  logic        [  JOB_SLOTS-1:0] i_abort_mask,
    // shared base-graph rom
    output logic                          o_rom_req,
    output logic                          o_rom_bg2,
    output logic        [ROM_INDEX_W-1:0] o_rom_index,
    input  logic                          i_rom_gnt,
    input  logic                          i_rom_valid,
    input  rom_word_t                     i_rom_data,
    // pack start, load and counters
    output logic                          o_pack_start,
    output logic                          o_pack_start_buffer,
    output work_t                         o_work_left,
    output logic                          o_busy,
    output logic                          o_iter_pulse
);

  // pack assembly
  logic                   load_valid;
  logic                   load_ready;
  blk_t                   load_blk;
  logic                   dec_start_valid;
  logic                   dec_start_ready;
  pack_t                  start_pack;
  logic                   dec_accept;

  // decoder
  logic                   in_rd_valid;
  logic                   in_rd_buffer;
  logic       [COL_W-1:0] in_rd_col;
  col_t                   in_rd_data;
  logic                   hd_valid;
  slot_mask_t             hd_bank;
  slot_mask_t             hd_mask;
  logic       [COL_W-1:0] hd_col;
  hd_col_t                hd_bits;
  logic                   crc_req_valid;
  logic                   crc_req_ready;
  lane_slot_t             crc_req_slot;
  logic                   crc_req_bank;
  logic                   crc_done;
  logic                   crc_ok;
  logic                   end_valid;
  logic                   end_ready;
  dec_end_t               dec_end;
  core_done_t             chk_done;

  // command queue and pack table
  bt_core_pack #(
      .CORE_ID(CORE_ID)
  ) u_pack (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_blk_valid        (i_blk_valid),
      .o_blk_ready        (o_blk_ready),
      .i_blk              (i_blk),
      .i_close_valid      (i_close_valid),
      .o_close_ready      (o_close_ready),
      .i_close            (i_close),
      .i_abort_valid      (i_abort_valid),
      .i_abort_job        (i_abort_job),
      .i_abort_mask       (i_abort_mask),
      .o_load_valid       (load_valid),
      .i_load_ready       (load_ready),
      .o_load_blk         (load_blk),
      .o_start_valid      (dec_start_valid),
      .i_start_ready      (dec_start_ready),
      .o_start            (start_pack),
      .o_pack_start       (o_pack_start),
      .o_pack_start_buffer(o_pack_start_buffer)
  );

  assign dec_accept = dec_start_valid && dec_start_ready;

  // input buffers
  bt_load u_load (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_blk_valid           (load_valid),
      .o_blk_ready           (load_ready),
      .i_blk                 (load_blk),
      .i_done_ready          (1'b1),
      .i_fill_valid          (i_fill_valid),
      .o_fill_ready          (o_fill_ready),
      .i_fill_data           (i_fill_data),
      .i_fill_last           (i_fill_last),
      .i_rd_valid            (in_rd_valid),
      .i_rd_buffer           (in_rd_buffer),
      .i_rd_col              (in_rd_col),
      .o_rd_data             (in_rd_data),
      .i_wbrd_start_valid    (i_wbrd_start_valid),
      .o_wbrd_start_ready    (o_wbrd_start_ready),
      .i_wbrd_start_buffer   (i_wbrd_start_buffer),
      .i_wbrd_start_lane_slot(i_wbrd_start_lane_slot),
      .i_wbrd_start_slots_log(i_wbrd_start_slots_log),
      .i_wbrd_start_beats    (i_wbrd_start_beats),
      .o_wbrd_valid          (o_wbrd_valid),
      .i_wbrd_ready          (i_wbrd_ready),
      .o_wbrd_data           (o_wbrd_data),
      .o_wbrd_last           (o_wbrd_last)
  );

  // decoder
  bt_dec u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start_valid  (dec_start_valid),
      .o_start_ready  (dec_start_ready),
      .i_start        (start_pack),
      .o_in_rd_valid  (in_rd_valid),
      .o_in_rd_buffer (in_rd_buffer),
      .o_in_rd_col    (in_rd_col),
      .i_in_rd_data   (in_rd_data),
      .o_hd_valid     (hd_valid),
      .o_hd_bank      (hd_bank),
      .o_hd_mask      (hd_mask),
      .o_hd_col       (hd_col),
      .o_hd_bits      (hd_bits),
      .o_crc_req_valid(crc_req_valid),
      .i_crc_req_ready(crc_req_ready),
      .o_crc_req_slot (crc_req_slot),
      .o_crc_req_bank (crc_req_bank),
      .i_crc_done     (crc_done),
      .i_crc_ok       (crc_ok),
      .o_end_valid    (end_valid),
      .i_end_ready    (end_ready),
      .o_end          (dec_end),
      .i_abort_valid  (i_abort_valid),
      .i_abort_job    (i_abort_job),
      .o_rom_req      (o_rom_req),
      .o_rom_bg2      (o_rom_bg2),
      .o_rom_index    (o_rom_index),
      .i_rom_gnt      (i_rom_gnt),
      .i_rom_valid    (i_rom_valid),
      .i_rom_data     (i_rom_data),
      .o_busy         (o_busy),
      .o_iter_pulse   (o_iter_pulse),
      .o_work_left    (o_work_left)
  );

  // hard decisions, crc and reorder-buffer words
  bt_chk u_chk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start_valid  (dec_accept),
      .i_start        (start_pack),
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
      .i_end          (dec_end),
      .i_abort_valid  (i_abort_valid),
      .i_abort_job    (i_abort_job),
      .o_rob_valid    (o_rob_valid),
      .i_rob_ready    (i_rob_ready),
      .o_rob_slot     (o_rob_slot),
      .o_rob_word     (o_rob_word),
      .o_rob_data     (o_rob_data),
      .o_done_valid   (o_done_valid),
      .i_done_ready   (i_done_ready),
      .o_done         (chk_done)
  );

  always_comb begin
    o_done = chk_done;
    o_done.core = core_t'(CORE_ID);
  end

`ifndef SYNTHESIS
  start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_start_valid && !dec_start_ready |=> dec_start_valid)
  else $error("decoder start withdrawn while waiting");

  fill_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill_data
  ) && $stable(
      i_fill_last
  ))
  else $error("fill beat changed while stalled");
`endif

endmodule
`default_nettype wire
