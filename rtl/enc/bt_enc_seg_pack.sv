`default_nettype none
module bt_enc_seg_pack
  import bt_pkg::*;
  import bt_enc_pkg::*;
#(
    parameter  int unsigned CHUNK_W = 128,
    localparam int unsigned COUNT_W = $clog2(CHUNK_W + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // job setup
    input logic                  i_setup,
    input logic [      ZC_W-1:0] i_zc,
    input logic [INFO_COL_W-1:0] i_col_last,

    // bits of the block in order, bit 0 first
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [CHUNK_W-1:0] i_data,
    input  logic [COUNT_W-1:0] i_count,

    // info columns
    output logic                  o_we,
    output logic [INFO_COL_W-1:0] o_col,
    output logic [     LANES-1:0] o_wdata,
    output logic                  o_done,
    output logic                  o_empty
);

  localparam int unsigned GEAR_W = 512;
  localparam int unsigned PTR_W = $clog2(GEAR_W);
  localparam int unsigned FILL_W = PTR_W + 1;
  localparam logic [FILL_W-1:0] ROOM_LIMIT = FILL_W'(GEAR_W - CHUNK_W);

  logic [      ZC_W-1:0] zc_r;
  logic [INFO_COL_W-1:0] col_last_r;
  logic [     LANES-1:0] lane_mask_r;

  logic [    GEAR_W-1:0] gear_r;
  logic [     PTR_W-1:0] write_ptr_r;
  logic [     PTR_W-1:0] read_ptr_r;
  logic [    FILL_W-1:0] fill_r;
  logic [    FILL_W-1:0] fill_nxt;
  logic [INFO_COL_W-1:0] col_r;

  logic                  accept;
  logic                  take_column;
  logic [    GEAR_W-1:0] placed;
  logic [    GEAR_W-1:0] enable;
  logic [     LANES-1:0] column;

  logic                  we_r;
  logic [INFO_COL_W-1:0] col_out_r;
  logic [     LANES-1:0] wdata_r;
  logic                  done_r;

  function automatic logic [GEAR_W-1:0] rotate_up(input logic [GEAR_W-1:0] value,
                                                  input logic [PTR_W-1:0] amount);
    return (value << amount) | (value >> (FILL_W'(GEAR_W) - FILL_W'(amount)));
  endfunction

  function automatic logic [GEAR_W-1:0] rotate_down(input logic [GEAR_W-1:0] value,
                                                    input logic [PTR_W-1:0] amount);
    return (value >> amount) | (value << (FILL_W'(GEAR_W) - FILL_W'(amount)));
  endfunction

  // job setup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zc_r       <= '0;
      col_last_r <= '0;
    end else if (i_setup) begin
      zc_r       <= i_zc;
      col_last_r <= i_col_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_mask_r[lane] <= (ZC_W + 1)'(lane) < {1'b0, i_zc};
      end
    end
  end

  // A chunk is written whole, bits past i_count included. The next chunk overwrites those
  // positions, and the room check keeps them clear of unread bits.
  assign o_ready = (fill_r <= ROOM_LIMIT);
  assign accept = i_valid && o_ready;
  assign take_column = (fill_r >= FILL_W'(zc_r)) && (fill_r != '0);

  assign placed = rotate_up(GEAR_W'(i_data), write_ptr_r);
  assign enable = rotate_up(GEAR_W'({CHUNK_W{1'b1}}), write_ptr_r);
  assign column = LANES'(rotate_down(gear_r, read_ptr_r));

  always_comb begin
    fill_nxt = fill_r;
    if (accept) begin
      fill_nxt = fill_nxt + FILL_W'(i_count);
    end
    if (take_column) begin
      fill_nxt = fill_nxt - FILL_W'(zc_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      fill_r <= '0;
      col_r <= '0;
      we_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      fill_r <= fill_nxt;
      if (accept) begin
        write_ptr_r <= write_ptr_r + PTR_W'(i_count);
      end
      if (take_column) begin
        read_ptr_r <= read_ptr_r + zc_r;
        col_r <= (col_r == col_last_r) ? '0 : col_r + 1'b1;
      end
      we_r   <= take_column;
      done_r <= take_column && (col_r == col_last_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      gear_r <= (gear_r & ~enable) | (placed & enable);
    end
    if (take_column) begin
      col_out_r <= col_r;
      wdata_r   <= column & lane_mask_r;
    end
  end

  assign o_we    = we_r;
  assign o_col   = col_out_r;
  assign o_wdata = wdata_r;
  assign o_done  = done_r;
  assign o_empty = (fill_r == '0) && !we_r;

`ifndef SYNTHESIS
  fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(GEAR_W))
  else $error("bit gearbox over capacity");

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_count != '0 && i_count <= COUNT_W'(CHUNK_W))
  else $error("chunk bit count out of range");

  lifting_size_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> zc_r != '0)
  else $error("bits before a lifting size was set");
`endif

endmodule
`default_nettype wire
