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

  // behavioural model, which a one-port macro replaces for arrays above 4,096 bits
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
