`default_nettype none
module tb_dpath
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PACK_SLOTS*SHIFT_W-1:0] i_zc,
    input logic [        PACK_LOG_W-1:0] i_slots_log,
    input logic [PACK_SLOTS*ALPHA_W-1:0] i_alpha_even,
    input logic [PACK_SLOTS*ALPHA_W-1:0] i_alpha_odd,
    input logic                          i_block_start,

    input logic                          i_read_valid,
    input logic [             COL_W-1:0] i_read_column,
    input logic [PACK_SLOTS*SHIFT_W-1:0] i_read_down,
    input logic [PACK_SLOTS*SHIFT_W-1:0] i_read_up,
    input logic [            CIRC_W-1:0] i_read_circulant,
    input logic [             ROW_W-1:0] i_read_layer,
    input logic [             POS_W-1:0] i_read_position,
    input logic                          i_read_first,
    input logic                          i_read_last,
    input logic [        PACK_SLOTS-1:0] i_read_update,
    input logic                          i_read_fresh,
    input logic [        PACK_SLOTS-1:0] i_read_hard,
    input logic [        PACK_SLOTS-1:0] i_read_bank,
    input logic [            POOL_W-1:0] i_read_slot,
    input logic [             CTX_W-1:0] i_read_context,
    input logic                          i_read_pass_last,

    input logic                          i_write_valid,
    input logic [             COL_W-1:0] i_write_column,
    input logic [PACK_SLOTS*SHIFT_W-1:0] i_write_down,
    input logic [PACK_SLOTS*SHIFT_W-1:0] i_write_up,
    input logic [        PACK_SLOTS-1:0] i_write_update,
    input logic [            CIRC_W-1:0] i_write_circulant,
    input logic [            POOL_W-1:0] i_write_slot,
    input logic [             CTX_W-1:0] i_write_context,
    input logic [             POS_W-1:0] i_write_position,
    input logic                          i_write_pass_last,

    input logic               i_load_valid,
    input logic [  COL_W-1:0] i_load_column,
    input logic               i_load_zero,
    // the column of a load, given with its request and delayed here to the buffer latency
    input logic [LANES*8-1:0] i_load_data,

    output logic                          o_hd_valid,
    output logic [        PACK_SLOTS-1:0] o_hd_bank,
    output logic [        PACK_SLOTS-1:0] o_hd_mask,
    output logic [             COL_W-1:0] o_hd_col,
    output logic [             LANES-1:0] o_hd_bits,
    output logic                          o_layer_valid,
    output logic [        PACK_SLOTS-1:0] o_layer_update,
    output logic                          o_layer_pass_last,
    output logic [PACK_SLOTS*COUNT_W-1:0] o_layer_unsat,
    output logic                          o_write_valid,
    output logic                          o_write_pass_last,
    output logic [        PACK_SLOTS-1:0] o_write_changed,
    output logic                          o_busy
);

  alpha_t [PACK_SLOTS-1:0] alpha[2];
  read_op_t read;
  write_op_t write;
  load_op_t load;
  logic [LANES*8-1:0] data_b_r;
  logic [LANES*8-1:0] data_c_r;
  llr_t [LANES-1:0] in_rd_data;
  logic [PACK_SLOTS-1:0][COUNT_W-1:0] layer_unsat;

  assign alpha[0] = i_alpha_even;
  assign alpha[1] = i_alpha_odd;

  // fields that read and write ops share, from the ports named after them
`define TB_DPATH_SHARED_FIELDS(side) \
    side.column = i_``side``_column; \
    side.down = i_``side``_down; \
    side.up = i_``side``_up; \
    side.circulant = i_``side``_circulant; \
    side.update = i_``side``_update; \
    side.slot = i_``side``_slot; \
    side.context_slot = i_``side``_context; \
    side.position = i_``side``_position; \
    side.pass_last = i_``side``_pass_last;

  always_comb begin
    read = '0;
    `TB_DPATH_SHARED_FIELDS(read)
    read.layer = i_read_layer;
    read.first = i_read_first;
    read.last = i_read_last;
    read.fresh = i_read_fresh;
    read.hard = i_read_hard;
    read.bank = i_read_bank;
    write = '0;
    `TB_DPATH_SHARED_FIELDS(write)
    load.column = i_load_column;
    load.zero = i_load_zero;
  end

`undef TB_DPATH_SHARED_FIELDS

  always_ff @(posedge i_clk) begin
    data_b_r <= i_load_data;
    data_c_r <= data_b_r;
  end

  assign in_rd_data = data_c_r;

  bt_dpath #(
      .LANES(LANES)
  ) u_dpath (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_zc             (i_zc),
      .i_slots_log      (i_slots_log),
      .i_alpha          (alpha),
      .i_block_start    (i_block_start),
      .i_read_valid     (i_read_valid),
      .i_read           (read),
      .i_write_valid    (i_write_valid),
      .i_write          (write),
      .i_load_valid     (i_load_valid),
      .i_load           (load),
      .i_in_rd_data     (in_rd_data),
      .o_hd_valid       (o_hd_valid),
      .o_hd_bank        (o_hd_bank),
      .o_hd_mask        (o_hd_mask),
      .o_hd_col         (o_hd_col),
      .o_hd_bits        (o_hd_bits),
      .o_layer_valid    (o_layer_valid),
      .o_layer_update   (o_layer_update),
      .o_layer_pass_last(o_layer_pass_last),
      .o_layer_unsat    (layer_unsat),
      .o_write_valid    (o_write_valid),
      .o_write_pass_last(o_write_pass_last),
      .o_write_changed  (o_write_changed),
      .o_busy           (o_busy)
  );

  assign o_layer_unsat = layer_unsat;

endmodule
`default_nettype wire
