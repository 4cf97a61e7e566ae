`default_nettype none
module bt_disp_region
  import bt_pkg::*;
#(
    localparam int unsigned BEAT_LOG = 6,
    localparam int unsigned UNIT_W   = ADDR_W - BEAT_LOG
) (
    input logic i_clk,
    input logic i_rst_n,

    // task at the head of the task stream
    input logic               i_task_valid,
    input logic               i_task_ready,
    input logic [ UNIT_W-1:0] i_task_harq_start,
    input logic [HBEAT_W-1:0] i_task_harq_beats,
    input logic               i_task_harq_en,

    // block dispatched into the open pack, first set when it opens the pack
    input logic       i_dispatch,
    input logic       i_dispatch_first,
    input lane_slot_t i_dispatch_slot,

    // the open pack holds a write region, the head's read region is known and overlaps one
    output logic o_writes,
    output logic o_known,
    output logic o_overlap
);

  // Regions are compared in 64-byte beats, as the hazard table of bt_harq compares them, and
  // the end keeps a carry bit so that a region at the top of the address space cannot wrap.
  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [UNIT_W:0] unit_end_t;

  logic      [PACK_SLOTS-1:0] valid_r;
  unit_t     [PACK_SLOTS-1:0] start_r;
  unit_end_t [PACK_SLOTS-1:0] end_r;
  logic                       head_known_r;
  logic                       overlap_r;

  unit_t                      head_start;
  unit_end_t                  head_end;
  logic      [PACK_SLOTS-1:0] hit;

  // region [start, end) in beats
  assign head_start = i_task_harq_start;
  assign head_end   = {1'b0, head_start} + unit_end_t'(i_task_harq_beats);

  // The overlap goes through a register, so it is known from the head's second cycle on. It
  // still holds then, because the task stream keeps a task that was not taken and no block was
  // dispatched into the pack.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_known_r <= 1'b0;
    end else begin
      head_known_r <= i_task_valid && !i_task_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    overlap_r <= |hit;
  end

  // write regions of the open pack by lane slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_dispatch) begin
      if (i_dispatch_first) valid_r <= '0;
      valid_r[i_dispatch_slot] <= i_task_harq_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dispatch) begin
      start_r[i_dispatch_slot] <= head_start;
      end_r[i_dispatch_slot]   <= head_end;
    end
  end

  always_comb begin
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      hit[slot] = valid_r[slot] && {1'b0, start_r[slot]} < head_end
          && {1'b0, head_start} < end_r[slot];
    end
  end

  assign o_writes  = |valid_r;
  assign o_known   = head_known_r;
  assign o_overlap = overlap_r;

`ifndef SYNTHESIS
  bt_first_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dispatch && i_dispatch_first |-> i_dispatch_slot == '0);
  bt_known_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_known_r |-> overlap_r == |hit);
`endif

endmodule
`default_nettype wire
