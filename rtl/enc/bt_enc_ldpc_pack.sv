`default_nettype none
module bt_enc_ldpc_pack
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block constants, held while the block runs
    input logic                  i_start,
    input logic [      ZC_W-1:0] i_zc,
    input logic [CODE_COL_W-1:0] i_columns,

    // columns in position order
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [LANES-1:0] i_column,

    // circular-buffer words
    output logic                 o_we,
    output logic [CB_ADDR_W-1:0] o_waddr,
    output logic [CB_WORD_W-1:0] o_wdata,
    output logic                 o_done
);

  localparam int unsigned WRITES_W = 2;
  localparam int unsigned FILL_W = OFFSET_W + WRITES_W;

  // placement
  logic [CODE_COL_W-1:0] taken_r;
  logic [  OFFSET_W-1:0] offset_r;
  logic [    FILL_W-1:0] filled;
  logic                  last_column;
  logic                  take;
  logic                  place_valid_r;
  logic [    PLACE_W-1:0] place_data_r;
  logic [  WRITES_W-1:0] place_writes_r;

  // words
  logic                  emit_ready;
  logic [    PLACE_W-1:0] buffer_r;
  logic [  WRITES_W-1:0] pending_r;
  logic [    PLACE_W-1:0] merged;
  logic                  we;
  logic [ CB_ADDR_W-1:0] waddr_r;

  assign filled = FILL_W'(offset_r) + FILL_W'(i_zc);
  assign last_column = taken_r == i_columns - 1'b1;
  assign emit_ready = pending_r == '0;
  assign o_ready = taken_r != i_columns && (!place_valid_r || emit_ready);
  assign take = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      offset_r <= '0;
      place_valid_r <= 1'b0;
    end else if (i_start) begin
      taken_r <= '0;
      offset_r <= '0;
      place_valid_r <= 1'b0;
    end else begin
      if (take) begin
        taken_r <= taken_r + 1'b1;
        offset_r <= filled[OFFSET_W-1:0];
        place_valid_r <= 1'b1;
      end else if (emit_ready) begin
        place_valid_r <= 1'b0;
      end
    end
  end

  // a column completes up to two words, and the last column also writes the partial word
  always_ff @(posedge i_clk) begin
    if (take) begin
      place_data_r <= PLACE_W'(i_column) << offset_r;
      place_writes_r <= filled[FILL_W-1:OFFSET_W] +
          WRITES_W'(last_column && filled[OFFSET_W-1:0] != '0);
    end
  end

  // words
  assign merged = buffer_r | place_data_r;

  always_comb begin
    we = 1'b0;
    o_wdata = buffer_r[CB_WORD_W-1:0];
    if (pending_r != '0) begin
      we = 1'b1;
    end else if (place_valid_r && place_writes_r != '0) begin
      we = 1'b1;
      o_wdata = merged[CB_WORD_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      waddr_r   <= '0;
    end else if (i_start) begin
      pending_r <= '0;
      waddr_r   <= '0;
    end else begin
      if (we) begin
        waddr_r <= waddr_r + 1'b1;
      end
      if (pending_r != '0) begin
        pending_r <= pending_r - 1'b1;
      end else if (place_valid_r && place_writes_r != '0) begin
        pending_r <= place_writes_r - 1'b1;
      end
    end
  end

  // The window is cleared at each block start because it collects columns by or.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      buffer_r <= '0;
    end else if (pending_r != '0) begin
      buffer_r <= buffer_r >> CB_WORD_W;
    end else if (place_valid_r) begin
      buffer_r <= (place_writes_r != '0) ? merged >> CB_WORD_W : merged;
    end
  end

  assign o_we = we;
  assign o_waddr = waddr_r;
  assign o_done = taken_r == i_columns && !place_valid_r && pending_r == '0;

`ifndef SYNTHESIS
  column_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (i_column >> i_zc) == '0)
  else $error("column bits set at or above the lifting size");

  write_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_we |-> o_waddr < CB_ADDR_W'(CB_WORDS))
  else $error("circular-buffer word %0d past the buffer", o_waddr);

  start_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !place_valid_r && pending_r == '0)
  else $error("packer restarted with words pending");
`endif

endmodule
`default_nettype wire
