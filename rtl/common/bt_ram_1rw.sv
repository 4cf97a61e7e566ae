`default_nettype none
module bt_ram_1rw #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS = 4096;

  // one-port macros of the pdk: words, bits and area in 0.001 um2
  localparam int unsigned SHAPES = 15;
  // verilog_format: off
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{
      256, 64, 256, 128, 256, 2048, 256, 256, 32, 64, 64, 64, 64, 64, 512
  };
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{
      256, 256, 128, 64, 64, 39, 34, 32, 46, 28, 25, 22, 21, 20, 8
  };
  localparam int unsigned SHAPE_AREA[SHAPES] = '{
      2751883, 1517411, 1375941, 343985, 687971, 3353857, 365484, 343985, 61810, 75247, 67185,
      59122, 56435, 53748, 171993
  };
  // verilog_format: on

  // fewest macros, then least area
  function automatic int unsigned best_shape();
    int unsigned best_count = 0;
    longint unsigned best_area = 0;
    int unsigned best = 0;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      int unsigned rows = (DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape];
      int unsigned columns = (WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape];
      int unsigned count = rows * columns;
      longint unsigned area = 64'(count) * 64'(SHAPE_AREA[shape]);
      if (shape == 0 || count < best_count || (count == best_count && area < best_area)) begin
        best_count = count;
        best_area = area;
        best = shape;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] memory_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          memory_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= memory_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam int unsigned SHAPE = best_shape();
    localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] word;
    logic [ROW_W-1:0] read_row_r;
    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] row_rdata[ROWS];
    logic [WIDTH-1:0] read_word_data;

    // rows by the upper address bits
    if (ROWS > 1) begin : g_rows
      assign row  = i_addr[ADDR_W-1:MACRO_ADDR_W];
      assign word = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign row = '0;

      always_comb begin
        word = '0;
        word[ADDR_W-1:0] = i_addr;
      end
    end

    always_comb begin
      wdata = '0;
      wdata[WIDTH-1:0] = i_wdata;
    end

    for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_row_macros
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bt_ram_macro_1rw #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_en   (i_en && row == ROW_W'(macro_row)),
            .i_we   (i_we),
            .i_addr (word),
            .i_wdata(wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The row register loads in every cycle, to keep the enables off it, as read data count
    // only in the cycle after a read.
    always_ff @(posedge i_clk) begin
      read_row_r <= row;
    end

    // a row past the last, possible only in a cycle after no read, selects row 0
    always_comb begin
      read_word_data = row_rdata[0][WIDTH-1:0];
      for (int unsigned macro_row = 1; macro_row < ROWS; macro_row++) begin
        if (read_row_r == ROW_W'(macro_row)) begin
          read_word_data = row_rdata[macro_row][WIDTH-1:0];
        end
      end
    end

    assign o_rdata = read_word_data;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // the wrapper has no reset, so the checks skip the first clock edge, after which the caller's
  // reset has cleared its enables
  if (DEPTH != 2 ** ADDR_W) begin : g_address_check
    assert property (##1 i_en |-> i_addr < ADDR_W'(DEPTH))
    else $error("ram address %0d past depth %0d", i_addr, DEPTH);
  end
`endif

endmodule
`default_nettype wire
