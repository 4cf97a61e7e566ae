`default_nettype none
module bt_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS = 4096;

  // register-file macros of the pdk: words, bits and area in 0.001 um2
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{275188, 229324, 82413};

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

    // a read of the address being written returns the old word
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        memory_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= memory_r[i_raddr];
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

    logic write_r;
    logic [ADDR_W-1:0] write_addr_r;
    logic [ADDR_W-1:0] compare_addr_r;
    logic [WIDTH-1:0] write_data_r;
    logic hit;
    logic hit_r;
    logic [WIDTH-1:0] forward_r;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_r;
    logic [MACRO_ADDR_W-1:0] write_word;
    logic [MACRO_ADDR_W-1:0] read_word;
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] row_rdata[ROWS];
    logic [WIDTH-1:0] read_word_data;

    // Writes reach the macros a cycle late, from registers, so that no read address or compare
    // lies before the macro write pins. A macro read of the word that the registered write stores
    // at the same edge gives undefined data, so such a read takes the registered data instead,
    // through forward_r, which is loaded on every registered write to keep the read address off
    // its enable.
    assign hit = write_r && (i_raddr == compare_addr_r);

    // The compare takes its own copy of the write address, so that it does not load the address
    // net of every macro. The copy loads in every cycle, as it counts only with write_r, and then
    // synthesis cannot join it with write_addr_r. hit_r and read_row_r also load in every cycle
    // to keep i_re off their enables, as they count only in the cycle after a read.
    always_ff @(posedge i_clk) begin
      write_r <= i_we;
      compare_addr_r <= i_waddr;
      if (i_we) begin
        write_addr_r <= i_waddr;
        write_data_r <= i_wdata;
      end
      hit_r <= hit;
      read_row_r <= read_row;
      if (write_r) begin
        forward_r <= write_data_r;
      end
    end

    // rows by the upper address bits
    if (ROWS > 1) begin : g_rows
      assign write_row  = write_addr_r[ADDR_W-1:MACRO_ADDR_W];
      assign write_word = write_addr_r[MACRO_ADDR_W-1:0];
      assign read_row   = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_word  = i_raddr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign write_row = '0;
      assign read_row  = '0;

      always_comb begin
        write_word = '0;
        read_word = '0;
        write_word[ADDR_W-1:0] = write_addr_r;
        read_word[ADDR_W-1:0] = i_raddr;
      end
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = write_data_r;
    end

    for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_row_macros
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bt_ram_macro_1r1w #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_we   (write_r && write_row == ROW_W'(macro_row)),
            .i_waddr(write_word),
            .i_wdata(padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_re   (i_re && read_row == ROW_W'(macro_row)),
            .i_raddr(read_word),
            .o_rdata(row_rdata[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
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

    assign o_rdata = hit_r ? forward_r : read_word_data;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // the wrapper has no reset, so the checks skip the first clock edge, after which the caller's
  // reset has cleared its enables
  if (DEPTH != 2 ** ADDR_W) begin : g_address_check
    assert property (##1 i_we |-> i_waddr < ADDR_W'(DEPTH))
    else $error("ram write address %0d past depth %0d", i_waddr, DEPTH);

    assert property (##1 i_re |-> i_raddr < ADDR_W'(DEPTH))
    else $error("ram read address %0d past depth %0d", i_raddr, DEPTH);
  end
`endif

endmodule
`default_nettype wire
