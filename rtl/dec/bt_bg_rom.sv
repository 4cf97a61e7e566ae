module bt_bg_rom
  import bt_pkg::ILS_W;
#(
    parameter int unsigned NUM_CORES = bt_pkg::NUM_CORES,
    parameter int unsigned SHIFTS_PER_WORD = 8,
    localparam int unsigned SHIFT_W = bt_bg_pkg::BG_SHIFT_W,
    localparam int unsigned BG1_WORDS =
        (bt_order_pkg::BG1_CIRCULANTS + SHIFTS_PER_WORD - 1) / SHIFTS_PER_WORD,
    localparam int unsigned BG2_WORDS =
        (bt_order_pkg::BG2_CIRCULANTS + SHIFTS_PER_WORD - 1) / SHIFTS_PER_WORD,
    localparam int unsigned ROM_INDEX_W = $clog2(BG1_WORDS),
    localparam int unsigned CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_CORES-1:0]                  i_req,
    input  logic [NUM_CORES-1:0]                  i_bg2,
    input  logic [NUM_CORES-1:0][      ILS_W-1:0] i_ils,
    input  logic [NUM_CORES-1:0][ROM_INDEX_W-1:0] i_index,
    output logic [NUM_CORES-1:0]                  o_gnt,

    output logic [      NUM_CORES-1:0]              o_valid,
    output logic [SHIFTS_PER_WORD-1:0][SHIFT_W-1:0] o_data
);

  localparam int unsigned BG2_INDEX_W = $clog2(bt_order_pkg::BG2_CIRCULANTS);

  typedef logic [SHIFTS_PER_WORD-1:0][SHIFT_W-1:0] rom_word_t;

  // word w of a table holds the shift values of circulants 8w to 8w+7 in read order
  function automatic rom_word_t table_word(input logic bg2, input int unsigned ils,
                                           input int unsigned word);
    rom_word_t result;
    for (int unsigned k = 0; k < SHIFTS_PER_WORD; k++) begin
      int unsigned circulant;
      circulant = word * SHIFTS_PER_WORD + k;
      result[k] = '0;
      if (!bg2 && circulant < bt_order_pkg::BG1_CIRCULANTS) begin
        result[k] = bt_bg_pkg::BG1_CIRCULANT[bt_order_pkg::BG1_NATURAL[circulant]].shift[ils];
      end else if (bg2 && circulant < bt_order_pkg::BG2_CIRCULANTS) begin
        result[k] = bt_bg_pkg::BG2_CIRCULANT[BG2_INDEX_W'(
            bt_order_pkg::BG2_NATURAL[circulant])].shift[ils];
      end
    end
    return result;
  endfunction

  rom_word_t rom_table[2][bt_bg_pkg::BG_SETS][2**ROM_INDEX_W];

  for (genvar g = 0; g < 2; g++) begin : g_graph
    for (genvar s = 0; s < bt_bg_pkg::BG_SETS; s++) begin : g_set
      for (genvar w = 0; w < 2 ** ROM_INDEX_W; w++) begin : g_word
        assign rom_table[g][s][w] = table_word(g[0], s, w);
      end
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
  logic [ILS_W-1:0] address_ils_r;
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
    address_ils_r   <= i_ils[grant_index];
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
    o_data <= rom_table[address_bg2_r][address_ils_r][address_index_r];
  end

`ifndef SYNTHESIS
  index_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (address_grant_r != '0) |->
      address_index_r < ROM_INDEX_W'(address_bg2_r ? BG2_WORDS : BG1_WORDS))
  else $error("base-graph rom word %0d past the table", address_index_r);

  one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("base-graph rom granted twice");
`endif

endmodule
