module bt_haz_pair_env_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // any two entries, free and the same in every cycle
    input rob_t i_first,
    input rob_t i_second,

    // inputs of the table that holds the pair at those entries
    input logic                 i_any_alloc_valid,
    input rob_t                 i_any_alloc_rob,
    input logic                 i_any_alloc_read,
    input logic                 i_any_alloc_write,
    input unit_t                i_any_alloc_start,
    input unit_end_t            i_any_alloc_end,
    input logic [ROB_SLOTS-1:0] i_any_read_retire,
    input logic [ROB_SLOTS-1:0] i_any_write_retire,

    // inputs of the table that holds it at entries 0 and 1
    input logic                 i_low_alloc_valid,
    input rob_t                 i_low_alloc_rob,
    input logic                 i_low_alloc_read,
    input logic                 i_low_alloc_write,
    input unit_t                i_low_alloc_start,
    input unit_end_t            i_low_alloc_end,
    input logic [ROB_SLOTS-1:0] i_low_read_retire,
    input logic [ROB_SLOTS-1:0] i_low_write_retire
);

  localparam rob_t LOW_FIRST = rob_t'(0);
  localparam rob_t LOW_SECOND = rob_t'(1);

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  rob_t first_r;
  rob_t second_r;
  always_ff @(posedge i_clk) begin
    first_r  <= i_first;
    second_r <= i_second;
  end
  always_comb begin
    assume (i_first != i_second);
    if (started_r) assume (i_first == first_r && i_second == second_r);
  end

  // the two tables
  bt_harq_haz u_any (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid  (i_any_alloc_valid),
      .i_alloc_rob    (i_any_alloc_rob),
      .i_alloc_read   (i_any_alloc_read),
      .i_alloc_write  (i_any_alloc_write),
      .i_alloc_start  (i_any_alloc_start),
      .i_alloc_end    (i_any_alloc_end),
      .i_read_retire  (i_any_read_retire),
      .i_write_retire (i_any_write_retire),
      .o_read_active  (),
      .o_write_active (),
      .o_read_blocked (),
      .o_write_blocked()
  );

  bt_harq_haz u_low (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid  (i_low_alloc_valid),
      .i_alloc_rob    (i_low_alloc_rob),
      .i_alloc_read   (i_low_alloc_read),
      .i_alloc_write  (i_low_alloc_write),
      .i_alloc_start  (i_low_alloc_start),
      .i_alloc_end    (i_low_alloc_end),
      .i_read_retire  (i_low_read_retire),
      .i_write_retire (i_low_write_retire),
      .o_read_active  (),
      .o_write_active (),
      .o_read_blocked (),
      .o_write_blocked()
  );

  // The pair sees the same allocations and retires in both tables. Every other entry is
  // free in each table on its own.
  function automatic logic alloc_same(input rob_t any_entry, input rob_t low_entry);
    logic any_hit;
    logic low_hit;
    any_hit = i_any_alloc_valid && i_any_alloc_rob == any_entry;
    low_hit = i_low_alloc_valid && i_low_alloc_rob == low_entry;
    return any_hit == low_hit && (!any_hit || (i_any_alloc_read == i_low_alloc_read
        && i_any_alloc_write == i_low_alloc_write && i_any_alloc_start == i_low_alloc_start
        && i_any_alloc_end == i_low_alloc_end));
  endfunction

  always_comb begin
    assume (alloc_same(i_first, LOW_FIRST) && alloc_same(i_second, LOW_SECOND));
    assume (i_any_read_retire[i_first] == i_low_read_retire[LOW_FIRST]);
    assume (i_any_read_retire[i_second] == i_low_read_retire[LOW_SECOND]);
    assume (i_any_write_retire[i_first] == i_low_write_retire[LOW_FIRST]);
    assume (i_any_write_retire[i_second] == i_low_write_retire[LOW_SECOND]);
  end

`ifdef FORMAL

  // an entry's state as far as the pair goes: its active bits, its ranges while active and
  // its wait bits on the other entry while active
  function automatic logic entry_same(input rob_t any_entry, input rob_t any_other,
                                      input rob_t low_entry, input rob_t low_other);
    logic read_on;
    logic write_on;
    read_on  = u_any.read_active_r[any_entry];
    write_on = u_any.write_active_r[any_entry];
    return read_on == u_low.read_active_r[low_entry]
        && write_on == u_low.write_active_r[low_entry]
        && (!read_on || (u_any.start_r[any_entry] == u_low.start_r[low_entry]
            && u_any.end_r[any_entry] == u_low.end_r[low_entry]
            && u_any.read_on_write_r[any_entry][any_other]
               == u_low.read_on_write_r[low_entry][low_other]))
        && (!write_on || (u_any.start_r[any_entry] == u_low.start_r[low_entry]
            && u_any.end_r[any_entry] == u_low.end_r[low_entry]
            && u_any.write_on_read_r[any_entry][any_other]
               == u_low.write_on_read_r[low_entry][low_other]
            && u_any.write_on_write_r[any_entry][any_other]
               == u_low.write_on_write_r[low_entry][low_other]));
  endfunction

  always_comb begin
    if (i_rst_n) begin
      f_pair_first : assert (entry_same(i_first, i_second, LOW_FIRST, LOW_SECOND));
      f_pair_second : assert (entry_same(i_second, i_first, LOW_SECOND, LOW_FIRST));
    end
  end

`endif

endmodule
