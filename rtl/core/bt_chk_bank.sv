`default_nettype none
module bt_chk_bank
  import bt_pkg::*;
#(
    parameter  int unsigned COLS      = MAX_INFO_COLS,
    localparam int unsigned COL_IDX_W = $clog2(COLS)
) (
    input  logic                        i_clk,
    // lane-slot layout of the running pack
    input  pack_log_t                   i_slots_log,
    // column writes with a bank and an enable per lane slot
    input  logic                        i_write_valid,
    input  logic       [PACK_SLOTS-1:0] i_write_bank,
    input  logic       [PACK_SLOTS-1:0] i_write_mask,
    input  logic       [ COL_IDX_W-1:0] i_write_col,
    input  hd_col_t                     i_write_bits,
    // column reads of one lane slot, data one cycle after the request
    input  logic                        i_read,
    input  logic                        i_read_bank,
    input  logic       [ COL_IDX_W-1:0] i_read_col,
    input  lane_slot_t                  i_read_group,
    output hd_col_t                     o_read_bits
);

  localparam int unsigned GROUPS = PACK_SLOTS;
  localparam int unsigned GROUP_LANES = LANES / GROUPS;
  localparam int unsigned BANK_ADDR_W = $clog2(2 * COLS);

  logic       [     GROUPS-1:0] group_write;
  logic       [     GROUPS-1:0] group_bank;
  logic       [BANK_ADDR_W-1:0] write_addr   [GROUPS];
  logic       [  COL_IDX_W-1:0] read_col;
  logic       [BANK_ADDR_W-1:0] read_addr;
  hd_col_t                      read_data;
  lane_slot_t                   read_group_r;

  // lane groups of GROUP_LANES lanes, each owned by the slot that covers it
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      lane_slot_t slot;
      slot = lane_slot_t'(group >> (PACK_W - int'(i_slots_log)));
      group_write[group] = i_write_valid && i_write_mask[slot];
      group_bank[group] = i_write_bank[slot];
      write_addr[group] = group_bank[group] ? BANK_ADDR_W'(i_write_col) + BANK_ADDR_W'(COLS)
                                            : BANK_ADDR_W'(i_write_col);
    end
  end

  // A column past the last reads column 0, so that no address passes the 2 * COLS words. The
  // reader never asks for one, and the compare lies off the critical paths.
  assign read_col = (32'(i_read_col) < COLS) ? i_read_col : '0;

  // bank 1 above bank 0
  assign read_addr = i_read_bank ? BANK_ADDR_W'(read_col) + BANK_ADDR_W'(COLS) : BANK_ADDR_W'(read_col);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    bt_ram_1r1w #(
        .WIDTH(GROUP_LANES),
        .DEPTH(2 * COLS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (group_write[group]),
        .i_waddr(write_addr[group]),
        .i_wdata(i_write_bits[group*GROUP_LANES+:GROUP_LANES]),
        .i_re   (i_read),
        .i_raddr(read_addr),
        .o_rdata(read_data[group*GROUP_LANES+:GROUP_LANES])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_group_r <= i_read_group;
    end
  end

  // the read slot's lanes moved down to lane 0
  always_comb begin
    o_read_bits = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (read_group_r == lane_slot_t'(group)) begin
        o_read_bits = read_data >> (group * GROUP_LANES);
      end
    end
  end

`ifndef SYNTHESIS
  // no reset here, so the check skips the first clock edge, after which the reader's reset
  // has cleared its read enable
  read_column_in_range :
  assert property (@(posedge i_clk) ##1 i_read |-> 32'(i_read_col) < COLS)
  else $error("hard-decision read of column %0d past the bank", i_read_col);
`endif

endmodule
`default_nettype wire
