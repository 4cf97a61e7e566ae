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

  // behavioural model, which a register-file macro replaces for arrays above 4,096 bits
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
