`default_nettype none
module bt_bg_rom
  import bt_dec_pkg::ROM_INDEX_W;
  import bt_dec_pkg::rom_word_t;
#(
    parameter  int unsigned NUM_CORES    = bt_pkg::NUM_CORES,
    localparam int unsigned CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_CORES-1:0]                  i_req,
    input  logic [NUM_CORES-1:0]                  i_bg2,
    input  logic [NUM_CORES-1:0][ROM_INDEX_W-1:0] i_index,
    output logic [NUM_CORES-1:0]                  o_gnt,

    output logic      [NUM_CORES-1:0] o_valid,
    output rom_word_t                 o_data
);

  localparam int unsigned BG2_INDEX_W = $clog2(bt_order_pkg::BG2_CIRCULANTS);
  localparam int unsigned WORDS = 2 ** ROM_INDEX_W;

  // word c of a table holds the shift values of circulant c in read order, one per set
  function automatic rom_word_t table_word(input logic bg2, input int unsigned circulant);
    rom_word_t result;
    result = '0;
    if (!bg2 && circulant < bt_order_pkg::BG1_CIRCULANTS) begin
      result = bt_bg_pkg::BG1_CIRCULANT[bt_order_pkg::BG1_NATURAL[circulant]].shift;
    end else if (bg2 && circulant < bt_order_pkg::BG2_CIRCULANTS) begin
      result = bt_bg_pkg::BG2_CIRCULANT[BG2_INDEX_W'(bt_order_pkg::BG2_NATURAL[circulant])].shift;
    end
    return result;
  endfunction

  rom_word_t rom_table[2][WORDS];

  for (genvar g = 0; g < 2; g++) begin : g_graph
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      assign rom_table[g][w] = table_word(g[0], w);
    end
  end

  // round-robin over the cores, one word per cycle
  logic [CORE_INDEX_W-1:0] grant_index;
  logic [NUM_CORES-1:0] grant;

  bt_rr_arb #(
      .N(NUM_CORES)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_req),
      .i_accept     (1'b1),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  assign o_gnt = grant;

  // address stage
  logic [NUM_CORES-1:0] address_grant_r;
  logic address_bg2_r;
  logic [ROM_INDEX_W-1:0] address_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_grant_r <= '0;
    end else begin
      address_grant_r <= grant;
    end
  end

  always_ff @(posedge i_clk) begin
    address_bg2_r   <= i_bg2[grant_index];
    address_index_r <= i_index[grant_index];
  end

  // data stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= '0;
    end else begin
      o_valid <= address_grant_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= rom_table[address_bg2_r][address_index_r];
  end

`ifndef SYNTHESIS
  index_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (address_grant_r != '0) |->
      address_index_r < ROM_INDEX_W'(address_bg2_r ? bt_order_pkg::BG2_CIRCULANTS :
                                                     bt_order_pkg::BG1_CIRCULANTS))
  else $error("base-graph rom word %0d past the table", address_index_r);

  one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("base-graph rom granted twice");
`endif

endmodule
`default_nettype wire
