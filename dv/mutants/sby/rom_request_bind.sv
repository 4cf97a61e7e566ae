`default_nettype none
module rom_request_check
  import bt_dec_pkg::ROM_INDEX_W;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   o_rom_req,
    input logic                   o_rom_bg2,
    input logic [ROM_INDEX_W-1:0] o_rom_index
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && o_rom_req) begin
      assert (32'(o_rom_index) < (o_rom_bg2 ? bt_order_pkg::BG2_CIRCULANTS : bt_order_pkg::BG1_CIRCULANTS));
    end
  end

endmodule

bind bt_dsched_fill rom_request_check u_request_check (
    .i_clk,
    .i_rst_n,
    .o_rom_req,
    .o_rom_bg2,
    .o_rom_index
);
`default_nettype wire
