module bt_disp_done
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // per-slot facts written at dispatch
    input logic i_slot_write,
    input rob_t i_slot_rob,
    input logic i_slot_harq_en,
    input logic i_slot_single,

    input logic [JOB_SLOTS-1:0] i_abort_mask,

    // block completions from the cores
    input  logic       [NUM_CORES-1:0] i_done_valid,
    output logic       [NUM_CORES-1:0] o_done_ready,
    input  core_done_t [NUM_CORES-1:0] i_done,

    // status to the output unit
    output logic       o_status_valid,
    input  logic       i_status_ready,
    output rob_t       o_status_rob,
    output cb_status_t o_status,

    // write-back request to the HARQ unit, accepted in the cycle of the done
    output logic  o_wb_valid,
    input  logic  i_wb_ready,
    output rob_t  o_wb_rob,
    output core_t o_wb_core,
    output logic  o_wb_buffer,
    output logic  o_wb_cancel,
    output logic  o_wb_aborted,

    // input buffer freed at the done of a block without write-back
    output logic  o_free_valid,
    output core_t o_free_core,
    output logic  o_free_buffer
);

  logic [ROB_SLOTS-1:0] harq_en_r;
  logic [ROB_SLOTS-1:0] single_r;

  logic [NUM_CORES-1:0] grant;
  core_t grant_core;
  core_done_t done;
  logic needs_wb;
  logic aborted;
  logic accept;

  always_ff @(posedge i_clk) begin
    if (i_slot_write) begin
      harq_en_r[i_slot_rob] <= i_slot_harq_en;
      single_r[i_slot_rob]  <= i_slot_single;
    end
  end

  bt_rr_arb #(
      .N(NUM_CORES)
  ) done_arb (
      .i_clk,
      .i_rst_n,
      .i_req(i_done_valid),
      .i_accept(accept),
      .o_grant(grant),
      .o_grant_index(grant_core)
  );

  assign done = i_done[grant_core];
  assign needs_wb = harq_en_r[done.rob];
  assign aborted = done.aborted || i_abort_mask[done.job];
  assign accept = |i_done_valid && i_status_ready && (!needs_wb || i_wb_ready);
  assign o_done_ready = accept ? grant : '0;

  always_comb begin
    o_status = '0;
    o_status.iterations = done.iterations;
    o_status.pass = done.pass;
    o_status.crc_ok = done.crc_ok;
    o_status.syndrome_ok = done.syndrome_ok;
    o_status.check_pass = done.check_pass;
    o_status.aborted = done.aborted;
  end

  assign o_status_valid = accept;
  assign o_status_rob = done.rob;

  assign o_wb_valid = accept && needs_wb;
  assign o_wb_rob = done.rob;
  assign o_wb_core = done.core;
  assign o_wb_buffer = done.buffer;
  assign o_wb_cancel = single_r[done.rob] && done.pass && !aborted;
  assign o_wb_aborted = aborted;

  assign o_free_valid = accept && !needs_wb;
  assign o_free_core = done.core;
  assign o_free_buffer = done.buffer;

`ifndef SYNTHESIS
  a_done_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_done_valid |-> done.core == grant_core);
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    a_done_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[core] && !o_done_ready[core] |=> i_done_valid[core] && $stable(
        i_done[core]
    ));
  end
`endif

endmodule
