`default_nettype none
module bt_dsched_ctrl
  import bt_pkg::ILS_W;
  import bt_pkg::ITER_CYCLES_BG1;
  import bt_pkg::ITER_CYCLES_BG2;
  import bt_pkg::ITER_W;
  import bt_pkg::KB_W;
  import bt_pkg::PACK_SLOTS;
  import bt_pkg::PACK_W;
  import bt_pkg::WORK_W;
  import bt_pkg::job_id_t;
  import bt_pkg::lane_slot_t;
  import bt_pkg::pack_log_t;
  import bt_pkg::work_t;
  import bt_dec_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1),
    localparam int unsigned PASS_W  = ITER_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // pack start
    input  logic  i_start_valid,
    output logic  o_start_ready,
    input  pack_t i_start,

    // abort
    input logic    i_abort_valid,
    input job_id_t i_abort_job,

    // slot ends
    output logic     o_end_valid,
    input  logic     i_end_ready,
    output dec_end_t o_end,

    // crc check of a slot's hard-decision bank
    output logic       o_crc_req_valid,
    input  logic       i_crc_req_ready,
    output lane_slot_t o_crc_req_slot,
    output logic       o_crc_req_bank,
    input  logic       i_crc_done,
    input  logic       i_crc_ok,

    // shift table fill for the next pack
    output logic                                    o_fill_start,
    output logic                                    o_fill_bg2,
    output pack_log_t                               o_fill_slots_log,
    output slot_mask_t                              o_fill_used,
    output slot_shift_t                             o_fill_zc,
    output logic        [PACK_SLOTS-1:0][ILS_W-1:0] o_fill_ils,
    output logic                                    o_fill_half,
    input  logic                                    i_fill_busy,

    // current pack
    output logic                                   o_block_start,
    output logic                                   o_bg2,
    output pack_log_t                              o_slots_log,
    output slot_shift_t                            o_zc,
    output logic        [PACK_SLOTS-1:0][KB_W-1:0] o_kb,
    output logic                                   o_buffer,
    output logic                                   o_half,
    output alpha_t      [PACK_SLOTS-1:0]           o_alpha      [2],

    // pass control of every slot
    output slot_mask_t              o_running,
    output slot_mask_t              o_want_update,
    output slot_mask_t              o_want_check,
    output slot_mask_t              o_read_bank,
    input  logic                    i_pass_start,
    input  slot_mask_t              i_pass_update,
    input  slot_mask_t              i_pass_check,
    input  logic       [PASS_W-1:0] i_pass_index,
    input  logic                    i_quiet,
    input  slot_mask_t              i_slot_quiet,
    input  logic                    i_dpath_busy,

    // write-backs as issued, for the update mask of each pass's last one
    input logic       i_issue_write_valid,
    input logic       i_issue_write_pass_last,
    input slot_mask_t i_issue_write_update,

    // datapath results
    input logic                                     i_layer_valid,
    input slot_mask_t                               i_layer_update,
    input logic                                     i_layer_pass_last,
    input logic       [PACK_SLOTS-1:0][COUNT_W-1:0] i_layer_unsat,
    input logic                                     i_write_valid,
    input logic                                     i_write_pass_last,
    input slot_mask_t                               i_write_changed,

    output logic  o_busy,
    output logic  o_iter_pulse,
    output work_t o_work_left
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_END
  } state_e;

  state_e state_r;

  // next pack, accepted early so that its shift values are ready in time
  logic next_valid_r;
  pack_t next_pack_r;
  slot_mask_t next_abort_r;
  slot_mask_t held_abort_r;
  slot_mask_t next_aborted;
  slot_mask_t start_abort;
  slot_mask_t next_abort;
  logic fill_started_r;
  logic fill_half_r;
  logic accept;
  logic promote;

  assign o_start_ready = !next_valid_r;
  assign accept = i_start_valid && o_start_ready;

  // The first pass may follow the fill, so the pack is promoted once its fill has started.
  assign promote = (state_r == S_IDLE) && next_valid_r && fill_started_r;

  always_comb begin
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      start_abort[slot] = i_abort_valid && i_abort_job == i_start.slot[slot].job;
      next_abort[slot]  = i_abort_valid && i_abort_job == next_pack_r.slot[slot].job;
    end
  end

  // An abort in the promotion cycle itself is taken here, because the slots only match aborts
  // against the pack they already hold.
  assign next_aborted = next_abort_r | (next_valid_r ? next_abort : slot_mask_t'('0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_abort_r <= '0;
      held_abort_r <= '0;
      fill_started_r <= 1'b0;
      fill_half_r <= 1'b0;
    end else begin
      if (accept) begin
        next_valid_r   <= 1'b1;
        fill_started_r <= 1'b0;
        held_abort_r   <= '0;
        for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
          next_abort_r[slot] <= held_abort_r[slot] || start_abort[slot] ||
              i_start.slot[slot].aborted;
        end
      end else if (i_start_valid) begin
        held_abort_r <= held_abort_r | start_abort;
      end
      if (next_valid_r) begin
        next_abort_r <= next_abort_r | next_abort;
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
      next_pack_r <= '0;
    end else if (accept) begin
      next_pack_r <= i_start;
    end
  end

  assign o_fill_start = next_valid_r && !fill_started_r && !i_fill_busy;
  assign o_fill_bg2 = next_pack_r.bg2;
  assign o_fill_slots_log = next_pack_r.slots_log;
  assign o_fill_used = next_pack_r.used;
  assign o_fill_half = fill_half_r;

  always_comb begin
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      o_fill_zc[slot]  = next_pack_r.slot[slot].zc;
      o_fill_ils[slot] = next_pack_r.slot[slot].ils;
    end
  end

  // current pack, with the fields that the scheduler uses
  typedef struct packed {
    job_id_t                                  job;
    logic [KB_W-1:0]                          kb;
    logic [ITER_W-1:0]                        iter_limit;
    logic                                     et_en;
    logic                                     adapt_en;
    bt_pkg::norm_t [bt_pkg::NORM_ENTRIES-1:0] norm;
  } run_slot_t;

  typedef struct packed {
    logic                       buffer;
    logic                       bg2;
    pack_log_t                  slots_log;
    run_slot_t [PACK_SLOTS-1:0] slot;
  } run_pack_t;

  run_pack_t pack_r;
  slot_shift_t zc_r;
  logic half_r;
  logic started;

  assign started = (next_valid_r ? next_pack_r.used & ~next_aborted : slot_mask_t'('0)) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_r <= '0;
      zc_r   <= '0;
      half_r <= 1'b0;
    end else if (promote) begin
      pack_r.buffer <= next_pack_r.buffer;
      pack_r.bg2 <= next_pack_r.bg2;
      pack_r.slots_log <= next_pack_r.slots_log;
      half_r <= fill_half_r;
      for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
        pack_r.slot[slot].job <= next_pack_r.slot[slot].job;
        pack_r.slot[slot].kb <= next_pack_r.slot[slot].kb;
        pack_r.slot[slot].iter_limit <= next_pack_r.slot[slot].iter_limit;
        pack_r.slot[slot].et_en <= next_pack_r.slot[slot].et_en;
        pack_r.slot[slot].adapt_en <= next_pack_r.slot[slot].adapt_en;
        pack_r.slot[slot].norm <= next_pack_r.slot[slot].norm;
        zc_r[slot] <= next_pack_r.used[slot] ? next_pack_r.slot[slot].zc : '0;
      end
    end
  end

  // the pack starts one cycle after promotion, once its fields are registered
  logic decoding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_block_start <= 1'b0;
    end else begin
      o_block_start <= promote && started;
    end
  end

  assign o_bg2 = pack_r.bg2;
  assign o_slots_log = pack_r.slots_log;
  assign o_zc = zc_r;
  assign o_buffer = pack_r.buffer;
  assign o_half = half_r;

  always_comb begin
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      o_kb[slot] = pack_r.slot[slot].kb;
    end
  end

  // update mask of each update pass's last write-back, until the datapath reports it
  localparam int unsigned PASS_FIFO = 2;
  localparam int unsigned PASS_COUNT_W = $clog2(PASS_FIFO + 1);

  slot_mask_t pass_update_r[PASS_FIFO];
  logic [PASS_COUNT_W-1:0] pass_count_r;
  logic [PASS_COUNT_W-1:0] pass_count_kept;
  logic pass_push;
  logic pass_pop;

  assign pass_push = i_issue_write_valid && i_issue_write_pass_last;
  assign pass_pop = i_write_valid && i_write_pass_last;
  assign pass_count_kept = pass_count_r - PASS_COUNT_W'(pass_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_count_r <= '0;
      for (int unsigned entry = 0; entry < PASS_FIFO; entry++) begin
        pass_update_r[entry] <= '0;
      end
    end else begin
      pass_count_r <= pass_count_kept + PASS_COUNT_W'(pass_push);
      for (int unsigned entry = 0; entry < PASS_FIFO; entry++) begin
        if (pass_push && pass_count_kept == PASS_COUNT_W'(entry)) begin
          pass_update_r[entry] <= i_issue_write_update;
        end else if (pass_pop && entry + 1 < PASS_FIFO) begin
          pass_update_r[entry] <= pass_update_r[entry+1];
        end
      end
    end
  end

  // passes whose layer counts have all arrived
  logic [PASS_W-1:0] layer_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || promote) begin
      layer_pass_r <= '0;
    end else if (i_layer_valid && i_layer_pass_last) begin
      layer_pass_r <= layer_pass_r + 1'b1;
    end
  end

  // slots
  slot_mask_t slot_abort;
  slot_mask_t ended;
  slot_mask_t crc_want;
  slot_mask_t crc_bank;
  slot_mask_t crc_taken;
  slot_mask_t crc_done;
  slot_mask_t slot_event;
  slot_mask_t stopped;
  slot_mask_t crc_idle;
  logic [PACK_SLOTS-1:0][PASS_W-1:0] event_pass;
  logic [PACK_SLOTS-1:0][ITER_W-1:0] remaining;
  logic [PACK_SLOTS-1:0] result_bank;
  logic [PACK_SLOTS-1:0][ITER_W-1:0] result_iterations;
  slot_mask_t result_pass;
  slot_mask_t result_crc_ok;
  slot_mask_t result_syndrome_ok;
  slot_mask_t result_check_pass;
  slot_mask_t result_aborted;
  alpha_t slot_alpha[PACK_SLOTS][2];
  lane_slot_t crc_slot_r;

  for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_slot
    assign slot_abort[slot] = i_abort_valid && i_abort_job == pack_r.slot[slot].job;
    assign crc_taken[slot] = o_crc_req_valid && i_crc_req_ready && crc_slot_r == lane_slot_t'(slot);
    assign crc_done[slot] = i_crc_done && crc_slot_r == lane_slot_t'(slot);
    assign o_alpha[0][slot] = slot_alpha[slot][0];
    assign o_alpha[1][slot] = slot_alpha[slot][1];

    bt_dsched_slot #(
        .LANES(LANES)
    ) u_slot (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_promote        (promote),
        .i_promote_used   (next_pack_r.used[slot]),
        .i_promote_aborted(next_aborted[slot]),
        .i_block_start    (o_block_start),
        .i_iter_limit     (pack_r.slot[slot].iter_limit),
        .i_et_en          (pack_r.slot[slot].et_en),
        .i_adapt_en       (pack_r.slot[slot].adapt_en),
        .i_norm           (pack_r.slot[slot].norm),
        .i_abort          (slot_abort[slot]),
        .i_ended          (ended[slot]),
        .i_layer_valid    (i_layer_valid),
        .i_layer_update   (i_layer_update[slot]),
        .i_layer_pass_last(i_layer_pass_last),
        .i_layer_unsat    (i_layer_unsat[slot]),
        .i_write_valid    (i_write_valid),
        .i_write_pass_last(i_write_pass_last),
        .i_write_changed  (i_write_changed[slot]),
        .i_write_update   (pass_update_r[0][slot]),
        .i_layer_pass     (layer_pass_r),
        .i_pass_start     (i_pass_start),
        .i_pass_update    (i_pass_update[slot]),
        .i_pass_check     (i_pass_check[slot]),
        .i_pass_index     (i_pass_index),
        .o_crc_want       (crc_want[slot]),
        .o_crc_bank       (crc_bank[slot]),
        .i_crc_taken      (crc_taken[slot]),
        .i_crc_done       (crc_done[slot]),
        .i_crc_ok         (i_crc_ok),
        .o_running        (o_running[slot]),
        .o_want_update    (o_want_update[slot]),
        .o_want_check     (o_want_check[slot]),
        .o_read_bank      (o_read_bank[slot]),
        .o_alpha          (slot_alpha[slot]),
        .o_event          (slot_event[slot]),
        .o_event_pass     (event_pass[slot]),
        .o_remaining      (remaining[slot]),
        .o_stopped        (stopped[slot]),
        .o_crc_idle       (crc_idle[slot]),
        .o_bank           (result_bank[slot]),
        .o_iterations     (result_iterations[slot]),
        .o_pass           (result_pass[slot]),
        .o_crc_ok         (result_crc_ok[slot]),
        .o_syndrome_ok    (result_syndrome_ok[slot]),
        .o_check_pass     (result_check_pass[slot]),
        .o_aborted        (result_aborted[slot])
    );
  end

  // one crc engine, whose requests are taken in turn and one at a time
  logic crc_valid_r;
  logic crc_bank_r;
  logic crc_busy_r;
  logic crc_pick;
  slot_mask_t crc_grant;
  lane_slot_t crc_grant_index;

  assign crc_pick = !crc_valid_r && !crc_busy_r && crc_want != '0;

  bt_rr_arb #(
      .N(PACK_SLOTS)
  ) u_crc_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (crc_want),
      .i_accept     (crc_pick),
      .o_grant      (crc_grant),
      .o_grant_index(crc_grant_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_valid_r <= 1'b0;
      crc_busy_r  <= 1'b0;
      crc_slot_r  <= '0;
      crc_bank_r  <= 1'b0;
    end else begin
      if (crc_pick) begin
        crc_valid_r <= 1'b1;
        crc_slot_r  <= crc_grant_index;
        crc_bank_r  <= (crc_bank & crc_grant) != '0;
      end
      if (o_crc_req_valid && i_crc_req_ready) begin
        crc_valid_r <= 1'b0;
        crc_busy_r  <= 1'b1;
      end
      if (i_crc_done) begin
        crc_busy_r <= 1'b0;
      end
    end
  end

  assign o_crc_req_valid = crc_valid_r;
  assign o_crc_req_slot  = crc_slot_r;
  assign o_crc_req_bank  = crc_bank_r;

  // end records, lowest slot first; the pack's last waits until the datapath has drained
  slot_mask_t end_ready;
  slot_mask_t unsent;
  logic end_any;
  lane_slot_t end_slot;
  logic end_last;
  logic drained;
  logic end_load;
  logic end_valid_r;

  assign end_ready = stopped & crc_idle & i_slot_quiet;
  assign unsent = o_running | stopped;
  assign drained = i_quiet && !i_dpath_busy && !crc_valid_r && !crc_busy_r && crc_want == '0;

  always_comb begin
    end_any  = 1'b0;
    end_slot = '0;
    for (int slot = PACK_SLOTS - 1; slot >= 0; slot--) begin
      if (end_ready[slot]) begin
        end_any  = 1'b1;
        end_slot = lane_slot_t'(slot);
      end
    end
  end

  assign end_last = (unsent & ~(slot_mask_t'(1) << end_slot)) == '0;
  assign end_load = (state_r == S_RUN) && end_any && (!end_last || drained) &&
      (!end_valid_r || i_end_ready);

  always_comb begin
    ended = '0;
    ended[end_slot] = end_load;
  end

  // an abort in the cycle the record is loaded still reaches it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
      o_end <= '0;
    end else begin
      if (end_load) begin
        end_valid_r <= 1'b1;
        o_end.buffer <= pack_r.buffer;
        o_end.lane_slot <= end_slot;
        o_end.pack_last <= end_last;
        o_end.bank <= result_bank[end_slot];
        o_end.iterations <= result_iterations[end_slot];
        o_end.pass <= result_pass[end_slot] && !slot_abort[end_slot];
        o_end.crc_ok <= result_crc_ok[end_slot];
        o_end.syndrome_ok <= result_syndrome_ok[end_slot];
        o_end.check_pass <= result_check_pass[end_slot];
        o_end.aborted <= result_aborted[end_slot] || slot_abort[end_slot];
      end else if (i_end_ready) begin
        end_valid_r <= 1'b0;
      end
    end
  end

  assign o_end_valid = end_valid_r;

  // pack state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      decoding_r <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (promote) begin
            state_r <= S_RUN;
            decoding_r <= started;
          end
        end
        S_RUN: begin
          if (end_load && end_last) begin
            state_r <= S_END;
            decoding_r <= 1'b0;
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

  assign o_busy = decoding_r;

  // one pulse per iteration of the pack, when its first slot has the iteration's result
  logic [PASS_W-1:0] pack_iteration_r;
  logic iteration_first;

  always_comb begin
    iteration_first = 1'b0;
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      if (slot_event[slot] && event_pass[slot] == pack_iteration_r) begin
        iteration_first = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_iteration_r <= '0;
      o_iter_pulse <= 1'b0;
    end else begin
      o_iter_pulse <= iteration_first;
      if (promote) begin
        pack_iteration_r <= '0;
      end else if (iteration_first) begin
        pack_iteration_r <= pack_iteration_r + 1'b1;
      end
    end
  end

  // work left: the largest remaining limit among the running slots, times the iteration time
  logic [ITER_W-1:0] remaining_max;
  logic [ITER_W-1:0] remaining_max_r;

  always_comb begin
    remaining_max = '0;
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      if (remaining[slot] > remaining_max) begin
        remaining_max = remaining[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_max_r <= '0;
      o_work_left <= '0;
    end else begin
      remaining_max_r <= remaining_max;
      o_work_left <= pack_r.bg2 ? WORK_W'(remaining_max_r) * WORK_W'(ITER_CYCLES_BG2) :
          WORK_W'(remaining_max_r) * WORK_W'(ITER_CYCLES_BG1);
    end
  end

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
      o_crc_req_slot
  ) && $stable(
      o_crc_req_bank
  ))
  else $error("crc request dropped while waiting");

  crc_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_done |-> crc_busy_r)
  else $error("crc result without a request");

  start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ))
  else $error("start request changed while waiting");

  pack_has_slot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_start.used[0])
  else $error("pack without a block in slot 0");

  pass_fifo_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_push |-> pass_count_r < PASS_COUNT_W'(PASS_FIFO) || pass_pop)
  else $error("more update passes in flight than the pass queue holds");

  pass_fifo_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_pop |-> pass_count_r != '0)
  else $error("last write-back reported without an update pass");

  promote_when_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) promote |-> pass_count_r == '0)
  else $error("pack promoted while the previous pack has write-backs in flight");

  end_only_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end_valid |-> state_r != S_IDLE)
  else $error("end record offered with no pack");
`endif

endmodule
`default_nettype wire
