module bt_rob_fv
  import bt_pkg::*;
#(
    parameter bit          CHECK_PROGRESS = 1'b1,
    // a start cycle, the largest block's words, a flush word and the status word
    parameter int unsigned PROGRESS_BOUND = ROB_WORDS + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // task offer and slot allocation
    input logic i_task_valid,
    input logic i_task_ready,
    input logic i_task_desc_err,
    input logic i_alloc_valid,
    input rob_t i_alloc_rob,
    input logic i_alloc_skip,

    // status into the reorder buffer
    input logic       i_status_valid,
    input rob_t       i_status_rob,
    input cb_status_t i_status,

    // drain head and slot return
    input logic       i_head_valid,
    input rob_t       i_head_rob,
    input logic       i_head_skip,
    input logic       i_drain_start,
    input cb_status_t i_drain_status,
    input logic       i_drain_held,
    input logic       i_free_valid,

    // slots that the dispatch unit still counts as used while they cross registers on their
    // way to or from the output unit
    input logic [1:0] i_unseen
);

  localparam int unsigned COUNT_W = $clog2(ROB_SLOTS + 1);
  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 1);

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
  // verilator lint_on UNUSEDSIGNAL

  rob_t alloc_r;
  rob_t oldest_r;
  logic [COUNT_W-1:0] count_r;
  logic [ROB_SLOTS-1:0] used_r;
  logic [ROB_SLOTS-1:0] status_r;
  logic [ROB_SLOTS-1:0] skip_r;
  kept_t [ROB_SLOTS-1:0] posted_r;
  logic [WAIT_W-1:0] wait_r;

  logic oldest_complete;
  logic slot_open;
  logic offer_open;

  assign slot_open = 32'(count_r) < ROB_SLOTS;
  assign offer_open = 32'(count_r) + 32'(i_unseen) < ROB_SLOTS;
  assign oldest_complete = count_r != '0 && (status_r[oldest_r] || skip_r[oldest_r]);

  // reference slot ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r  <= '0;
      oldest_r <= '0;
      count_r  <= '0;
      used_r   <= '0;
      status_r <= '0;
      skip_r   <= '0;
    end else begin
      if (i_alloc_valid) alloc_r <= alloc_r + 1'b1;
      if (i_free_valid) oldest_r <= oldest_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_alloc_valid) - COUNT_W'(i_free_valid);

      if (i_free_valid) begin
        used_r[oldest_r]   <= 1'b0;
        status_r[oldest_r] <= 1'b0;
        skip_r[oldest_r]   <= 1'b0;
      end
      if (i_status_valid) status_r[i_status_rob] <= 1'b1;
      if (i_alloc_valid) begin
        used_r[i_alloc_rob] <= 1'b1;
        skip_r[i_alloc_rob] <= i_alloc_skip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_status_valid) posted_r[i_status_rob] <= keep(i_status);
  end

  // cycles the oldest slot has been complete without being returned, less those in which the
  // write queues held the drain for room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !oldest_complete || i_free_valid) wait_r <= '0;
    else if (!i_drain_held && 32'(wait_r) < PROGRESS_BOUND) wait_r <= wait_r + 1'b1;
  end

`ifdef FORMAL

  // single-expression forms for the solver
  always_comb begin
    if (i_rst_n) begin
      f_alloc_order : assert (!i_alloc_valid || i_alloc_rob == alloc_r);
      f_alloc_free : assert (!i_alloc_valid || (slot_open && !used_r[i_alloc_rob]));
      f_status_owned :
      assert (!i_status_valid
              || (used_r[i_status_rob] && !skip_r[i_status_rob] && !status_r[i_status_rob]));
      f_head_oldest : assert (!i_head_valid || (count_r != '0 && i_head_rob == oldest_r));
      f_head_skip : assert (!i_head_valid || i_head_skip == skip_r[oldest_r]);
      f_head_present : assert (i_head_valid || count_r == '0);
      f_drain_status :
      assert (!i_drain_start || i_head_skip || keep(i_drain_status) == posted_r[i_head_rob]);
      f_free_order : assert (!i_free_valid || (i_head_valid && i_head_rob == oldest_r));
      f_free_complete : assert (!i_free_valid || oldest_complete);
      f_slot_offered : assert (!(i_task_valid && i_task_desc_err && offer_open) || i_task_ready);
    end
  end

  // reachability of the interesting cases
  always_comb begin
    if (i_rst_n) begin
      c_full : cover (!slot_open);
      c_turnover : cover (i_free_valid && i_alloc_valid);
      c_wrap : cover (i_free_valid && oldest_r == rob_t'(ROB_SLOTS - 1));
      c_skip_free : cover (i_free_valid && skip_r[oldest_r]);
      c_status_out_of_order : cover (i_status_valid && i_status_rob != oldest_r);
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
  assert property (i_alloc_valid |-> i_alloc_rob == alloc_r);
  a_alloc_free :
  assert property (i_alloc_valid |-> slot_open && !used_r[i_alloc_rob]);
  a_status_owned :
  assert property (i_status_valid
                   |-> used_r[i_status_rob] && !skip_r[i_status_rob] && !status_r[i_status_rob]);
  a_head_oldest :
  assert property (i_head_valid |-> count_r != '0 && i_head_rob == oldest_r);
  a_head_skip :
  assert property (i_head_valid |-> i_head_skip == skip_r[oldest_r]);
  a_head_present :
  assert property (!i_head_valid |-> count_r == '0);
  a_drain_status :
  assert property (i_drain_start && !i_head_skip |-> keep(i_drain_status) == posted_r[i_head_rob]);
  a_free_order :
  assert property (i_free_valid |-> i_head_valid && i_head_rob == oldest_r);
  a_free_complete :
  assert property (i_free_valid |-> oldest_complete);
  a_slot_offered :
  assert property (i_task_valid && i_task_desc_err && offer_open |-> i_task_ready);
  c_full :
  cover property (!slot_open);
  c_turnover :
  cover property (i_free_valid && i_alloc_valid);
  c_wrap :
  cover property (i_free_valid && oldest_r == rob_t'(ROB_SLOTS - 1));
  c_skip_free :
  cover property (i_free_valid && skip_r[oldest_r]);
  c_status_out_of_order :
  cover property (i_status_valid && i_status_rob != oldest_r);

  if (CHECK_PROGRESS) begin : g_progress
    a_progress :
    assert property (oldest_complete |-> 32'(wait_r) < PROGRESS_BOUND);
  end

`endif

endmodule
