`default_nettype none
module bt_enc_rm_setup
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_rm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    output logic                    o_ready,
    // verilator lint_off UNUSEDSIGNAL
    // only the rate-matching fields of the record are needed here
    input  enc_blk_t                i_rec,
    // verilator lint_on UNUSEDSIGNAL
    output logic                    o_done,
    input  logic                    i_take,
    output rm_block_t               o_block,
    output rm_row_t   [RM_ROWS-1:0] o_rows
);

  typedef enum logic [2:0] {
    IDLE,
    BOUNDS,
    START,
    DIVIDE,
    REDUCE,
    ROW_STARTS,
    LAST_GAP,
    DONE
  } state_e;

  localparam int unsigned REDUCE_STEPS = 5;
  localparam int unsigned STEP_W = $clog2(REDUCE_STEPS);

  state_e                   state_r;
  state_e                   state_nxt;
  logic      [  STEP_W-1:0] step_r;
  logic      [  STEP_W-1:0] step_nxt;
  logic      [RM_ROW_W-1:0] row_r;
  logic      [RM_ROW_W-1:0] row_nxt;

  // latched block fields
  logic      [     K_W-1:0] kp_r;
  logic      [    ZC_W-1:0] zc_r;
  logic      [RM_POS_W-1:0] filler_r;
  logic      [RM_POS_W-1:0] ncb_r;
  logic      [RM_POS_W-1:0] k0_r;
  logic      [    QM_W-1:0] qm_r;
  logic      [     E_W-1:0] e_r;

  // derived values
  logic      [RM_POS_W-1:0] fill_start_r;
  logic      [RM_POS_W-1:0] fill_end_r;
  logic      [RM_POS_W-1:0] span_r;
  logic      [RM_POS_W-1:0] virtual_r;
  logic      [     E_W-1:0] step_len_r;
  rm_block_t                block_r;
  rm_row_t   [ RM_ROWS-1:0] rows_r;

  logic                     divide_ready;
  logic                     divide_valid;
  logic      [     E_W-1:0] quotient;
  logic      [    QM_W-1:0] remainder;

  logic      [RM_POS_W-1:0] fill_start;
  logic      [RM_POS_W-1:0] fill_end;
  logic      [RM_POS_W-1:0] first_virtual;
  logic      [     E_W-1:0] multiple;
  logic      [  RM_POS_W:0] row_sum;
  logic      [RM_POS_W-1:0] next_virtual;
  logic                     past_filler;
  logic                     has_b;
  rm_row_t                  row_start;
  logic      [RM_POS_W-1:0] stop_r;
  logic      [RM_ROW_W-1:0] stop_row_r;
  logic                     take_stop;

  assign o_ready = (state_r == IDLE);
  assign o_done = (state_r == DONE);
  assign o_block = block_r;
  assign o_rows = rows_r;

  // filler bounds
  assign fill_start = RM_POS_W'(kp_r) - RM_POS_W'({zc_r, 1'b0});
  assign fill_end = fill_start + filler_r;
  assign has_b = (filler_r != '0) && (fill_end_r != ncb_r);

  // first non-filler position at or after k0, as a virtual index
  always_comb begin
    if (k0_r < fill_start_r) begin
      first_virtual = k0_r;
    end else if (k0_r < fill_end_r) begin
      first_virtual = (fill_end_r == ncb_r) ? '0 : fill_start_r;
    end else begin
      first_virtual = k0_r - filler_r;
    end
  end

  // row length modulo the span, largest multiple first
  assign multiple = E_W'(span_r) << (STEP_W'(REDUCE_STEPS - 1) - step_r);

  // row starts, one per cycle
  assign row_sum = {1'b0, virtual_r} + (RM_POS_W + 1)'(step_len_r);
  assign next_virtual = (row_sum >= {1'b0, span_r}) ? RM_POS_W'(row_sum - {1'b0, span_r})
      : RM_POS_W'(row_sum);
  assign past_filler = (virtual_r >= fill_start_r);

  always_comb begin
    row_start.in_b = block_r.has_b && past_filler;
    row_start.pos = past_filler ? virtual_r + filler_r : virtual_r;
    row_start.to_stop = row_start.in_b ? span_r - virtual_r : block_r.stop_a - virtual_r;
  end

  // least distance over the rows in use, a cycle behind the row starts
  assign take_stop = (stop_row_r == '0) || (QM_W'(stop_row_r) < qm_r && stop_r < block_r.first_gap);

  bt_divider #(
      .DIVIDEND_W(E_W),
      .DIVISOR_W (QM_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (state_r == BOUNDS),
      .o_ready    (divide_ready),
      .i_dividend (e_r),
      .i_divisor  (qm_r),
      .o_valid    (divide_valid),
      .i_ready    (state_r == DIVIDE),
      .o_quotient (quotient),
      .o_remainder(remainder)
  );

  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    row_nxt   = row_r;
    case (state_r)
      IDLE: begin
        if (i_start) begin
          state_nxt = i_rec.drop ? DONE : BOUNDS;
        end
      end
      BOUNDS: state_nxt = START;
      START: state_nxt = DIVIDE;
      DIVIDE: begin
        if (divide_valid) begin
          state_nxt = REDUCE;
          step_nxt  = '0;
        end
      end
      REDUCE: begin
        step_nxt = step_r + 1'b1;
        if (step_r == STEP_W'(REDUCE_STEPS - 1)) begin
          state_nxt = ROW_STARTS;
          row_nxt   = '0;
        end
      end
      ROW_STARTS: begin
        row_nxt = row_r + 1'b1;
        if (row_r == RM_ROW_W'(RM_ROWS - 1)) begin
          state_nxt = LAST_GAP;
        end
      end
      LAST_GAP: state_nxt = DONE;
      DONE: begin
        if (i_take) begin
          state_nxt = IDLE;
        end
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      step_r  <= '0;
      row_r   <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
      row_r   <= row_nxt;
    end
  end

  // data registers, loaded step by step
  always_ff @(posedge i_clk) begin
    case (state_r)
      IDLE: begin
        kp_r     <= i_rec.job.kp;
        zc_r     <= i_rec.job.zc;
        filler_r <= RM_POS_W'(i_rec.job.f);
        ncb_r    <= i_rec.job.ncb;
        k0_r     <= i_rec.job.k0;
        qm_r     <= i_rec.job.qm;
        e_r      <= i_rec.e;
      end
      BOUNDS: begin
        fill_start_r <= fill_start;
        fill_end_r   <= fill_end;
        span_r       <= ncb_r - filler_r;
      end
      START: begin
        virtual_r      <= first_virtual;
        block_r.qm     <= qm_r;
        block_r.groups <= groups_for(qm_r);
        block_r.ncb    <= ncb_r;
        block_r.has_b  <= has_b;
        block_r.stop_a <= (filler_r != '0) ? fill_start_r : ncb_r;
        block_r.jump_a <= has_b ? fill_end_r : '0;
        block_r.len_a  <= (filler_r != '0) ? fill_start_r : ncb_r;
        block_r.len_b  <= ncb_r - fill_end_r;
      end
      DIVIDE: begin
        block_r.row_len <= quotient;
        step_len_r      <= quotient;
      end
      REDUCE: begin
        if (step_len_r >= multiple) begin
          step_len_r <= step_len_r - multiple;
        end
      end
      ROW_STARTS: begin
        rows_r[row_r] <= row_start;
        virtual_r     <= next_virtual;
        stop_r        <= row_start.to_stop;
        stop_row_r    <= row_r;
        if (row_r != '0 && take_stop) begin
          block_r.first_gap <= stop_r;
        end
      end
      LAST_GAP: begin
        if (take_stop) begin
          block_r.first_gap <= stop_r;
        end
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); start_when_idle :
  assert property (i_start |-> o_ready)
  else $error("rate-matching setup started while busy");

  take_when_done :
  assert property (i_take |-> o_done)
  else $error("rate-matching setup taken before it finished");

  divider_free :
  assert property (state_r == BOUNDS |-> divide_ready)
  else $error("row-length divider still busy");

  whole_symbols :
  assert property (state_r == DIVIDE && divide_valid |-> remainder == '0)
  else $error("E_r is not a multiple of Qm");

  reduced :
  assert property (state_r == ROW_STARTS |-> step_len_r < E_W'(span_r))
  else $error("row length not reduced below the span");

  row_inside :
  assert property (state_r == ROW_STARTS |-> virtual_r < span_r)
  else $error("row start past the span");
`endif

endmodule
`default_nettype wire
