`default_nettype none
module bt_rrec_setup
  import bt_pkg::*;
  import bt_rrec_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_blk_valid,
    output logic         o_blk_ready,
    input  rrec_blk_t    i_blk,
    output logic         o_valid,
    output rrec_params_t o_params,
    output logic         o_intake_valid,
    input  logic         i_intake_take,
    input  logic         i_take
);

  localparam int unsigned REDUCE_STEPS = 5;
  localparam int unsigned STEP_W = $clog2(E_W);
  localparam int unsigned MOD_W = E_W + 1;
  localparam int unsigned REM_W = QM_W - 1;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_DIVIDE,
    SETUP_REDUCE,
    SETUP_ROWS,
    SETUP_DONE
  } setup_state_e;

  setup_state_e state_r;
  setup_state_e state_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic [BIT_ROW_W-1:0] row_r;
  logic [BIT_ROW_W-1:0] row_nxt;
  logic intake_taken_r;
  logic intake_taken_nxt;

  logic [QM_W-1:0] qm_r;
  logic [NCB_W-1:0] k0_r;
  logic [K_W-1:0] f_r;
  logic [NCB_W-1:0] filler_start_r;
  logic [NCB_W-1:0] filler_end_r;
  logic [NCB_W-1:0] span_r;
  logic [HBEAT_W-1:0] beats_r;
  logic [RUN_W-1:0] last_symbols_r;
  logic [E_W-1:0] quotient_r;
  logic [REM_W-1:0] remainder_r;
  logic [MOD_W-1:0] row_step_r;
  logic [MOD_W-1:0] modulus_r;
  logic [NCB_W-1:0] previous_r;
  logic [QM_MAX-1:0][NCB_W-1:0] row_start_r;

  logic [NCB_W:0] ncb_rounded;
  logic [QM_W-1:0] partial;
  logic quotient_bit;
  logic [NCB_W-1:0] first_virtual;
  logic [NCB_W:0] next_start;
  logic [NCB_W-1:0] row_value;
  logic capture;

  assign capture = (state_r == SETUP_IDLE) && i_blk_valid;
  assign o_blk_ready = (state_r == SETUP_IDLE);
  assign o_valid = (state_r == SETUP_DONE);
  assign o_intake_valid = o_valid && !intake_taken_r;

  assign ncb_rounded = {1'b0, i_blk.ncb} + (NCB_W + 1)'(POS_PER_BEAT - 1);

  // one quotient bit per cycle of e / qm
  assign partial = {remainder_r, quotient_r[E_W-1]};
  assign quotient_bit = (partial >= qm_r);

  // virtual index of the first non-filler position at or after k0
  always_comb begin
    if (k0_r < filler_start_r) begin
      first_virtual = k0_r;
    end else if (k0_r < filler_end_r) begin
      first_virtual = filler_start_r;
    end else begin
      first_virtual = k0_r - NCB_W'(f_r);
    end
    if (first_virtual >= span_r) begin
      first_virtual = first_virtual - span_r;
    end
  end

  // row i starts i * (e / qm) symbols later, modulo span
  assign next_start = {1'b0, previous_r} + row_step_r[NCB_W:0];
  assign row_value = (row_r == '0) ? first_virtual :
                     (next_start >= {1'b0, span_r}) ? NCB_W'(next_start - {1'b0, span_r}) :
                     next_start[NCB_W-1:0];

  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    row_nxt = row_r;
    intake_taken_nxt = intake_taken_r;
    case (state_r)
      SETUP_IDLE: begin
        if (i_blk_valid) begin
          state_nxt = SETUP_DIVIDE;
          step_nxt  = STEP_W'(E_W - 1);
        end
      end
      SETUP_DIVIDE: begin
        step_nxt = step_r - 1'b1;
        if (step_r == '0) begin
          state_nxt = SETUP_REDUCE;
          step_nxt  = STEP_W'(REDUCE_STEPS - 1);
        end
      end
      SETUP_REDUCE: begin
        step_nxt = step_r - 1'b1;
        if (step_r == '0) begin
          state_nxt = SETUP_ROWS;
          row_nxt   = '0;
        end
      end
      SETUP_ROWS: begin
        row_nxt = row_r + 1'b1;
        if ({1'b0, row_r} == qm_r - 1'b1) begin
          state_nxt = SETUP_DONE;
        end
      end
      SETUP_DONE: begin
        if (i_intake_take) begin
          intake_taken_nxt = 1'b1;
        end
        if (i_take) begin
          state_nxt = SETUP_IDLE;
          intake_taken_nxt = 1'b0;
        end
      end
      default: state_nxt = SETUP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SETUP_IDLE;
      step_r <= '0;
      row_r <= '0;
      intake_taken_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      row_r <= row_nxt;
      intake_taken_r <= intake_taken_nxt;
    end
  end

  // block fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qm_r <= '0;
      k0_r <= '0;
      f_r <= '0;
      filler_start_r <= '0;
      filler_end_r <= '0;
      span_r <= '0;
      beats_r <= '0;
    end else if (capture) begin
      qm_r <= i_blk.qm;
      k0_r <= i_blk.k0;
      f_r <= i_blk.f;
      filler_start_r <= NCB_W'(i_blk.kp) - NCB_W'({i_blk.zc, 1'b0});
      filler_end_r <= NCB_W'(i_blk.kp) - NCB_W'({i_blk.zc, 1'b0}) + NCB_W'(i_blk.f);
      span_r <= i_blk.ncb - NCB_W'(i_blk.f);
      beats_r <= HBEAT_W'(ncb_rounded >> $clog2(POS_PER_BEAT));
    end
  end

  // division, reduction and row starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quotient_r <= '0;
      remainder_r <= '0;
      row_step_r <= '0;
      modulus_r <= '0;
      last_symbols_r <= '0;
      row_start_r <= '0;
      previous_r <= '0;
    end else begin
      case (state_r)
        SETUP_IDLE: begin
          quotient_r  <= i_blk.e;
          remainder_r <= '0;
        end
        SETUP_DIVIDE: begin
          quotient_r  <= {quotient_r[E_W-2:0], quotient_bit};
          remainder_r <= quotient_bit ? REM_W'(partial - qm_r) : partial[REM_W-1:0];
          if (step_r == '0) begin
            row_step_r <= {1'b0, quotient_r[E_W-2:0], quotient_bit};
            modulus_r <= MOD_W'({span_r, 4'b0000});
            last_symbols_r <= {quotient_r[LANE_W-2:0], quotient_bit} == '0 ?
              RUN_W'(LLR_PER_BEAT) : RUN_W'({quotient_r[LANE_W-2:0], quotient_bit});
          end
        end
        SETUP_REDUCE: begin
          if (row_step_r >= modulus_r) begin
            row_step_r <= row_step_r - modulus_r;
          end
          modulus_r <= modulus_r >> 1;
        end
        SETUP_ROWS: begin
          row_start_r[row_r] <= row_value;
          previous_r <= row_value;
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    o_params.qm = qm_r;
    o_params.last_symbols = last_symbols_r;
    o_params.filler_start = filler_start_r;
    o_params.filler_end = filler_end_r;
    o_params.f = f_r;
    o_params.span = span_r;
    o_params.beats = beats_r;
    o_params.row_start = row_start_r;
  end

`ifndef SYNTHESIS

  qm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture |-> i_blk.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8})
  else $error("modulation order %0d not supported", i_blk.qm);

  e_multiple_of_qm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SETUP_DIVIDE && step_r == '0 |=> remainder_r == '0)
  else $error("e is not a multiple of qm");

  repetition_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SETUP_ROWS |-> row_step_r < MOD_W'(span_r))
  else $error("e / qm exceeds 16 times the non-filler span");

  buffer_holds_filler :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SETUP_DIVIDE |-> filler_end_r <= span_r + NCB_W'(f_r) && span_r > '0)
  else $error("filler not inside the circular buffer");

  take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_take || i_intake_take) |-> state_r == SETUP_DONE)
  else $error("parameters taken before they are ready");

  intake_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> intake_taken_r || i_intake_take)
  else $error("placement started a block before its intake");
`endif

endmodule
`default_nettype wire
