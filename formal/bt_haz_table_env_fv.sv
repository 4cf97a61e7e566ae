`default_nettype none
module bt_haz_table_env_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
#(
    // ranges end at or below this unit, 0 for no limit
    parameter int unsigned END_LIMIT    = 0,
    // entries the blocks may take; the pair proof carries the result to all of them
    parameter int unsigned ENTRIES_USED = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // the entry whose events are checked, free and the same in every cycle
    input haz_t i_watch,

    // entries of one block, at any two free entries
    input logic      i_alloc_valid,
    input logic      i_alloc_read,
    input haz_t      i_alloc_read_entry,
    input haz_t      i_alloc_write_entry,
    input unit_t     i_alloc_start,
    input unit_end_t i_alloc_end,

    // the users, free within the rules below
    input logic                   i_read_grant,
    input haz_t                   i_read_grant_entry,
    input logic                   i_read_issue,
    input haz_t                   i_read_issue_entry,
    input logic                   i_read_done,
    input haz_t                   i_read_done_entry,
    input logic [HAZ_ENTRIES-1:0] i_read_retire,
    input logic                   i_write_start,
    input logic                   i_write_cancel,
    input logic                   i_write_drop,
    input haz_t                   i_write_entry,
    input logic                   i_write_done,
    input haz_t                   i_write_done_entry,
    input logic [HAZ_ENTRIES-1:0] i_write_retire
);

  typedef logic [HAZ_ENTRIES-1:0] mask_t;

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  haz_t watch_r;
  always_ff @(posedge i_clk) watch_r <= i_watch;
  always_comb begin
    if (started_r) assume (i_watch == watch_r);
  end

  // design under proof
  mask_t read_active;
  mask_t write_active;
  mask_t blocked;

  bt_harq_haz u_haz (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid,
      .i_alloc_read,
      .i_alloc_read_entry,
      .i_alloc_write(1'b1),
      .i_alloc_write_entry,
      .i_alloc_start,
      .i_alloc_end,
      .i_read_retire,
      .i_write_retire,
      .o_read_active(read_active),
      .o_write_active(write_active),
      .o_blocked(blocked)
  );

  bt_haz_fv #(
      .CHECK_BOUND(1'b0)
  ) haz_fv (
      .i_clk,
      .i_rst_n,
      .i_focus(mask_t'(1) << i_watch),
      .i_alloc_valid,
      .i_alloc_read,
      .i_alloc_read_entry,
      .i_alloc_write(1'b1),
      .i_alloc_write_entry,
      .i_alloc_start,
      .i_alloc_end,
      .i_read_grant,
      .i_read_grant_entry,
      .i_read_issue,
      .i_read_issue_entry,
      .i_read_done,
      .i_read_done_entry,
      .i_read_skip(1'b0),
      .i_read_skip_entry('0),
      .i_read_retire,
      .i_write_start,
      .i_write_cancel,
      .i_write_drop,
      .i_write_entry,
      .i_write_done,
      .i_write_done_entry,
      .i_write_retire,
      .i_retire_held(1'b0)
  );

  mask_t ra;
  mask_t wa;
  mask_t rg;
  mask_t wg;
  assign ra = haz_fv.read_active_r;
  assign wa = haz_fv.write_active_r;
  assign rg = haz_fv.read_granted_r;
  assign wg = haz_fv.write_granted_r;

  // Every HARQ block has a write entry. A range is not empty, and an entry is allocated
  // again only after it has retired.
  always_comb begin
    if (i_alloc_valid) begin
      assume (32'(i_alloc_write_entry) < ENTRIES_USED);
      assume (!read_active[i_alloc_write_entry] && !write_active[i_alloc_write_entry]);
      if (i_alloc_read) begin
        assume (32'(i_alloc_read_entry) < ENTRIES_USED);
        assume (!read_active[i_alloc_read_entry] && !write_active[i_alloc_read_entry]);
        assume (i_alloc_read_entry != i_alloc_write_entry);
      end
      assume ({1'b0, i_alloc_start} < i_alloc_end);
      assume (END_LIMIT == 0 || i_alloc_end <= unit_end_t'(END_LIMIT));
    end
  end

  // The users act on an entry only while the table shows it unblocked, and each event once.
  always_comb begin
    if (i_read_grant) begin
      assume (ra[i_read_grant_entry] && !rg[i_read_grant_entry] && !blocked[i_read_grant_entry]);
    end
    if (i_read_issue) assume (ra[i_read_issue_entry] && rg[i_read_issue_entry]);
    if (i_read_done) assume (ra[i_read_done_entry] && rg[i_read_done_entry]);
    assume ((i_read_retire & ~(ra & rg)) == '0);
    assume (32'(i_write_start) + 32'(i_write_cancel) + 32'(i_write_drop) <= 1);
    if (i_write_start || i_write_cancel) assume (!blocked[i_write_entry]);
    if (i_write_start || i_write_cancel || i_write_drop) begin
      assume (wa[i_write_entry] && !wg[i_write_entry]);
    end
    if (i_write_done) assume (wa[i_write_done_entry] && haz_fv.write_effect_r[i_write_done_entry]);
    assume ((i_write_retire & ~(wa & wg)) == '0);
  end

`ifdef FORMAL

  // Lemmas: the table's bits and ranges against the reference, and the row of the watched
  // entry. Because the entry is free, this covers every entry.
  function automatic mask_t in_the_way(input haz_t q);
    mask_t result;
    for (int p = 0; p < HAZ_ENTRIES; p++) begin
      result[p] = {1'b0, haz_fv.start_r[p]} < haz_fv.end_r[q]
          && {1'b0, haz_fv.start_r[q]} < haz_fv.end_r[p];
    end
    return result & haz_fv.older_r[q];
  endfunction

  always_comb begin
    if (i_rst_n) begin
      l_read_active : assert (u_haz.read_active_r == ra);
      l_write_active : assert (u_haz.write_active_r == wa);
      l_kinds : assert ((ra & wa) == '0 && (ra & wg) == '0 && (wa & rg) == '0);
      l_unused : assert (ENTRIES_USED == HAZ_ENTRIES || ((ra | wa) >> ENTRIES_USED) == '0);
      l_effect : assert ((haz_fv.write_effect_r & ~wg) == '0);
      l_older_self : assert (!(ra[i_watch] || wa[i_watch]) || !haz_fv.older_r[i_watch][i_watch]);
      l_read_row :
      assert (!ra[i_watch] || u_haz.wait_r[i_watch] == (wa & in_the_way(i_watch)));
      l_write_row :
      assert (!wa[i_watch] || u_haz.wait_r[i_watch] == ((ra | wa) & in_the_way(i_watch)));
      l_read_clear : assert (!(ra[i_watch] && rg[i_watch]) || (wa & in_the_way(i_watch)) == '0);
      l_write_clear :
      assert (!(wa[i_watch] && wg[i_watch] && haz_fv.write_effect_r[i_watch])
              || ((ra | wa) & in_the_way(i_watch)) == '0);
    end
  end

  for (genvar p = 0; p < HAZ_ENTRIES; p++) begin : g_range
    always_comb begin
      if (i_rst_n) begin
        l_range :
        assert (!(ra[p] || wa[p])
                || (u_haz.start_r[p] == haz_fv.start_r[p]
                    && u_haz.end_r[p] == haz_fv.end_r[p]
                    && {1'b0, haz_fv.start_r[p]} < haz_fv.end_r[p]
                    && (END_LIMIT == 0 || haz_fv.end_r[p] <= unit_end_t'(END_LIMIT))));
      end
    end
  end

`endif

endmodule
`default_nettype wire
