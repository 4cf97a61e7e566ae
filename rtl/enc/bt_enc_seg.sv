`default_nettype none
module bt_enc_seg
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_ingest_pkg::COUNT_W;
  import bt_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // jobs in schedule order
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  enc_job_t i_job,

    // transport-block bytes, byte 0 of the read in lane 0
    input  logic                    i_tb_valid,
    output logic                    o_tb_ready,
    input  llr_beat_t               i_tb_data,
    input  logic      [COUNT_W-1:0] i_tb_count,
    input  logic                    i_tb_last,
    input  logic                    i_tb_err,

    input logic [JOB_SLOTS-1:0] i_aborted,

    // info buffers
    input  logic                      i_info_free,
    input  logic     [    EBUF_W-1:0] i_info_wbuf,
    output logic                      o_info_we,
    output logic     [INFO_COL_W-1:0] o_info_col,
    output logic     [     LANES-1:0] o_info_wdata,
    output logic                      o_info_push,
    output enc_blk_t                  o_info_rec,

    output logic o_busy
);

  localparam int unsigned CHUNK_W = 128;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned OFFSET_W = $clog2(SYS_DATA_W);
  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;
  localparam int unsigned IN_W = SYS_DATA_W + COUNT_W + 1;
  localparam int unsigned CB_CRC_W = 24;
  localparam logic [INFO_COL_W-1:0] BG1_COL_LAST = INFO_COL_W'(22 - 1);
  localparam logic [INFO_COL_W-1:0] BG2_COL_LAST = INFO_COL_W'(10 - 1);

  typedef enum logic [2:0] {
    IDLE,
    START,
    RUN,
    DRAIN,
    PUSH,
    DROP
  } state_e;

  typedef enum logic [1:0] {
    KIND_DATA,
    KIND_CRC,
    KIND_ZERO
  } kind_e;

  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;

  // job and block control
  state_e                          state_r;
  state_e                          state_nxt;
  enc_job_t                        job_r;
  job_t                            job;
  cb_t                             r_r;
  logic                            job_take;
  logic                            last_block;
  logic                            drop_now;
  logic                            stream_clear;
  logic                            drop_push;
  logic                            block_start;

  // per-job settings
  logic                            with_cb_crc_r;
  logic         [         K_W-1:0] seg_bits_r;
  chunk_count_t                    first_bits_r;
  logic         [             4:0] pad_r;
  logic         [         K_W-1:0] seg_bits;

  // per-job stream state
  logic                            tb_done_r;
  logic                            err_r;
  logic                            discard_r;

  // input queue and transport-block crc
  logic                            tb_take;
  logic                            in_push;
  logic                            in_ready;
  logic                            in_valid;
  logic                            in_pop;
  logic         [        IN_W-1:0] in_data;
  llr_beat_t                       head_data;
  logic         [     COUNT_W-1:0] head_count;
  logic                            head_last;
  logic                            tb_crc_done;
  logic         [            23:0] tb_crc;

  // crc insertion
  logic                            extra_r;
  logic         [            23:0] crc_lanes;
  logic         [             1:0] crc_bytes;
  logic                            overflow;
  logic         [  SYS_DATA_W-1:0] kept;
  logic         [2*SYS_DATA_W-1:0] merged;
  logic         [  SYS_DATA_W-1:0] merge_word;
  logic                            merge_valid;
  logic                            merge_take;

  // bit window over two beats
  logic         [  SYS_DATA_W-1:0] lo_r;
  logic         [  SYS_DATA_W-1:0] hi_r;
  logic                            lo_valid_r;
  logic                            hi_valid_r;
  logic         [    OFFSET_W-1:0] offset_r;
  logic                            window_clear;
  logic         [  SYS_DATA_W-1:0] merge_bits;
  chunk_t                          window_bits;
  logic         [      OFFSET_W:0] data_end;
  logic                            window_ok;
  logic                            pop;

  // chunk sequence of the block
  logic         [         K_W-1:0] data_left_r;
  logic                            first_chunk_r;
  logic                            crc_left_r;
  logic         [         K_W-1:0] fill_left_r;
  chunk_count_t                    data_count;
  chunk_count_t                    zero_count;
  logic                            want_data;
  logic                            x_free;
  logic                            emit_data;
  logic                            emit_crc;
  logic                            emit_zero;
  logic                            emit;
  logic                            emit_done;

  // chunk pipeline
  logic                            x_valid_r;
  chunk_t                          x_data_r;
  chunk_count_t                    x_count_r;
  kind_e                           x_kind_r;
  logic                            x_first_r;
  logic                            y_valid_r;
  chunk_t                          y_data_r;
  chunk_count_t                    y_count_r;
  kind_e                           y_kind_r;
  logic                            y_first_r;
  chunk_t                          y_crc_in_r;
  logic                            y_load;
  logic                            y_take;
  chunk_t                          x_reversed;

  // code-block crc and packing
  logic         [    CB_CRC_W-1:0] cb_crc_r;
  logic         [    CB_CRC_W-1:0] cb_crc_next;
  chunk_t                          pack_data;
  logic                            pack_ready;
  logic                            pack_done;
  logic                            pack_empty;

  function automatic logic [SYS_DATA_W-1:0] bit_order(input logic [SYS_DATA_W-1:0] beat);
    logic [SYS_DATA_W-1:0] bits;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        bits[8*lane+7-bit_index] = beat[8*lane+bit_index];
      end
    end
    return bits;
  endfunction

  assign job = job_r.queued.job;

  // job acceptance, never during reset
  assign o_job_ready = (state_r == IDLE) && i_rst_n;
  assign job_take = i_job_valid && o_job_ready;
  assign seg_bits = i_job.queued.job.kp - ((i_job.queued.job.c > cb_t'(1)) ? K_W'(24) : K_W'(0));

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r <= i_job;
      with_cb_crc_r <= i_job.queued.job.c > cb_t'(1);
      seg_bits_r <= seg_bits;
      first_bits_r <= (seg_bits[6:0] == '0) ? chunk_count_t'(CHUNK_W)
          : chunk_count_t'(seg_bits[6:0]);
      pad_r <= 5'd0 - i_job.queued.job.a[7:3];
    end
  end

  // block sequence
  assign last_block = !job_r.read || (r_r == job.c - 1'b1);
  assign drop_now = !job_r.read || discard_r || i_aborted[job.job];
  assign stream_clear = tb_done_r && !in_valid;
  // A dropped record is pushed from its own state, so that the abort flags reach a register
  // and not the push in the cycle they are read.
  assign drop_push = (state_r == DROP) && (!last_block || stream_clear);
  assign block_start = (state_r == START) && i_info_free && !drop_now;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: if (job_take) state_nxt = START;
      START: begin
        if (block_start) begin
          state_nxt = RUN;
        end else if (i_info_free) begin
          state_nxt = DROP;
        end
      end
      DROP: if (drop_push) state_nxt = last_block ? IDLE : START;
      RUN: if (emit_done) state_nxt = DRAIN;
      DRAIN: if (pack_done) state_nxt = PUSH;
      PUSH: state_nxt = last_block ? IDLE : START;
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= IDLE;
      r_r       <= '0;
      tb_done_r <= 1'b0;
      err_r     <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (job_take) begin
        r_r       <= '0;
        tb_done_r <= !i_job.read;
        err_r     <= 1'b0;
        discard_r <= 1'b0;
      end else begin
        if ((drop_push && !last_block) || (state_r == PUSH && !last_block)) begin
          r_r <= r_r + 1'b1;
        end
        if (tb_take && i_tb_last) begin
          tb_done_r <= 1'b1;
        end
        if (tb_take && i_tb_err) begin
          err_r <= 1'b1;
        end
        if (state_r == START && drop_now && job_r.read) begin
          discard_r <= 1'b1;
        end
      end
    end
  end

  // block records
  assign o_info_push = (drop_push || (state_r == PUSH)) && i_rst_n;

  always_comb begin
    o_info_rec = '0;
    o_info_rec.job = job;
    o_info_rec.e = (r_r < job.r_split) ? job.e_lo : job_r.queued.e_hi;
    o_info_rec.r = r_r;
    o_info_rec.first = (r_r == '0);
    o_info_rec.last = last_block;
    o_info_rec.drop = (state_r != PUSH);
    o_info_rec.bus_err = err_r;
  end

  assign o_busy = (state_r == RUN) || (state_r == DRAIN) || (state_r == PUSH);

  // input queue
  // Bytes of a dropped block are still taken and thrown away, so the next job starts on its own.
  assign o_tb_ready = (state_r != IDLE) && job_r.read && !tb_done_r && (discard_r || in_ready)
      && i_rst_n;
  assign tb_take = i_tb_valid && o_tb_ready;
  assign in_push = tb_take && !discard_r;

  bt_fifo #(
      .WIDTH(IN_W),
      .DEPTH(2)
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_push),
      .o_ready(in_ready),
      .i_data ({i_tb_data, i_tb_count, i_tb_last}),
      .o_valid(in_valid),
      .i_ready(in_pop),
      .o_data (in_data),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {head_data, head_count, head_last} = in_data;

  bt_enc_seg_tbcrc u_tbcrc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(job_take),
      .i_pad  (pad_r),
      .i_crc16(job.crc16),
      .i_valid(in_push),
      .i_data (SYS_DATA_W'(i_tb_data)),
      .i_last (i_tb_last),
      .o_done (tb_crc_done),
      .o_crc  (tb_crc)
  );

  // transport-block crc bytes after the last byte, most significant byte first
  assign crc_lanes = job.crc16 ? {8'h00, tb_crc[7:0], tb_crc[15:8]}
      : {tb_crc[7:0], tb_crc[15:8], tb_crc[23:16]};
  assign crc_bytes = job.crc16 ? 2'd2 : 2'd3;
  assign overflow = (COUNT_W + 1)'(head_count) + (COUNT_W + 1)'(crc_bytes)
      > (COUNT_W + 1)'(BEAT_BYTES);

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      kept[8*lane+:8] = (COUNT_W'(lane) < head_count) ? head_data[lane] : 8'h00;
    end
  end

  assign merged = {SYS_DATA_W'(0), kept} | ((2 * SYS_DATA_W)'(crc_lanes) << {head_count, 3'b000});
  assign merge_word = !head_last ? SYS_DATA_W'(head_data)
      : (extra_r ? merged[2*SYS_DATA_W-1:SYS_DATA_W] : merged[SYS_DATA_W-1:0]);
  assign merge_valid = in_valid && !discard_r && (!head_last || tb_crc_done);
  assign merge_take = merge_valid && !hi_valid_r;
  assign in_pop = in_valid && (discard_r || (merge_take && (!head_last || !overflow || extra_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_r <= 1'b0;
    end else if (job_take || discard_r) begin
      extra_r <= 1'b0;
    end else if (merge_take && head_last && overflow) begin
      extra_r <= !extra_r;
    end
  end

  // from here on, bit j of a word is the j-th bit of the stream
  assign merge_bits = bit_order(merge_word);
  assign window_clear = job_take || (state_r == START && drop_now);
  assign window_bits = CHUNK_W'({hi_r, lo_r} >> offset_r);
  assign data_count = first_chunk_r ? first_bits_r : chunk_count_t'(CHUNK_W);
  assign data_end = (OFFSET_W + 1)'(offset_r) + (OFFSET_W + 1)'(data_count);
  assign window_ok = lo_valid_r && (data_end <= (OFFSET_W + 1)'(SYS_DATA_W) || hi_valid_r);
  assign pop = emit_data && data_end[OFFSET_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_valid_r <= 1'b0;
      hi_valid_r <= 1'b0;
      offset_r   <= '0;
    end else if (window_clear) begin
      lo_valid_r <= 1'b0;
      hi_valid_r <= 1'b0;
      offset_r   <= '0;
    end else begin
      if (emit_data) begin
        offset_r <= data_end[OFFSET_W-1:0];
      end
      if (pop) begin
        lo_valid_r <= hi_valid_r || merge_take;
        hi_valid_r <= 1'b0;
      end else if (merge_take) begin
        lo_valid_r <= 1'b1;
        hi_valid_r <= lo_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      lo_r <= hi_valid_r ? hi_r : merge_bits;
    end else if (merge_take) begin
      if (lo_valid_r) begin
        hi_r <= merge_bits;
      end else begin
        lo_r <= merge_bits;
      end
    end
  end

  // chunks of the block: its bits of b, then its crc, then filler
  assign want_data = (data_left_r != '0);
  assign zero_count = (fill_left_r >= K_W'(CHUNK_W)) ? chunk_count_t'(CHUNK_W)
      : chunk_count_t'(fill_left_r);
  assign x_free = !x_valid_r || y_load;
  assign emit_data = (state_r == RUN) && want_data && window_ok && x_free;
  assign emit_crc = (state_r == RUN) && !want_data && crc_left_r && x_free;
  assign emit_zero = (state_r == RUN) && !want_data && !crc_left_r && (fill_left_r != '0) && x_free;
  assign emit = emit_data || emit_crc || emit_zero;
  assign emit_done = (state_r == RUN) && !want_data && !crc_left_r && (fill_left_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_left_r   <= '0;
      first_chunk_r <= 1'b0;
      crc_left_r    <= 1'b0;
      fill_left_r   <= '0;
    end else if (block_start) begin
      data_left_r   <= seg_bits_r;
      first_chunk_r <= 1'b1;
      crc_left_r    <= with_cb_crc_r;
      fill_left_r   <= job.f;
    end else begin
      if (emit_data) begin
        data_left_r   <= data_left_r - K_W'(data_count);
        first_chunk_r <= 1'b0;
      end
      if (emit_crc) begin
        crc_left_r <= 1'b0;
      end
      if (emit_zero) begin
        fill_left_r <= fill_left_r - K_W'(zero_count);
      end
    end
  end

  // chunk pipeline: extract, align for the crc, then crc and pack
  assign y_take = y_valid_r && pack_ready;
  assign y_load = x_valid_r && (!y_valid_r || y_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      y_valid_r <= 1'b0;
    end else begin
      if (emit) begin
        x_valid_r <= 1'b1;
      end else if (y_load) begin
        x_valid_r <= 1'b0;
      end
      if (y_load) begin
        y_valid_r <= 1'b1;
      end else if (y_take) begin
        y_valid_r <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < CHUNK_W; bit_index++) begin
      x_reversed[CHUNK_W-1-bit_index] = x_data_r[bit_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      x_data_r  <= emit_data ? window_bits : '0;
      x_count_r <= emit_data ? data_count : (emit_crc ? chunk_count_t'(CB_CRC_W) : zero_count);
      x_kind_r  <= emit_data ? KIND_DATA : (emit_crc ? KIND_CRC : KIND_ZERO);
      x_first_r <= emit_data && first_chunk_r;
    end
    if (y_load) begin
      y_data_r   <= x_data_r;
      y_count_r  <= x_count_r;
      y_kind_r   <= x_kind_r;
      y_first_r  <= x_first_r;
      // a short first chunk is preceded by zeros, which leave a zero remainder unchanged
      y_crc_in_r <= x_first_r ? (x_reversed >> (chunk_count_t'(CHUNK_W) - x_count_r)) : x_reversed;
    end
  end

  bt_crc #(
      .CRC_W (CB_CRC_W),
      .POLY  (24'h800063),
      .DATA_W(CHUNK_W)
  ) u_cb_crc (
      .i_crc (y_first_r ? '0 : cb_crc_r),
      .i_data(y_crc_in_r),
      .o_crc (cb_crc_next)
  );

  always_ff @(posedge i_clk) begin
    if (y_take && y_kind_r == KIND_DATA) begin
      cb_crc_r <= cb_crc_next;
    end
  end

  always_comb begin
    pack_data = y_data_r;
    if (y_kind_r == KIND_CRC) begin
      pack_data = '0;
      for (int bit_index = 0; bit_index < CB_CRC_W; bit_index++) begin
        pack_data[bit_index] = cb_crc_r[CB_CRC_W-1-bit_index];
      end
    end
  end

  bt_enc_seg_pack #(
      .CHUNK_W(CHUNK_W)
  ) u_pack (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_setup   (job_take),
      .i_zc      (i_job.queued.job.zc),
      .i_col_last(i_job.queued.job.bg2 ? BG2_COL_LAST : BG1_COL_LAST),
      .i_valid   (y_valid_r),
      .o_ready   (pack_ready),
      .i_data    (pack_data),
      .i_count   (y_count_r),
      .o_we      (o_info_we),
      .o_col     (o_info_col),
      .o_wdata   (o_info_wdata),
      .o_done    (pack_done),
      .o_empty   (pack_empty)
  );

`ifndef SYNTHESIS
  push_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_info_push |-> i_info_free)
  else $error("block pushed without a free info buffer");

  write_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_info_we |-> i_info_free)
  else $error("info column written without a free buffer");

  buffer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {RUN, DRAIN, PUSH} && $past(
      state_r inside {RUN, DRAIN, PUSH}
  ) |-> $stable(
      i_info_wbuf
  ))
  else $error("info buffer changed under a block");

  start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_start |-> pack_empty && !x_valid_r && !y_valid_r)
  else $error("block started with bits of the previous block in flight");

  full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tb_take && !i_tb_last |-> i_tb_count == COUNT_W'(BEAT_BYTES))
  else $error("transport-block beat short of 32 bytes before the last");

  full_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_data && !first_chunk_r |-> data_left_r >= K_W'(CHUNK_W))
  else $error("data chunk short of the chunk width after the first");

  last_after_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_push && o_info_rec.last |-> tb_done_r && !in_valid)
  else $error("last record of a job before its bytes were taken");

  quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_job_ready && !o_tb_ready && !o_info_push)
  else $error("handshake offered during reset");

  job_stream_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> !in_valid)
  else $error("job taken with bytes of the previous job queued");
`endif

endmodule
`default_nettype wire
