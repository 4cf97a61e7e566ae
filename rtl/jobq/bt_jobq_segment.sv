`default_nettype none
module bt_jobq_segment
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_valid,
    output logic    o_ready,
    input  job_t    i_job,
    input  seg_in_t i_seg,
    input  logic    i_field_err,

    output logic    o_valid,
    input  logic    i_ready,
    output queued_t o_queued
);

  localparam int unsigned B_W = TBS_W + 1;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned E_LIMIT_W = NCB_W + 4;
  localparam int unsigned GP_W = DIVIDEND_W;
  localparam int unsigned K0Q_W = 6;

  localparam logic [B_W-1:0] KCB_BG1 = B_W'(8448);
  localparam logic [B_W-1:0] KCB_BG2 = B_W'(3840);
  localparam logic [B_W-1:0] B_MAX_BG1 = B_W'(MAX_CB * (8448 - 24));
  localparam logic [B_W-1:0] B_MAX_BG2 = B_W'(MAX_CB * (3840 - 24));

  typedef enum logic [4:0] {
    IDLE,
    SIZE,
    DIV_C,
    DIV_KP,
    ZC_MATCH,
    ZC_PICK,
    SIZES,
    NREF,
    DIV_NREF,
    NCB_CHECK,
    K0,
    DIV_K0,
    K0_SCALE,
    GP,
    DIV_GP,
    GP_CHECK,
    DIV_E,
    E_SCALE,
    E_SCALE_QM,
    E_HIGH,
    E_CHECK,
    FINISH
  } state_e;

  state_e                       state_r;
  state_e                       state_nxt;

  job_t                         job_r;
  seg_in_t                      seg_r;
  logic                         err_r;
  logic                         err_nxt;

  logic                         crc16_r;
  logic        [       B_W-1:0] b_r;
  cb_t                          c_r;
  cb_t                          c_nxt;
  logic        [       K_W-1:0] kp_r;
  logic        [       K_W-1:0] kp_nxt;
  logic        [      KB_W-1:0] kb_r;
  logic        [LIFT_COUNT-1:0] fits_r;
  logic        [      ZC_W-1:0] zc_r;
  logic        [     ILS_W-1:0] ils_r;
  lift_shift_t                  shift_r;
  logic        [       K_W-1:0] k_r;
  logic        [     NCB_W-1:0] n_r;
  logic        [       K_W-1:0] f_r;
  logic        [     NCB_W-1:0] ncb_r;
  logic        [     NCB_W-1:0] ncb_nxt;
  logic        [ E_LIMIT_W-1:0] e_limit_r;
  logic        [   HBEAT_W-1:0] harq_beats_r;
  logic        [     K0Q_W-1:0] k0_quotient_r;
  logic        [     NCB_W-1:0] k0_r;
  logic        [    STEP_W-1:0] step_r;
  logic        [      GP_W-1:0] gp_r;
  logic        [      GP_W-1:0] gp_nxt;
  logic        [    STEP_W-1:0] gp_rem_r;
  logic        [    STEP_W-1:0] gp_rem_nxt;
  logic        [      GP_W-1:0] e_quotient_r;
  logic        [      GP_W-1:0] e_quotient_nxt;
  cb_t                          e_rem_r;
  cb_t                          e_rem_nxt;
  logic        [      GP_W+1:0] scaled_r;
  logic        [        GP_W:0] e_lo_r;
  logic        [        GP_W:0] e_hi_r;
  logic        [        GP_W:0] e_max;
  cb_t                          r_split_r;

  // divider
  logic                         div_pending_r;
  logic                         div_pending_nxt;
  logic        [DIVIDEND_W-1:0] div_dividend_r;
  logic        [DIVIDEND_W-1:0] div_dividend_nxt;
  logic        [ DIVISOR_W-1:0] div_divisor_r;
  logic        [ DIVISOR_W-1:0] div_divisor_nxt;
  logic                         div_ready;
  logic                         div_done;
  logic                         div_take;
  logic        [DIVIDEND_W-1:0] quotient;
  logic        [ DIVISOR_W-1:0] remainder;

  logic        [       B_W-1:0] kcb;
  logic        [       B_W-1:0] b_max;
  logic        [       B_W-1:0] b_in;
  logic        [      KB_W-1:0] kb_in;
  logic        [LIFT_COUNT-1:0] fits;
  lift_size_t                   pick_size;
  lift_set_t                    pick_set;
  lift_shift_t                  pick_shift;
  logic                         picked;
  logic        [    STEP_W-1:0] step;
  logic                         step_pow2;
  logic        [           2:0] step_log2;
  logic        [DIVIDEND_W-1:0] k0_dividend;
  logic        [DIVIDEND_W-1:0] k0_dividend_r;
  logic        [DIVIDEND_W-1:0] lbrm_x3_r;
  logic        [     NCB_W+3:0] k0_scaled;
  logic        [      GP_W+1:0] by_layers;
  logic        [        GP_W:0] by_qm;

  assign div_take = div_done && (state_r inside {DIV_C, DIV_KP, DIV_NREF, DIV_K0, DIV_GP, DIV_E});

  bt_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (div_pending_r),
      .o_ready    (div_ready),
      .i_dividend (div_dividend_r),
      .i_divisor  (div_divisor_r),
      .o_valid    (div_done),
      .i_ready    (div_take),
      .o_quotient (quotient),
      .o_remainder(remainder)
  );

  // transport-block crc and size at entry
  assign b_in  = B_W'(i_job.a) + ((i_job.a > TBS_W'(3824)) ? B_W'(24) : B_W'(16));
  assign kcb   = seg_r.bg2 ? KCB_BG2 : KCB_BG1;
  assign b_max = seg_r.bg2 ? B_MAX_BG2 : B_MAX_BG1;

  always_comb begin
    if (!seg_r.bg2) begin
      kb_in = KB_W'(22);
    end else if (b_r > B_W'(640)) begin
      kb_in = KB_W'(10);
    end else if (b_r > B_W'(560)) begin
      kb_in = KB_W'(9);
    end else if (b_r > B_W'(192)) begin
      kb_in = KB_W'(8);
    end else begin
      kb_in = KB_W'(6);
    end
  end

  // lifting size, the smallest with kb * zc >= k'
  always_comb begin
    for (int entry = 0; entry < LIFT_COUNT; entry++) begin
      case (kb_r)
        KB_W'(22): fits[entry] = (K_W'(22 * LIFT_SIZE[entry]) >= kp_r);
        KB_W'(10): fits[entry] = (K_W'(10 * LIFT_SIZE[entry]) >= kp_r);
        KB_W'(9):  fits[entry] = (K_W'(9 * LIFT_SIZE[entry]) >= kp_r);
        KB_W'(8):  fits[entry] = (K_W'(8 * LIFT_SIZE[entry]) >= kp_r);
        default:   fits[entry] = (K_W'(6 * LIFT_SIZE[entry]) >= kp_r);
      endcase
    end
    pick_size = '0;
    pick_set = '0;
    pick_shift = '0;
    picked = 1'b0;
    for (int entry = LIFT_COUNT - 1; entry >= 0; entry--) begin
      if (fits_r[entry]) begin
        pick_size = LIFT_SIZE[entry];
        pick_set = LIFT_SET[entry];
        pick_shift = LIFT_SHIFT[entry];
        picked = 1'b1;
      end
    end
  end

  // rate-matching step nl * qm
  always_comb begin
    case (seg_r.qm)
      4'd1: step = STEP_W'(seg_r.layers);
      4'd2: step = STEP_W'({seg_r.layers, 1'b0});
      4'd4: step = STEP_W'({seg_r.layers, 2'b0});
      4'd6: step = STEP_W'({seg_r.layers, 2'b0}) + STEP_W'({seg_r.layers, 1'b0});
      default: step = {seg_r.layers, 3'b0};
    endcase
    step_pow2 = 1'b1;
    step_log2 = '0;
    case (step)
      STEP_W'(1): step_log2 = 3'd0;
      STEP_W'(2): step_log2 = 3'd1;
      STEP_W'(4): step_log2 = 3'd2;
      STEP_W'(8): step_log2 = 3'd3;
      STEP_W'(16): step_log2 = 3'd4;
      STEP_W'(32): step_log2 = 3'd5;
      default: step_pow2 = 1'b0;
    endcase
  end

  // n * ncb for the redundancy version
  always_comb begin
    case ({
      seg_r.bg2, seg_r.rv
    })
      3'b0_01: k0_dividend = DIVIDEND_W'(17 * ncb_r);
      3'b0_10: k0_dividend = DIVIDEND_W'(33 * ncb_r);
      3'b0_11: k0_dividend = DIVIDEND_W'(56 * ncb_r);
      3'b1_01: k0_dividend = DIVIDEND_W'(13 * ncb_r);
      3'b1_10: k0_dividend = DIVIDEND_W'(25 * ncb_r);
      3'b1_11: k0_dividend = DIVIDEND_W'(43 * ncb_r);
      default: k0_dividend = '0;
    endcase
  end

  // k0 = quotient * zc, with zc split into its set's odd base and a shift
  always_comb begin
    k0_scaled = '0;
    for (int set = 0; set < 8; set++) begin
      if (ils_r == ILS_W'(set)) begin
        k0_scaled = (NCB_W + 4)'(k0_quotient_r * LIFT_BASE[set]);
      end
    end
    k0_scaled = k0_scaled << shift_r;
  end

  // block length scaling by nl and qm
  always_comb begin
    case (seg_r.layers)
      NL_W'(1): by_layers = (GP_W + 2)'(e_quotient_r);
      NL_W'(2): by_layers = (GP_W + 2)'(e_quotient_r) << 1;
      NL_W'(3): by_layers = ((GP_W + 2)'(e_quotient_r) << 1) + (GP_W + 2)'(e_quotient_r);
      default:  by_layers = (GP_W + 2)'(e_quotient_r) << 2;
    endcase
    case (seg_r.qm)
      4'd1: by_qm = (GP_W + 1)'(scaled_r);
      4'd2: by_qm = (GP_W + 1)'(scaled_r << 1);
      4'd4: by_qm = (GP_W + 1)'(scaled_r << 2);
      4'd6: by_qm = (GP_W + 1)'((scaled_r << 2) + (scaled_r << 1));
      default: by_qm = (GP_W + 1)'(scaled_r << 3);
    endcase
  end

  assign e_max = (e_rem_r != '0) ? e_hi_r : e_lo_r;

  // sequence
  always_comb begin
    state_nxt = state_r;
    err_nxt = err_r;
    c_nxt = c_r;
    kp_nxt = kp_r;
    ncb_nxt = ncb_r;
    gp_nxt = gp_r;
    gp_rem_nxt = gp_rem_r;
    e_quotient_nxt = e_quotient_r;
    e_rem_nxt = e_rem_r;
    div_pending_nxt = div_pending_r && !div_ready;
    div_dividend_nxt = div_dividend_r;
    div_divisor_nxt = div_divisor_r;

    case (state_r)
      IDLE: begin
        if (i_valid) begin
          err_nxt   = i_field_err;
          state_nxt = SIZE;
        end
      end

      SIZE: begin
        if (err_r) begin
          state_nxt = FINISH;
        end else if (b_r <= kcb) begin
          c_nxt = cb_t'(1);
          kp_nxt = K_W'(b_r);
          state_nxt = ZC_MATCH;
        end else if (b_r > b_max) begin
          err_nxt   = 1'b1;
          state_nxt = FINISH;
        end else begin
          div_pending_nxt = 1'b1;
          div_dividend_nxt = DIVIDEND_W'(b_r);
          div_divisor_nxt = DIVISOR_W'(kcb - B_W'(24));
          state_nxt = DIV_C;
        end
      end

      DIV_C: begin
        if (div_done) begin
          c_nxt = cb_t'(quotient) + cb_t'(remainder != '0);
          div_pending_nxt = 1'b1;
          div_dividend_nxt = DIVIDEND_W'(b_r);
          div_divisor_nxt = DIVISOR_W'(c_nxt);
          state_nxt = DIV_KP;
        end
      end

      DIV_KP: begin
        if (div_done) begin
          kp_nxt = K_W'(quotient) + K_W'(24);
          if (remainder != '0) begin
            err_nxt   = 1'b1;
            state_nxt = FINISH;
          end else begin
            state_nxt = ZC_MATCH;
          end
        end
      end

      ZC_MATCH: state_nxt = ZC_PICK;

      ZC_PICK: begin
        if (!picked) begin
          err_nxt   = 1'b1;
          state_nxt = FINISH;
        end else begin
          state_nxt = SIZES;
        end
      end

      SIZES: state_nxt = NREF;

      NREF: begin
        if (seg_r.tbs_lbrm == '0 || seg_r.tbs_lbrm[31:24] != '0) begin
          ncb_nxt   = n_r;
          state_nxt = NCB_CHECK;
        end else begin
          div_pending_nxt = 1'b1;
          div_dividend_nxt = lbrm_x3_r;
          div_divisor_nxt = DIVISOR_W'({c_r, 1'b0});
          state_nxt = DIV_NREF;
        end
      end

      DIV_NREF: begin
        if (div_done) begin
          ncb_nxt   = (quotient < DIVIDEND_W'(n_r)) ? NCB_W'(quotient) : n_r;
          state_nxt = NCB_CHECK;
        end
      end

      NCB_CHECK: begin
        if (ncb_r < NCB_W'(k_r) - NCB_W'({zc_r, 1'b0})) begin
          err_nxt   = 1'b1;
          state_nxt = FINISH;
        end else begin
          state_nxt = K0;
        end
      end

      K0: begin
        if (seg_r.rv == 2'd0) begin
          state_nxt = GP;
        end else begin
          div_pending_nxt = 1'b1;
          div_dividend_nxt = k0_dividend_r;
          div_divisor_nxt = n_r;
          state_nxt = DIV_K0;
        end
      end

      DIV_K0: begin
        if (div_done) begin
          state_nxt = K0_SCALE;
        end
      end

      K0_SCALE: state_nxt = GP;

      GP: begin
        if (step_pow2) begin
          gp_nxt = seg_r.g[DIVIDEND_W-1:0] >> step_log2;
          gp_rem_nxt = STEP_W'(seg_r.g[DIVIDEND_W-1:0] & ((DIVIDEND_W'(1) << step_log2) - 1'b1));
          state_nxt = GP_CHECK;
        end else begin
          div_pending_nxt = 1'b1;
          div_dividend_nxt = seg_r.g[DIVIDEND_W-1:0];
          div_divisor_nxt = DIVISOR_W'(step);
          state_nxt = DIV_GP;
        end
      end

      DIV_GP: begin
        if (div_done) begin
          gp_nxt = quotient;
          gp_rem_nxt = STEP_W'(remainder);
          state_nxt = GP_CHECK;
        end
      end

      GP_CHECK: begin
        if (gp_rem_r != '0 || gp_r < GP_W'(c_r)) begin
          err_nxt   = 1'b1;
          state_nxt = FINISH;
        end else if (c_r == cb_t'(1)) begin
          e_quotient_nxt = gp_r;
          e_rem_nxt = '0;
          state_nxt = E_SCALE;
        end else begin
          div_pending_nxt = 1'b1;
          div_dividend_nxt = gp_r;
          div_divisor_nxt = DIVISOR_W'(c_r);
          state_nxt = DIV_E;
        end
      end

      DIV_E: begin
        if (div_done) begin
          e_quotient_nxt = quotient;
          e_rem_nxt = cb_t'(remainder);
          state_nxt = E_SCALE;
        end
      end

      E_SCALE: state_nxt = E_SCALE_QM;

      E_SCALE_QM: state_nxt = E_HIGH;

      E_HIGH: state_nxt = E_CHECK;

      E_CHECK: begin
        if (e_max > (GP_W + 1)'(e_limit_r)) begin
          err_nxt = 1'b1;
        end
        state_nxt = FINISH;
      end

      FINISH: begin
        if (i_ready) begin
          state_nxt = IDLE;
        end
      end

      default: state_nxt = IDLE;
    endcase
  end

  logic [HBEAT_W-1:0] harq_units;
  logic [HBEAT_W-1:0] harq_beats;
  logic [HBEAT_W-1:0] harq_groups_r;

  // storage beats: 64 positions in a beat, 256 in three beats or 128 in one
  always_comb begin
    harq_units = '0;
    case (job_r.harq_fmt)
      HARQ_FMT_6: begin
        harq_units = HBEAT_W'(((NCB_W + 1)'(ncb_r) + (NCB_W + 1)'(255)) >> 8);
        harq_beats = (harq_units << 1) + harq_units;
      end
      HARQ_FMT_4: harq_beats = HBEAT_W'(((NCB_W + 1)'(ncb_r) + (NCB_W + 1)'(127)) >> 7);
      default: harq_beats = HBEAT_W'(((NCB_W + 1)'(ncb_r) + (NCB_W + 1)'(63)) >> 6);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      div_pending_r <= 1'b0;
      err_r <= 1'b0;
      c_r <= '0;
      r_split_r <= '0;
    end else begin
      state_r <= state_nxt;
      div_pending_r <= div_pending_nxt;
      err_r <= err_nxt;
      c_r <= c_nxt;
      if (state_r == E_SCALE) begin
        r_split_r <= c_r - e_rem_r;
      end
    end
  end

  // The job, the sizes, the lengths and the divider operands are data without reset. Each
  // is written in its state before the job reaches FINISH, and block_count_range and
  // lengths_fit check them there.
  always_ff @(posedge i_clk) begin
    kp_r <= kp_nxt;
    ncb_r <= ncb_nxt;
    gp_r <= gp_nxt;
    gp_rem_r <= gp_rem_nxt;
    e_quotient_r <= e_quotient_nxt;
    e_rem_r <= e_rem_nxt;
    div_dividend_r <= div_dividend_nxt;
    div_divisor_r <= div_divisor_nxt;

    if (state_r == IDLE && i_valid) begin
      job_r <= i_job;
      seg_r <= i_seg;
      b_r <= b_in;
      crc16_r <= (i_job.a <= TBS_W'(3824));
    end
    if (state_r == SIZE) begin
      kb_r <= kb_in;
      lbrm_x3_r <= DIVIDEND_W'(seg_r.tbs_lbrm[23:0]) * DIVIDEND_W'(3);
    end
    if (state_r == ZC_MATCH) begin
      fits_r <= fits;
    end
    if (state_r == ZC_PICK) begin
      zc_r <= pick_size;
      ils_r <= pick_set;
      shift_r <= pick_shift;
    end
    if (state_r == SIZES) begin
      k_r <= seg_r.bg2 ? K_W'(10 * zc_r) : K_W'(22 * zc_r);
      n_r <= seg_r.bg2 ? NCB_W'(50 * zc_r) : NCB_W'(66 * zc_r);
      f_r <= (seg_r.bg2 ? K_W'(10 * zc_r) : K_W'(22 * zc_r)) - kp_r;
    end
    if (state_r == NCB_CHECK) begin
      harq_beats_r <= harq_beats;
      harq_groups_r <= HBEAT_W'(((NCB_W + 1)'(ncb_r) + (NCB_W + 1)'(63)) >> 6);
      e_limit_r <= E_LIMIT_W'(ncb_r - NCB_W'(f_r)) << 4;
      k0_r <= '0;
      k0_dividend_r <= k0_dividend;
    end
    if (state_r == DIV_K0 && div_done) begin
      k0_quotient_r <= K0Q_W'(quotient);
    end
    if (state_r == K0_SCALE) begin
      k0_r <= NCB_W'(k0_scaled);
    end
    if (state_r == GP) begin
      step_r <= step;
    end
    if (state_r == E_SCALE) begin
      scaled_r <= by_layers;
    end
    if (state_r == E_SCALE_QM) begin
      e_lo_r <= by_qm;
    end
    if (state_r == E_HIGH) begin
      e_hi_r <= e_lo_r + (GP_W + 1)'(step_r);
    end
  end

  // results; a descriptor-error job keeps only its descriptor fields
  always_comb begin
    o_queued.job = job_r;
    o_queued.job.desc_err = err_r;
    o_queued.job.crc16 = !err_r && crc16_r;
    o_queued.job.c = err_r ? '0 : c_r;
    o_queued.job.kp = err_r ? '0 : kp_r;
    o_queued.job.zc = err_r ? '0 : zc_r;
    o_queued.job.ils = err_r ? '0 : ils_r;
    o_queued.job.kb = err_r ? '0 : kb_r;
    o_queued.job.f = err_r ? '0 : f_r;
    o_queued.job.ncb = err_r ? '0 : ncb_r;
    o_queued.job.k0 = err_r ? '0 : k0_r;
    o_queued.job.e_lo = err_r ? '0 : E_W'(e_lo_r);
    o_queued.job.r_split = err_r ? '0 : r_split_r;
    o_queued.job.harq_beats = err_r ? '0 : harq_beats_r;
    o_queued.job.harq_groups = err_r ? '0 : harq_groups_r;
    o_queued.job.harq_fmt = err_r ? HARQ_FMT_8 : job_r.harq_fmt;
    o_queued.job.harq_scale = err_r ? '0 : job_r.harq_scale;
    o_queued.e_hi = err_r ? '0 : E_W'(e_hi_r);
  end

  assign o_ready = (state_r == IDLE);
  assign o_valid = (state_r == FINISH);

`ifndef SYNTHESIS
  divider_free_when_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_pending_r |-> div_ready)
  else $error("segmentation divider busy when a division is issued");

  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_queued
  ))
  else $error("segmented job changed while stalled");

  block_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !err_r |-> c_r >= cb_t'(1) && c_r <= cb_t'(MAX_CB) && r_split_r >= cb_t'(1))
  else $error("block count out of range");

  lengths_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !err_r |-> e_max <= (GP_W + 1)'(e_limit_r) && e_lo_r != '0
      && ncb_r > NCB_W'(f_r) && k0_r < ncb_r)
  else $error("segmented lengths out of range");
`endif

endmodule
`default_nettype wire
