`default_nettype none
module bt_dsched_fill
  import bt_pkg::ILS_W;
  import bt_pkg::PACK_SLOTS;
  import bt_pkg::ZC_MAX;
  import bt_pkg::pack_log_t;
  import bt_dec_pkg::*;
  import bt_dsched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pack whose shift values are wanted
    input  logic                                    i_start,
    input  logic                                    i_bg2,
    input  pack_log_t                               i_slots_log,
    input  slot_mask_t                              i_used,
    input  slot_shift_t                             i_zc,
    input  logic        [PACK_SLOTS-1:0][ILS_W-1:0] i_ils,
    input  logic                                    i_half,
    output logic                                    o_busy,
    output logic                                    o_half,
    output logic        [      CIRC_W:0]            o_count,

    // base-graph rom
    output logic                        o_rom_req,
    output logic                        o_rom_bg2,
    output logic      [ROM_INDEX_W-1:0] o_rom_index,
    input  logic                        i_rom_gnt,
    input  logic                        i_rom_valid,
    input  rom_word_t                   i_rom_data,

    // shift table write port
    output logic                           o_table_we,
    output logic        [SHIFT_ADDR_W-1:0] o_table_waddr,
    output table_word_t                    o_table_wdata
);

  // unused slots reduce a zero by this modulus, which keeps the modulo pipeline in range
  localparam shift_t IDLE_MODULUS = SHIFT_W'(2);

  logic busy_r;
  logic bg2_r;
  pack_log_t slots_log_r;
  slot_mask_t used_r;
  slot_shift_t zc_r;
  logic [PACK_SLOTS-1:0][ILS_W-1:0] ils_r;
  logic half_r;
  logic [CIRC_W:0] circulants;
  logic [CIRC_W:0] requested_r;
  logic [CIRC_W:0] received_r;
  logic [CIRC_W:0] written_r;

  assign circulants = bg2_r ? (CIRC_W + 1)'(bt_order_pkg::BG2_CIRCULANTS) :
      (CIRC_W + 1)'(bt_order_pkg::BG1_CIRCULANTS);

  // rom requests in read order
  assign o_rom_req = busy_r && (requested_r != circulants);
  assign o_rom_bg2 = bg2_r;
  assign o_rom_index = requested_r[CIRC_W-1:0];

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
      if (busy_r && written_r == circulants) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg2_r <= 1'b0;
      slots_log_r <= '0;
      used_r <= '0;
      zc_r <= '0;
      ils_r <= '0;
      half_r <= 1'b0;
    end else if (i_start) begin
      bg2_r <= i_bg2;
      slots_log_r <= i_slots_log;
      used_r <= i_used;
      zc_r <= i_zc;
      ils_r <= i_ils;
      half_r <= i_half;
    end
  end

  assign o_busy  = busy_r;
  assign o_half  = half_r;
  assign o_count = written_r;

  // one reduction modulo Zc per slot, each slot taking the value of its own set
  logic [PACK_SLOTS-1:0] reduced_valid;
  slot_mask_t reduced_used;
  slot_shift_t reduced_modulus;
  slot_shift_t reduced_value;
  slot_shift_t reduced;

  for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_slot
    shift_t value;
    shift_t modulus;

    assign value   = used_r[slot] ? i_rom_data[ils_r[slot]] : '0;
    assign modulus = used_r[slot] ? zc_r[slot] : IDLE_MODULUS;

    bt_shift_mod #(
        .VALUE_W(SHIFT_W)
    ) u_mod (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_enable (1'b1),
        .i_valid  (i_rom_valid),
        .i_value  (value),
        .i_modulus(modulus),
        .i_tag    (used_r[slot]),
        .o_valid  (reduced_valid[slot]),
        .o_value  (reduced_value[slot]),
        .o_modulus(reduced_modulus[slot]),
        .o_tag    (reduced_used[slot])
    );

    assign reduced[slot] = reduced_used[slot] ? reduced_value[slot] : '0;
  end

  // shift table, one half per pack
  assign o_table_we = reduced_valid[0];
  assign o_table_waddr = (half_r ? SHIFT_ADDR_W'(MAX_CIRCULANTS) : '0) + written_r;
  assign o_table_wdata = pack_shifts(reduced, slots_log_r);

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("shift table fill restarted while busy");

  no_response_without_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rom_valid |-> received_r < requested_r)
  else $error("rom word without a request");

  lifting_sizes_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_used[0] && (1 << i_slots_log) <= PACK_SLOTS))
  else $error("pack without slot 0 or with %0d slots", 1 << i_slots_log);

  slot_lifting_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_used & ~slot_mask_t'((1 << (1 << i_slots_log)) - 1)) == '0)
  else $error("used slot past the pack's %0d slots", 1 << i_slots_log);

  for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_check
    zc_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_start && i_used[slot] |->
        i_zc[slot] >= SHIFT_W'(2) && i_zc[slot] <= SHIFT_W'(ZC_MAX >> i_slots_log))
    else $error("slot %0d lifting size %0d out of range", slot, i_zc[slot]);

    shift_below_lifting_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_table_we && reduced_used[slot] |-> reduced[slot] < reduced_modulus[slot])
    else $error("slot %0d shift value not reduced below the lifting size", slot);

    reductions_in_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reduced_valid[slot] == reduced_valid[0])
    else $error("slot %0d reduction out of step", slot);
  end
`endif

endmodule
`default_nettype wire
