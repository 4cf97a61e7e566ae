module bt_chk
  import bt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // block accepted by the decoder
    input  logic                    i_start_valid,
    // only the block's code parameters are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  blk_t                    i_start_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    // hard-decision writes
    input  logic                    i_hd_valid,
    input  logic                    i_hd_bank,
    input  logic       [ COL_W-1:0] i_hd_col,
    input  hd_col_t                 i_hd_bits,
    // crc check
    input  logic                    i_crc_req_valid,
    output logic                    o_crc_req_ready,
    input  logic                    i_crc_req_bank,
    output logic                    o_crc_done,
    output logic                    o_crc_ok,
    // block end
    input  logic                    i_end_valid,
    output logic                    o_end_ready,
    // only the identifiers and code parameters are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  blk_t                    i_end_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_end_bank,
    input  logic       [ITER_W-1:0] i_end_iterations,
    input  logic                    i_end_pass,
    input  logic                    i_end_crc_ok,
    input  logic                    i_end_syndrome_ok,
    input  logic                    i_end_check_pass,
    input  logic                    i_end_aborted,
    // abort broadcast
    input  logic                    i_abort_valid,
    input  job_id_t                 i_abort_job,
    // reorder-buffer words
    output logic                    o_rob_valid,
    input  logic                    i_rob_ready,
    output rob_t                    o_rob_slot,
    output logic       [ROBW_W-1:0] o_rob_word,
    output rob_word_t               o_rob_data,
    // completion
    output logic                    o_done_valid,
    input  logic                    i_done_ready,
    output core_done_t              o_done
);

  localparam int unsigned BANK_COLS = MAX_INFO_COLS;
  localparam int unsigned HD_ADDR_W = $clog2(2 * BANK_COLS);
  localparam int unsigned INFO_COL_W = $clog2(BANK_COLS);
  localparam int unsigned WORDS_W = $clog2(ROB_WORDS + 1);
  localparam int unsigned WORD_SHIFT = $clog2(ROB_WORD_W);
  localparam int unsigned CRC_W = 24;
  localparam logic [23:0] POLY_CRC24A = 24'h864CFB;
  localparam logic [23:0] POLY_CRC24B = 24'h800063;
  localparam logic [15:0] POLY_CRC16 = 16'h1021;

  typedef enum logic [1:0] {
    CHK_IDLE,
    CHK_CRC,
    CHK_PACK,
    CHK_DONE
  } chk_state_e;

  typedef enum logic [1:0] {
    KIND_CRC24A,
    KIND_CRC24B,
    KIND_CRC16
  } crc_kind_e;

  // code parameters of the blocks accepted by the decoder and not yet ended, oldest first
  typedef struct packed {
    logic [K_W-1:0]  kp;
    logic [ZC_W-1:0] zc;
    crc_kind_e       kind;
  } code_t;

  code_t                       start_code;
  code_t                       dec_code;
  logic                        code_valid;
  logic                        code_ready;
  // the queue depth follows from the decoder holding at most a running and a next block
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           1:0] code_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // job control
  chk_state_e                  state_r;
  chk_state_e                  state_nxt;
  logic                        take_end;
  logic                        take_crc;
  logic                        bank_r;
  crc_kind_e                   kind_r;
  logic       [       K_W-1:0] start_kp;
  logic       [      ZC_W-1:0] start_zc;
  logic       [   WORDS_W-1:0] start_words;
  logic                        unpack_start_ready;

  // end record
  core_done_t                  done_r;
  logic                        end_abort_r;
  logic                        end_abort_now;
  logic                        end_aborted;
  logic                        held_abort;

  // bank storage
  logic                        hd_read;
  logic       [INFO_COL_W-1:0] hd_read_col;
  logic       [ HD_ADDR_W-1:0] hd_raddr;
  logic       [ HD_ADDR_W-1:0] hd_waddr;
  hd_col_t                     hd_rdata;

  // word stream
  logic                        word_valid;
  logic                        word_ready;
  rob_word_t                   word_data;
  logic                        word_last;
  logic                        word_take;
  logic       [ROB_WORD_W-1:0] crc_data;
  logic       [     CRC_W-1:0] crc_r;
  logic       [     CRC_W-1:0] crc_nxt;
  logic       [          23:0] crc24a_nxt;
  logic       [          23:0] crc24b_nxt;
  logic       [          15:0] crc16_nxt;
  logic                        crc_done_r;
  logic                        crc_ok_r;
  logic       [    ROBW_W-1:0] rob_word_r;

  // the running block's crc parameters are the oldest entry, because blocks end in the order
  // the decoder accepts them
  always_comb begin
    start_code.kp = i_start_blk.task_info.job.kp;
    start_code.zc = i_start_blk.task_info.job.zc;
    if (i_start_blk.task_info.job.c > cb_t'(1)) begin
      start_code.kind = KIND_CRC24B;
    end else if (i_start_blk.task_info.job.crc16) begin
      start_code.kind = KIND_CRC16;
    end else begin
      start_code.kind = KIND_CRC24A;
    end
  end

  bt_fifo #(
      .WIDTH($bits(code_t)),
      .DEPTH(2)
  ) u_codes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_start_valid),
      .o_ready(code_ready),
      .i_data (start_code),
      .o_valid(code_valid),
      .i_ready(take_end),
      .o_data (dec_code),
      .o_count(code_count)
  );

  // bank writes, bank 1 above bank 0
  assign hd_waddr = i_hd_bank ? HD_ADDR_W'(i_hd_col) + HD_ADDR_W'(BANK_COLS) : HD_ADDR_W'(i_hd_col);
  assign hd_raddr = bank_r ? HD_ADDR_W'(hd_read_col) + HD_ADDR_W'(BANK_COLS) : HD_ADDR_W'(hd_read_col);

  bt_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(2 * BANK_COLS)
  ) u_banks (
      .i_clk  (i_clk),
      .i_we   (i_hd_valid),
      .i_waddr(hd_waddr),
      .i_wdata(i_hd_bits),
      .i_re   (hd_read),
      .i_raddr(hd_raddr),
      .o_rdata(hd_rdata)
  );

  // job selection: a block end goes before a crc request
  assign take_end = (state_r == CHK_IDLE) && unpack_start_ready && i_end_valid;
  assign take_crc = (state_r == CHK_IDLE) && unpack_start_ready && !i_end_valid && i_crc_req_valid;
  assign o_end_ready = take_end;
  assign o_crc_req_ready = take_crc;

  // the crc runs over the packed words, whose zeros past bit K' - 1 multiply the stream by a
  // power of x, which leaves a zero remainder zero and a nonzero one nonzero
  always_comb begin
    if (i_end_valid) begin
      start_kp = i_end_blk.task_info.job.kp;
      start_zc = i_end_blk.task_info.job.zc;
    end else begin
      start_kp = dec_code.kp;
      start_zc = dec_code.zc;
    end
    start_words = WORDS_W'((start_kp + K_W'(ROB_WORD_W - 1)) >> WORD_SHIFT);
  end

  // the decoder no longer applies an abort once its end record is offered, so an abort of an
  // ended block is kept here. a block aborted before its end is taken writes no words, and one
  // aborted while it packs still writes them. both report the abort in the done. the done record
  // holds while it is offered, so a later abort is left to the abort masks of bt_disp and bt_out.
  assign end_abort_now = i_abort_valid && i_abort_job == i_end_blk.task_info.job.job;
  assign end_aborted = i_end_aborted || end_abort_r;
  assign held_abort = i_abort_valid && state_r == CHK_PACK && i_abort_job == done_r.job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_abort_r <= 1'b0;
    end else if (take_end) begin
      end_abort_r <= 1'b0;
    end else if (i_end_valid && end_abort_now) begin
      end_abort_r <= 1'b1;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CHK_IDLE: begin
        if (take_end) begin
          state_nxt = end_aborted ? CHK_DONE : CHK_PACK;
        end else if (take_crc) begin
          state_nxt = CHK_CRC;
        end
      end
      CHK_CRC: begin
        if (word_take && word_last) begin
          state_nxt = CHK_IDLE;
        end
      end
      CHK_PACK: begin
        if (word_take && word_last) begin
          state_nxt = CHK_DONE;
        end
      end
      CHK_DONE: begin
        if (i_done_ready) begin
          state_nxt = CHK_IDLE;
        end
      end
      default: state_nxt = CHK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHK_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_end) begin
      bank_r <= i_end_bank;
      done_r.rob <= i_end_blk.rob;
      done_r.core <= i_end_blk.core;
      done_r.buffer <= i_end_blk.buffer;
      done_r.job <= i_end_blk.task_info.job.job;
      done_r.iterations <= i_end_iterations;
      done_r.pass <= i_end_pass && !end_aborted && !end_abort_now;
      done_r.crc_ok <= i_end_crc_ok;
      done_r.syndrome_ok <= i_end_syndrome_ok;
      done_r.check_pass <= i_end_check_pass;
      done_r.aborted <= end_aborted || end_abort_now;
    end else if (take_crc) begin
      bank_r <= i_crc_req_bank;
      kind_r <= dec_code.kind;
    end else if (held_abort) begin
      done_r.pass <= 1'b0;
      done_r.aborted <= 1'b1;
    end
  end

  // column to word conversion
  bt_col_unpack #(
      .LANE_W    (1),
      .COL_LANES (LANES),
      .WORD_LANES(ROB_WORD_W),
      .COLS      (BANK_COLS),
      .LENGTH_W  (K_W),
      .WORDS_W   (WORDS_W),
      .FIFO_DEPTH(6)
  ) u_unpack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (take_end && !end_aborted || take_crc),
      .o_start_ready (unpack_start_ready),
      .i_start_zc    (start_zc),
      .i_start_length(start_kp),
      .i_start_words (start_words),
      .o_col_read    (hd_read),
      .o_col_index   (hd_read_col),
      .i_col_data    (hd_rdata),
      .o_valid       (word_valid),
      .i_ready       (word_ready),
      .o_data        (word_data),
      .o_last        (word_last)
  );

  assign word_ready = (state_r == CHK_CRC) || (state_r == CHK_PACK && i_rob_ready);
  assign word_take  = word_valid && word_ready;

  // crc over the word stream, lane 0 first in time
  always_comb begin
    for (int bit_index = 0; bit_index < ROB_WORD_W; bit_index++) begin
      crc_data[ROB_WORD_W-1-bit_index] = word_data[bit_index];
    end
  end

  bt_crc #(
      .CRC_W (24),
      .POLY  (POLY_CRC24A),
      .DATA_W(ROB_WORD_W)
  ) u_crc24a (
      .i_crc (crc_r),
      .i_data(crc_data),
      .o_crc (crc24a_nxt)
  );

  bt_crc #(
      .CRC_W (24),
      .POLY  (POLY_CRC24B),
      .DATA_W(ROB_WORD_W)
  ) u_crc24b (
      .i_crc (crc_r),
      .i_data(crc_data),
      .o_crc (crc24b_nxt)
  );

  bt_crc #(
      .CRC_W (16),
      .POLY  (POLY_CRC16),
      .DATA_W(ROB_WORD_W)
  ) u_crc16 (
      .i_crc (crc_r[15:0]),
      .i_data(crc_data),
      .o_crc (crc16_nxt)
  );

  always_comb begin
    case (kind_r)
      KIND_CRC24B: crc_nxt = crc24b_nxt;
      KIND_CRC16: crc_nxt = {8'd0, crc16_nxt};
      default: crc_nxt = crc24a_nxt;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (take_crc) begin
      crc_r <= '0;
    end else if (state_r == CHK_CRC && word_take) begin
      crc_r <= crc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_done_r <= 1'b0;
    end else begin
      crc_done_r <= (state_r == CHK_CRC) && word_take && word_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CHK_CRC && word_take && word_last) begin
      crc_ok_r <= (crc_nxt == '0);
    end
  end

  assign o_crc_done = crc_done_r;
  assign o_crc_ok   = crc_ok_r;

  // reorder-buffer words
  always_ff @(posedge i_clk) begin
    if (take_end) begin
      rob_word_r <= '0;
    end else if (state_r == CHK_PACK && word_take) begin
      rob_word_r <= rob_word_r + 1'b1;
    end
  end

  assign o_rob_valid = (state_r == CHK_PACK) && word_valid;
  assign o_rob_slot = done_r.rob;
  assign o_rob_word = rob_word_r;
  assign o_rob_data = word_data;

  // completion after the last word was accepted
  assign o_done_valid = (state_r == CHK_DONE);
  assign o_done = done_r;

`ifndef SYNTHESIS
  code_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> code_ready)
  else $error("more than two blocks accepted by the decoder");

  crc_for_running_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_crc |-> code_valid)
  else $error("crc request with no block in the decoder");

  end_for_running_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_end |-> code_valid)
  else $error("block end with no block in the decoder");

  hd_column_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hd_valid |-> i_hd_col < COL_W'(BANK_COLS))
  else $error("hard decisions written to column %0d", i_hd_col);

  words_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid |-> state_r == CHK_CRC || state_r == CHK_PACK)
  else $error("word left over from a finished job");

  crc_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CHK_CRC |-> kind_r != 2'd3)
  else $error("crc of an unknown kind");

  aborted_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_end && i_end_aborted |-> !i_end_pass)
  else $error("aborted block reported as passed");

  done_aborted_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid && o_done.aborted |-> !o_done.pass)
  else $error("done reports a pass for an aborted block");

  end_held_for_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid && !o_end_ready |=> i_end_valid && $stable(
      i_end_blk.task_info.job.job
  ))
  else $error("block end withdrawn or changed while an abort may be kept for it");

  rob_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rob_valid && !i_rob_ready |=> o_rob_valid && $stable(
      o_rob_data
  ) && $stable(
      o_rob_word
  ))
  else $error("reorder-buffer word changed while stalled");

  done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ))
  else $error("done changed while stalled");
`endif

endmodule
