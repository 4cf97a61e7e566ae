`default_nettype none
module bt_ram_macro_1rw #(
    parameter  int unsigned MACRO_DEPTH = 256,
    parameter  int unsigned MACRO_WIDTH = 256,
    localparam int unsigned ADDR_W      = $clog2(MACRO_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic [     ADDR_W-1:0] i_addr,
    input  logic [MACRO_WIDTH-1:0] i_wdata,
    output logic [MACRO_WIDTH-1:0] o_rdata
);

  if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_fakeram_32x46
    fakeram_32x46 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 22) begin : g_fakeram_64x22
    fakeram_64x22 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 20) begin : g_fakeram_64x20
    fakeram_64x20 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_fakeram_512x8
    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_no_macro
    $error("no one-port macro of %0d words by %0d bits", MACRO_DEPTH, MACRO_WIDTH);
  end

endmodule
`default_nettype wire
