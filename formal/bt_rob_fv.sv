`default_nettype none
module bt_rob_fv
  import bt_pkg::*;
#(
    parameter  int unsigned SLOTS          = ROB_SLOTS,
    parameter  int unsigned PACK           = PACK_SLOTS,
    parameter  bit          CHECK_PROGRESS = 1'b1,
    // a start cycle, the largest block's words, a flush word and the status word
    parameter  int unsigned PROGRESS_BOUND = ROB_WORDS + 3,
    localparam int unsigned BLOCKS         = SLOTS * PACK
) (
    input logic i_clk,
    input logic i_rst_n,

    // blocks into the output unit and pack sizes
    input logic        i_alloc_valid,
    input blkid_t      i_alloc_blk,
    input logic        i_alloc_first,
    input logic        i_alloc_skip,
    input logic        i_close_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the core and buffer of a pack are of no use here
    input pack_close_t i_close,
    // verilator lint_on UNUSEDSIGNAL

    // status into the reorder buffer
    input logic       i_status_valid,
    input blkid_t     i_status_blk,
    input cb_status_t i_status,

    // drain head and slot return
    input logic       i_head_valid,
    input blkid_t     i_head_blk,
    input logic       i_head_skip,
    input logic       i_drain_start,
    input cb_status_t i_drain_status,
    input logic       i_drain_held,
    input logic       i_drained,
    input logic       i_free_valid
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 1);
  localparam int unsigned SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned LANE_IDX_W = (PACK > 1) ? $clog2(PACK) : 1;
  localparam int unsigned BLOCK_W = SLOT_IDX_W + LANE_IDX_W;

  // status fields the drain passes on
  typedef struct packed {
    logic [ITER_W-1:0] iterations;
    logic pass;
    logic crc_ok;
    logic syndrome_ok;
    logic check_pass;
    logic aborted;
  } kept_t;

  // verilator lint_off UNUSEDSIGNAL
  // the other fields of the word are filled in by the drain itself
  function automatic kept_t keep(input cb_status_t status);
    keep.iterations = status.iterations;
    keep.pass = status.pass;
    keep.crc_ok = status.crc_ok;
    keep.syndrome_ok = status.syndrome_ok;
    keep.check_pass = status.check_pass;
    keep.aborted = status.aborted;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] slot_of(input rob_t rob);
    return rob[SLOT_IDX_W-1:0];
  endfunction

  function automatic logic [BLOCK_W-1:0] block_of(input blkid_t blk);
    return {blk.rob[SLOT_IDX_W-1:0], blk.lane_slot[LANE_IDX_W-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    return (32'(slot) == SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // reference packs in dispatch order
  logic        [SLOT_IDX_W-1:0] alloc_r;
  logic        [SLOT_IDX_W-1:0] oldest_r;
  logic        [SLOT_IDX_W-1:0] last_r;
  logic        [   COUNT_W-1:0] count_r;
  logic        [     SLOTS-1:0] used_r;
  logic        [     SLOTS-1:0] closed_r;
  pack_count_t [     SLOTS-1:0] size_r;
  pack_count_t [     SLOTS-1:0] arrived_r;
  pack_count_t [     SLOTS-1:0] drained_r;

  // reference blocks
  logic        [    BLOCKS-1:0] status_r;
  logic        [    BLOCKS-1:0] skip_r;
  kept_t       [    BLOCKS-1:0] posted_r;
  logic        [    WAIT_W-1:0] wait_r;

  logic                         slot_open;
  logic                         expect_head;
  logic        [SLOT_IDX_W-1:0] expect_rob;
  logic        [   BLOCK_W-1:0] expect_block;
  logic                         head_complete;
  logic                         oldest_complete;
  logic        [   BLOCK_W-1:0] alloc_block;
  logic        [   BLOCK_W-1:0] status_block;
  logic        [   BLOCK_W-1:0] head_block;
  logic        [SLOT_IDX_W-1:0] alloc_slot;
  logic        [SLOT_IDX_W-1:0] close_slot;

  assign slot_open = 32'(count_r) < SLOTS;
  assign alloc_block = block_of(i_alloc_blk);
  assign status_block = block_of(i_status_blk);
  assign head_block = block_of(i_head_blk);
  assign alloc_slot = slot_of(i_alloc_blk.rob);
  assign close_slot = slot_of(i_close.rob);

  // the oldest block not yet drained, searched from the oldest pack
  always_comb begin
    expect_head = 1'b0;
    expect_rob  = oldest_r;
    for (int step = SLOTS - 1; step >= 0; step--) begin
      logic [SLOT_IDX_W-1:0] slot;
      slot = SLOT_IDX_W'((32'(oldest_r) + step) % SLOTS);
      if (used_r[slot] && drained_r[slot] < arrived_r[slot]) begin
        expect_head = 1'b1;
        expect_rob  = slot;
      end
    end
    expect_block = {expect_rob, drained_r[expect_rob][LANE_IDX_W-1:0]};
  end

  assign head_complete = expect_head && (status_r[expect_block] || skip_r[expect_block]);
  assign oldest_complete = count_r != '0 && closed_r[oldest_r] && drained_r[oldest_r] == size_r[oldest_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r  <= '0;
      oldest_r <= '0;
      last_r   <= '0;
      count_r  <= '0;
      used_r   <= '0;
      closed_r <= '0;
      status_r <= '0;
      skip_r   <= '0;
    end else begin
      if (i_alloc_valid && i_alloc_first) begin
        alloc_r <= next_slot(alloc_r);
        last_r <= alloc_slot;
        used_r[alloc_slot] <= 1'b1;
      end
      if (i_free_valid) begin
        oldest_r <= next_slot(oldest_r);
        used_r[oldest_r] <= 1'b0;
        closed_r[oldest_r] <= 1'b0;
      end
      count_r <= count_r + COUNT_W'(i_alloc_valid && i_alloc_first) - COUNT_W'(i_free_valid);
      if (i_close_valid) closed_r[close_slot] <= 1'b1;
      if (i_drained) begin
        status_r[expect_block] <= 1'b0;
        skip_r[expect_block]   <= 1'b0;
      end
      if (i_status_valid) status_r[status_block] <= 1'b1;
      if (i_alloc_valid) skip_r[alloc_block] <= i_alloc_skip;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || (i_free_valid && oldest_r == SLOT_IDX_W'(slot))) begin
        arrived_r[slot] <= '0;
        drained_r[slot] <= '0;
      end else begin
        if (i_alloc_valid && alloc_slot == SLOT_IDX_W'(slot))
          arrived_r[slot] <= arrived_r[slot] + 1'b1;
        if (i_drained && expect_rob == SLOT_IDX_W'(slot)) drained_r[slot] <= drained_r[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_close_valid) size_r[close_slot] <= i_close.count;
    if (i_status_valid) posted_r[status_block] <= keep(i_status);
  end

  // cycles the head block has been complete without being drained, less those in which the
  // write queues held the drain for room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !head_complete || i_drained) wait_r <= '0;
    else if (!i_drain_held && 32'(wait_r) < PROGRESS_BOUND) wait_r <= wait_r + 1'b1;
  end

`ifdef FORMAL

  // single-expression forms for the solver
  always_comb begin
    if (i_rst_n) begin
      f_alloc_order :
      assert (!i_alloc_valid || (i_alloc_first ? (alloc_slot == alloc_r && slot_open && !used_r[alloc_r]
                                                  && i_alloc_blk.lane_slot == '0)
                                               : (count_r != '0 && alloc_slot == last_r
                                                  && pack_count_t'(i_alloc_blk.lane_slot) == arrived_r[last_r])));
      f_alloc_room :
      assert (!i_alloc_valid || i_alloc_first || !closed_r[last_r] || arrived_r[last_r] < size_r[last_r]);
      f_close_once : assert (!i_close_valid || !closed_r[close_slot]);
      f_status_owned :
      assert (!i_status_valid || (used_r[slot_of(
          i_status_blk.rob
      )] && !skip_r[status_block] && !status_r[status_block] &&
          pack_count_t'(i_status_blk.lane_slot) >= drained_r[slot_of(
          i_status_blk.rob
      )] && pack_count_t'(i_status_blk.lane_slot) < arrived_r[slot_of(
          i_status_blk.rob
      )]));
      f_head_present : assert (i_head_valid == expect_head);
      f_head_oldest : assert (!i_head_valid || head_block == expect_block);
      f_head_skip : assert (!i_head_valid || i_head_skip == skip_r[expect_block]);
      f_drain_status :
      assert (!i_drain_start || i_head_skip || keep(i_drain_status) == posted_r[head_block]);
      f_drain_complete : assert (!i_drained || head_complete);
      f_free_complete :
      assert (!i_free_valid || (oldest_complete && arrived_r[oldest_r] == size_r[oldest_r]));
      f_free_prompt : assert (!oldest_complete || i_free_valid);
    end
  end

  // reachability of the interesting cases
  always_comb begin
    if (i_rst_n) begin
      c_full : cover (!slot_open);
      c_turnover : cover (i_free_valid && i_alloc_valid && i_alloc_first);
      c_wrap : cover (i_free_valid && 32'(oldest_r) == SLOTS - 1);
      c_skip_free : cover (i_free_valid && skip_r[expect_block]);
      c_full_pack : cover (i_free_valid && 32'(size_r[oldest_r]) == PACK);
      c_close_first : cover (i_close_valid && arrived_r[close_slot] == '0);
      c_close_drained :
      cover (i_close_valid && used_r[close_slot] && drained_r[close_slot] == arrived_r[close_slot]
             && arrived_r[close_slot] != '0);
      c_status_out_of_order : cover (i_status_valid && status_block != expect_block);
    end
  end

  if (CHECK_PROGRESS) begin : g_progress
    always_comb begin
      if (i_rst_n) f_progress : assert (32'(wait_r) < PROGRESS_BOUND);
    end
  end

`elsif BT_SVA

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // concurrent forms for the simulators
  a_alloc_order :
  assert property (i_alloc_valid |-> (i_alloc_first ? (alloc_slot == alloc_r && slot_open && !used_r[alloc_r]
                                                       && i_alloc_blk.lane_slot == '0)
                                                    : (count_r != '0 && alloc_slot == last_r
                                                       && pack_count_t'(i_alloc_blk.lane_slot) == arrived_r[last_r])));
  a_alloc_room :
  assert property (i_alloc_valid && !i_alloc_first && closed_r[last_r] |-> arrived_r[last_r] < size_r[last_r]);
  a_close_once :
  assert property (i_close_valid |-> !closed_r[close_slot]);
  a_status_owned :
  assert property (i_status_valid |-> used_r[slot_of(
      i_status_blk.rob
  )] && !skip_r[status_block] && !status_r[status_block]);
  a_head_present :
  assert property (i_head_valid == expect_head);
  a_head_oldest :
  assert property (i_head_valid |-> head_block == expect_block);
  a_head_skip :
  assert property (i_head_valid |-> i_head_skip == skip_r[expect_block]);
  a_drain_status :
  assert property (i_drain_start && !i_head_skip |-> keep(i_drain_status) == posted_r[head_block]);
  a_drain_complete :
  assert property (i_drained |-> head_complete);
  a_free_complete :
  assert property (i_free_valid |-> oldest_complete && arrived_r[oldest_r] == size_r[oldest_r]);
  a_free_prompt :
  assert property (oldest_complete |-> i_free_valid);
  c_full :
  cover property (!slot_open);
  c_turnover :
  cover property (i_free_valid && i_alloc_valid && i_alloc_first);
  c_full_pack :
  cover property (i_free_valid && 32'(size_r[oldest_r]) == PACK);
  c_close_first :
  cover property (i_close_valid && arrived_r[close_slot] == '0);
  c_status_out_of_order :
  cover property (i_status_valid && status_block != expect_block);

  if (CHECK_PROGRESS) begin : g_progress
    a_progress :
    assert property (head_complete |-> 32'(wait_r) < PROGRESS_BOUND);
  end

`endif

endmodule
`default_nettype wire
