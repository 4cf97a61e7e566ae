`default_nettype none
module bt_disp_buf
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block dispatched into a buffer, first set when it opens a pack there
    input logic              i_dispatch,
    input logic              i_dispatch_first,
    input core_t             i_dispatch_core,
    input logic              i_dispatch_buffer,
    input logic [ITER_W-1:0] i_dispatch_limit,
    input logic              i_dispatch_bg2,

    // pack closed, possibly by the dispatch of this cycle, and its close taken by the core
    input logic  i_close,
    input core_t i_close_core,
    input logic  i_close_buffer,
    input logic  i_sent,
    input core_t i_sent_core,
    input logic  i_sent_buffer,

    // decoder start per core, and whether the core decodes and reports work left
    input logic [NUM_CORES-1:0] i_pack_start,
    input logic [NUM_CORES-1:0] i_pack_start_buffer,
    input logic [NUM_CORES-1:0] i_core_busy,
    input logic [NUM_CORES-1:0] i_core_work,

    // block releases, after write-back and at the done of a block without write-back
    input logic  i_release_valid,
    input core_t i_release_core,
    input logic  i_release_buffer,
    input logic  i_free_valid,
    input core_t i_free_core,
    input logic  i_free_buffer,

    output logic [NUM_CORES-1:0][1:0]      o_held,
    output logic [NUM_CORES-1:0]           o_waiting,
    output logic [NUM_CORES-1:0][WORK_W:0] o_waiting_work
);

  logic        [NUM_CORES-1:0][1:0] held_r;
  logic        [NUM_CORES-1:0][1:0] closed_r;
  logic        [NUM_CORES-1:0][1:0] sent_r;
  logic        [NUM_CORES-1:0][1:0] started_r;
  pack_count_t [NUM_CORES-1:0][1:0] blocks_r;
  pack_count_t [NUM_CORES-1:0][1:0] released_r;
  logic        [NUM_CORES-1:0][1:0] bg2_r;
  logic        [NUM_CORES-1:0][1:0][ITER_W-1:0] limit_r;
  logic        [NUM_CORES-1:0][1:0] idle_seen_r;
  logic        [NUM_CORES-1:0][1:0] counted_r;

  logic        [NUM_CORES-1:0][1:0] dispatch_hit;
  logic        [NUM_CORES-1:0][1:0] close_hit;
  logic        [NUM_CORES-1:0][1:0] sent_hit;
  logic        [NUM_CORES-1:0][1:0] start_hit;
  logic        [NUM_CORES-1:0][1:0] release_hit;
  logic        [NUM_CORES-1:0][1:0] free_hit;
  logic        [NUM_CORES-1:0][1:0] drained;
  logic        [NUM_CORES-1:0][1:0] pending;
  work_t       [NUM_CORES-1:0][1:0] pack_work;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        dispatch_hit[core][buffer] = i_dispatch && i_dispatch_core == core_t'(core)
            && i_dispatch_buffer == buffer[0];
        close_hit[core][buffer] = i_close && i_close_core == core_t'(core)
            && i_close_buffer == buffer[0];
        sent_hit[core][buffer] = i_sent && i_sent_core == core_t'(core)
            && i_sent_buffer == buffer[0];
        start_hit[core][buffer] = i_pack_start[core] && i_pack_start_buffer[core] == buffer[0];
        release_hit[core][buffer] = i_release_valid && i_release_core == core_t'(core)
            && i_release_buffer == buffer[0];
        free_hit[core][buffer] = i_free_valid && i_free_core == core_t'(core)
            && i_free_buffer == buffer[0];
        drained[core][buffer] = held_r[core][buffer] && sent_r[core][buffer]
            && released_r[core][buffer] == blocks_r[core][buffer];
      end
    end
  end

  // A buffer returns one cycle after its pack's last release, and only once its close has
  // reached the core, so a late close never names a buffer that holds the next pack.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      closed_r <= '0;
      sent_r <= '0;
      started_r <= '0;
      blocks_r <= '0;
      released_r <= '0;
      bg2_r <= '0;
      limit_r <= '0;
      idle_seen_r <= '0;
      counted_r <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int buffer = 0; buffer < 2; buffer++) begin
          if (dispatch_hit[core][buffer] && i_dispatch_first) begin
            held_r[core][buffer] <= 1'b1;
            closed_r[core][buffer] <= close_hit[core][buffer];
            sent_r[core][buffer] <= 1'b0;
            started_r[core][buffer] <= 1'b0;
            blocks_r[core][buffer] <= pack_count_t'(1);
            released_r[core][buffer] <= '0;
            bg2_r[core][buffer] <= i_dispatch_bg2;
            limit_r[core][buffer] <= i_dispatch_limit;
            idle_seen_r[core][buffer] <= 1'b0;
            counted_r[core][buffer] <= 1'b0;
          end else if (drained[core][buffer]) begin
            held_r[core][buffer] <= 1'b0;
            closed_r[core][buffer] <= 1'b0;
            sent_r[core][buffer] <= 1'b0;
            started_r[core][buffer] <= 1'b0;
            idle_seen_r[core][buffer] <= 1'b0;
            counted_r[core][buffer] <= 1'b0;
          end else begin
            if (dispatch_hit[core][buffer]) begin
              blocks_r[core][buffer] <= blocks_r[core][buffer] + 1'b1;
              if (i_dispatch_limit > limit_r[core][buffer]) begin
                limit_r[core][buffer] <= i_dispatch_limit;
              end
            end
            if (close_hit[core][buffer]) closed_r[core][buffer] <= 1'b1;
            if (sent_hit[core][buffer]) sent_r[core][buffer] <= 1'b1;
            if (start_hit[core][buffer]) started_r[core][buffer] <= 1'b1;
            if ((started_r[core][buffer] || start_hit[core][buffer]) && !i_core_busy[core]) begin
              idle_seen_r[core][buffer] <= 1'b1;
            end
            if (idle_seen_r[core][buffer] && i_core_busy[core] && i_core_work[core]) begin
              counted_r[core][buffer] <= 1'b1;
            end
            released_r[core][buffer] <= released_r[core][buffer]
                + pack_count_t'(release_hit[core][buffer])
                + pack_count_t'(free_hit[core][buffer]);
          end
        end
      end
    end
  end

  // A closed pack waits, and counts as its largest limit times the iteration time, until the
  // core's own work figure holds it. That is the first cycle with work left after the core has
  // been seen idle since the start, because the decoder takes the next pack while the running
  // one decodes and reports its work a few cycles after its busy level rises.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        pending[core][buffer] = closed_r[core][buffer] && !counted_r[core][buffer];
        pack_work[core][buffer] = bg2_r[core][buffer]
            ? WORK_W'(limit_r[core][buffer]) * WORK_W'(ITER_CYCLES_BG2)
            : WORK_W'(limit_r[core][buffer]) * WORK_W'(ITER_CYCLES_BG1);
      end
      o_waiting[core] = |pending[core];
      o_waiting_work[core] = (pending[core][0] ? {1'b0, pack_work[core][0]} : '0)
          + (pending[core][1] ? {1'b0, pack_work[core][1]} : '0);
    end
  end

  assign o_held = held_r;

`ifndef SYNTHESIS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      bt_open_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dispatch_hit[core][buffer] && i_dispatch_first |-> !held_r[core][buffer]);
      bt_join_open :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dispatch_hit[core][buffer] && !i_dispatch_first
          |-> held_r[core][buffer] && !closed_r[core][buffer]
              && 32'(blocks_r[core][buffer]) < PACK_SLOTS);
      bt_close_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        close_hit[core][buffer]
          |-> held_r[core][buffer] ? !closed_r[core][buffer] : dispatch_hit[core][buffer] && i_dispatch_first);
      bt_sent_after_close :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sent_hit[core][buffer] |-> closed_r[core][buffer] && !sent_r[core][buffer]);
      bt_start_after_close :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        start_hit[core][buffer] |-> sent_r[core][buffer] && !started_r[core][buffer]);
      bt_release_owned :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_hit[core][buffer] || free_hit[core][buffer] |-> held_r[core][buffer]);
      bt_release_count :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r[core][buffer] |-> released_r[core][buffer] <= blocks_r[core][buffer]);
      bt_counted_started :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        counted_r[core][buffer] |-> started_r[core][buffer]);
      bt_release_drained :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drained[core][buffer] |-> !release_hit[core][buffer] && !free_hit[core][buffer]
            && !dispatch_hit[core][buffer]);
    end
  end
`endif

endmodule
`default_nettype wire
