`default_nettype none
module bt_harq_haz
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // free entries of one block, its read and its write
    input logic      i_alloc_valid,
    input logic      i_alloc_read,
    input haz_t      i_alloc_read_entry,
    input logic      i_alloc_write,
    input haz_t      i_alloc_write_entry,
    input unit_t     i_alloc_start,
    input unit_end_t i_alloc_end,

    input logic [HAZ_ENTRIES-1:0] i_read_retire,
    input logic [HAZ_ENTRIES-1:0] i_write_retire,

    output logic [HAZ_ENTRIES-1:0] o_read_active,
    output logic [HAZ_ENTRIES-1:0] o_write_active,
    output logic [HAZ_ENTRIES-1:0] o_blocked
);

  typedef logic [HAZ_ENTRIES-1:0] mask_t;

  mask_t read_active_r;
  mask_t write_active_r;
  unit_t [HAZ_ENTRIES-1:0] start_r;
  unit_end_t [HAZ_ENTRIES-1:0] end_r;
  mask_t overlap;

  // row q lists the older entries that entry q waits for: a read waits for writes, a write
  // for reads and writes, its own block's read included
  mask_t [HAZ_ENTRIES-1:0] wait_r;

  mask_t read_pick;
  mask_t write_pick;
  mask_t older_reads;
  mask_t older_writes;
  mask_t retire;

  always_comb begin
    read_pick  = '0;
    write_pick = '0;
    if (i_alloc_valid && i_alloc_read) read_pick[i_alloc_read_entry] = 1'b1;
    if (i_alloc_valid && i_alloc_write) write_pick[i_alloc_write_entry] = 1'b1;
  end

  // range compare against every entry
  always_comb begin
    for (int e = 0; e < HAZ_ENTRIES; e++) begin
      overlap[e] = {1'b0, i_alloc_start} < end_r[e] && {1'b0, start_r[e]} < i_alloc_end;
    end
  end

  assign retire = i_read_retire | i_write_retire;
  assign older_reads = read_active_r & ~i_read_retire & overlap;
  assign older_writes = write_active_r & ~i_write_retire & overlap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r  <= '0;
      write_active_r <= '0;
    end else begin
      read_active_r  <= (read_active_r & ~i_read_retire) | read_pick;
      write_active_r <= (write_active_r & ~i_write_retire) | write_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int q = 0; q < HAZ_ENTRIES; q++) begin
        if (read_pick[q]) begin
          wait_r[q] <= older_writes;
        end else if (write_pick[q]) begin
          wait_r[q] <= older_reads | older_writes | read_pick;
        end else begin
          wait_r[q] <= wait_r[q] & ~retire;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < HAZ_ENTRIES; e++) begin
      if (read_pick[e] || write_pick[e]) begin
        start_r[e] <= i_alloc_start;
        end_r[e]   <= i_alloc_end;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < HAZ_ENTRIES; q++) o_blocked[q] = |wait_r[q];
  end

  assign o_read_active  = read_active_r;
  assign o_write_active = write_active_r;

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((read_pick | write_pick) & (read_active_r | write_active_r)) == '0);
  a_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_alloc_read && i_alloc_write |-> i_alloc_read_entry != i_alloc_write_entry);
  a_entry_kinds_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_active_r & write_active_r) == '0);
  a_retire_read_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read_retire & ~read_active_r) == '0);
  a_retire_write_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_write_retire & ~write_active_r) == '0);
  for (genvar q = 0; q < HAZ_ENTRIES; q++) begin : g_row_check
    a_waits_only_on_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!read_active_r[q] || (wait_r[q] & ~write_active_r) == '0)
          && (!write_active_r[q] || (wait_r[q] & ~(read_active_r | write_active_r)) == '0));
  end
`endif

endmodule
`default_nettype wire
