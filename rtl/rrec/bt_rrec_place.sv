`default_nettype none
module bt_rrec_place
  import bt_pkg::*;
  import bt_rrec_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_params_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the output beat count is kept by the read-out
    input  rrec_params_t                 i_params,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         i_fill_free,
    input  logic                         i_fill_buf,
    output logic                         o_fill_start,
    input  logic                         i_tile_valid,
    input  logic                         i_tile_last,
    input  logic                         i_tile_err,
    output logic         [BIT_ROW_W-1:0] o_row,
    input  llr_beat_t                    i_row_data,
    output logic                         o_release,
    output logic                         o_err_valid,
    output logic                         o_err_buf,
    output logic                         o_err,
    output logic         [          1:0] o_req_valid,
    output stage_row_t   [          1:0] o_req_row,
    output lane_mask_t   [          1:0] o_req_mask,
    output llr_beat_t                    o_req_data,
    output logic                         o_req_buf,
    output logic                         o_req_end
);

  localparam int unsigned SUM_W = NCB_W + 2;

  // block parameters
  logic active_r;
  logic buf_r;
  logic [BIT_ROW_W-1:0] last_row_r;
  logic [RUN_W-1:0] last_symbols_r;
  logic [NCB_W-1:0] filler_start_r;
  logic [NCB_W-1:0] filler_end_r;
  logic [NCB_W-1:0] f_r;
  logic [NCB_W-1:0] span_r;
  logic [NCB_W-1:0] tail_room_r;
  logic [NCB_W-1:0] wrap_room_r;
  logic has_filler_r;
  logic tail_empty_r;
  logic [BIT_ROW_W-1:0] row_r;
  logic [QM_MAX-1:0][NCB_W-1:0] cursor_r;

  // run in progress
  logic run_valid_r;
  logic [RUN_W-1:0] run_rem_r;
  logic [NCB_W-1:0] run_room_r;
  logic [NCB_W-1:0] run_pos_r;
  logic [RUN_W-1:0] run_offset_r;
  logic run_pre_filler_r;
  logic run_end_r;
  llr_beat_t run_data_r;

  // segment
  logic seg_valid_r;
  logic [NCB_W-1:0] seg_pos_r;
  logic [RUN_W-1:0] seg_len_r;
  logic [RUN_W-1:0] seg_offset_r;
  logic seg_end_r;
  logic seg_buf_r;
  llr_beat_t seg_data_r;

  logic start;
  logic load;
  logic last_row;
  logic [BIT_ROW_W-1:0] last_slot;
  logic [RUN_W-1:0] last_symbols;
  logic [NCB_W-1:0] span;
  logic last_segment;
  logic [RUN_W-1:0] length;
  logic [NCB_W-1:0] cursor;
  logic [RUN_W-1:0] symbols;
  logic pre_filler;
  logic run_pre_filler;
  logic start_pre_filler;
  logic [NCB_W-1:0] run_room;
  logic [NCB_W-1:0] start_room;
  logic [NCB_W-1:0] run_position;
  logic [NCB_W-1:0] start_position;
  logic [NCB_W-1:0] start_cursor_nxt;
  logic [NCB_W-1:0] run_cursor_nxt;
  logic [NCB_W-1:0] cursor_nxt;

  function automatic logic [NCB_W-1:0] advance(
      input logic [NCB_W-1:0] from, input logic [RUN_W-1:0] count, input logic [NCB_W-1:0] modulus);
    logic [SUM_W-1:0] advanced;
    logic [SUM_W-1:0] less_one;
    logic [SUM_W-1:0] less_two;
    advanced = SUM_W'(from) + SUM_W'(count);
    less_one = advanced - SUM_W'(modulus);
    less_two = advanced - SUM_W'({modulus, 1'b0});
    if (!less_two[SUM_W-1]) return NCB_W'(less_two);
    if (!less_one[SUM_W-1]) return NCB_W'(less_one);
    return NCB_W'(advanced);
  endfunction

  // a block starts once the run stage drains and its staging buffer is free, and its first
  // run loads in the same cycle straight from the setup parameters
  assign start = !active_r && (!run_valid_r || last_segment) && i_tile_valid && i_params_valid
               && i_fill_free;
  assign o_fill_start = start;

  assign last_segment = ({{(NCB_W - RUN_W) {1'b0}}, run_rem_r} <= run_room_r);
  assign length = last_segment ? run_rem_r : run_room_r[RUN_W-1:0];
  assign load = (active_r || start) && i_tile_valid && (!run_valid_r || last_segment);

  // Parameters of the block being loaded. A load while no block is active is always a start,
  // so these select on active_r, which keeps the run compare behind start off the cursor path.
  assign last_slot = active_r ? last_row_r : BIT_ROW_W'(i_params.qm - 1'b1);
  assign last_row = (row_r == last_slot);
  assign last_symbols = active_r ? last_symbols_r : i_params.last_symbols;
  assign span = active_r ? span_r : i_params.span;

  assign o_row = row_r;
  assign o_release = load && last_row;
  assign o_err_valid = o_release && i_tile_last;
  assign o_err_buf = start ? i_fill_buf : buf_r;
  assign o_err = i_tile_err;

  // row cursor and its advance by one tile, modulo the span
  assign cursor = active_r ? cursor_r[0] : i_params.row_start[0];
  assign symbols = i_tile_last ? last_symbols : RUN_W'(LLR_PER_BEAT);
  assign pre_filler = active_r ? run_pre_filler : start_pre_filler;

  // room and position of the first run, for both cursor sources, selected last
  assign run_pre_filler = has_filler_r && (cursor_r[0] < filler_start_r);
  assign start_pre_filler = (i_params.f != '0) && (i_params.row_start[0] < i_params.filler_start);
  assign run_room = run_pre_filler ? filler_start_r - cursor_r[0] : span_r - cursor_r[0];
  assign start_room = start_pre_filler ? i_params.filler_start - i_params.row_start[0]
      : i_params.span - i_params.row_start[0];
  assign run_position = run_pre_filler ? cursor_r[0] : cursor_r[0] + f_r;
  assign start_position = start_pre_filler ? i_params.row_start[0]
      : i_params.row_start[0] + NCB_W'(i_params.f);

  // both cursor sources advance in parallel and the result is selected last
  assign start_cursor_nxt = advance(
      i_params.row_start[0],
      i_tile_last ? i_params.last_symbols : RUN_W'(LLR_PER_BEAT),
      i_params.span
  );
  assign run_cursor_nxt = advance(
      cursor_r[0], i_tile_last ? last_symbols_r : RUN_W'(LLR_PER_BEAT), span_r
  );
  assign cursor_nxt = active_r ? run_cursor_nxt : start_cursor_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      row_r <= '0;
      run_valid_r <= 1'b0;
      seg_valid_r <= 1'b0;
    end else begin
      if (load) begin
        row_r <= o_release ? '0 : row_r + 1'b1;
      end
      if (o_release && i_tile_last) begin
        active_r <= 1'b0;
      end else if (start) begin
        active_r <= 1'b1;
      end
      if (load) begin
        run_valid_r <= 1'b1;
      end else if (last_segment) begin
        run_valid_r <= 1'b0;
      end
      seg_valid_r <= run_valid_r;
    end
  end

  // block parameters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r <= 1'b0;
      last_row_r <= '0;
      last_symbols_r <= '0;
      filler_start_r <= '0;
      filler_end_r <= '0;
      f_r <= '0;
      span_r <= '0;
      tail_room_r <= '0;
      wrap_room_r <= '0;
      has_filler_r <= 1'b0;
      tail_empty_r <= 1'b0;
    end else if (start) begin
      buf_r <= i_fill_buf;
      last_row_r <= BIT_ROW_W'(i_params.qm - 1'b1);
      last_symbols_r <= i_params.last_symbols;
      filler_start_r <= i_params.filler_start;
      filler_end_r <= i_params.filler_end;
      f_r <= NCB_W'(i_params.f);
      span_r <= i_params.span;
      tail_room_r <= i_params.span - i_params.filler_start;
      wrap_room_r <= (i_params.f != '0) ? i_params.filler_start : i_params.span;
      has_filler_r <= (i_params.f != '0);
      tail_empty_r <= (i_params.span == i_params.filler_start);
    end
  end

  // the cursors rotate so the row being loaded is always in slot 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_r <= '0;
    end else if (load) begin
      for (int slot = 0; slot < QM_MAX; slot++) begin
        if (slot == 32'(last_slot)) begin
          cursor_r[slot] <= cursor_nxt;
        end else if (slot < QM_MAX - 1) begin
          cursor_r[slot] <= active_r ? cursor_r[slot+1] : i_params.row_start[slot+1];
        end
      end
    end
  end

  // runs split at the filler gap and at the wrap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_rem_r <= '0;
      run_room_r <= '0;
      run_pos_r <= '0;
      run_offset_r <= '0;
      run_pre_filler_r <= 1'b0;
      run_end_r <= 1'b0;
    end else if (load) begin
      run_rem_r <= symbols;
      run_room_r <= active_r ? run_room : start_room;
      run_pos_r <= active_r ? run_position : start_position;
      run_offset_r <= '0;
      run_pre_filler_r <= pre_filler;
      run_end_r <= i_tile_last && last_row;
    end else if (run_valid_r && !last_segment) begin
      run_rem_r <= run_rem_r - length;
      run_offset_r <= run_offset_r + length;
      if (run_pre_filler_r && !tail_empty_r) begin
        run_pre_filler_r <= 1'b0;
        run_pos_r <= filler_end_r;
        run_room_r <= tail_room_r;
      end else begin
        run_pre_filler_r <= has_filler_r;
        run_pos_r <= '0;
        run_room_r <= wrap_room_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      run_data_r <= i_row_data;
    end
  end

  always_ff @(posedge i_clk) begin
    seg_pos_r <= run_pos_r;
    seg_len_r <= length;
    seg_offset_r <= run_offset_r;
    seg_end_r <= run_valid_r && run_end_r && last_segment;
    seg_buf_r <= buf_r;
    seg_data_r <= run_data_r;
  end

  // alignment to a pair of staging words
  logic [LANE_W-1:0] lane;
  logic [LANE_W-1:0] rotate;
  logic [RUN_W:0] stop;
  logic [WORD_INDEX_W-1:0] word;
  lane_mask_t mask_low;
  lane_mask_t mask_high;
  llr_beat_t rotated;
  lane_mask_t [1:0] mask;
  stage_row_t [1:0] row;

  assign lane   = seg_pos_r[LANE_W-1:0];
  assign word   = seg_pos_r[NCB_W-1:LANE_W];
  assign rotate = seg_offset_r[LANE_W-1:0] - lane;
  assign stop   = (RUN_W + 1)'(lane) + (RUN_W + 1)'(seg_len_r);

  always_comb begin
    for (int x = 0; x < WORD_POS; x++) begin
      rotated[x]   = seg_data_r[LANE_W'(x)+rotate];
      mask_low[x]  = (LANE_W'(x) >= lane) && ((RUN_W + 1)'(x) < stop);
      mask_high[x] = ((RUN_W + 1)'(x + WORD_POS) < stop);
    end
  end

  // an even word goes to bank 0, an odd word to bank 1
  always_comb begin
    if (word[0]) begin
      row[0]  = word[WORD_INDEX_W-1:1] + 1'b1;
      mask[0] = mask_high;
      row[1]  = word[WORD_INDEX_W-1:1];
      mask[1] = mask_low;
    end else begin
      row[0]  = word[WORD_INDEX_W-1:1];
      mask[0] = mask_low;
      row[1]  = word[WORD_INDEX_W-1:1];
      mask[1] = mask_high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_req_valid <= '0;
      o_req_end   <= 1'b0;
    end else begin
      o_req_valid[0] <= seg_valid_r && (mask[0] != '0);
      o_req_valid[1] <= seg_valid_r && (mask[1] != '0);
      o_req_end <= seg_valid_r && seg_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_req_row  <= row;
    o_req_mask <= mask;
    o_req_data <= rotated;
    o_req_buf  <= seg_buf_r;
  end

`ifndef SYNTHESIS

  start_on_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_fill_free)
  else $error("block started on a busy staging buffer");

  load_while_idle_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && !active_r |-> start)
  else $error("load of an inactive block without a start");

  cursor_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> cursor < span)
  else $error("row cursor %0d outside span %0d", cursor, span);

  room_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_valid_r |-> run_room_r != '0 && run_rem_r != '0)
  else $error("empty segment");

  // parameters of the block a segment belongs to
  logic [NCB_W-1:0] check_filler_start_r;
  logic [NCB_W-1:0] check_filler_end_r;
  logic [NCB_W:0] check_ncb_r;
  logic check_has_filler_r;

  always_ff @(posedge i_clk) begin
    check_filler_start_r <= filler_start_r;
    check_filler_end_r <= filler_end_r;
    check_ncb_r <= (NCB_W + 1)'(span_r) + (NCB_W + 1)'(f_r);
    check_has_filler_r <= has_filler_r;
  end

  segment_outside_filler :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid_r && check_has_filler_r |->
      (32'(seg_pos_r) + 32'(seg_len_r) <= 32'(check_filler_start_r))
      || (seg_pos_r >= check_filler_end_r))
  else $error("segment at %0d touches filler", seg_pos_r);

  segment_inside_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid_r |-> 32'(seg_pos_r) + 32'(seg_len_r) <= 32'(check_ncb_r))
  else $error("segment at %0d past ncb", seg_pos_r);

  segment_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid_r |-> seg_len_r != '0 && 32'(seg_offset_r) + 32'(seg_len_r) <= LLR_PER_BEAT)
  else $error("segment outside its run");
`endif

endmodule
`default_nettype wire
