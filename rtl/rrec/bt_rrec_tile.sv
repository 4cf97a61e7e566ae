`default_nettype none
module bt_rrec_tile
  import bt_pkg::*;
  import bt_rrec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start_valid,
    input  logic      [     QM_W-1:0] i_start_qm,
    input  logic      [    RUN_W-1:0] i_start_last_symbols,
    output logic                      o_start_take,
    input  logic                      i_llr_valid,
    output logic                      o_llr_ready,
    input  llr_beat_t                 i_llr,
    input  logic      [    RUN_W-1:0] i_llr_count,
    input  logic                      i_llr_last,
    input  logic                      i_llr_err,
    output logic                      o_tile_valid,
    output logic                      o_tile_last,
    output logic                      o_tile_err,
    input  logic      [BIT_ROW_W-1:0] i_row,
    output llr_beat_t                 o_row_data,
    input  logic                      i_release
);

  localparam int unsigned TILES = 2;

  logic active_r;
  logic [QM_W-1:0] qm_r;
  logic [BIT_ROW_W-1:0] beat_r;
  logic write_sel_r;
  logic read_sel_r;
  logic [TILES-1:0] full_r;
  logic [TILES-1:0] last_r;
  logic [TILES-1:0] err_r;
  logic [QM_W-1:0] tile_qm_r[TILES];
  tile_t tile_r[TILES];

  logic accept;
  logic tile_done;
  tile_t head;
  logic [QM_W-1:0] head_qm;

  // the next block's intake starts with the last beat of the current one
  assign o_start_take = i_start_valid && (!active_r || (accept && i_llr_last));
  assign o_llr_ready = active_r && !full_r[write_sel_r];
  assign accept = i_llr_valid && o_llr_ready;
  assign tile_done = accept && ({1'b0, beat_r} == qm_r - 1'b1 || i_llr_last);

  // intake control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      beat_r <= '0;
      write_sel_r <= 1'b0;
      read_sel_r <= 1'b0;
      full_r <= '0;
    end else begin
      if (o_start_take) begin
        active_r <= 1'b1;
      end else if (accept && i_llr_last) begin
        active_r <= 1'b0;
      end
      if (tile_done) begin
        beat_r <= '0;
        write_sel_r <= !write_sel_r;
      end else if (accept) begin
        beat_r <= beat_r + 1'b1;
      end
      if (i_release) begin
        read_sel_r <= !read_sel_r;
      end
      for (int tile = 0; tile < TILES; tile++) begin
        if (tile_done && write_sel_r == tile[0]) begin
          full_r[tile] <= 1'b1;
        end else if (i_release && read_sel_r == tile[0]) begin
          full_r[tile] <= 1'b0;
        end
      end
    end
  end

  // tile format
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qm_r   <= '0;
      last_r <= '0;
      err_r  <= '0;
      for (int tile = 0; tile < TILES; tile++) begin
        tile_qm_r[tile] <= '0;
      end
    end else begin
      if (o_start_take) begin
        qm_r <= i_start_qm;
      end
      if (tile_done) begin
        tile_qm_r[write_sel_r] <= qm_r;
        last_r[write_sel_r] <= i_llr_last;
        err_r[write_sel_r] <= i_llr_last && i_llr_err;
      end
    end
  end

  // Soft bits are data and are not reset. A short last tile leaves stale beats behind its
  // end, which the placement never reads because its runs stop at the last symbol of each
  // row. The assertion block_length checks that the tile holds exactly those symbols.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      tile_r[write_sel_r][beat_r*LLR_PER_BEAT+:LLR_PER_BEAT] <= i_llr;
    end
  end

  assign o_tile_valid = full_r[read_sel_r];
  assign o_tile_last = last_r[read_sel_r];
  assign o_tile_err = err_r[read_sel_r];
  assign head = tile_r[read_sel_r];
  assign head_qm = tile_qm_r[read_sel_r];

  // de-interleaver, value j of row i is soft bit i + j * qm of the tile
  always_comb begin
    for (int symbol = 0; symbol < LLR_PER_BEAT; symbol++) begin
      case (head_qm)
        4'd1: o_row_data[symbol] = head[symbol];
        4'd2: o_row_data[symbol] = head[2*symbol+32'(i_row[0])];
        4'd4: o_row_data[symbol] = head[4*symbol+32'(i_row[1:0])];
        4'd6: o_row_data[symbol] = head[6*symbol+32'(i_row)];
        default: o_row_data[symbol] = head[8*symbol+32'(i_row)];
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [RUN_W-1:0] last_symbols_r;
  logic minus_128;

  always_comb begin
    minus_128 = 1'b0;
    for (int lane = 0; lane < LLR_PER_BEAT; lane++) begin
      if (lane < 32'(i_llr_count) && i_llr[lane] == -8'sd128) begin
        minus_128 = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_start_take) begin
      last_symbols_r <= i_start_last_symbols;
    end
  end

  input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_valid && !o_llr_ready |=> i_llr_valid && $stable(
      i_llr
  ) && $stable(
      i_llr_last
  ) && $stable(
      i_llr_count
  ) && $stable(
      i_llr_err
  ))
  else $error("llr beat changed while stalled");

  full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_llr_last |-> i_llr_count == RUN_W'(LLR_PER_BEAT))
  else $error("short llr beat before the last");

  block_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_llr_last |->
      32'(beat_r) * LLR_PER_BEAT + 32'(i_llr_count) == 32'(last_symbols_r) * 32'(qm_r))
  else $error("llr count of the block disagrees with e");

  count_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_llr_count != '0 && i_llr_count <= RUN_W'(LLR_PER_BEAT))
  else $error("llr count out of range");

  no_minus_128 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !minus_128)
  else $error("llr of -128 reached rate recovery");

  release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_tile_valid)
  else $error("release of an empty tile");
`endif

endmodule
`default_nettype wire
