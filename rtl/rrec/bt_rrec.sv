`default_nettype none
module bt_rrec
  import bt_pkg::*;
  import bt_rrec_pkg::*;
#(
    parameter int unsigned BLK_DEPTH = 4,
    parameter int unsigned OUT_DEPTH = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_blk_valid,
    output logic                  o_blk_ready,
    // verilator lint_off UNUSEDSIGNAL
    // only the rate-matching fields of a dispatched block are needed here
    input  blk_t                  i_blk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  i_llr_valid,
    output logic                  o_llr_ready,
    input  llr_beat_t             i_llr,
    input  logic      [RUN_W-1:0] i_llr_count,
    input  logic                  i_llr_last,
    input  logic                  i_llr_err,
    output logic                  o_sum_valid,
    input  logic                  i_sum_ready,
    output acc_beat_t             o_sum,
    output logic                  o_sum_last,
    output logic                  o_sum_err
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned OUT_W = $bits(acc_beat_t) + 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // block queue
  rrec_blk_t blk_in;
  rrec_blk_t queued;
  logic queued_valid;
  logic queued_ready;

  assign blk_in.qm  = i_blk.task_info.job.qm;
  assign blk_in.ncb = i_blk.task_info.job.ncb;
  assign blk_in.k0  = i_blk.task_info.job.k0;
  assign blk_in.kp  = i_blk.task_info.job.kp;
  assign blk_in.zc  = i_blk.task_info.job.zc;
  assign blk_in.f   = i_blk.task_info.job.f;
  assign blk_in.e   = i_blk.task_info.e;

  bt_fifo #(
      .WIDTH($bits(rrec_blk_t)),
      .DEPTH(BLK_DEPTH)
  ) u_blk_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_blk_valid),
      .o_ready(o_blk_ready),
      .i_data (blk_in),
      .o_valid(queued_valid),
      .i_ready(queued_ready),
      .o_data (queued),
      // verilator lint_off PINCONNECTEMPTY
      // the queue depth is not needed, o_ready alone throttles dispatch
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // block parameters
  rrec_params_t params;
  logic params_valid;
  logic intake_valid;
  logic intake_take;
  logic fill_start;

  bt_rrec_setup u_setup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_blk_valid   (queued_valid),
      .o_blk_ready   (queued_ready),
      .i_blk         (queued),
      .o_valid       (params_valid),
      .o_params      (params),
      .o_intake_valid(intake_valid),
      .i_intake_take (intake_take),
      .i_take        (fill_start)
  );

  // tiles
  logic tile_valid;
  logic tile_last;
  logic tile_err;
  logic [BIT_ROW_W-1:0] tile_row;
  llr_beat_t row_data;
  logic tile_release;

  bt_rrec_tile u_tile (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start_valid       (intake_valid),
      .i_start_qm          (params.qm),
      .i_start_last_symbols(params.last_symbols),
      .o_start_take        (intake_take),
      .i_llr_valid         (i_llr_valid),
      .o_llr_ready         (o_llr_ready),
      .i_llr               (i_llr),
      .i_llr_count         (i_llr_count),
      .i_llr_last          (i_llr_last),
      .i_llr_err           (i_llr_err),
      .o_tile_valid        (tile_valid),
      .o_tile_last         (tile_last),
      .o_tile_err          (tile_err),
      .i_row               (tile_row),
      .o_row_data          (row_data),
      .i_release           (tile_release)
  );

  // placement
  buf_state_e buf_state_r[BUFFERS];
  logic [HBEAT_W-1:0] beats_r[BUFFERS];
  logic [BUFFERS-1:0] err_r;
  logic fill_sel_r;
  logic drain_sel_r;
  logic err_valid;
  logic err_buf;
  logic err;
  logic [BANKS-1:0] req_valid;
  stage_row_t [BANKS-1:0] req_row;
  lane_mask_t [BANKS-1:0] req_mask;
  llr_beat_t req_data;
  logic req_buf;
  logic req_end;

  bt_rrec_place u_place (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_params_valid(params_valid),
      .i_params      (params),
      .i_fill_free   (buf_state_r[fill_sel_r] == BUF_FREE),
      .i_fill_buf    (fill_sel_r),
      .o_fill_start  (fill_start),
      .i_tile_valid  (tile_valid),
      .i_tile_last   (tile_last),
      .i_tile_err    (tile_err),
      .o_row         (tile_row),
      .i_row_data    (row_data),
      .o_release     (tile_release),
      .o_err_valid   (err_valid),
      .o_err_buf     (err_buf),
      .o_err         (err),
      .o_req_valid   (req_valid),
      .o_req_row     (req_row),
      .o_req_mask    (req_mask),
      .o_req_data    (req_data),
      .o_req_buf     (req_buf),
      .o_req_end     (req_end)
  );

  // staging banks, even words in bank 0
  logic [BANKS-1:0] done;
  logic [BANKS-1:0] done_buf;
  logic read_issue;
  stage_row_t read_row_r;
  word_t [BANKS-1:0] read_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    bt_rrec_bank u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (fill_start),
        .i_clear_buf(fill_sel_r),
        .i_req_valid(req_valid[bank]),
        .i_req_buf  (req_buf),
        .i_req_row  (req_row[bank]),
        .i_req_mask (req_mask[bank]),
        .i_req_data (req_data),
        .i_req_end  (req_end),
        .o_done     (done[bank]),
        .o_done_buf (done_buf[bank]),
        .i_rd_valid (read_issue),
        .i_rd_buf   (drain_sel_r),
        .i_rd_row   (read_row_r),
        .o_rd_data  (read_data[bank])
    );
  end

  // read-out, one row of both banks per beat
  logic read_last;
  logic read_valid_r;
  logic read_last_r;
  logic read_err_r;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_ready;
  logic [OUT_W-1:0] out_data;

  // a read is issued only when the output queue has room for it and the one in flight
  assign read_issue = (buf_state_r[drain_sel_r] == BUF_FULL)
                    && (32'(out_count) + 32'(read_valid_r) < OUT_DEPTH);
  assign read_last = (HBEAT_W'(read_row_r) == beats_r[drain_sel_r] - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        buf_state_r[buffer] <= BUF_FREE;
      end
      fill_sel_r   <= 1'b0;
      drain_sel_r  <= 1'b0;
      read_row_r   <= '0;
      read_valid_r <= 1'b0;
    end else begin
      if (fill_start) begin
        fill_sel_r <= !fill_sel_r;
      end
      if (read_issue) begin
        read_row_r <= read_last ? '0 : read_row_r + 1'b1;
        if (read_last) begin
          drain_sel_r <= !drain_sel_r;
        end
      end
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (fill_start && fill_sel_r == buffer[0]) begin
          buf_state_r[buffer] <= BUF_FILLING;
        end else if (done[0] && done_buf[0] == buffer[0]) begin
          buf_state_r[buffer] <= BUF_FULL;
        end else if (read_issue && read_last && drain_sel_r == buffer[0]) begin
          buf_state_r[buffer] <= BUF_FREE;
        end
      end
      read_valid_r <= read_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        beats_r[buffer] <= '0;
      end
      err_r <= '0;
      read_last_r <= 1'b0;
      read_err_r <= 1'b0;
    end else begin
      if (fill_start) begin
        beats_r[fill_sel_r] <= params.beats;
      end
      if (err_valid) begin
        err_r[err_buf] <= err;
      end
      read_last_r <= read_last;
      read_err_r  <= err_r[drain_sel_r];
    end
  end

  bt_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .o_ready(out_ready),
      .i_data ({read_err_r && read_last_r, read_last_r, read_data[1], read_data[0]}),
      .o_valid(o_sum_valid),
      .i_ready(i_sum_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_sum = out_data[$bits(acc_beat_t)-1:0];
  assign o_sum_last = out_data[OUT_W-2];
  assign o_sum_err = out_data[OUT_W-1];

`ifndef SYNTHESIS

  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sum_valid && !i_sum_ready |=> o_sum_valid && $stable(
      o_sum
  ) && $stable(
      o_sum_last
  ) && $stable(
      o_sum_err
  ))
  else $error("sum beat changed while stalled");

  out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> out_ready)
  else $error("read-out overran its queue");

  banks_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done[0] == done[1] && (!done[0] || done_buf[0] == done_buf[1]))
  else $error("staging banks out of step");

  done_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done[0] |-> buf_state_r[done_buf[0]] == BUF_FILLING)
  else $error("block completed in a staging buffer that was not filling");

  blk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      i_blk
  ))
  else $error("block changed while stalled");
`endif

endmodule
`default_nettype wire
