module bt_dsched_ctrl
  import bt_pkg::ILS_W, bt_pkg::ITER_W, bt_pkg::KB_W, bt_pkg::NORM_ENTRIES, bt_pkg::UNSAT_W, bt_pkg::blk_t, bt_pkg::job_id_t, bt_pkg::norm_t;
  import bt_dec_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1),
    localparam int unsigned PASS_W  = ITER_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // block start
    input  logic i_start_valid,
    output logic o_start_ready,
    input  blk_t i_start,

    // abort
    input logic    i_abort_valid,
    input job_id_t i_abort_job,

    // block end
    output logic     o_end_valid,
    input  logic     i_end_ready,
    output dec_end_t o_end,

    // crc check of a hard-decision bank
    output logic o_crc_req_valid,
    input  logic i_crc_req_ready,
    output logic o_crc_req_bank,
    input  logic i_crc_done,
    input  logic i_crc_ok,

    // shift table fill for the next block
    output logic               o_fill_start,
    output logic               o_fill_bg2,
    output logic   [ILS_W-1:0] o_fill_ils,
    output shift_t             o_fill_zc,
    output logic               o_fill_half,
    input  logic               i_fill_done,

    // current block
    output logic              o_block_start,
    output logic              o_bg2,
    output shift_t            o_zc,
    output logic   [KB_W-1:0] o_kb,
    output logic              o_buffer,
    output logic              o_half,
    output alpha_t            o_alpha      [2],

    // pass control
    output logic [PASS_W-1:0] o_iter_allowed,
    output logic              o_check_go,
    output logic              o_stop,
    input  logic              i_quiet,
    input  logic              i_dpath_busy,

    // datapath results
    input logic               i_layer_valid,
    input logic               i_layer_update,
    input logic               i_layer_pass_last,
    input logic [COUNT_W-1:0] i_layer_unsat,
    input logic               i_write_valid,
    input logic               i_write_pass_last,
    input logic               i_write_changed,

    output logic o_busy,
    output logic o_iter_pulse
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_DRAIN,
    S_END
  } state_e;

  typedef logic [UNSAT_W-1:0] unsat_t;

  state_e state_r;
  logic   iteration_event;
  logic   check_event;

  // next block, accepted early so that its shift values are ready in time
  logic   next_valid_r;
  blk_t   next_blk_r;
  logic   next_abort_r;
  logic   fill_started_r;
  logic   fill_half_r;
  logic   held_abort_r;
  logic   accept;
  logic   promote;
  logic   next_aborted;

  assign o_start_ready = !next_valid_r;
  assign accept = i_start_valid && o_start_ready;
  assign promote = (state_r == S_IDLE) && next_valid_r && fill_started_r && i_fill_done;

  // An abort in the promotion cycle itself is taken here, because the running state only
  // matches aborts against the block it already holds.
  assign next_aborted = next_abort_r
      || (next_valid_r && i_abort_valid && i_abort_job == next_blk_r.task_info.job.job);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_abort_r <= 1'b0;
      fill_started_r <= 1'b0;
      fill_half_r <= 1'b0;
      held_abort_r <= 1'b0;
    end else begin
      if (accept) begin
        next_valid_r <= 1'b1;
        next_abort_r <= held_abort_r || (i_abort_valid && i_abort_job == i_start.task_info.job.job);
        fill_started_r <= 1'b0;
        held_abort_r <= 1'b0;
      end else if (i_abort_valid && i_start_valid && i_abort_job == i_start.task_info.job.job) begin
        held_abort_r <= 1'b1;
      end
      if (next_valid_r && i_abort_valid && i_abort_job == next_blk_r.task_info.job.job) begin
        next_abort_r <= 1'b1;
      end
      if (o_fill_start) begin
        fill_started_r <= 1'b1;
      end
      if (promote) begin
        next_valid_r <= 1'b0;
        fill_half_r  <= !fill_half_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_blk_r <= '0;
    end else if (accept) begin
      next_blk_r <= i_start;
    end
  end

  assign o_fill_start = next_valid_r && !fill_started_r && i_fill_done;
  assign o_fill_bg2 = next_blk_r.task_info.job.bg2;
  assign o_fill_ils = next_blk_r.task_info.job.ils;
  assign o_fill_zc = next_blk_r.task_info.job.zc;
  assign o_fill_half = fill_half_r;

  // current block
  blk_t block_r;
  logic half_r;
  logic [PASS_W-1:0] limit;
  logic et_en;
  logic adapt_en;
  norm_t [NORM_ENTRIES-1:0] norm;
  job_id_t job_id;

  assign limit = PASS_W'(block_r.task_info.job.iter_limit);
  assign et_en = block_r.task_info.job.et_en;
  assign adapt_en = block_r.task_info.job.adapt_en;
  assign norm = block_r.task_info.job.norm;
  assign job_id = block_r.task_info.job.job;
  assign o_bg2 = block_r.task_info.job.bg2;
  assign o_zc = block_r.task_info.job.zc;
  assign o_kb = block_r.task_info.job.kb;
  assign o_buffer = block_r.buffer;
  assign o_half = half_r;
  // the block starts one cycle after promotion, once its fields are registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_block_start <= 1'b0;
    end else begin
      o_block_start <= promote && !next_aborted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
      half_r  <= 1'b0;
    end else if (promote) begin
      block_r <= next_blk_r;
      half_r  <= fill_half_r;
    end
  end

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

  assign unsat_sum = (i_layer_update ? unsat_acc_r : check_acc_r) + UNSAT_W'(i_layer_unsat);
  assign o_alpha   = alpha_r;

  // A pass of a stopped block can complete while it drains, and its results must not reach the
  // next block, which runs from the cycle after promotion. They are cleared at promotion.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || promote) begin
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
      if (i_layer_valid && !i_layer_update) begin
        check_acc_r <= i_layer_pass_last ? '0 : unsat_sum;
        if (i_layer_pass_last) begin
          check_ready_r <= 1'b1;
        end
      end
      if (i_write_valid) begin
        changed_acc_r <= i_write_pass_last ? 1'b0 : (changed_acc_r || i_write_changed);
        if (i_write_pass_last) begin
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
        end else begin
          check_syndrome_ok_r <= unsat_sum == '0;
        end
      end
      if (i_write_valid && i_write_pass_last) begin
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
    if (!adapt_en) begin
      alpha_next = norm[entry[$clog2(NORM_ENTRIES)-1:0]];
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
    end else if (o_block_start) begin
      alpha_r[0] <= norm[0];
      alpha_current_r <= norm[0];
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
  logic stop_r;
  logic crc_req_r;
  logic crc_wait_r;
  logic crc_for_check_r;
  logic [PASS_W-1:0] crc_pass_r;
  logic check_go_r;
  logic finish;
  logic abort;
  logic drained;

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
  assign iteration_event = (state_r == S_RUN) && !stop_r && unsat_ready_r && changed_ready_r &&
      !crc_req_r && !crc_wait_r;
  assign check_event = (state_r == S_RUN) && !stop_r && check_ready_r && !crc_req_r && !crc_wait_r;
  assign abort = i_abort_valid && (state_r == S_RUN || state_r == S_DRAIN) && i_abort_job == job_id;
  assign drained = i_quiet && !i_dpath_busy && !crc_req_r && !crc_wait_r;

  assign o_iter_allowed = (resolved_r + PASS_W'(2) < limit) ? resolved_r + PASS_W'(2) : limit;
  assign o_check_go = check_go_r;
  assign o_stop = stop_r;
  assign o_crc_req_valid = crc_req_r;
  assign o_crc_req_bank = crc_pass_r[0];
  assign o_iter_pulse = iteration_event;
  assign o_busy = (state_r == S_RUN) || (state_r == S_DRAIN);

  always_comb begin
    finish = 1'b0;
    if (state_r == S_RUN && !stop_r && crc_wait_r && i_crc_done) begin
      finish = crc_for_check_r || (i_crc_ok && et_en) || (crc_pass_r == limit - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      stop_r <= 1'b0;
      crc_req_r <= 1'b0;
      crc_wait_r <= 1'b0;
      check_go_r <= 1'b0;
      resolved_r <= '0;
      event_pass_r <= '0;
      result_aborted_r <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (promote) begin
            state_r <= next_aborted ? S_END : S_RUN;
            // a block aborted while waiting never starts, so the stop must hold until the next
            // start flushes the candidates that the previous block left queued
            stop_r <= next_aborted;
            check_go_r <= 1'b0;
            resolved_r <= '0;
            event_pass_r <= '0;
            result_aborted_r <= next_aborted;
          end
        end
        S_RUN, S_DRAIN: begin
          if (iteration_event) begin
            event_pass_r <= event_pass_r + 1'b1;
            if (clean && (et_en || last_iteration)) begin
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
          if (crc_req_r && i_crc_req_ready) begin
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
            stop_r  <= 1'b1;
            state_r <= S_DRAIN;
          end
          if (abort) begin
            result_aborted_r <= 1'b1;
          end
          if (state_r == S_DRAIN && drained) begin
            state_r <= S_END;
          end
        end
        S_END: begin
          if (i_end_ready) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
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
    if (!i_rst_n || promote) begin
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

  assign o_end_valid = state_r == S_END;
  assign o_end.blk = block_r;
  assign o_end.bank = result_bank_r;
  assign o_end.iterations = result_iterations_r;
  assign o_end.pass = result_pass_r && !result_aborted_r;
  assign o_end.crc_ok = result_crc_ok_r;
  assign o_end.syndrome_ok = result_syndrome_ok_r;
  assign o_end.check_pass = result_check_pass_r;
  assign o_end.aborted = result_aborted_r;

`ifndef SYNTHESIS
  end_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid && !i_end_ready |=> o_end_valid && $stable(
      o_end
  ))
  else $error("end record changed while waiting");

  crc_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_crc_req_valid && !i_crc_req_ready |=> o_crc_req_valid && $stable(
      o_crc_req_bank
  ))
  else $error("crc request dropped while waiting");

  crc_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_done |-> crc_wait_r)
  else $error("crc result without a request");

  unsat_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_valid && i_layer_update && i_layer_pass_last |-> !unsat_ready_r)
  else $error("iteration count overwritten before its result was used");

  changed_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid && i_write_pass_last |-> !changed_ready_r)
  else $error("iteration sign change overwritten before its result was used");

  start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ))
  else $error("start request changed while waiting");

  no_stale_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_block_start |-> !unsat_ready_r && !changed_ready_r && !check_ready_r)
  else $error("results of the previous block pending at the block start");

  limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_block_start |-> limit != '0)
  else $error("iteration limit of zero");
`endif

endmodule
