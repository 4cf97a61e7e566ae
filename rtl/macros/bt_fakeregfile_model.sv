`default_nettype none
module bt_fakeregfile_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] memory_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_r[waddr_in] <= (memory_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro defines its read data only in the cycle after a read that met no write of the same
  // word. Otherwise the model puts out a wrong word, the inverse of the stored one on a collision
  // and a twisted-ring step of the last output when idle, so that a caller that relies on held or
  // colliding read data fails its checks. The collision test takes rclk and wclk as one clock.
  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) begin
      rdata_r <= ~memory_r[raddr_in];
    end else if (ren_in) begin
      rdata_r <= memory_r[raddr_in];
    end else begin
      rdata_r <= {rdata_r[WIDTH-2:0], ~rdata_r[WIDTH-1]};
    end
  end

  assign rdata_out = rdata_r;

endmodule
`default_nettype wire
