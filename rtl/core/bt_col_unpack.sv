`default_nettype none
module bt_col_unpack #(
    parameter int unsigned LANE_W = 8,
    parameter int unsigned COL_LANES = 384,
    parameter int unsigned WORD_LANES = 64,
    parameter int unsigned COLS = 66,
    parameter int unsigned LENGTH_W = 15,
    parameter int unsigned WORDS_W = 9,
    parameter int unsigned FIFO_DEPTH = 6,
    localparam int unsigned ZC_W = $clog2(COL_LANES + 1),
    localparam int unsigned COL_IDX_W = $clog2(COLS),
    localparam int unsigned COL_W = COL_LANES * LANE_W,
    localparam int unsigned WORD_W = WORD_LANES * LANE_W
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // job
    input  logic                 i_start_valid,
    output logic                 o_start_ready,
    input  logic [     ZC_W-1:0] i_start_zc,
    input  logic [ LENGTH_W-1:0] i_start_length,
    input  logic [  WORDS_W-1:0] i_start_words,
    // column reads, data one cycle after the request
    output logic                 o_col_read,
    output logic [COL_IDX_W-1:0] o_col_index,
    input  logic [    COL_W-1:0] i_col_data,
    // words
    output logic                 o_valid,
    input  logic                 i_ready,
    output logic [   WORD_W-1:0] o_data,
    output logic                 o_last
);

  // signed offsets relative to the start of the current word
  localparam int unsigned REL_W = LENGTH_W + 2;
  localparam int unsigned HI_W = $clog2(WORD_LANES + 1);
  localparam int unsigned AMOUNT_W = $clog2(WORD_LANES + COL_LANES - 1);
  localparam int unsigned FINE_W = $clog2(WORD_LANES);
  localparam int unsigned WINDOW_LANES = WORD_LANES + 2 ** FINE_W - 1;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic signed [REL_W-1:0] WORD_SPAN = REL_W'(WORD_LANES);

  // planner state
  logic                                  run_r;
  logic                                  run_nxt;
  logic        [               ZC_W-1:0] zc_r;
  logic        [          COL_IDX_W-1:0] col_r;
  logic        [          COL_IDX_W-1:0] col_nxt;
  logic        [            WORDS_W-1:0] words_left_r;
  logic        [            WORDS_W-1:0] words_left_nxt;
  logic signed [              REL_W-1:0] col_start_r;
  logic signed [              REL_W-1:0] col_start_nxt;
  logic signed [              REL_W-1:0] col_end_r;
  logic signed [              REL_W-1:0] col_end_nxt;
  logic signed [              REL_W-1:0] data_end_r;
  logic signed [              REL_W-1:0] data_end_nxt;
  logic signed [              REL_W-1:0] gap_r;
  logic signed [              REL_W-1:0] gap_nxt;
  logic signed [              REL_W-1:0] start_gap;
  logic signed [              REL_W-1:0] advance_gap;
  logic signed [              REL_W-1:0] advance_end;
  logic                                  col_loaded_r;
  logic                                  col_loaded_nxt;
  logic                                  data_done_r;
  logic                                  data_done_nxt;

  // planner decision
  logic signed [              REL_W-1:0] valid_end;
  logic                                  col_advance;
  logic                                  data_ends_here;
  logic                                  word_done;
  logic                                  op_emit;
  logic                                  op_last;
  logic                                  op_new_col;
  logic        [               HI_W-1:0] op_hi;
  logic        [           AMOUNT_W-1:0] op_amount;
  logic                                  credit;
  logic                                  issue;

  // pipeline
  logic                                  op1_valid_r;
  logic                                  op1_new_col_r;
  logic                                  op1_emit_r;
  logic                                  op1_last_r;
  logic        [               HI_W-1:0] op1_hi_r;
  logic        [           AMOUNT_W-1:0] op1_amount_r;
  logic        [              COL_W-1:0] column_r;
  logic                                  op2_valid_r;
  logic                                  op2_emit_r;
  logic                                  op2_last_r;
  logic        [               HI_W-1:0] op2_hi_r;
  logic        [           AMOUNT_W-1:0] op2_amount_r;
  logic        [           AMOUNT_W-1:0] coarse_amount;
  logic        [WINDOW_LANES*LANE_W-1:0] window;
  logic                                  op3_valid_r;
  logic                                  op3_emit_r;
  logic                                  op3_last_r;
  logic        [               HI_W-1:0] op3_hi_r;
  logic        [             FINE_W-1:0] op3_fine_r;
  logic        [WINDOW_LANES*LANE_W-1:0] op3_window_r;
  logic        [             WORD_W-1:0] shifted;
  logic        [             WORD_W-1:0] lane_mask;
  logic                                  op4_valid_r;
  logic                                  op4_emit_r;
  logic                                  op4_last_r;
  logic        [             WORD_W-1:0] op4_word_r;
  logic        [             WORD_W-1:0] accum_r;
  logic        [             WORD_W-1:0] merged;

  // output queue
  logic                                  fifo_push;
  logic                                  fifo_ready;
  logic        [            COUNT_W-1:0] fifo_count;
  logic        [            COUNT_W-1:0] in_flight;

  // column end and the gap from it to the data end are kept in registers next to the column
  // start, so every decision is a compare of a register with a constant or a sign test
  assign valid_end = gap_r[REL_W-1] ? data_end_r : col_end_r;
  assign col_advance = (col_end_r <= WORD_SPAN);
  assign data_ends_here = (gap_r <= 0) && (data_end_r <= WORD_SPAN);
  assign word_done = data_done_r || (col_end_r >= WORD_SPAN) || data_ends_here;

  // operation fields
  always_comb begin
    op_emit = word_done;
    op_last = word_done && (words_left_r == WORDS_W'(1));
    op_new_col = !data_done_r && !col_loaded_r;
    op_amount = AMOUNT_W'(WORD_SPAN - REL_W'(1) - col_start_r);
    if (data_done_r || valid_end <= 0) begin
      op_hi = '0;
    end else if (valid_end >= WORD_SPAN) begin
      op_hi = HI_W'(WORD_LANES);
    end else begin
      op_hi = HI_W'(valid_end);
    end
  end

  // a word is issued only when the queue has room for it and every word ahead of it
  assign in_flight = COUNT_W'(op1_valid_r && op1_emit_r) + COUNT_W'(op2_valid_r && op2_emit_r) +
      COUNT_W'(op3_valid_r && op3_emit_r) + COUNT_W'(op4_valid_r && op4_emit_r);
  assign credit = (fifo_count + in_flight) < COUNT_W'(FIFO_DEPTH);
  assign issue = run_r && (!op_emit || credit);

  assign o_col_read = issue && op_new_col;
  assign o_col_index = col_r;

  // separate adders, so that run_r and the decision only select among finished sums
  assign start_gap = REL_W'(i_start_length) - REL_W'(i_start_zc);
  assign advance_gap = gap_r - REL_W'(zc_r);
  assign advance_end = col_end_r + REL_W'(zc_r);

  // planner, with the next offsets formed from registers only
  always_comb begin
    logic advance;
    advance = !data_done_r && col_advance;

    run_nxt = run_r;
    col_nxt = col_r;
    words_left_nxt = words_left_r;
    col_start_nxt = col_start_r;
    col_end_nxt = col_end_r;
    data_end_nxt = data_end_r;
    gap_nxt = gap_r;
    col_loaded_nxt = col_loaded_r;
    data_done_nxt = data_done_r;

    // an idle engine loads the start request every cycle, so the handshake only sets run_r
    if (!run_r) begin
      run_nxt = i_start_valid && o_start_ready;
      col_nxt = '0;
      words_left_nxt = i_start_words;
      col_start_nxt = '0;
      col_end_nxt = REL_W'(i_start_zc);
      data_end_nxt = REL_W'(i_start_length);
      gap_nxt = start_gap;
      col_loaded_nxt = 1'b0;
      data_done_nxt = 1'b0;
    end else if (issue) begin
      if (!data_done_r) begin
        data_done_nxt  = data_ends_here;
        col_loaded_nxt = !col_advance;
      end
      if (advance) begin
        col_nxt = col_r + 1'b1;
        gap_nxt = advance_gap;
      end
      case ({
        advance, op_emit
      })
        2'b11: begin
          col_start_nxt = col_end_r - WORD_SPAN;
          col_end_nxt   = advance_end - WORD_SPAN;
        end
        2'b10: begin
          col_start_nxt = col_end_r;
          col_end_nxt   = advance_end;
        end
        2'b01: begin
          col_start_nxt = col_start_r - WORD_SPAN;
          col_end_nxt   = col_end_r - WORD_SPAN;
        end
        default: ;
      endcase
      if (op_emit) begin
        data_end_nxt   = data_end_r - WORD_SPAN;
        words_left_nxt = words_left_r - 1'b1;
        if (op_last) begin
          run_nxt = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      op1_valid_r <= 1'b0;
      op2_valid_r <= 1'b0;
      op3_valid_r <= 1'b0;
      op4_valid_r <= 1'b0;
    end else begin
      run_r <= run_nxt;
      op1_valid_r <= issue;
      op2_valid_r <= op1_valid_r;
      op3_valid_r <= op2_valid_r;
      op4_valid_r <= op3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zc_r <= '0;
      col_r <= '0;
      words_left_r <= '0;
      col_start_r <= '0;
      col_end_r <= '0;
      data_end_r <= '0;
      gap_r <= '0;
      col_loaded_r <= 1'b0;
      data_done_r <= 1'b0;
    end else begin
      if (!run_r) begin
        zc_r <= i_start_zc;
      end
      col_r <= col_nxt;
      words_left_r <= words_left_nxt;
      col_start_r <= col_start_nxt;
      col_end_r <= col_end_nxt;
      data_end_r <= data_end_nxt;
      gap_r <= gap_nxt;
      col_loaded_r <= col_loaded_nxt;
      data_done_r <= data_done_nxt;
    end
  end

  // stage 1: a new column goes from the ram into the column register
  always_ff @(posedge i_clk) begin
    op1_new_col_r <= op_new_col;
    op1_emit_r <= op_emit;
    op1_last_r <= op_last;
    op1_hi_r <= op_hi;
    op1_amount_r <= op_amount;
    if (op1_valid_r && op1_new_col_r) begin
      column_r <= i_col_data;
    end
  end

  // stage 2: coarse shift by whole words into a window
  always_ff @(posedge i_clk) begin
    op2_emit_r <= op1_emit_r;
    op2_last_r <= op1_last_r;
    op2_hi_r <= op1_hi_r;
    op2_amount_r <= op1_amount_r;
  end

  assign coarse_amount = {op2_amount_r[AMOUNT_W-1:FINE_W], {FINE_W{1'b0}}};

  bt_lane_shift #(
      .LANE_W   (LANE_W),
      .IN_LANES (COL_LANES),
      .OUT_LANES(WINDOW_LANES),
      .LOW_PAD  (WORD_LANES - 1),
      .AMOUNT_W (AMOUNT_W)
  ) u_coarse_shift (
      .i_data  (column_r),
      .i_amount(coarse_amount),
      .o_data  (window)
  );

  // stage 3: fine shift and mask
  always_ff @(posedge i_clk) begin
    op3_emit_r <= op2_emit_r;
    op3_last_r <= op2_last_r;
    op3_hi_r <= op2_hi_r;
    op3_fine_r <= op2_amount_r[FINE_W-1:0];
    op3_window_r <= window;
  end

  bt_lane_shift #(
      .LANE_W   (LANE_W),
      .IN_LANES (WINDOW_LANES),
      .OUT_LANES(WORD_LANES),
      .LOW_PAD  (0),
      .AMOUNT_W (FINE_W)
  ) u_fine_shift (
      .i_data  (op3_window_r),
      .i_amount(op3_fine_r),
      .o_data  (shifted)
  );

  always_comb begin
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      lane_mask[lane*LANE_W+:LANE_W] = {LANE_W{HI_W'(lane) < op3_hi_r}};
    end
  end

  // stage 4: word assembly
  always_ff @(posedge i_clk) begin
    op4_emit_r <= op3_emit_r;
    op4_last_r <= op3_last_r;
    op4_word_r <= shifted & lane_mask;
  end

  assign merged = accum_r | op4_word_r;
  assign fifo_push = op4_valid_r && op4_emit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accum_r <= '0;
    end else if (op4_valid_r) begin
      accum_r <= op4_emit_r ? '0 : merged;
    end
  end

  bt_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data ({op4_last_r, merged}),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data ({o_last, o_data}),
      .o_count(fifo_count)
  );

  assign o_start_ready = !run_r && !op1_valid_r && !op2_valid_r && !op3_valid_r && !op4_valid_r;

`ifndef SYNTHESIS
  credit_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fifo_count) + 32'(in_flight) <= FIFO_DEPTH)
  else $error("unpack words in flight past the queue depth");

  push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready)
  else $error("unpack word queue overflow");

  column_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_read |-> col_r < COL_IDX_W'(COLS))
  else $error("unpack column %0d past the buffer", col_r);

  column_lanes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !data_done_r |-> col_start_r > -$signed(
      REL_W'(COL_LANES)
  ) && col_start_r < WORD_SPAN)
  else $error("unpack column start outside the shifter range");

  start_zc_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && o_start_ready |-> i_start_zc >= ZC_W'(2) && i_start_zc <= ZC_W'(COL_LANES)
      && i_start_words != '0)
  else $error("unpack started with a bad lifting size or no words");

  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_last
  ))
  else $error("unpack output changed while stalled");
`endif

endmodule
`default_nettype wire
