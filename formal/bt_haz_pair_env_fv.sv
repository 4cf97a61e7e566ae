`default_nettype none
module bt_haz_pair_env_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // any two entries, free and the same in every cycle
    input haz_t i_first,
    input haz_t i_second,

    // inputs of the table that holds the pair at those entries
    input logic                   i_any_alloc_valid,
    input logic                   i_any_alloc_read,
    input haz_t                   i_any_alloc_read_entry,
    input logic                   i_any_alloc_write,
    input haz_t                   i_any_alloc_write_entry,
    input unit_t                  i_any_alloc_start,
    input unit_end_t              i_any_alloc_end,
    input logic [HAZ_ENTRIES-1:0] i_any_read_retire,
    input logic [HAZ_ENTRIES-1:0] i_any_write_retire,

    // inputs of the table that holds it at entries 0 and 1
    input logic                   i_low_alloc_valid,
    input logic                   i_low_alloc_read,
    input haz_t                   i_low_alloc_read_entry,
    input logic                   i_low_alloc_write,
    input haz_t                   i_low_alloc_write_entry,
    input unit_t                  i_low_alloc_start,
    input unit_end_t              i_low_alloc_end,
    input logic [HAZ_ENTRIES-1:0] i_low_read_retire,
    input logic [HAZ_ENTRIES-1:0] i_low_write_retire
);

  localparam haz_t LOW_FIRST = haz_t'(0);
  localparam haz_t LOW_SECOND = haz_t'(1);

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  haz_t first_r;
  haz_t second_r;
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
      .i_alloc_valid      (i_any_alloc_valid),
      .i_alloc_read       (i_any_alloc_read),
      .i_alloc_read_entry (i_any_alloc_read_entry),
      .i_alloc_write      (i_any_alloc_write),
      .i_alloc_write_entry(i_any_alloc_write_entry),
      .i_alloc_start      (i_any_alloc_start),
      .i_alloc_end        (i_any_alloc_end),
      .i_read_retire      (i_any_read_retire),
      .i_write_retire     (i_any_write_retire),
      .o_read_active      (),
      .o_write_active     (),
      .o_blocked          ()
  );

  bt_harq_haz u_low (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid      (i_low_alloc_valid),
      .i_alloc_read       (i_low_alloc_read),
      .i_alloc_read_entry (i_low_alloc_read_entry),
      .i_alloc_write      (i_low_alloc_write),
      .i_alloc_write_entry(i_low_alloc_write_entry),
      .i_alloc_start      (i_low_alloc_start),
      .i_alloc_end        (i_low_alloc_end),
      .i_read_retire      (i_low_read_retire),
      .i_write_retire     (i_low_write_retire),
      .o_read_active      (),
      .o_write_active     (),
      .o_blocked          ()
  );

  // The pair sees the same allocations and retires in both tables. Every other entry is
  // free in each table on its own.
  function automatic logic alloc_same(input haz_t any_entry, input haz_t low_entry);
    logic any_read;
    logic any_write;
    logic low_read;
    logic low_write;
    any_read = i_any_alloc_valid && i_any_alloc_read && i_any_alloc_read_entry == any_entry;
    any_write = i_any_alloc_valid && i_any_alloc_write && i_any_alloc_write_entry == any_entry;
    low_read = i_low_alloc_valid && i_low_alloc_read && i_low_alloc_read_entry == low_entry;
    low_write = i_low_alloc_valid && i_low_alloc_write && i_low_alloc_write_entry == low_entry;
    return any_read == low_read && any_write == low_write && (!(any_read || any_write)
        || (i_any_alloc_start == i_low_alloc_start && i_any_alloc_end == i_low_alloc_end));
  endfunction

  always_comb begin
    assume (alloc_same(i_first, LOW_FIRST) && alloc_same(i_second, LOW_SECOND));
    assume (i_any_read_retire[i_first] == i_low_read_retire[LOW_FIRST]);
    assume (i_any_read_retire[i_second] == i_low_read_retire[LOW_SECOND]);
    assume (i_any_write_retire[i_first] == i_low_write_retire[LOW_FIRST]);
    assume (i_any_write_retire[i_second] == i_low_write_retire[LOW_SECOND]);
  end

`ifdef FORMAL

  // an entry's state as far as the pair goes: its active bits, and its range and its wait
  // bit on the other entry while active
  function automatic logic entry_same(input haz_t any_entry, input haz_t any_other,
                                      input haz_t low_entry, input haz_t low_other);
    logic active;
    active = u_any.read_active_r[any_entry] || u_any.write_active_r[any_entry];
    return u_any.read_active_r[any_entry] == u_low.read_active_r[low_entry]
        && u_any.write_active_r[any_entry] == u_low.write_active_r[low_entry]
        && (!active || (u_any.start_r[any_entry] == u_low.start_r[low_entry]
            && u_any.end_r[any_entry] == u_low.end_r[low_entry]
            && u_any.wait_r[any_entry][any_other] == u_low.wait_r[low_entry][low_other]));
  endfunction

  always_comb begin
    if (i_rst_n) begin
      f_pair_first : assert (entry_same(i_first, i_second, LOW_FIRST, LOW_SECOND));
      f_pair_second : assert (entry_same(i_second, i_first, LOW_SECOND, LOW_FIRST));
    end
  end

`endif

endmodule
`default_nettype wire
