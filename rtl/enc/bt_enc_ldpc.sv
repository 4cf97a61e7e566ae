`default_nettype none
module bt_enc_ldpc
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // info buffer writes from the segmenter
    input logic                  i_info_we,
    input logic [    EBUF_W-1:0] i_info_wbuf,
    input logic [INFO_COL_W-1:0] i_info_col,
    input logic [     LANES-1:0] i_info_wdata,

    // info buffer hand-over
    input  logic                  i_info_full,
    input  logic     [EBUF_W-1:0] i_info_rbuf,
    input  enc_blk_t              i_info_rec,
    output logic                  o_info_pop,

    input logic [JOB_SLOTS-1:0] i_aborted,

    // circular-buffer hand-over and writes
    input  logic                     i_cb_free,
    input  logic     [   EBUF_W-1:0] i_cb_wbuf,
    output logic                     o_cb_we,
    output logic     [CB_ADDR_W-1:0] o_cb_waddr,
    output logic     [CB_WORD_W-1:0] o_cb_wdata,
    output logic                     o_cb_push,
    output enc_blk_t                 o_cb_rec,

    output logic o_busy
);

  localparam int unsigned INFO_DEPTH = ENC_BUFS * 2 ** INFO_COL_W;
  localparam int unsigned INFO_ADDR_W = EBUF_W + INFO_COL_W;
  localparam int unsigned COLUMN_W = bt_bg_pkg::BG_COLUMN_W;

  typedef logic [LANES-1:0] lanes_t;

  typedef enum logic [1:0] {
    IDLE = 2'd0,
    DROP = 2'd1,
    RUN  = 2'd2
  } state_e;

  // block control
  state_e                        state_r;
  state_e                        state_nxt;
  enc_blk_t                      rec_r;
  logic                          bg2_r;
  logic        [      ILS_W-1:0] ils_r;
  logic        [       ZC_W-1:0] zc_r;
  lanes_t                        lane_mask_r;
  logic        [   COLUMN_W-1:0] info_cols_r;
  logic                          go;
  logic                          dropped;
  logic                          start;
  logic                          popped_r;
  logic                          finish;

  // issue
  logic                          issue_valid;
  step_tag_t                     issue_tag;
  logic        [       ZC_W-1:0] issue_down;
  logic        [       ZC_W-1:0] issue_up;
  logic                          issue_reads_info;
  logic                          issue_reads_core;
  logic                          issue_needs_credit;
  logic                          issue_ok;
  logic                          take;
  logic                          info_re;
  logic        [INFO_ADDR_W-1:0] info_raddr;
  lanes_t                        info_rdata;
  logic        [   CREDIT_W-1:0] credits_r;
  logic                          core_done_r;

  // shifter stages
  logic                          x1_valid_r;
  result_tag_t                   x1_tag_r;
  logic                          x1_capture_r;
  logic                          x1_reads_info_r;
  logic        [ CORE_ROW_W-1:0] x1_core_r;
  logic        [       ZC_W-1:0] x1_down_r;
  logic        [       ZC_W-1:0] x1_up_r;
  logic                          x2_valid_r;
  result_tag_t                   x2_tag_r;
  logic                          x3_valid_r;
  result_tag_t                   x3_tag_r;
  lanes_t                        info_column;
  lanes_t                        shift_in;
  lanes_t                        shifted;

  // core rows, then core parity, and the extension row in progress
  lanes_t      [  CORE_ROWS-1:0] core_r;
  lanes_t                        core_sum;
  lanes_t                        ext_r;
  lanes_t                        ext_sum;

  // columns to the circular buffer
  logic                          queue_push;
  lanes_t                        queue_in;
  logic                          queue_ready;
  logic                          queue_valid;
  logic                          queue_pop;
  lanes_t                        queue_out;
  logic        [   CREDIT_W-1:0] queue_count;
  logic        [ CODE_COL_W-1:0] write_col_r;
  logic        [ CODE_COL_W-1:0] code_cols;
  logic        [ CODE_COL_W-1:0] core_col_r;
  logic                          write_from_core;
  logic        [ CORE_ROW_W-1:0] write_core;
  logic                          pack_valid;
  logic                          pack_ready;
  lanes_t                        pack_column;
  logic                          pack_done;

  // block start
  assign go = state_r == IDLE && i_info_full && i_cb_free;
  assign dropped = i_info_rec.drop || i_aborted[i_info_rec.job.job];
  assign start = go && !dropped;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: begin
        if (go) begin
          state_nxt = dropped ? DROP : RUN;
        end
      end
      DROP: state_nxt = IDLE;
      RUN: begin
        if (finish) begin
          state_nxt = IDLE;
        end
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      bg2_r <= 1'b0;
      ils_r <= '0;
      zc_r <= ZC_W'(2);
      info_cols_r <= '0;
      core_col_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (go) begin
        bg2_r <= i_info_rec.job.bg2;
        ils_r <= i_info_rec.job.ils;
        zc_r <= i_info_rec.job.zc;
        info_cols_r <= i_info_rec.job.bg2 ? COLUMN_W'(BG2_INFO_COLS) : COLUMN_W'(BG1_INFO_COLS);
        core_col_r <= i_info_rec.job.bg2 ? CODE_COL_W'(BG2_INFO_COLS - 2) :
            CODE_COL_W'(BG1_INFO_COLS - 2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      rec_r <= i_info_rec;
      rec_r.drop <= dropped;
      for (int unsigned z = 0; z < LANES; z++) begin
        lane_mask_r[z] <= (ZC_W + 1)'(z) < {1'b0, i_info_rec.job.zc};
      end
    end
  end

  // hand-over
  assign finish = state_r == RUN && popped_r && pack_done;
  assign o_info_pop = state_r == DROP || (take && issue_tag.final_step);
  assign o_cb_push = state_r == DROP || finish;
  assign o_cb_rec = rec_r;
  assign o_busy = state_r != IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_r <= 1'b0;
    end else if (start) begin
      popped_r <= 1'b0;
    end else if (o_info_pop) begin
      popped_r <= 1'b1;
    end
  end

  // step list, set select and shift reduction
  bt_enc_ldpc_front u_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .i_bg2  (bg2_r),
      .i_ils  (ils_r),
      .i_zc   (zc_r),
      .o_valid(issue_valid),
      .o_tag  (issue_tag),
      .o_down (issue_down),
      .o_up   (issue_up),
      .i_take (take)
  );

  // issue checks
  assign issue_reads_info = issue_tag.kind == STEP_CORE ||
      (issue_tag.kind == STEP_EXT && issue_tag.column < info_cols_r);
  assign issue_reads_core = issue_tag.kind == STEP_EXT && !issue_reads_info;
  assign issue_needs_credit = issue_tag.capture || (issue_tag.kind == STEP_EXT && issue_tag.last);

  // The solve waits for the last core step to leave the shifter, and a step on a parity
  // column waits for the solve. Only the first step of each kind ever waits.
  always_comb begin
    issue_ok = 1'b1;
    if ((issue_tag.kind == STEP_PARITY_A || issue_tag.kind == STEP_PARITY_0) &&
        ((x1_valid_r && x1_tag_r.kind == STEP_CORE) || (x2_valid_r && x2_tag_r.kind == STEP_CORE))) begin
      issue_ok = 1'b0;
    end
    if (issue_reads_core && !core_done_r && !(x3_valid_r && x3_tag_r.kind == STEP_PARITY_0)) begin
      issue_ok = 1'b0;
    end
    if (issue_needs_credit && credits_r == '0) begin
      issue_ok = 1'b0;
    end
  end

  assign take = issue_valid && issue_ok;
  assign info_re = take && issue_reads_info;
  assign info_raddr = {i_info_rbuf, issue_tag.column[INFO_COL_W-1:0]};

  // info buffers
  bt_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(INFO_DEPTH)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_we   (i_info_we),
      .i_waddr({i_info_wbuf, i_info_col}),
      .i_wdata(i_info_wdata),
      .i_re   (info_re),
      .i_raddr(info_raddr),
      .o_rdata(info_rdata)
  );

  // shifter input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
      x2_valid_r <= 1'b0;
      x3_valid_r <= 1'b0;
    end else begin
      x1_valid_r <= take;
      x2_valid_r <= x1_valid_r;
      x3_valid_r <= x2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    x1_tag_r.kind <= issue_tag.kind;
    x1_tag_r.row <= issue_tag.row;
    x1_tag_r.first <= issue_tag.first;
    x1_tag_r.last <= issue_tag.last;
    x1_capture_r <= issue_tag.capture;
    x1_reads_info_r <= issue_reads_info;
    x1_core_r <= CORE_ROW_W'(issue_tag.column - info_cols_r);
    x1_down_r <= issue_down;
    x1_up_r <= issue_up;
    x2_tag_r <= x1_tag_r;
    x3_tag_r <= x2_tag_r;
  end

  assign info_column = info_rdata & lane_mask_r;
  assign core_sum = core_r[0] ^ core_r[1] ^ core_r[2] ^ core_r[3];

  always_comb begin
    if (x1_tag_r.kind == STEP_PARITY_A || x1_tag_r.kind == STEP_PARITY_0) begin
      shift_in = core_sum;
    end else if (x1_reads_info_r) begin
      shift_in = info_column;
    end else begin
      shift_in = core_r[x1_core_r];
    end
  end

  bt_dpath_seg_shift #(
      .LANES(LANES),
      .WIDTH(1),
      .SLOTS(1)
  ) u_shift (
      .i_clk      (i_clk),
      .i_data     (shift_in),
      .i_down     (x1_down_r),
      .i_up       (x1_up_r),
      .i_zc       (zc_r),
      .i_slots_log('0),
      .o_data     (shifted)
  );

  // Core rows hold their sums until the solve turns them into the core parity. The pass
  // for P^(a-b) writes columns 1 to 3 from the sums, and the pass for P^-b then column 0.
  always_ff @(posedge i_clk) begin
    if (x3_valid_r) begin
      case (x3_tag_r.kind)
        STEP_CORE: begin
          core_r[x3_tag_r.row] <= x3_tag_r.first ? shifted : core_r[x3_tag_r.row] ^ shifted;
        end
        STEP_PARITY_A: begin
          core_r[1] <= core_r[0] ^ shifted;
          core_r[2] <= bg2_r ? core_r[0] ^ core_r[1] ^ shifted : core_r[2] ^ core_r[3] ^ shifted;
          core_r[3] <= core_r[3] ^ shifted;
        end
        STEP_PARITY_0: core_r[0] <= shifted;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_done_r <= 1'b0;
    end else if (start) begin
      core_done_r <= 1'b0;
    end else if (x3_valid_r && x3_tag_r.kind == STEP_PARITY_0) begin
      core_done_r <= 1'b1;
    end
  end

  // extension rows
  assign ext_sum = x3_tag_r.first ? shifted : ext_r ^ shifted;

  always_ff @(posedge i_clk) begin
    if (x3_valid_r && x3_tag_r.kind == STEP_EXT) begin
      ext_r <= ext_sum;
    end
  end

  // Info columns join the queue from the read for their first core step, and extension
  // columns when their row ends. Every push holds a credit taken at issue.
  assign queue_push = (x1_valid_r && x1_capture_r) ||
      (x3_valid_r && x3_tag_r.kind == STEP_EXT && x3_tag_r.last);
  assign queue_in = (x1_valid_r && x1_capture_r) ? info_column : ext_sum;

  bt_fifo #(
      .WIDTH(LANES),
      .DEPTH(COLUMN_QUEUE)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (queue_in),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_W'(COLUMN_QUEUE);
    end else begin
      credits_r <= credits_r - CREDIT_W'(take && issue_needs_credit) + CREDIT_W'(queue_pop);
    end
  end

  // columns in position order: info, core parity, extension
  assign code_cols = bg2_r ? CODE_COL_W'(BG2_CODE_COLS) : CODE_COL_W'(BG1_CODE_COLS);
  assign write_from_core = write_col_r >= core_col_r &&
      write_col_r < core_col_r + CODE_COL_W'(CORE_ROWS);
  assign write_core = CORE_ROW_W'(write_col_r - core_col_r);
  assign pack_valid = write_from_core ? core_done_r : queue_valid;
  assign pack_column = write_from_core ? core_r[write_core] : queue_out;
  assign queue_pop = pack_valid && pack_ready && !write_from_core;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_col_r <= '0;
    end else if (start) begin
      write_col_r <= '0;
    end else if (pack_valid && pack_ready) begin
      write_col_r <= write_col_r + 1'b1;
    end
  end

  bt_enc_ldpc_pack u_pack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (start),
      .i_zc     (zc_r),
      .i_columns(code_cols),
      .i_valid  (pack_valid),
      .o_ready  (pack_ready),
      .i_column (pack_column),
      .o_we     (o_cb_we),
      .o_waddr  (o_cb_waddr),
      .o_wdata  (o_cb_wdata),
      .o_done   (pack_done)
  );

`ifndef SYNTHESIS
  pop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_info_pop |-> i_info_full)
  else $error("info buffer popped while empty");

  push_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cb_push |-> i_cb_free)
  else $error("circular buffer pushed while not free");

  write_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cb_we |-> i_cb_free && state_r == RUN)
  else $error("circular buffer written while not owned");

  buffer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == RUN |-> $stable(
      i_cb_wbuf
  ) && (popped_r || $stable(
      i_info_rbuf
  )))
  else $error("buffer changed under a running block");

  queue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> queue_ready)
  else $error("column queue overflow");

  one_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((x1_valid_r && x1_capture_r) && (x3_valid_r && x3_tag_r.kind == STEP_EXT && x3_tag_r.last)))
  else $error("capture and extension column pushed in one cycle");

  credits_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credits_r <= CREDIT_W'(COLUMN_QUEUE) - queue_count)
  else $error("column queue credits lost");

  lifting_size_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> i_info_rec.job.zc >= ZC_W'(2) && i_info_rec.job.zc <= ZC_W'(ZC_MAX))
  else $error("lifting size %0d out of range", i_info_rec.job.zc);

  steps_only_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == RUN)
  else $error("step issued outside a block");
`endif

endmodule
`default_nettype wire
