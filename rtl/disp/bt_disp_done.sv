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
    input job_id_t i_buffer_job,
    input logic i_buffer_aborted,

    // aborted jobs, registered, with the abort broadcast and identifier return of this cycle
    input logic    [JOB_SLOTS-1:0] i_abort_mask,
    input logic                    i_abort_valid,
    input job_id_t                 i_abort_job,
    input logic                    i_job_free_valid,
    input job_id_t                 i_job_free_id,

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

  localparam int unsigned JOB_PAIRS = JOB_W / 2;

  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] harq_en_r;
  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] single_r;
  job_id_t [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] job_r;
  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] aborted_r;
  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] aborted_nxt;
  logic [NUM_CORES-1:0][1:0][PACK_SLOTS-1:0] cancel_ok;
  logic [JOB_PAIRS-1:0][3:0] abort_pair;
  logic [JOB_PAIRS-1:0][3:0] free_pair;
  job_id_t slot_job;
  logic slot_abort;
  logic slot_free;

  logic [NUM_CORES-1:0] granted_harq;
  logic [NUM_CORES-1:0] core_abort_now;
  logic [NUM_CORES-1:0] core_aborted;
  logic [NUM_CORES-1:0] core_cancel;
  logic [NUM_CORES-1:0] grant;
  logic [NUM_CORES-1:0] pick;
  logic [NUM_CORES-1:0] take;
  core_t grant_core;
  // the job of the granted done is not read here, the abort compare takes it per core
  /* verilator lint_off UNUSEDSIGNAL */
  core_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;

  // Every lane slot keeps its block's job and a copy of that job's bit of the abort mask, which
  // takes each abort and identifier return as the mask does. A done then reads 16 entries of
  // its own core, because the lookup of the 64-bit mask by the done's job is too deep for the
  // paths from the port to o_wb_cancel and o_wb_aborted. The copy starts from the dispatch
  // unit's own lookup of the head's job. The abort and the returned identifier are decoded two
  // bits at a time, and each slot picks one term per pair. Compared bit by bit in all 64 slots,
  // they load i_abort_job so heavily that its path to o_wb_aborted misses.
  always_comb begin
    for (int pair = 0; pair < JOB_PAIRS; pair++) begin
      for (int value = 0; value < 4; value++) begin
        abort_pair[pair][value] = i_abort_valid && i_abort_job[2*pair+:2] == 2'(value);
        free_pair[pair][value]  = i_job_free_valid && i_job_free_id[2*pair+:2] == 2'(value);
      end
    end

    slot_job   = '0;
    slot_abort = 1'b0;
    slot_free  = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        for (int slot = 0; slot < PACK_SLOTS; slot++) begin
          slot_job   = job_r[core][buffer][slot];
          slot_abort = 1'b1;
          slot_free  = 1'b1;
          for (int pair = 0; pair < JOB_PAIRS; pair++) begin
            slot_abort = slot_abort && abort_pair[pair][slot_job[2*pair+:2]];
            slot_free  = slot_free && free_pair[pair][slot_job[2*pair+:2]];
          end
          aborted_nxt[core][buffer][slot] = (aborted_r[core][buffer][slot] || slot_abort)
              && !slot_free;
        end
      end
    end
  end

  // A buffer stays owned from dispatch until the done of every block of its pack has been
  // taken, so the done's buffer and lane slot find the facts of its own block.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_en_r <= '0;
      single_r  <= '0;
      job_r     <= '0;
      aborted_r <= '0;
    end else begin
      aborted_r <= aborted_nxt;
      if (i_buffer_write) begin
        harq_en_r[i_buffer_core][i_buffer][i_buffer_slot] <= i_buffer_harq_en;
        single_r[i_buffer_core][i_buffer][i_buffer_slot]  <= i_buffer_single;
        job_r[i_buffer_core][i_buffer][i_buffer_slot]     <= i_buffer_job;
        aborted_r[i_buffer_core][i_buffer][i_buffer_slot] <= i_buffer_aborted;
      end
    end
  end

  // single-block jobs not aborted so far
  assign cancel_ok = single_r & ~aborted_r;

  // The grant gates each core's HARQ enable after the lookup, so that the unknown lane slot of
  // an idle core's done reaches no valid in a four-state simulation.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      granted_harq[core] = grant[core]
          && harq_en_r[core][i_done[core].buffer][i_done[core].lane_slot];
    end
  end

  // Every core's done is looked up in the block table in parallel, and the arbiter only
  // selects the results. This keeps the table reads off the paths from the cores' valids to
  // bt_out and bt_harq, which must stay combinational.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_abort_now[core] = i_abort_valid && i_abort_job == i_done[core].job;
      core_aborted[core] = i_done[core].aborted
          || aborted_r[core][i_done[core].buffer][i_done[core].lane_slot]
          || core_abort_now[core];
      core_cancel[core] = cancel_ok[core][i_done[core].buffer][i_done[core].lane_slot]
          && i_done[core].pass
          && !i_done[core].aborted
          && !core_abort_now[core];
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

  assign accept = i_status_ready && i_done_valid != '0 && (i_wb_ready || granted_harq == '0);
  assign take = accept ? grant : '0;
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

  assign o_wb_valid = i_status_ready && i_wb_ready && granted_harq != '0;
  assign o_wb_blk.rob = done.rob;
  assign o_wb_blk.lane_slot = done.lane_slot;
  assign o_wb_core = done.core;
  assign o_wb_buffer = done.buffer;
  assign o_wb_cancel = (pick & core_cancel) != '0;
  assign o_wb_aborted = (pick & core_aborted) != '0;

  assign o_free_valid = (take & ~granted_harq) != '0;
  assign o_free_core = done.core;
  assign o_free_buffer = done.buffer;

  if (JOB_W % 2 != 0) begin : g_job_pairs_check
    $error("the abort decode takes the job identifier in pairs of bits");
  end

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
    a_done_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[core] |-> job_r[core][i_done[core].buffer][i_done[core].lane_slot]
        == i_done[core].job);
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer_check
      for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_slot_check
        a_slot_aborted :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          aborted_r[core][buffer][slot] == i_abort_mask[job_r[core][buffer][slot]]);
      end
    end
  end
`endif

endmodule
`default_nettype wire
