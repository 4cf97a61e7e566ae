`default_nettype none
module bt_dsched_slot
  import bt_pkg::ITER_W;
  import bt_pkg::NORM_ENTRIES;
  import bt_pkg::UNSAT_W;
  import bt_pkg::norm_t;
  import bt_dec_pkg::alpha_t;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1),
    localparam int unsigned PASS_W  = ITER_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // pack start, and the slot's configuration from the cycle after promotion
    input logic                     i_promote,
    input logic                     i_promote_used,
    input logic                     i_promote_aborted,
    input logic                     i_block_start,
    input logic  [      ITER_W-1:0] i_iter_limit,
    input logic                     i_et_en,
    input logic                     i_adapt_en,
    input norm_t [NORM_ENTRIES-1:0] i_norm,

    // abort of the slot's job, and its end record taken
    input logic i_abort,
    input logic i_ended,

    // datapath results of the slot's lanes
    input logic               i_layer_valid,
    input logic               i_layer_update,
    input logic               i_layer_pass_last,
    input logic [COUNT_W-1:0] i_layer_unsat,
    input logic               i_write_valid,
    input logic               i_write_pass_last,
    input logic               i_write_changed,
    input logic               i_write_update,
    input logic [ PASS_W-1:0] i_layer_pass,

    // role taken at a pass start
    input logic              i_pass_start,
    input logic              i_pass_update,
    input logic              i_pass_check,
    input logic [PASS_W-1:0] i_pass_index,

    // crc check of the slot's bank
    output logic o_crc_want,
    output logic o_crc_bank,
    input  logic i_crc_taken,
    input  logic i_crc_done,
    input  logic i_crc_ok,

    // pass control
    output logic                o_running,
    output logic                o_want_update,
    output logic                o_want_check,
    output logic                o_read_bank,
    output alpha_t              o_alpha      [2],
    output logic                o_event,
    output logic   [PASS_W-1:0] o_event_pass,
    output logic   [ITER_W-1:0] o_remaining,

    // result, valid while o_stopped
    output logic              o_stopped,
    output logic              o_crc_idle,
    output logic              o_bank,
    output logic [ITER_W-1:0] o_iterations,
    output logic              o_pass,
    output logic              o_crc_ok,
    output logic              o_syndrome_ok,
    output logic              o_check_pass,
    output logic              o_aborted
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_STOP
  } state_e;

  typedef logic [UNSAT_W-1:0] unsat_t;

  state_e state_r;
  logic [PASS_W-1:0] limit;
  logic iteration_event;
  logic check_event;

  assign limit = PASS_W'(i_iter_limit);

  // unsatisfied checks and sign changes per pass
  unsat_t unsat_sum;
  unsat_t unsat_acc_r;
  unsat_t unsat_r;
  unsat_t unsat_prev_r;
  logic unsat_ready_r;
  logic alpha_step_r;
  logic [PASS_W-1:0] alpha_pass_r;
  alpha_t alpha_r[2];
  alpha_t alpha_current_r;
  alpha_t alpha_next;
  logic changed_acc_r;
  logic changed_r;
  logic changed_ready_r;
  unsat_t check_acc_r;
  logic check_ready_r;
  logic check_syndrome_ok_r;
  logic check_layer;

  // passes taken so far, update passes and then the check pass
  logic [PASS_W-1:0] taken_r;
  logic [PASS_W-1:0] check_index_r;

  assign unsat_sum = (i_layer_update ? unsat_acc_r : check_acc_r) + UNSAT_W'(i_layer_unsat);
  assign o_alpha = alpha_r;

  // Only the layers of the pass that the slot took as its check pass are counted for it. The
  // passes that it sits out, waiting for a crc, also read its lanes without updating them.
  assign check_layer = i_layer_valid && !i_layer_update && taken_r > limit &&
      i_layer_pass == check_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_promote) begin
      unsat_acc_r <= '0;
      unsat_ready_r <= 1'b0;
      check_acc_r <= '0;
      check_ready_r <= 1'b0;
      changed_acc_r <= 1'b0;
      changed_ready_r <= 1'b0;
      alpha_step_r <= 1'b0;
    end else begin
      alpha_step_r <= 1'b0;
      if (i_layer_valid && i_layer_update) begin
        unsat_acc_r <= i_layer_pass_last ? '0 : unsat_sum;
        if (i_layer_pass_last) begin
          unsat_ready_r <= 1'b1;
          alpha_step_r  <= 1'b1;
        end
      end
      if (check_layer) begin
        check_acc_r <= i_layer_pass_last ? '0 : unsat_sum;
        if (i_layer_pass_last) begin
          check_ready_r <= 1'b1;
        end
      end
      if (i_write_valid) begin
        changed_acc_r <= i_write_pass_last ? 1'b0 : (changed_acc_r || i_write_changed);
        if (i_write_pass_last && i_write_update) begin
          changed_ready_r <= 1'b1;
        end
      end
      if (iteration_event) begin
        unsat_ready_r   <= 1'b0;
        changed_ready_r <= 1'b0;
      end
      if (check_event) begin
        check_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsat_r <= '0;
      check_syndrome_ok_r <= 1'b0;
      changed_r <= 1'b0;
    end else begin
      if (i_layer_valid && i_layer_pass_last) begin
        if (i_layer_update) begin
          unsat_r <= unsat_sum;
        end else if (check_layer) begin
          check_syndrome_ok_r <= unsat_sum == '0;
        end
      end
      if (i_write_valid && i_write_pass_last && i_write_update) begin
        changed_r <= changed_acc_r || i_write_changed;
      end
    end
  end

  // normalization factor of the next iteration, one cycle after its count is known
  always_comb begin
    logic [PASS_W-1:0] entry;
    entry = alpha_pass_r + 1'b1;
    if (entry > PASS_W'(NORM_ENTRIES - 1)) begin
      entry = PASS_W'(NORM_ENTRIES - 1);
    end
    if (!i_adapt_en) begin
      alpha_next = i_norm[entry[$clog2(NORM_ENTRIES)-1:0]];
    end else if (alpha_pass_r != '0 && unsat_r >= unsat_prev_r && alpha_current_r > alpha_t'(1)) begin
      alpha_next = alpha_current_r - 1'b1;
    end else begin
      alpha_next = alpha_current_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_r[0] <= '0;
      alpha_r[1] <= '0;
      alpha_current_r <= '0;
      alpha_pass_r <= '0;
      unsat_prev_r <= '0;
    end else if (i_block_start) begin
      alpha_r[0] <= i_norm[0];
      alpha_current_r <= i_norm[0];
      alpha_pass_r <= '0;
      unsat_prev_r <= '0;
    end else if (alpha_step_r) begin
      alpha_r[!alpha_pass_r[0]] <= alpha_next;
      alpha_current_r <= alpha_next;
      alpha_pass_r <= alpha_pass_r + 1'b1;
      unsat_prev_r <= unsat_r;
    end
  end

  // iteration results in order, with the crc check of clean iterations
  logic clean;
  logic last_iteration;
  logic [PASS_W-1:0] event_pass_r;
  logic [PASS_W-1:0] resolved_r;
  logic crc_req_r;
  logic crc_wait_r;
  logic crc_for_check_r;
  logic [PASS_W-1:0] crc_pass_r;
  logic check_go_r;
  logic finish;
  logic abort;

  // results
  logic result_bank_r;
  logic [ITER_W-1:0] result_iterations_r;
  logic result_pass_r;
  logic result_crc_ok_r;
  logic result_syndrome_ok_r;
  logic result_check_pass_r;
  logic result_aborted_r;

  assign clean = unsat_r == '0 && !changed_r;
  assign last_iteration = event_pass_r == limit - 1'b1;
  assign iteration_event = (state_r == S_RUN) && unsat_ready_r && changed_ready_r && !crc_req_r &&
      !crc_wait_r;
  assign check_event = (state_r == S_RUN) && check_ready_r && check_go_r && !crc_req_r &&
      !crc_wait_r;
  assign abort = i_abort && (state_r == S_RUN || state_r == S_STOP);

  // A pass writes the bank of the slot's iteration two before it, so the slot takes a pass only
  // once that iteration is resolved, and otherwise sits the pass out rather than hold the pack.
  // The check pass does not wait for the last iteration's decision. When that iteration turns
  // out clean, its own bank is checked and the check pass is left unused.
  assign o_running = state_r == S_RUN;
  assign o_want_update = (state_r == S_RUN) && taken_r < limit && taken_r < resolved_r + PASS_W'(2);
  assign o_want_check = (state_r == S_RUN) && taken_r == limit && limit < resolved_r + PASS_W'(2);
  assign o_read_bank = taken_r[0];
  assign o_event = iteration_event;
  assign o_event_pass = event_pass_r;
  assign o_crc_want = crc_req_r;
  assign o_crc_bank = crc_pass_r[0];

  always_comb begin
    finish = 1'b0;
    if (state_r == S_RUN && crc_wait_r && i_crc_done) begin
      finish = crc_for_check_r || (i_crc_ok && i_et_en) || (crc_pass_r == limit - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      crc_req_r <= 1'b0;
      crc_wait_r <= 1'b0;
      check_go_r <= 1'b0;
      resolved_r <= '0;
      event_pass_r <= '0;
      taken_r <= '0;
      check_index_r <= '0;
      result_aborted_r <= 1'b0;
    end else if (i_promote) begin
      // a slot aborted before its pack starts never decodes
      if (!i_promote_used) begin
        state_r <= S_IDLE;
      end else begin
        state_r <= i_promote_aborted ? S_STOP : S_RUN;
      end
      crc_req_r <= 1'b0;
      crc_wait_r <= 1'b0;
      check_go_r <= 1'b0;
      resolved_r <= '0;
      event_pass_r <= '0;
      taken_r <= '0;
      check_index_r <= '0;
      result_aborted_r <= i_promote_used && i_promote_aborted;
    end else begin
      if (i_pass_start && (i_pass_update || i_pass_check)) begin
        taken_r <= taken_r + 1'b1;
      end
      if (i_pass_start && i_pass_check) begin
        check_index_r <= i_pass_index;
      end
      if (iteration_event) begin
        event_pass_r <= event_pass_r + 1'b1;
        if (clean && (i_et_en || last_iteration)) begin
          crc_req_r <= 1'b1;
        end else if (last_iteration) begin
          check_go_r <= 1'b1;
        end else begin
          resolved_r <= event_pass_r + 1'b1;
        end
      end
      if (check_event) begin
        crc_req_r <= 1'b1;
      end
      if (crc_req_r && i_crc_taken) begin
        crc_req_r  <= 1'b0;
        crc_wait_r <= 1'b1;
      end
      if (crc_wait_r && i_crc_done) begin
        crc_wait_r <= 1'b0;
        if (!finish && !crc_for_check_r) begin
          resolved_r <= crc_pass_r + 1'b1;
        end
      end
      if (finish || abort) begin
        state_r <= S_STOP;
      end
      if (abort) begin
        result_aborted_r <= 1'b1;
      end
      if (state_r == S_STOP && i_ended) begin
        state_r <= S_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_for_check_r <= 1'b0;
      crc_pass_r <= '0;
    end else if (check_event) begin
      crc_for_check_r <= 1'b1;
      crc_pass_r <= limit;
    end else if (iteration_event) begin
      crc_for_check_r <= 1'b0;
      crc_pass_r <= event_pass_r;
    end
  end

  // end record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_promote) begin
      result_bank_r <= 1'b0;
      result_iterations_r <= '0;
      result_pass_r <= 1'b0;
      result_crc_ok_r <= 1'b0;
      result_syndrome_ok_r <= 1'b0;
      result_check_pass_r <= 1'b0;
    end else begin
      if (iteration_event) begin
        result_iterations_r <= ITER_W'(event_pass_r + 1'b1);
      end
      if (finish) begin
        result_bank_r <= crc_pass_r[0];
        result_crc_ok_r <= i_crc_ok;
        result_check_pass_r <= crc_for_check_r;
        result_syndrome_ok_r <= crc_for_check_r ? check_syndrome_ok_r : 1'b1;
        result_pass_r <= i_crc_ok && (!crc_for_check_r || check_syndrome_ok_r);
      end
      if (abort) begin
        result_pass_r <= 1'b0;
      end
    end
  end

  // iterations still allowed, for the core's work estimate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_remaining <= '0;
    end else begin
      o_remaining <= (state_r == S_RUN) ? i_iter_limit - result_iterations_r : '0;
    end
  end

  assign o_stopped = state_r == S_STOP;
  assign o_crc_idle = !crc_req_r && !crc_wait_r;
  assign o_bank = result_bank_r;
  assign o_iterations = result_iterations_r;
  assign o_pass = result_pass_r && !result_aborted_r;
  assign o_crc_ok = result_crc_ok_r;
  assign o_syndrome_ok = result_syndrome_ok_r;
  assign o_check_pass = result_check_pass_r;
  assign o_aborted = result_aborted_r;

`ifndef SYNTHESIS
  crc_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_done |-> crc_wait_r)
  else $error("crc result without a request");

  crc_taken_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_taken |-> crc_req_r)
  else $error("crc request taken while none is wanted");

  unsat_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RUN && i_layer_valid && i_layer_update && i_layer_pass_last |-> !unsat_ready_r)
  else $error("iteration count overwritten before its result was used");

  changed_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RUN && i_write_valid && i_write_pass_last && i_write_update |-> !changed_ready_r)
  else $error("iteration sign change overwritten before its result was used");

  no_stale_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_block_start |-> !unsat_ready_r && !changed_ready_r && !check_ready_r)
  else $error("results of the previous pack pending at the pack start");

  limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_block_start && state_r == S_RUN |-> limit != '0)
  else $error("iteration limit of zero");

  role_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_start |-> (!i_pass_update || o_want_update) && (!i_pass_check || o_want_check))
  else $error("pass role taken while the slot does not want it");

  bank_free_of_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_start && (i_pass_update || i_pass_check) && (crc_req_r || crc_wait_r) |->
      o_read_bank != crc_pass_r[0])
  else $error("pass taken into the bank of a crc in progress");

  ended_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ended |-> state_r == S_STOP)
  else $error("end record taken from a slot that has not stopped");
`endif

endmodule
`default_nettype wire
