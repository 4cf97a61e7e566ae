`default_nettype none
module bt_disp_done
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // facts of the block dispatched into a core's buffer
    input logic i_buffer_write,
    input core_t i_buffer_core,
    input logic i_buffer,
    input lane_slot_t i_buffer_slot,
    input logic i_buffer_harq_en,
    input logic i_buffer_single,

    // aborted jobs, registered, and the abort broadcast of this cycle
    input logic    [JOB_SLOTS-1:0] i_abort_mask,
    input logic                    i_abort_valid,
    input job_id_t                 i_abort_job,

    // block completions from the cores
    input  logic       [NUM_CORES-1:0] i_done_valid,
    output logic       [NUM_CORES-1:0] o_done_ready,
    input  core_done_t [NUM_CORES-1:0] i_done,

    // status to the output unit
    output logic       o_status_valid,
    input  logic       i_status_ready,
    output blkid_t     o_status_blk,
    output cb_status_t o_status,

    // write-back request to the HARQ unit, accepted in the cycle of the done
    output logic   o_wb_valid,
    input  logic   i_wb_ready,
    output blkid_t o_wb_blk,
    output core_t  o_wb_core,
    output logic   o_wb_buffer,
    output logic   o_wb_cancel,
    output logic   o_wb_aborted,

    // block without write-back, released at its done
    output logic  o_free_valid,
    output core_t o_free_core,
    output logic  o_free_buffer
);

  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] harq_en_r;
  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] single_r;

  logic [NUM_CORES-1:0] core_harq;
  logic [NUM_CORES-1:0] core_aborted;
  logic [NUM_CORES-1:0] core_cancel;
  logic [NUM_CORES-1:0] core_accept;
  logic [NUM_CORES-1:0] grant;
  logic [NUM_CORES-1:0] pick;
  logic [NUM_CORES-1:0] take;
  core_t grant_core;
  // the job of the granted done is not read here, the abort lookup takes it per core
  /* verilator lint_off UNUSEDSIGNAL */
  core_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;

  // A buffer stays owned from dispatch until the done of every block of its pack has been
  // taken, so the done's buffer and lane slot find the facts of its own block.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_en_r <= '0;
      single_r  <= '0;
    end else if (i_buffer_write) begin
      harq_en_r[i_buffer_core][i_buffer][i_buffer_slot] <= i_buffer_harq_en;
      single_r[i_buffer_core][i_buffer][i_buffer_slot]  <= i_buffer_single;
    end
  end

  // Every core's done is looked up in the buffer table and the abort mask in parallel, and
  // the arbiter only selects the results. This keeps the table reads off the paths from the
  // cores' valids to bt_out and bt_harq, which must stay combinational.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_harq[core] = harq_en_r[core][i_done[core].buffer][i_done[core].lane_slot];
      core_aborted[core] = i_done[core].aborted || i_abort_mask[i_done[core].job]
          || (i_abort_valid && i_abort_job == i_done[core].job);
      core_cancel[core] = single_r[core][i_done[core].buffer][i_done[core].lane_slot]
          && i_done[core].pass
          && !core_aborted[core];
      core_accept[core] = i_status_ready && (!core_harq[core] || i_wb_ready);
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

  // The one-hot grant selects the done, a level shallower than the index would. With no
  // request core 0 is picked, as the index (0) picks it.
  always_comb begin
    pick = grant;
    pick[0] = grant[0] || i_done_valid == '0;
    done = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      done = done | (pick[core] ? i_done[core] : '0);
    end
  end

  assign take = grant & core_accept;
  assign accept = take != '0;
  assign o_done_ready = take;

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
  assign o_status_blk.rob = done.rob;
  assign o_status_blk.lane_slot = done.lane_slot;

  assign o_wb_valid = (take & core_harq) != '0;
  assign o_wb_blk.rob = done.rob;
  assign o_wb_blk.lane_slot = done.lane_slot;
  assign o_wb_core = done.core;
  assign o_wb_buffer = done.buffer;
  assign o_wb_cancel = (pick & core_cancel) != '0;
  assign o_wb_aborted = (pick & core_aborted) != '0;

  assign o_free_valid = (take & ~core_harq) != '0;
  assign o_free_core = done.core;
  assign o_free_buffer = done.buffer;

`ifndef SYNTHESIS
  a_done_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_done_valid |-> done.core == grant_core);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(pick) && pick[grant_core]);
  a_status_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status_valid |-> i_status_ready);
  a_wb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_valid |-> i_wb_ready && o_status_valid);
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    a_done_own_core :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[core] |-> i_done[core].core == core_t'(core));
    a_done_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[core] && !o_done_ready[core] |=> i_done_valid[core] && $stable(
        i_done[core]
    ));
  end
`endif

endmodule
`default_nettype wire
