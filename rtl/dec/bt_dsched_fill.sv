module bt_dsched_fill
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block whose shift values are wanted
    input  logic               i_start,
    input  logic               i_bg2,
    input  logic   [ILS_W-1:0] i_ils,
    input  shift_t             i_zc,
    input  logic               i_half,
    output logic               o_done,

    // base-graph rom
    output logic                        o_rom_req,
    output logic                        o_rom_bg2,
    output logic      [      ILS_W-1:0] o_rom_ils,
    output logic      [ROM_INDEX_W-1:0] o_rom_index,
    input  logic                        i_rom_gnt,
    input  logic                        i_rom_valid,
    input  rom_word_t                   i_rom_data,

    // shift table write port
    output logic                         o_table_we,
    output logic      [SHIFT_ADDR_W-1:0] o_table_waddr,
    output rom_word_t                    o_table_wdata
);

  // quotient bits of p / zc for p below 512 and zc of at least 2
  localparam int unsigned STEPS = SHIFT_W - 1;
  localparam int unsigned WIDE_W = 2 * SHIFT_W;

  logic busy_r;
  logic bg2_r;
  logic [ILS_W-1:0] ils_r;
  shift_t zc_r;
  logic half_r;
  logic [ROM_INDEX_W-1:0] words;
  logic [ROM_INDEX_W-1:0] requested_r;
  logic [ROM_INDEX_W-1:0] received_r;
  logic [ROM_INDEX_W-1:0] written_r;

  assign words = bg2_r ? ROM_INDEX_W'(BG2_WORDS) : ROM_INDEX_W'(BG1_WORDS);

  // rom requests
  assign o_rom_req = busy_r && (requested_r != words);
  assign o_rom_bg2 = bg2_r;
  assign o_rom_ils = ils_r;
  assign o_rom_index = requested_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      requested_r <= '0;
      received_r <= '0;
      written_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      requested_r <= '0;
      received_r <= '0;
      written_r <= '0;
    end else begin
      if (o_rom_req && i_rom_gnt) begin
        requested_r <= requested_r + 1'b1;
      end
      if (i_rom_valid) begin
        received_r <= received_r + 1'b1;
      end
      if (o_table_we) begin
        written_r <= written_r + 1'b1;
      end
      if (busy_r && written_r == words) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg2_r  <= 1'b0;
      ils_r  <= '0;
      zc_r   <= '0;
      half_r <= 1'b0;
    end else if (i_start) begin
      bg2_r  <= i_bg2;
      ils_r  <= i_ils;
      zc_r   <= i_zc;
      half_r <= i_half;
    end
  end

  assign o_done = !busy_r;

  // modulo by conditional subtraction, one quotient bit per stage
  logic [STEPS:0] stage_valid_r;
  logic [STEPS:0][ROM_INDEX_W-1:0] stage_index_r;
  rom_word_t stage_value_r[STEPS+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STEPS-1:0], i_rom_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_value_r[0] <= i_rom_data;
    stage_index_r[0] <= received_r;
    for (int unsigned s = 1; s <= STEPS; s++) begin
      stage_index_r[s] <= stage_index_r[s-1];
      for (int unsigned k = 0; k < SHIFTS_PER_WORD; k++) begin
        logic [WIDE_W-1:0] divisor;
        divisor = WIDE_W'(zc_r) << (STEPS - s);
        if (WIDE_W'(stage_value_r[s-1][k]) >= divisor) begin
          stage_value_r[s][k] <= SHIFT_W'(WIDE_W'(stage_value_r[s-1][k]) - divisor);
        end else begin
          stage_value_r[s][k] <= stage_value_r[s-1][k];
        end
      end
    end
  end

  // shift table, one half per block
  assign o_table_we = stage_valid_r[STEPS];
  assign o_table_waddr = half_r ? SHIFT_ADDR_W'(BG1_WORDS + stage_index_r[STEPS]) :
      SHIFT_ADDR_W'(stage_index_r[STEPS]);
  assign o_table_wdata = stage_value_r[STEPS];

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("shift table fill restarted while busy");

  no_response_without_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rom_valid |-> received_r < requested_r)
  else $error("rom word without a request");

  lifting_size_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_zc >= SHIFT_W'(2) && i_zc <= SHIFT_W'(ZC_MAX))
  else $error("lifting size %0d out of range", i_zc);

  shift_below_lifting_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_we |-> o_table_wdata[0] < zc_r)
  else $error("shift value not reduced below the lifting size");
`endif

endmodule
