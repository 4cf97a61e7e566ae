module bt_out_rob
  import bt_pkg::*;
  import bt_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // hard bits from the cores
    input  logic      [NUM_CORES-1:0]             i_rob_valid,
    output logic      [NUM_CORES-1:0]             o_rob_ready,
    input  rob_t      [NUM_CORES-1:0]             i_rob_slot,
    input  logic      [NUM_CORES-1:0][ROBW_W-1:0] i_rob_word,
    input  rob_word_t [NUM_CORES-1:0]             i_rob_data,

    // drain read port
    input  logic                   i_rd_en,
    input  rob_t                   i_rd_slot,
    input  logic      [ROBW_W-1:0] i_rd_word,
    output rob_word_t              o_rd_data,

    // per-slot state
    input logic       i_alloc_valid,
    input rob_t       i_alloc_rob,
    input logic       i_status_valid,
    input rob_t       i_status_rob,
    input cb_status_t i_status,
    input logic       i_flags_valid,
    input rob_t       i_flags_rob,
    input blk_flags_t i_flags,
    input logic       i_release_valid,
    input rob_t       i_release_rob,

    // drain head lookup
    input  rob_t       i_head_rob,
    output logic       o_head_done,
    output cb_status_t o_head_status,
    output blk_flags_t o_head_flags
);

  logic [NUM_CORES-1:0] grant;
  core_t grant_index;
  logic write_valid;
  logic [ROB_ADDR_W-1:0] write_addr;
  logic [ROB_ADDR_W-1:0] read_addr;

  logic [ROB_SLOTS-1:0] done_r;
  cb_status_t [ROB_SLOTS-1:0] status_r;
  blk_flags_t [ROB_SLOTS-1:0] flags_r;

  // write arbitration
  bt_rr_arb #(
      .N(NUM_CORES)
  ) write_arb (
      .i_clk,
      .i_rst_n,
      .i_req(i_rob_valid),
      .i_accept(1'b1),
      .o_grant(grant),
      .o_grant_index(grant_index)
  );

  assign o_rob_ready = grant;
  assign write_valid = |i_rob_valid;
  assign write_addr  = ROB_ADDR_W'(i_rob_slot[grant_index]) * ROB_ADDR_W'(ROB_WORDS)
                       + ROB_ADDR_W'(i_rob_word[grant_index]);
  assign read_addr = ROB_ADDR_W'(i_rd_slot) * ROB_ADDR_W'(ROB_WORDS) + ROB_ADDR_W'(i_rd_word);

  bt_ram_1r1w #(
      .WIDTH(ROB_WORD_W),
      .DEPTH(ROB_DEPTH)
  ) ram (
      .i_clk,
      .i_we(write_valid),
      .i_waddr(write_addr),
      .i_wdata(i_rob_data[grant_index]),
      .i_re(i_rd_en),
      .i_raddr(read_addr),
      .o_rdata(o_rd_data)
  );

  // status and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      if (i_release_valid) done_r[i_release_rob] <= 1'b0;
      if (i_status_valid) done_r[i_status_rob] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_status_valid) status_r[i_status_rob] <= i_status;
  end

  // a slot's flags are cleared at dispatch, and a flag posted in that cycle still lands
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < ROB_SLOTS; slot++) begin
      if (i_alloc_valid && i_alloc_rob == rob_t'(slot)) flags_r[slot] <= '0;
      if (i_flags_valid && i_flags_rob == rob_t'(slot)) begin
        if (i_alloc_valid && i_alloc_rob == rob_t'(slot)) flags_r[slot] <= i_flags;
        else flags_r[slot] <= flags_r[slot] | i_flags;
      end
    end
  end

  assign o_head_done   = done_r[i_head_rob];
  assign o_head_status = status_r[i_head_rob];
  assign o_head_flags  = flags_r[i_head_rob];

`ifndef SYNTHESIS
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_valid |-> i_rob_word[grant_index] < ROBW_W'(ROB_WORDS));
  a_status_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_status_valid |-> !done_r[i_status_rob] || (i_release_valid && i_release_rob == i_status_rob));
  a_flags_before_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flags_valid |-> !done_r[i_flags_rob]);
  a_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> done_r[i_release_rob]);
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    a_rob_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rob_valid[core] && !o_rob_ready[core] |=> i_rob_valid[core]
        && $stable(
        i_rob_slot[core]
    ) && $stable(
        i_rob_word[core]
    ) && $stable(
        i_rob_data[core]
    ));
  end
`endif

endmodule
