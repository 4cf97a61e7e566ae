module bt_harq_haz
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // entries of one block, indexed by its reorder slot
    input logic      i_alloc_valid,
    input rob_t      i_alloc_rob,
    input logic      i_alloc_read,
    input logic      i_alloc_write,
    input unit_t     i_alloc_start,
    input unit_end_t i_alloc_end,

    input logic [ROB_SLOTS-1:0] i_read_retire,
    input logic [ROB_SLOTS-1:0] i_write_retire,

    output logic [ROB_SLOTS-1:0] o_read_active,
    output logic [ROB_SLOTS-1:0] o_write_active,
    output logic [ROB_SLOTS-1:0] o_read_blocked,
    output logic [ROB_SLOTS-1:0] o_write_blocked
);

  logic [ROB_SLOTS-1:0] read_active_r;
  logic [ROB_SLOTS-1:0] write_active_r;
  // both entries of a slot belong to one block and share its range
  unit_t [ROB_SLOTS-1:0] start_r;
  unit_end_t [ROB_SLOTS-1:0] end_r;
  logic [ROB_SLOTS-1:0] overlap;

  // row q lists the older entries that entry q waits for
  logic [ROB_SLOTS-1:0][ROB_SLOTS-1:0] read_on_write_r;
  logic [ROB_SLOTS-1:0][ROB_SLOTS-1:0] write_on_read_r;
  logic [ROB_SLOTS-1:0][ROB_SLOTS-1:0] write_on_write_r;

  logic [ROB_SLOTS-1:0] older_reads;
  logic [ROB_SLOTS-1:0] older_writes;

  // range compare against every entry
  always_comb begin
    for (int e = 0; e < ROB_SLOTS; e++) begin
      overlap[e] = {1'b0, i_alloc_start} < end_r[e] && {1'b0, start_r[e]} < i_alloc_end;
    end
  end

  assign older_reads  = read_active_r & ~i_read_retire & overlap;
  assign older_writes = write_active_r & ~i_write_retire & overlap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r  <= '0;
      write_active_r <= '0;
    end else begin
      read_active_r  <= read_active_r & ~i_read_retire;
      write_active_r <= write_active_r & ~i_write_retire;
      if (i_alloc_valid) begin
        read_active_r[i_alloc_rob]  <= i_alloc_read;
        write_active_r[i_alloc_rob] <= i_alloc_write;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_on_write_r  <= '0;
      write_on_read_r  <= '0;
      write_on_write_r <= '0;
    end else begin
      for (int q = 0; q < ROB_SLOTS; q++) begin
        read_on_write_r[q]  <= read_on_write_r[q] & ~i_write_retire;
        write_on_read_r[q]  <= write_on_read_r[q] & ~i_read_retire;
        write_on_write_r[q] <= write_on_write_r[q] & ~i_write_retire;
      end
      if (i_alloc_valid) begin
        read_on_write_r[i_alloc_rob]  <= i_alloc_read ? older_writes : '0;
        write_on_read_r[i_alloc_rob]  <= i_alloc_write ? older_reads : '0;
        write_on_write_r[i_alloc_rob] <= i_alloc_write ? older_writes : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      start_r[i_alloc_rob] <= i_alloc_start;
      end_r[i_alloc_rob]   <= i_alloc_end;
    end
  end

  always_comb begin
    for (int q = 0; q < ROB_SLOTS; q++) begin
      o_read_blocked[q]  = |read_on_write_r[q];
      o_write_blocked[q] = |write_on_read_r[q] || |write_on_write_r[q];
    end
  end

  assign o_read_active  = read_active_r;
  assign o_write_active = write_active_r;

`ifndef SYNTHESIS
  a_alloc_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> !read_active_r[i_alloc_rob]);
  a_alloc_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> !write_active_r[i_alloc_rob]);
  a_retire_read_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read_retire & ~read_active_r) == '0);
  a_retire_write_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_write_retire & ~write_active_r) == '0);
  for (genvar q = 0; q < ROB_SLOTS; q++) begin : g_row_check
    a_waits_only_on_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!read_active_r[q] || (read_on_write_r[q] & ~write_active_r) == '0)
          && (!write_active_r[q] || (write_on_read_r[q] & ~read_active_r) == '0
          && (write_on_write_r[q] & ~write_active_r) == '0));
  end
`endif

endmodule
