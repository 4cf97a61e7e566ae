`default_nettype none
module bt_haz_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
#(
    parameter bit          CHECK_BOUND  = 1'b1,
    // a write-back waits behind at most every other entry in the retire queue, counted in
    // cycles that no job end takes from the retire queue
    parameter int unsigned RETIRE_BOUND = HAZ_ENTRIES + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries whose events are checked; the reference follows every entry
    input logic [HAZ_ENTRIES-1:0] i_focus,

    // the read and write entries of one block
    input logic      i_alloc_valid,
    input logic      i_alloc_read,
    input haz_t      i_alloc_read_entry,
    input logic      i_alloc_write,
    input haz_t      i_alloc_write_entry,
    input unit_t     i_alloc_start,
    input unit_end_t i_alloc_end,

    // a read is granted at the read stage and issued as bursts later
    input logic                 i_read_grant,
    input haz_t                 i_read_grant_entry,
    input logic                 i_read_issue,
    input haz_t                 i_read_issue_entry,
    input logic                 i_read_done,
    input haz_t                 i_read_done_entry,
    input logic                 i_read_skip,
    input haz_t                 i_read_skip_entry,
    input logic [HAZ_ENTRIES-1:0] i_read_retire,

    // a write-back starts, is cancelled, or is dropped by an abort, and ends at its last
    // write response
    input logic                 i_write_start,
    input logic                 i_write_cancel,
    input logic                 i_write_drop,
    input haz_t                 i_write_entry,
    input logic                 i_write_done,
    input haz_t                 i_write_done_entry,
    input logic [HAZ_ENTRIES-1:0] i_write_retire,

    // a job end has the slot table ahead of the retire queue
    input logic i_retire_held
);

  localparam int unsigned WAIT_W = $clog2(RETIRE_BOUND + 1);

  typedef logic [HAZ_ENTRIES-1:0] mask_t;

  // reference table: entries, their ranges and which block is older
  mask_t read_active_r;
  mask_t write_active_r;
  mask_t read_granted_r;
  mask_t write_granted_r;
  mask_t write_effect_r;
  mask_t read_done_r;
  mask_t write_done_r;
  unit_t [HAZ_ENTRIES-1:0] start_r;
  unit_end_t [HAZ_ENTRIES-1:0] end_r;
  mask_t [HAZ_ENTRIES-1:0] older_r;
  logic [HAZ_ENTRIES-1:0][WAIT_W-1:0] read_wait_r;
  logic [HAZ_ENTRIES-1:0][WAIT_W-1:0] write_wait_r;

  mask_t overlap_read_grant;
  mask_t overlap_read_issue;
  mask_t overlap_write;
  mask_t [HAZ_ENTRIES-1:0] retire_way;
  mask_t blocks_read_grant;
  mask_t blocks_read_issue;
  mask_t blocks_write;
  mask_t blocks_retire;
  logic write_grant;
  mask_t write_retire_effect;
  mask_t read_done;
  mask_t write_done;
  mask_t alloc_read;
  mask_t alloc_write;

  always_comb begin
    alloc_read  = '0;
    alloc_write = '0;
    if (i_alloc_valid && i_alloc_read) alloc_read[i_alloc_read_entry] = 1'b1;
    if (i_alloc_valid && i_alloc_write) alloc_write[i_alloc_write_entry] = 1'b1;
  end

  function automatic logic overlaps(input int unsigned first, input int unsigned second);
    return {1'b0, start_r[first]} < end_r[second] && {1'b0, start_r[second]} < end_r[first];
  endfunction

  assign write_grant = i_write_start || i_write_cancel;
  assign write_retire_effect = i_write_retire & write_effect_r & i_focus;

  // events of the checked entries
  logic checked_alloc;
  logic checked_read_grant;
  logic checked_read_issue;
  logic checked_write;
  logic checked_write_grant;
  mask_t checked_read_retire;
  mask_t checked_write_retire;
  assign checked_alloc = ((alloc_read | alloc_write) & i_focus) != '0;
  assign checked_read_grant = i_read_grant && i_focus[i_read_grant_entry];
  assign checked_read_issue = i_read_issue && i_focus[i_read_issue_entry];
  assign checked_write = (write_grant || i_write_drop) && i_focus[i_write_entry];
  assign checked_write_grant = write_grant && i_focus[i_write_entry];
  assign checked_read_retire = i_read_retire & i_focus;
  assign checked_write_retire = i_write_retire & i_focus;

  // accesses that have ended, a cancel or a drop at once
  always_comb begin
    read_done = '0;
    if (i_read_done) read_done[i_read_done_entry] = 1'b1;
    if (i_read_skip) read_done[i_read_skip_entry] = 1'b1;
    write_done = '0;
    if (i_write_done) write_done[i_write_done_entry] = 1'b1;
    if (i_write_cancel || i_write_drop) write_done[i_write_entry] = 1'b1;
  end

  // older entries in the way of each event
  always_comb begin
    for (int p = 0; p < HAZ_ENTRIES; p++) begin
      overlap_read_grant[p] = overlaps(p, 32'(i_read_grant_entry));
      overlap_read_issue[p] = overlaps(p, 32'(i_read_issue_entry));
      overlap_write[p] = overlaps(p, 32'(i_write_entry));
    end
    blocks_read_grant = write_active_r & older_r[i_read_grant_entry] & overlap_read_grant;
    blocks_read_issue = write_active_r & older_r[i_read_issue_entry] & overlap_read_issue;
    blocks_write = (read_active_r | write_active_r) & older_r[i_write_entry] & overlap_write;
    blocks_retire = '0;
    for (int q = 0; q < HAZ_ENTRIES; q++) begin
      if (write_retire_effect[q]) blocks_retire |= write_active_r & older_r[q] & retire_way[q];
    end
  end

  // the entries that overlap each retiring one, unrolled by generate to stay within the
  // elaborator's loop limit at 64 entries
  for (genvar q = 0; q < HAZ_ENTRIES; q++) begin : g_retire_way
    for (genvar p = 0; p < HAZ_ENTRIES; p++) begin : g_entry
      assign retire_way[q][p] = overlaps(p, q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r   <= '0;
      write_active_r  <= '0;
      read_granted_r  <= '0;
      write_granted_r <= '0;
      write_effect_r  <= '0;
      read_done_r     <= '0;
      write_done_r    <= '0;
    end else begin
      read_active_r  <= read_active_r & ~i_read_retire;
      write_active_r <= write_active_r & ~i_write_retire;
      read_done_r    <= (read_done_r | read_done) & ~i_read_retire;
      write_done_r   <= (write_done_r | write_done) & ~i_write_retire;
      if (i_read_grant) read_granted_r[i_read_grant_entry] <= 1'b1;
      if (write_grant || i_write_drop) write_granted_r[i_write_entry] <= 1'b1;
      if (write_grant) write_effect_r[i_write_entry] <= 1'b1;
      for (int e = 0; e < HAZ_ENTRIES; e++) begin
        if (alloc_read[e] || alloc_write[e]) begin
          read_active_r[e]   <= alloc_read[e];
          write_active_r[e]  <= alloc_write[e];
          read_granted_r[e]  <= 1'b0;
          write_granted_r[e] <= 1'b0;
          write_effect_r[e]  <= 1'b0;
          read_done_r[e]     <= 1'b0;
          write_done_r[e]    <= 1'b0;
        end
      end
    end
  end

  // A new block is younger than every block with an entry still active, and its write is
  // younger than its read.
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < HAZ_ENTRIES; q++) begin
      if (alloc_read[q] || alloc_write[q]) begin
        start_r[q] <= i_alloc_start;
        end_r[q] <= i_alloc_end;
        older_r[q] <= (read_active_r & ~i_read_retire) | (write_active_r & ~i_write_retire)
            | (alloc_write[q] ? alloc_read : '0);
      end else begin
        older_r[q] <= older_r[q] & ~(alloc_read | alloc_write);
      end
    end
  end

  // cycles from the end of an access to the retire of its entry
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < HAZ_ENTRIES; e++) begin
      if (!i_rst_n || !read_done_r[e] || i_read_retire[e]) read_wait_r[e] <= '0;
      else if (32'(read_wait_r[e]) < RETIRE_BOUND) read_wait_r[e] <= read_wait_r[e] + 1'b1;
      if (!i_rst_n || !write_done_r[e] || i_write_retire[e]) write_wait_r[e] <= '0;
      else if (!i_retire_held && 32'(write_wait_r[e]) < RETIRE_BOUND) begin
        write_wait_r[e] <= write_wait_r[e] + 1'b1;
      end
    end
  end

`ifdef FORMAL

  always_comb begin
    if (i_rst_n) begin
      f_alloc_free :
      assert (!checked_alloc || ((alloc_read | alloc_write) & (read_active_r | write_active_r)) == '0);
      f_alloc_apart : assert (!checked_alloc || (alloc_read & alloc_write) == '0);
      f_read_grant_owned :
      assert (!checked_read_grant
              || (read_active_r[i_read_grant_entry] && !read_granted_r[i_read_grant_entry]));
      f_read_grant_order : assert (!checked_read_grant || blocks_read_grant == '0);
      f_read_issue_owned :
      assert (!checked_read_issue || (read_active_r[i_read_issue_entry] && read_granted_r[i_read_issue_entry]));
      f_read_issue_order : assert (!checked_read_issue || blocks_read_issue == '0);
      f_write_owned :
      assert (!checked_write
              || (write_active_r[i_write_entry] && !write_granted_r[i_write_entry]));
      f_write_order : assert (!checked_write_grant || blocks_write == '0);
      f_read_retire_owned : assert ((checked_read_retire & ~read_active_r) == '0);
      f_write_retire_owned : assert ((checked_write_retire & ~(write_active_r & write_granted_r)) == '0);
      f_write_retire_order : assert (blocks_retire == '0);
    end
  end

  if (CHECK_BOUND) begin : g_bound
    for (genvar e = 0; e < HAZ_ENTRIES; e++) begin : g_entry
      always_comb begin
        if (i_rst_n) begin
          f_read_retire_bound : assert (32'(read_wait_r[e]) < RETIRE_BOUND);
          f_write_retire_bound : assert (32'(write_wait_r[e]) < RETIRE_BOUND);
        end
      end
    end
  end

  // reachability of the ordering cases
  always_comb begin
    if (i_rst_n) begin
      c_read_waits : cover (read_active_r[i_read_grant_entry] && blocks_read_grant != '0);
      c_write_waits_read :
      cover (|(read_active_r & overlap_write & older_r[i_write_entry])
                                  && write_active_r[i_write_entry] && !write_granted_r[i_write_entry]);
      c_write_after_write :
      cover (write_grant && |(write_granted_r & ~write_active_r & overlap_write));
      c_cancel : cover (i_write_cancel);
      c_drop : cover (i_write_drop);
      c_read_issue : cover (i_read_issue);
    end
  end

`elsif BT_SVA

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // concurrent forms for the simulators
  a_alloc_free :
  assert property (checked_alloc
                   |-> ((alloc_read | alloc_write) & (read_active_r | write_active_r)) == '0
                       && (alloc_read & alloc_write) == '0);
  a_read_grant_owned :
  assert property (checked_read_grant
                   |-> read_active_r[i_read_grant_entry] && !read_granted_r[i_read_grant_entry]);
  a_read_grant_order :
  assert property (checked_read_grant |-> blocks_read_grant == '0);
  a_read_issue_owned :
  assert property (checked_read_issue
                   |-> read_active_r[i_read_issue_entry] && read_granted_r[i_read_issue_entry]);
  a_read_issue_order :
  assert property (checked_read_issue |-> blocks_read_issue == '0);
  a_write_owned :
  assert property (checked_write
                   |-> write_active_r[i_write_entry] && !write_granted_r[i_write_entry]);
  a_write_order :
  assert property (checked_write_grant |-> blocks_write == '0);
  a_read_retire_owned :
  assert property (checked_read_retire != '0 |-> (checked_read_retire & ~read_active_r) == '0);
  a_write_retire_owned :
  assert property (checked_write_retire != '0
                   |-> (checked_write_retire & ~(write_active_r & write_granted_r)) == '0);
  a_write_retire_order :
  assert property (write_retire_effect != '0 |-> blocks_retire == '0);

  if (CHECK_BOUND) begin : g_bound
    for (genvar e = 0; e < HAZ_ENTRIES; e++) begin : g_entry
      a_read_retire_bound :
      assert property (read_done_r[e] |-> ##[0:RETIRE_BOUND-1] i_read_retire[e]);
      a_write_retire_bound :
      assert property (32'(write_wait_r[e]) < RETIRE_BOUND);
    end
  end

`endif

endmodule
`default_nettype wire
