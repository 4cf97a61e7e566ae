`default_nettype none
module bt_ram_macro_1r1w #(
    parameter  int unsigned MACRO_DEPTH = 64,
    parameter  int unsigned MACRO_WIDTH = 64,
    localparam int unsigned ADDR_W      = $clog2(MACRO_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_we,
    input  logic [     ADDR_W-1:0] i_waddr,
    input  logic [MACRO_WIDTH-1:0] i_wdata,
    input  logic                   i_re,
    input  logic [     ADDR_W-1:0] i_raddr,
    output logic [MACRO_WIDTH-1:0] o_rdata
);

  // both ports run on the one clock, and every write is a whole word
  if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_fakeregfile_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .wen_in   (i_we),
        .raddr_in (i_raddr),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ('1),
        .rdata_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_fakeregfile_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .wen_in   (i_we),
        .raddr_in (i_raddr),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ('1),
        .rdata_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_fakeregfile_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .wen_in   (i_we),
        .raddr_in (i_raddr),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ('1),
        .rdata_out(o_rdata)
    );
  end else begin : g_no_macro
    $error("no register-file macro of %0d words by %0d bits", MACRO_DEPTH, MACRO_WIDTH);
  end

endmodule
`default_nettype wire
