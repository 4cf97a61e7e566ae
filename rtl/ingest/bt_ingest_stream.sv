`default_nettype none
module bt_ingest_stream
  import bt_pkg::*;
  import bt_ingest_pkg::*;
#(
    parameter bit          MAP_LLR   = 1'b1,
    parameter int unsigned BUF_BEATS = DEFAULT_BUF_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // block from the issuer
    input  logic        i_info_valid,
    output logic        o_info_ready,
    input  block_info_t i_info,

    // soft-bit beats in arrival order
    input logic                  i_beat_valid,
    input logic [SYS_DATA_W-1:0] i_beat_data,
    input logic                  i_beat_err,

    output logic o_release,

    output logic                    o_llr_valid,
    input  logic                    i_llr_ready,
    output llr_beat_t               o_llr,
    output logic      [COUNT_W-1:0] o_llr_count,
    output logic                    o_llr_last,
    output logic                    o_llr_err
);

  localparam int unsigned BUF_W = $clog2(BUF_BEATS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = SYS_DATA_W + COUNT_W + 2;

  // block queues: one for the output side, one for arrival tracking
  logic                          stream_info_ready;
  logic                          stream_info_valid;
  logic                          stream_info_pop;
  block_info_t                   stream_info;
  logic                          arrival_ready;
  logic                          arrival_valid;
  logic                          arrival_pop;
  logic        [   NBEATS_W-1:0] arrival_beats;
  logic                          error_push;
  logic                          error_valid;
  logic                          error_pop;
  logic                          error_flag;
  logic                          error_room;
  // arrival
  logic        [      BUF_W-1:0] write_ptr_r;
  logic        [   NBEATS_W-1:0] arrived_r;
  logic                          arrived_err_r;
  logic        [        BUF_W:0] avail_r;
  // read-out
  logic                          active_r;
  block_info_t                   block_r;
  logic        [   NBEATS_W-1:0] index_r;
  logic        [      BUF_W-1:0] read_ptr_r;
  logic                          read_slot;
  logic                          chain_read;
  logic                          buffer_read;
  logic                          flush_slot;
  logic                          final_slot;
  logic                          load_block;
  logic                          out_space;
  logic        [ SYS_DATA_W-1:0] rdata;

  // realign stage
  logic                          s1_valid_r;
  logic                          s1_read_r;
  logic                          s1_zero_r;
  logic                          s1_emit_r;
  logic                          s1_last_r;
  logic        [     BYTE_W-1:0] s1_offset_r;
  logic        [    COUNT_W-1:0] s1_count_r;
  logic        [ SYS_DATA_W-1:0] previous_r;
  logic        [ SYS_DATA_W-1:0] current;
  logic        [ SYS_DATA_W-1:0] joined;

  // output stage
  logic                          s2_valid_r;
  logic                          s2_last_r;
  logic        [    COUNT_W-1:0] s2_count_r;
  logic        [ SYS_DATA_W-1:0] s2_data_r;
  llr_beat_t                     cleaned;
  logic                          out_ready;
  logic        [OUT_COUNT_W-1:0] out_count;
  logic        [      OUT_W-1:0] out_data;

  assign o_info_ready = stream_info_ready && arrival_ready;

  bt_fifo #(
      .WIDTH($bits(block_info_t)),
      .DEPTH(BLOCK_QUEUE)
  ) u_stream_info (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_info_valid && o_info_ready),
      .o_ready(stream_info_ready),
      .i_data (i_info),
      .o_valid(stream_info_valid),
      .i_ready(stream_info_pop),
      .o_data (stream_info),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bt_fifo #(
      .WIDTH(NBEATS_W),
      .DEPTH(BLOCK_QUEUE)
  ) u_arrival (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_info_valid && o_info_ready),
      .o_ready(arrival_ready),
      .i_data (i_info.beats),
      .o_valid(arrival_valid),
      .i_ready(arrival_pop),
      .o_data (arrival_beats),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a block's error flag is complete once its last beat has arrived
  assign arrival_pop = i_beat_valid && (arrived_r + 1'b1 == arrival_beats);
  assign error_push  = arrival_pop;

  bt_fifo #(
      .WIDTH(1),
      .DEPTH(BLOCK_QUEUE)
  ) u_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(error_push),
      .o_ready(error_room),
      .i_data (arrived_err_r || i_beat_err),
      .o_valid(error_valid),
      .i_ready(error_pop),
      .o_data (error_flag),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bt_ram_1r1w #(
      .WIDTH(SYS_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (i_beat_valid),
      .i_waddr(write_ptr_r),
      .i_wdata(i_beat_data),
      .i_re   (buffer_read),
      .i_raddr(read_ptr_r),
      .o_rdata(rdata)
  );

  // output beat j takes bytes offset..31 of buffer beat j and 0..offset-1 of beat j+1, so it
  // leaves when beat j+1 is read; a block whose bytes end inside its last buffer beat needs a
  // flush slot without a read, and the next block's first read shares that slot
  assign out_space = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(s1_emit_r)
      + (OUT_COUNT_W + 1)'(s2_valid_r) < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign read_slot = active_r && (index_r != block_r.beats) && (avail_r != '0)
      && ((index_r == '0) || out_space);
  assign flush_slot = active_r && (index_r == block_r.beats) && out_space;
  assign chain_read = flush_slot && stream_info_valid && (avail_r != '0);
  assign buffer_read = read_slot || chain_read;
  assign final_slot = flush_slot
      || (read_slot && !block_r.flush && (index_r + 1'b1 == block_r.beats));
  assign load_block = stream_info_valid && (!active_r || final_slot);
  assign stream_info_pop = load_block;
  assign o_release = buffer_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      arrived_r <= '0;
      arrived_err_r <= 1'b0;
      avail_r <= '0;
      active_r <= 1'b0;
      index_r <= '0;
      read_ptr_r <= '0;
      s1_valid_r <= 1'b0;
      s1_emit_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      if (i_beat_valid) begin
        write_ptr_r <= write_ptr_r + 1'b1;
        if (arrival_pop) begin
          arrived_r <= '0;
          arrived_err_r <= 1'b0;
        end else begin
          arrived_r <= arrived_r + 1'b1;
          arrived_err_r <= arrived_err_r || i_beat_err;
        end
      end
      avail_r <= avail_r + (BUF_W + 1)'(i_beat_valid) - (BUF_W + 1)'(buffer_read);

      if (load_block) begin
        active_r <= 1'b1;
        index_r  <= NBEATS_W'(chain_read);
      end else begin
        if (final_slot) begin
          active_r <= 1'b0;
        end
        if (read_slot) begin
          index_r <= index_r + 1'b1;
        end
      end
      if (buffer_read) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end

      s1_valid_r <= buffer_read || flush_slot;
      s1_emit_r  <= flush_slot || (read_slot && index_r != '0);
      s2_valid_r <= s1_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_block) begin
      block_r <= stream_info;
    end
    s1_read_r <= buffer_read;
    s1_zero_r <= flush_slot;
    s1_last_r <= final_slot;
    s1_offset_r <= block_r.offset;
    s1_count_r <= (block_r.e[BYTE_W-1:0] == '0) ? COUNT_W'(LLR_PER_BEAT)
        : COUNT_W'(block_r.e[BYTE_W-1:0]);
  end

  // realign
  assign current = s1_zero_r ? '0 : rdata;
  assign joined  = SYS_DATA_W'({current, previous_r} >> {s1_offset_r, 3'b000});

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_read_r) begin
      previous_r <= rdata;
    end
    s2_data_r  <= joined;
    s2_last_r  <= s1_last_r;
    s2_count_r <= s1_last_r ? s1_count_r : COUNT_W'(LLR_PER_BEAT);
  end

  // -128 reads as -127 when mapping, and bytes past the count of the last beat are 0
  always_comb begin
    for (int lane = 0; lane < LLR_PER_BEAT; lane++) begin
      cleaned[lane] = llr_t'(s2_data_r[LLR_W*lane+:LLR_W]);
      if (MAP_LLR && s2_data_r[LLR_W*lane+:LLR_W] == 8'h80) begin
        cleaned[lane] = -LLR_MAX;
      end
      if (COUNT_W'(lane) >= s2_count_r) begin
        cleaned[lane] = '0;
      end
    end
  end

  assign error_pop = s2_valid_r && s2_last_r;

  bt_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r),
      .o_ready(out_ready),
      .i_data ({cleaned, s2_count_r, s2_last_r, s2_last_r && error_flag}),
      .o_valid(o_llr_valid),
      .i_ready(i_llr_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign {o_llr, o_llr_count, o_llr_last, o_llr_err} = out_data;

`ifndef SYNTHESIS
  output_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> out_ready)
  else $error("soft-bit output queue overflow");

  error_known_at_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_pop |-> error_valid)
  else $error("block ended before its last beat arrived");

  arrival_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> arrival_valid)
  else $error("soft-bit beat for no block");

  buffer_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      avail_r <= (BUF_W + 1)'(BUF_BEATS) && (!buffer_read || avail_r != '0))
  else $error("receive buffer count out of range");

  error_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_push |-> error_room)
  else $error("block error queue overflow");

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_valid |-> o_llr_count != '0 && o_llr_count <= COUNT_W'(LLR_PER_BEAT)
      && (o_llr_last || o_llr_count == COUNT_W'(LLR_PER_BEAT)))
  else $error("llr count out of range");
`endif


  // the buffer pointers wrap at a power of two
  if (BUF_BEATS != (1 << BUF_W)) begin : g_bad_depth
    $error("bt_ingest_stream BUF_BEATS %0d is not a power of two", BUF_BEATS);
  end

endmodule
`default_nettype wire
