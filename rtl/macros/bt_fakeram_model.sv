`default_nettype none
module bt_fakeram_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // The macro defines its read data only in the cycle after a read. After a write or an idle
  // cycle the model steps the last output through a twisted ring, so that a caller that relies
  // on held read data fails its checks.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_r[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rdata_r <= memory_r[addr_in];
    end else begin
      rdata_r <= {rdata_r[WIDTH-2:0], ~rdata_r[WIDTH-1]};
    end
  end

  assign rd_out = rdata_r;

endmodule
`default_nettype wire
