`default_nettype none
module bt_out_rob
  import bt_pkg::*;
  import bt_out_pkg::*;
#(
    parameter  int unsigned SLOTS   = ROB_SLOTS,
    parameter  int unsigned PACK    = PACK_SLOTS,
    localparam int unsigned BLOCKS  = SLOTS * PACK,
    localparam int unsigned BLOCK_W = $clog2(BLOCKS)
) (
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

    // per-block state
    input logic       i_alloc_valid,
    input blkid_t     i_alloc_blk,
    input logic       i_status_valid,
    input blkid_t     i_status_blk,
    // verilator lint_off UNUSEDSIGNAL
    // the drain fills in the other fields of the word
    input cb_status_t i_status,
    // verilator lint_on UNUSEDSIGNAL
    input logic       i_flags_valid,
    input blkid_t     i_flags_blk,
    input blk_flags_t i_flags,
    input logic       i_release_valid,
    input blkid_t     i_release_blk,

    // per-pack state
    input  logic        i_close_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the core and buffer of a pack are of no use here
    input  pack_close_t i_close,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        i_drained_valid,
    input  rob_t        i_drained_rob,
    output logic        o_free_valid,

    // drain head lookup
    input  blkid_t     i_head_blk,
    output logic       o_head_done,
    output cb_status_t o_head_status,
    output blk_flags_t o_head_flags
);

  localparam int unsigned PACK_IDX_W = (PACK > 1) ? $clog2(PACK) : 1;
  localparam int unsigned SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  logic         [ NUM_CORES-1:0] grant;
  core_t                         grant_index;
  logic                          write_valid;
  logic         [ROB_ADDR_W-1:0] write_addr;
  logic         [ROB_ADDR_W-1:0] read_addr;

  logic         [    BLOCKS-1:0] done_r;
  kept_status_t [    BLOCKS-1:0] status_r;
  blk_flags_t   [    BLOCKS-1:0] flags_r;
  logic         [   BLOCK_W-1:0] alloc_index;
  logic         [   BLOCK_W-1:0] status_index;
  logic         [   BLOCK_W-1:0] flags_index;
  logic         [   BLOCK_W-1:0] release_index;
  logic         [   BLOCK_W-1:0] head_index;
  kept_status_t                  status_in;
  kept_status_t                  head_kept;

  logic         [     SLOTS-1:0] closed_r;
  pack_count_t  [     SLOTS-1:0] count_r;
  pack_count_t  [     SLOTS-1:0] drained_r;
  logic         [SLOT_IDX_W-1:0] free_r;
  logic                          free;

  // block entries, the lane slots of one reorder slot side by side
  function automatic logic [BLOCK_W-1:0] block_index(input blkid_t blk);
    logic [ROB_W+PACK_IDX_W-1:0] index;
    index = {blk.rob, PACK_IDX_W'(blk.lane_slot)};
    return index[BLOCK_W-1:0];
  endfunction

  assign alloc_index = block_index(i_alloc_blk);
  assign status_index = block_index(i_status_blk);
  assign flags_index = block_index(i_flags_blk);
  assign release_index = block_index(i_release_blk);
  assign head_index = block_index(i_head_blk);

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

  // status and flags per block
  always_comb begin
    status_in.iterations = i_status.iterations;
    status_in.pass = i_status.pass;
    status_in.crc_ok = i_status.crc_ok;
    status_in.syndrome_ok = i_status.syndrome_ok;
    status_in.check_pass = i_status.check_pass;
    status_in.aborted = i_status.aborted;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      if (i_release_valid) done_r[release_index] <= 1'b0;
      if (i_status_valid) done_r[status_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_status_valid) status_r[status_index] <= status_in;
  end

  // a block's flags are cleared at dispatch, and a flag posted in that cycle still lands
  always_ff @(posedge i_clk) begin
    for (int block = 0; block < BLOCKS; block++) begin
      if (i_alloc_valid && alloc_index == BLOCK_W'(block)) flags_r[block] <= '0;
      if (i_flags_valid && flags_index == BLOCK_W'(block)) begin
        if (i_alloc_valid && alloc_index == BLOCK_W'(block)) flags_r[block] <= i_flags;
        else flags_r[block] <= flags_r[block] | i_flags;
      end
    end
  end

  assign head_kept = status_r[head_index];

  always_comb begin
    o_head_status = '0;
    o_head_status.iterations = head_kept.iterations;
    o_head_status.pass = head_kept.pass;
    o_head_status.crc_ok = head_kept.crc_ok;
    o_head_status.syndrome_ok = head_kept.syndrome_ok;
    o_head_status.check_pass = head_kept.check_pass;
    o_head_status.aborted = head_kept.aborted;
  end

  assign o_head_done = done_r[head_index];
  assign o_head_flags = flags_r[head_index];

  // packs are returned in dispatch order, each once it is closed and all its blocks drained
  assign free = closed_r[free_r] && drained_r[free_r] == count_r[free_r];
  assign o_free_valid = free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= '0;
      free_r   <= '0;
    end else begin
      if (free) begin
        closed_r[free_r] <= 1'b0;
        free_r <= (32'(free_r) == SLOTS - 1) ? '0 : free_r + 1'b1;
      end
      if (i_close_valid) closed_r[SLOT_IDX_W'(i_close.rob)] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_close_valid) count_r[SLOT_IDX_W'(i_close.rob)] <= i_close.count;
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || (free && free_r == SLOT_IDX_W'(slot))) begin
        drained_r[slot] <= '0;
      end else if (i_drained_valid && SLOT_IDX_W'(i_drained_rob) == SLOT_IDX_W'(slot)) begin
        drained_r[slot] <= drained_r[slot] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_valid |-> i_rob_word[grant_index] < ROBW_W'(ROB_WORDS));
  a_status_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_status_valid |-> !done_r[status_index]
      || (i_release_valid && release_index == status_index));
  a_flags_before_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flags_valid |-> !done_r[flags_index]);
  a_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_valid |-> done_r[release_index]);
  a_blk_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> 32'(i_alloc_blk.rob) < SLOTS && 32'(i_alloc_blk.lane_slot) < PACK);
  a_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_valid |-> 32'(i_close.rob) < SLOTS && !closed_r[SLOT_IDX_W'(i_close.rob)]);
  a_close_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_valid |-> i_close.count != '0 && 32'(i_close.count) <= PACK
      && drained_r[SLOT_IDX_W'(i_close.rob)] <= i_close.count);
  a_drained_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drained_valid && closed_r[SLOT_IDX_W'(i_drained_rob)]
      |-> drained_r[SLOT_IDX_W'(i_drained_rob)] < count_r[SLOT_IDX_W'(i_drained_rob)]);
  a_drained_pack_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drained_valid |-> 32'(drained_r[SLOT_IDX_W'(i_drained_rob)]) < PACK);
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
`default_nettype wire
