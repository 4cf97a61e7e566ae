`default_nettype none
module m188_ring_select
  import bt_pkg::*;
  import bt_csr_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 ring_hit,
    input ring_reg_e            o_read_reg,
    input logic [NUM_RINGS-1:0] o_ring_write,
    input ring_reg_e            o_ring_reg
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && ring_hit) assert (32'(o_read_reg) < RING_REGS);
    if (started_r && o_ring_write != '0) assert (32'(o_ring_reg) < RING_REGS);
  end

endmodule

bind bt_csr_regs m188_ring_select u_m188_ring_select (
    .i_clk,
    .i_rst_n,
    .ring_hit,
    .o_read_reg,
    .o_ring_write,
    .o_ring_reg
);
`default_nettype wire
