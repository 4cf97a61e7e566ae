module bt_core
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // dispatched blocks
    input  logic                         i_blk_valid,
    output logic                         o_blk_ready,
    input  blk_t                         i_blk,
    // combined stream
    input  logic                         i_fill_valid,
    output logic                         o_fill_ready,
    input  pos_beat_t                    i_fill_data,
    input  logic                         i_fill_last,
    // write-back read-out
    input  logic                         i_wbrd_start_valid,
    output logic                         o_wbrd_start_ready,
    input  logic                         i_wbrd_start_buffer,
    input  logic       [    HBEAT_W-1:0] i_wbrd_start_beats,
    output logic                         o_wbrd_valid,
    input  logic                         i_wbrd_ready,
    output pos_beat_t                    o_wbrd_data,
    output logic                         o_wbrd_last,
    // reorder-buffer words
    output logic                         o_rob_valid,
    input  logic                         i_rob_ready,
    output rob_t                         o_rob_slot,
    output logic       [     ROBW_W-1:0] o_rob_word,
    output rob_word_t                    o_rob_data,
    // completion
    output logic                         o_done_valid,
    input  logic                         i_done_ready,
    output core_done_t                   o_done,
    // abort
    input  logic                         i_abort_valid,
    input  job_id_t                      i_abort_job,
    input  logic       [  JOB_SLOTS-1:0] i_abort_mask,
    // shared base-graph rom
    output logic                         o_rom_req,
    output logic                         o_rom_bg2,
    output logic       [      ILS_W-1:0] o_rom_ils,
    output logic       [ROM_INDEX_W-1:0] o_rom_index,
    input  logic                         i_rom_gnt,
    input  logic                         i_rom_valid,
    input  rom_word_t                    i_rom_data,
    // counters
    output logic                         o_busy,
    output logic                         o_iter_pulse
);

  localparam int unsigned BLK_W = $bits(blk_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(3);

  // command queue
  logic                           cmd_valid;
  blk_t                           cmd_head;
  logic                           cmd_pop;
  logic       [QUEUE_COUNT_W-1:0] cmd_count;

  // filled blocks waiting for the decoder
  logic                           ready_push_ready;
  logic                           ready_valid;
  blk_t                           ready_head;
  logic       [QUEUE_COUNT_W-1:0] ready_count;

  // aborts of blocks that the decoder has not taken yet, one record per input buffer
  logic                           queued_r         [2];
  job_id_t                        queued_job_r     [2];
  logic                           aborted_r        [2];
  logic                           replay;
  logic                           offered_r;

  // decoder
  logic                           dec_start_valid;
  logic                           dec_start_ready;
  logic                           dec_accept;
  logic                           dec_abort_valid;
  job_id_t                        dec_abort_job;
  logic                           in_rd_valid;
  logic                           in_rd_buffer;
  logic       [        COL_W-1:0] in_rd_col;
  col_t                           in_rd_data;
  logic                           hd_valid;
  logic                           hd_bank;
  logic       [        COL_W-1:0] hd_col;
  hd_col_t                        hd_bits;
  logic                           crc_req_valid;
  logic                           crc_req_ready;
  logic                           crc_req_bank;
  logic                           crc_done;
  logic                           crc_ok;
  logic                           end_valid;
  logic                           end_ready;
  dec_end_t                       dec_end;
  core_done_t                     chk_done;

  // command queue
  bt_fifo #(
      .WIDTH(BLK_W),
      .DEPTH(2)
  ) u_cmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_blk_valid),
      .o_ready(o_blk_ready),
      .i_data (i_blk),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd_head),
      .o_count(cmd_count)
  );

  // input buffers
  bt_load u_load (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_blk_valid        (cmd_valid),
      .o_blk_ready        (cmd_pop),
      .i_blk              (cmd_head),
      .i_done_ready       (ready_push_ready),
      .i_fill_valid       (i_fill_valid),
      .o_fill_ready       (o_fill_ready),
      .i_fill_data        (i_fill_data),
      .i_fill_last        (i_fill_last),
      .i_rd_valid         (in_rd_valid),
      .i_rd_buffer        (in_rd_buffer),
      .i_rd_col           (in_rd_col),
      .o_rd_data          (in_rd_data),
      .i_wbrd_start_valid (i_wbrd_start_valid),
      .o_wbrd_start_ready (o_wbrd_start_ready),
      .i_wbrd_start_buffer(i_wbrd_start_buffer),
      .i_wbrd_start_beats (i_wbrd_start_beats),
      .o_wbrd_valid       (o_wbrd_valid),
      .i_wbrd_ready       (i_wbrd_ready),
      .o_wbrd_data        (o_wbrd_data),
      .o_wbrd_last        (o_wbrd_last)
  );

  // complete buffers in dispatch order
  bt_fifo #(
      .WIDTH(BLK_W),
      .DEPTH(2)
  ) u_ready (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmd_pop),
      .o_ready(ready_push_ready),
      .i_data (cmd_head),
      .o_valid(ready_valid),
      .i_ready(dec_accept),
      .o_data (ready_head),
      .o_count(ready_count)
  );

  // an abort that arrived while its block was queued here is replayed to the decoder with the
  // block's start, and in every cycle until the decoder takes it, because the decoder only sees
  // aborts from its start port on. a live abort of another job owns the abort port, so a start
  // that is not yet offered waits one cycle for it. a start already offered stays valid, and
  // the replay of the cycles before has set the decoder's held abort.
  assign replay = ready_valid && aborted_r[ready_head.buffer];
  assign dec_start_valid = ready_valid && (offered_r || !replay || !i_abort_valid ||
      i_abort_job == ready_head.task_info.job.job);
  assign dec_abort_valid = i_abort_valid || (replay && dec_start_valid);
  assign dec_abort_job = i_abort_valid ? i_abort_job : ready_head.task_info.job.job;
  assign dec_accept = dec_start_valid && dec_start_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= 1'b0;
    end else begin
      offered_r <= dec_start_valid && !dec_start_ready;
    end
  end

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_abort
    logic push_here;
    logic leave_here;
    assign push_here  = i_blk_valid && o_blk_ready && i_blk.buffer == 1'(buffer);
    assign leave_here = dec_accept && ready_head.buffer == 1'(buffer);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queued_r[buffer]  <= 1'b0;
        aborted_r[buffer] <= 1'b0;
      end else if (push_here) begin
        queued_r[buffer]  <= 1'b1;
        aborted_r[buffer] <= i_abort_mask[i_blk.task_info.job.job]
            || (i_abort_valid && i_abort_job == i_blk.task_info.job.job);
      end else if (leave_here) begin
        queued_r[buffer]  <= 1'b0;
        aborted_r[buffer] <= 1'b0;
      end else if (queued_r[buffer] && i_abort_valid && i_abort_job == queued_job_r[buffer]) begin
        aborted_r[buffer] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push_here) begin
        queued_job_r[buffer] <= i_blk.task_info.job.job;
      end
    end
  end

  // decoder
  bt_dec u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start_valid  (dec_start_valid),
      .o_start_ready  (dec_start_ready),
      .i_start        (ready_head),
      .o_in_rd_valid  (in_rd_valid),
      .o_in_rd_buffer (in_rd_buffer),
      .o_in_rd_col    (in_rd_col),
      .i_in_rd_data   (in_rd_data),
      .o_hd_valid     (hd_valid),
      .o_hd_bank      (hd_bank),
      .o_hd_col       (hd_col),
      .o_hd_bits      (hd_bits),
      .o_crc_req_valid(crc_req_valid),
      .i_crc_req_ready(crc_req_ready),
      .o_crc_req_bank (crc_req_bank),
      .i_crc_done     (crc_done),
      .i_crc_ok       (crc_ok),
      .o_end_valid    (end_valid),
      .i_end_ready    (end_ready),
      .o_end          (dec_end),
      .i_abort_valid  (dec_abort_valid),
      .i_abort_job    (dec_abort_job),
      .o_rom_req      (o_rom_req),
      .o_rom_bg2      (o_rom_bg2),
      .o_rom_ils      (o_rom_ils),
      .o_rom_index    (o_rom_index),
      .i_rom_gnt      (i_rom_gnt),
      .i_rom_valid    (i_rom_valid),
      .i_rom_data     (i_rom_data),
      .o_busy         (o_busy),
      .o_iter_pulse   (o_iter_pulse)
  );

  // hard decisions, crc and reorder-buffer words
  bt_chk u_chk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_valid    (dec_accept),
      .i_start_blk      (ready_head),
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
      .i_end_blk        (dec_end.blk),
      .i_end_bank       (dec_end.bank),
      .i_end_iterations (dec_end.iterations),
      .i_end_pass       (dec_end.pass),
      .i_end_crc_ok     (dec_end.crc_ok),
      .i_end_syndrome_ok(dec_end.syndrome_ok),
      .i_end_check_pass (dec_end.check_pass),
      .i_end_aborted    (dec_end.aborted),
      .i_abort_valid    (i_abort_valid),
      .i_abort_job      (i_abort_job),
      .o_rob_valid      (o_rob_valid),
      .i_rob_ready      (i_rob_ready),
      .o_rob_slot       (o_rob_slot),
      .o_rob_word       (o_rob_word),
      .o_rob_data       (o_rob_data),
      .o_done_valid     (o_done_valid),
      .i_done_ready     (i_done_ready),
      .o_done           (chk_done)
  );

  always_comb begin
    o_done = chk_done;
    o_done.core = core_t'(CORE_ID);
  end

`ifndef SYNTHESIS
  // the queues hold at most one block per input buffer
  queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(cmd_count) + 32'(ready_count) <= 32'd2)
  else $error("core holds more blocks than input buffers");

  block_for_this_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && o_blk_ready |-> i_blk.core == core_t'(CORE_ID))
  else $error("block for core %0d pushed to core %0d", i_blk.core, CORE_ID);

  buffer_free_at_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && o_blk_ready |-> !queued_r[i_blk.buffer])
  else $error("block dispatched into a buffer that still holds a queued block");

  blk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      i_blk
  ))
  else $error("dispatched block changed while stalled");

  start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_start_valid && !dec_start_ready |=> dec_start_valid && $stable(
      ready_head
  ))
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
