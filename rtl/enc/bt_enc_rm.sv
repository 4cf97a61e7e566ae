`default_nettype none
module bt_enc_rm
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_rm_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_cb_we,
    input  logic     [    EBUF_W-1:0] i_cb_wbuf,
    input  logic     [ CB_ADDR_W-1:0] i_cb_waddr,
    input  logic     [ CB_WORD_W-1:0] i_cb_wdata,
    input  logic                      i_cb_full,
    input  logic     [    EBUF_W-1:0] i_cb_rbuf,
    input  enc_blk_t                  i_cb_rec,
    input  logic                      i_cb_next_full,
    input  logic     [    EBUF_W-1:0] i_cb_next_buf,
    input  enc_blk_t                  i_cb_next_rec,
    output logic                      o_cb_pop,
    input  logic     [ JOB_SLOTS-1:0] i_aborted,
    output logic                      o_blk_valid,
    input  logic                      i_blk_ready,
    output enc_blk_t                  o_blk,
    output logic                      o_bits_valid,
    input  logic                      i_bits_ready,
    output logic     [   RM_BITS-1:0] o_bits,
    output logic     [RM_COUNT_W-1:0] o_bits_count,
    output logic                      o_bits_last,
    output logic                      o_busy
);

  // each buffer takes a power-of-two slot of the RAM, so the buffer index is the top address bit
  localparam int unsigned CB_SLOT = 2 ** CB_ADDR_W;
  localparam int unsigned STREAM_W = RM_BITS + RM_COUNT_W + 1;

  logic                                                    running_r;
  logic                                                    running_nxt;
  logic                                                    load_r;
  logic                                                    blk_valid_r;
  logic                                                    blk_valid_nxt;
  enc_blk_t                                                blk_r;
  rm_block_t                                               block_r;
  logic      [  RM_ROWS-1:0]                               row_on_r;

  // setup of the next block
  logic                                                    setup_ready;
  logic                                                    setup_start;
  logic                                                    setup_done;
  enc_blk_t                                                setup_rec;
  rm_block_t                                               setup_block;
  rm_row_t   [  RM_ROWS-1:0]                               setup_rows;

  // block start
  logic                                                    start;
  logic                                                    aborted;
  logic                                                    dropped;

  // beats
  logic                                                    beat_valid;
  rm_beat_t                                                beat;
  logic                                                    plan_active;
  logic                                                    take;
  logic                                                    words_ready;
  logic                                                    stream_ready;
  logic      [  RM_ROWS-1:0][          1:0]                count;
  logic      [  RM_ROWS-1:0][RM_WINDOW-1:0][CB_WORD_W-1:0] words;
  logic      [  RM_BITS-1:0]                               packed_bits;
  logic      [ STREAM_W-1:0]                               stream_out;
  logic                                                    finish;

  // circular-buffer RAM
  logic                                                    read_enable;
  logic      [CB_ADDR_W-1:0]                               read_word;
  logic      [CB_WORD_W-1:0]                               read_data;

  bt_ram_1r1w #(
      .WIDTH(CB_WORD_W),
      .DEPTH(ENC_BUFS * CB_SLOT)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_cb_we),
      .i_waddr({i_cb_wbuf, i_cb_waddr}),
      .i_wdata(i_cb_wdata),
      .i_re   (read_enable),
      .i_raddr({i_cb_rbuf, read_word}),
      .o_rdata(read_data)
  );

  // setup runs on the head block when idle, otherwise on the one behind it
  assign setup_rec   = running_r ? i_cb_next_rec : i_cb_rec;
  assign setup_start = setup_ready && (running_r ? i_cb_next_full : i_cb_full);

  bt_enc_rm_setup u_setup (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(setup_start),
      .o_ready(setup_ready),
      .i_rec  (setup_rec),
      .o_done (setup_done),
      .i_take (start),
      .o_block(setup_block),
      .o_rows (setup_rows)
  );

  // a block starts once the previous one has left the output
  assign start   = !running_r && i_cb_full && setup_done && !blk_valid_r && !o_bits_valid;
  assign aborted = i_aborted[i_cb_rec.job.job];
  assign dropped = i_cb_rec.drop || aborted;

  bt_enc_rm_plan u_plan (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (load_r),
      .i_block     (block_r),
      .i_rows      (setup_rows),
      .o_beat_valid(beat_valid),
      .i_beat_take (take),
      .o_beat      (beat),
      .o_active    (plan_active)
  );

  bt_enc_rm_fetch u_fetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (load_r),
      .i_block(block_r),
      .i_rows (setup_rows),
      .i_flush(finish),
      .i_take (take),
      .i_pops (beat.pops),
      .o_re   (read_enable),
      .o_raddr(read_word),
      .i_rdata(read_data),
      .o_count(count),
      .o_words(words)
  );

  // every row holds the words its run needs
  always_comb begin
    words_ready = 1'b1;
    for (int row = 0; row < RM_ROWS; row++) begin
      if (beat.two_words[row] && count[row] < 2'd2) words_ready = 1'b0;
      if (row_on_r[row] && count[row] == 2'd0) words_ready = 1'b0;
    end
  end

  assign take = running_r && beat_valid && words_ready && !blk_valid_r && stream_ready;
  assign finish = take && beat.last;
  assign o_cb_pop = finish || (start && dropped);

  bt_enc_rm_pack u_pack (
      .i_qm   (block_r.qm),
      .i_beat (beat),
      .i_words(words),
      .o_bits (packed_bits)
  );

  bt_reg_slice #(
      .WIDTH(STREAM_W)
  ) u_stream (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .o_ready(stream_ready),
      .i_data ({beat.last, beat.count, packed_bits}),
      .o_valid(o_bits_valid),
      .i_ready(i_bits_ready),
      .o_data (stream_out)
  );

  assign {o_bits_last, o_bits_count, o_bits} = stream_out;

  // block state
  always_comb begin
    running_nxt   = running_r;
    blk_valid_nxt = blk_valid_r;
    if (o_blk_valid && i_blk_ready) begin
      blk_valid_nxt = 1'b0;
    end
    if (finish) begin
      running_nxt = 1'b0;
    end
    if (start) begin
      blk_valid_nxt = 1'b1;
      running_nxt   = !dropped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      load_r      <= 1'b0;
      blk_valid_r <= 1'b0;
    end else begin
      running_r   <= running_nxt;
      load_r      <= start && !dropped;
      blk_valid_r <= blk_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      blk_r      <= i_cb_rec;
      blk_r.drop <= dropped;
      block_r    <= setup_block;
      for (int row = 0; row < RM_ROWS; row++) begin
        row_on_r[row] <= QM_W'(row) < setup_block.qm;
      end
    end
  end

  assign o_blk_valid = blk_valid_r;
  assign o_blk = blk_r;
  assign o_busy = running_r || blk_valid_r || o_bits_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [E_W-1:0] sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      sent_r <= '0;
    end else if (take) begin
      sent_r <= sent_r + E_W'(beat.count);
    end
  end

  blk_held :
  assert property (o_blk_valid && !i_blk_ready |=> o_blk_valid && $stable(o_blk))
  else $error("block record changed before it was taken");

  bits_held :
  assert property (o_bits_valid && !i_bits_ready |=> o_bits_valid && $stable(
      {o_bits, o_bits_count, o_bits_last}
  ))
  else $error("bit beat changed before it was taken");

  pop_owned :
  assert property (o_cb_pop |-> i_cb_full)
  else $error("circular buffer freed while not held");

  beat_size :
  assert property (o_bits_valid |-> o_bits_count != '0 && o_bits_count <= RM_COUNT_W'(RM_BITS))
  else $error("bit beat of %0d bits", o_bits_count);

  whole_block :
  assert property (finish |-> sent_r + E_W'(beat.count) == blk_r.e)
  else $error("block ended after %0d bits of %0d", sent_r + E_W'(beat.count), blk_r.e);

  no_bits_of_dropped :
  assert property (take |-> !blk_r.drop)
  else $error("bits sent for a dropped block");

  planner_follows_block :
  assert property (plan_active |-> running_r)
  else $error("planner active outside a block");

  next_buffer_is_other :
  assert property (i_cb_next_full |-> i_cb_next_buf != i_cb_rbuf)
  else $error("next block in the buffer being read");
`endif

endmodule
`default_nettype wire
