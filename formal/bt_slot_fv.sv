`default_nettype none
module bt_slot_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
#(
    // every slot in simulation, one free slot (i_watch) for the solver
    parameter bit ALL_SLOTS = 1'b1
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input slot_t i_watch,

    // operation in its second cycle, with the word it read
    input logic       i_sweep,
    input logic       i_op_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the record fields of an operation only matter to the decision
    input slot_op_t   i_op,
    // verilator lint_on UNUSEDSIGNAL
    input slot_word_t i_current,

    // table write port
    input logic       i_we,
    input slot_t      i_waddr,
    input slot_word_t i_wdata
);

  localparam int unsigned WATCHED = ALL_SLOTS ? HARQ_SLOTS : 1;
  localparam int unsigned INDEX_W = ALL_SLOTS ? SLOT_W : 1;

  function automatic logic watched(input slot_t slot);
    return ALL_SLOTS || slot == i_watch;
  endfunction

  function automatic logic [INDEX_W-1:0] index(input slot_t slot);
    return ALL_SLOTS ? INDEX_W'(slot) : '0;
  endfunction

  function automatic slot_word_t cleared(input gen_t gen);
    return '{info: '{gen: gen + 1'b1, state: SLOT_EMPTY, rec_fmt: HARQ_FMT_8, default: '0}, bitmap: '0};
  endfunction

  // reference copy of the table, written from the table's own write port
  slot_word_t shadow_r[WATCHED];
  logic [WATCHED-1:0] known_r;

  always_ff @(posedge i_clk) begin
    if (i_we && watched(i_waddr)) shadow_r[index(i_waddr)] <= i_wdata;
  end

  // the sweep after reset rewrites every slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) known_r <= '0;
    else if (i_we && watched(i_waddr)) known_r[index(i_waddr)] <= 1'b1;
  end

  // the operation against the slot it names
  logic on_watch;
  slot_word_t old_word;
  logic old_known;
  slot_word_t new_word;
  logic update;
  logic retire;
  logic stale;
  logic invalid_kept;

  assign on_watch = i_op_valid && watched(i_op.slot);
  assign old_word = shadow_r[index(i_op.slot)];
  assign old_known = known_r[index(i_op.slot)];
  assign new_word = (i_we && i_waddr == i_op.slot) ? i_wdata : old_word;
  assign update = i_op.kind inside {OP_SET, OP_UNSET, OP_WRITE_ERR, OP_INVALID, OP_JOBEND};
  assign retire = i_op.kind inside {OP_SET, OP_UNSET, OP_WRITE_ERR};
  assign stale = i_op.gen != old_word.info.gen;
  assign invalid_kept = new_word.info.state == SLOT_INVALID && !new_word.info.rec_valid
      && new_word.bitmap == '0;

  // a combining decision on a record of another storage format or scale
  logic store_changed;
  logic restarted;
  assign store_changed = on_watch && i_op.kind == OP_DECIDE && !i_op.new_data
      && (old_word.info.rec_fmt != i_op.fmt || old_word.info.rec_scale != i_op.scale);
  assign restarted = new_word.info.gen == old_word.info.gen + 1'b1 && new_word.info.rec_valid
      && new_word.info.rec_fmt == i_op.fmt && new_word.info.rec_scale == i_op.scale
      && new_word.bitmap == '0;

  // the operation of the cycle before, for a clear that follows a retire
  logic prev_retire_r;
  logic prev_clear_r;
  slot_t prev_slot_r;
  gen_t prev_gen_r;
  slot_state_e prev_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_retire_r <= 1'b0;
      prev_clear_r  <= 1'b0;
    end else begin
      prev_retire_r <= on_watch && retire;
      prev_clear_r  <= on_watch && i_op.kind == OP_SW_CLEAR;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_slot_r <= i_op.slot;
    prev_gen_r <= old_word.info.gen;
    prev_state_r <= old_word.info.state;
  end

  logic clear_after_retire;
  assign clear_after_retire = on_watch && i_op.kind == OP_SW_CLEAR && prev_retire_r
      && prev_slot_r == i_op.slot;

`ifdef FORMAL

  always_comb begin
    if (i_rst_n) begin
      f_write_slot : assert (!i_we || i_sweep || (i_op_valid && i_waddr == i_op.slot));
      f_current : assert (!on_watch || (old_known && i_current == old_word));
      f_stale : assert (!(on_watch && update && stale) || new_word == old_word);
      f_gen_kept :
      assert (!on_watch || i_op.kind == OP_DECIDE || i_op.kind == OP_SW_CLEAR
              || new_word.info.gen == old_word.info.gen);
      f_gen_step :
      assert (!on_watch || new_word.info.gen == old_word.info.gen
              || new_word.info.gen == old_word.info.gen + 1'b1);
      f_invalid_clean :
      assert (!(i_we && watched(i_waddr)) || i_wdata.info.state != SLOT_INVALID
              || (!i_wdata.info.rec_valid && i_wdata.bitmap == '0));
      f_invalid_holds :
      assert (!(on_watch && old_word.info.state == SLOT_INVALID
                && new_word.info.gen == old_word.info.gen) || invalid_kept);
      f_clear : assert (!(on_watch && i_op.kind == OP_SW_CLEAR) || new_word == cleared(old_word.info.gen));
      f_clear_wins : assert (!clear_after_retire || new_word == cleared(prev_gen_r));
      f_store_restart : assert (!store_changed || restarted);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_stale_set : cover (on_watch && i_op.kind == OP_SET && stale);
      c_stale_error : cover (on_watch && i_op.kind == OP_WRITE_ERR && stale);
      c_invalid_unset :
      cover (on_watch && i_op.kind == OP_UNSET && !stale
             && old_word.info.state == SLOT_INVALID);
      c_invalid_decide :
      cover (on_watch && i_op.kind == OP_DECIDE && old_word.info.state == SLOT_INVALID);
      c_clear_after_set : cover (clear_after_retire && prev_state_r == SLOT_HELD);
      c_retire_after_clear : cover (on_watch && retire && prev_clear_r && prev_slot_r == i_op.slot);
      c_store_restart :
      cover (store_changed && old_word.info.rec_valid && old_word.info.state != SLOT_INVALID
             && old_word.info.rec_c == i_op.c && old_word.info.rec_ncb == i_op.ncb);
    end
  end

`elsif BT_SVA

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  a_write_slot :
  assert property (i_we && !i_sweep |-> i_op_valid && i_waddr == i_op.slot);
  a_current :
  assert property (on_watch |-> old_known && i_current == old_word);
  a_stale :
  assert property (on_watch && update && stale |-> new_word == old_word);
  a_gen_kept :
  assert property (on_watch && i_op.kind != OP_DECIDE && i_op.kind != OP_SW_CLEAR
                   |-> new_word.info.gen == old_word.info.gen);
  a_gen_step :
  assert property (on_watch
                   |-> new_word.info.gen == old_word.info.gen
                       || new_word.info.gen == old_word.info.gen + 1'b1);
  a_invalid_clean :
  assert property (i_we && watched(i_waddr) && i_wdata.info.state == SLOT_INVALID
                   |-> !i_wdata.info.rec_valid && i_wdata.bitmap == '0);
  a_invalid_holds :
  assert property (on_watch && old_word.info.state == SLOT_INVALID
                   && new_word.info.gen == old_word.info.gen |-> invalid_kept);
  a_clear :
  assert property (on_watch && i_op.kind == OP_SW_CLEAR |-> new_word == cleared(old_word.info.gen));
  a_clear_wins :
  assert property (clear_after_retire |-> new_word == cleared(prev_gen_r));
  a_store_restart :
  assert property (store_changed |-> restarted);
  c_stale_set :
  cover property (on_watch && i_op.kind == OP_SET && stale);
  c_stale_error :
  cover property (on_watch && i_op.kind == OP_WRITE_ERR && stale);
  c_invalid_unset :
  cover property (on_watch && i_op.kind == OP_UNSET && !stale
                  && old_word.info.state == SLOT_INVALID);
  c_invalid_decide :
  cover property (on_watch && i_op.kind == OP_DECIDE && old_word.info.state == SLOT_INVALID);
  c_clear_after_set :
  cover property (clear_after_retire && prev_state_r == SLOT_HELD);
  c_retire_after_clear :
  cover property (on_watch && retire && prev_clear_r && prev_slot_r == i_op.slot);
  c_store_restart :
  cover property (store_changed && old_word.info.rec_valid && old_word.info.state != SLOT_INVALID
                  && old_word.info.rec_c == i_op.c && old_word.info.rec_ncb == i_op.ncb);

`endif

endmodule
`default_nettype wire
