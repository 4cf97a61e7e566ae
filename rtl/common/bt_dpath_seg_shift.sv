`default_nettype none
module bt_dpath_seg_shift
  import bt_pkg::pack_log_t;
#(
    parameter  int unsigned LANES      = bt_pkg::LANES,
    parameter  int unsigned WIDTH      = bt_pkg::APP_W,
    parameter  int unsigned SLOTS      = bt_pkg::PACK_SLOTS,
    localparam int unsigned SHIFT_W    = bt_pkg::ZC_W,
    localparam int unsigned FIRST_BITS = SHIFT_W / 2
) (
    input  logic                               i_clk,
    input  logic      [LANES-1:0][  WIDTH-1:0] i_data,
    input  logic      [SLOTS-1:0][SHIFT_W-1:0] i_down,
    input  logic      [SLOTS-1:0][SHIFT_W-1:0] i_up,
    input  logic      [SLOTS-1:0][SHIFT_W-1:0] i_zc,
    input  pack_log_t                          i_slots_log,
    output logic      [LANES-1:0][  WIDTH-1:0] o_data
);

  // Lane z of a slot's result is lane (z + down) mod zc of the slot, for z below zc, and
  // zero above. Each group of LANES / SLOTS lanes (a bank) belongs to one slot and
  // steers its lanes with that slot's shifts. Lanes below up = zc - down take the downward
  // shift and the rest the upward one, so every selected lane is fed only through lanes of
  // its own slot, and the shifter needs no mask at the slot edges. A build with SLOTS = 1
  // (the encoder's) has one bank, and the per-bank selects reduce to constants.

  localparam int unsigned BANKS = SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANK_LANES = LANES / BANKS;
  localparam int unsigned LOCAL_W = SHIFT_W + 1;

  typedef logic [LANES-1:0][WIDTH-1:0] vector_t;
  typedef logic [LOCAL_W-1:0] local_t;

  // slot of a bank and first local lane of the bank within its slot
  function automatic int unsigned bank_slot(input int unsigned bank, input pack_log_t slots_log);
    return bank >> (SLOT_W - int'(slots_log));
  endfunction

  function automatic local_t bank_base(input int unsigned bank, input pack_log_t slots_log);
    int unsigned bank_in_slot;
    bank_in_slot = bank & ((BANKS >> int'(slots_log)) - 1);
    return LOCAL_W'(bank_in_slot * BANK_LANES);
  endfunction

  // one step of each shifter, each lane steered by its own bank's shift bit
  function automatic vector_t step_down(vector_t value, logic [BANKS-1:0] enable,
                                        int unsigned amount);
    vector_t result;
    for (int unsigned z = 0; z < LANES; z++) begin
      if (!enable[z/BANK_LANES]) begin
        result[z] = value[z];
      end else begin
        result[z] = (z + amount < LANES) ? value[z+amount] : '0;
      end
    end
    return result;
  endfunction

  function automatic vector_t step_up(vector_t value, logic [BANKS-1:0] enable,
                                      int unsigned amount);
    vector_t result;
    for (int unsigned z = 0; z < LANES; z++) begin
      if (!enable[z/BANK_LANES]) begin
        result[z] = value[z];
      end else begin
        result[z] = (z >= amount) ? value[z-amount] : '0;
      end
    end
    return result;
  endfunction

  // shifts by bank
  logic [BANKS-1:0][SHIFT_W-1:0] bank_down;
  logic [BANKS-1:0][SHIFT_W-1:0] bank_up;
  logic [BANKS-1:0][SHIFT_W-1:0] bank_zc;
  local_t [BANKS-1:0] bank_first;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_down[b]  = i_down[bank_slot(b, i_slots_log)];
      bank_up[b]    = i_up[bank_slot(b, i_slots_log)];
      bank_zc[b]    = i_zc[bank_slot(b, i_slots_log)];
      bank_first[b] = bank_base(b, i_slots_log);
    end
  end

  // stage 1: upper shift bits and lane masks
  vector_t down_stage;
  vector_t up_stage;
  vector_t down_r;
  vector_t up_r;
  logic [BANKS-1:0][FIRST_BITS-1:0] down_low_r;
  logic [BANKS-1:0][FIRST_BITS-1:0] up_low_r;
  logic [LANES-1:0] from_down_r;
  logic [LANES-1:0] inside_r;

  always_comb begin
    down_stage = i_data;
    up_stage   = i_data;
    for (int unsigned b = SHIFT_W; b > FIRST_BITS; b--) begin
      logic [BANKS-1:0] down_bit;
      logic [BANKS-1:0] up_bit;
      for (int unsigned k = 0; k < BANKS; k++) begin
        down_bit[k] = bank_down[k][b-1];
        up_bit[k]   = bank_up[k][b-1];
      end
      down_stage = step_down(down_stage, down_bit, 2 ** (b - 1));
      up_stage   = step_up(up_stage, up_bit, 2 ** (b - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    down_r <= down_stage;
    up_r   <= up_stage;
    for (int unsigned b = 0; b < BANKS; b++) begin
      down_low_r[b] <= bank_down[b][FIRST_BITS-1:0];
      up_low_r[b]   <= bank_up[b][FIRST_BITS-1:0];
    end
    for (int unsigned z = 0; z < LANES; z++) begin
      local_t lane;
      lane = bank_first[z/BANK_LANES] + LOCAL_W'(z % BANK_LANES);
      from_down_r[z] <= lane < {1'b0, bank_up[z/BANK_LANES]};
      inside_r[z] <= lane < {1'b0, bank_zc[z/BANK_LANES]};
    end
  end

  // stage 2: lower shift bits and lane select
  vector_t down_final;
  vector_t up_final;
  vector_t selected;

  always_comb begin
    down_final = down_r;
    up_final   = up_r;
    for (int unsigned b = FIRST_BITS; b > 0; b--) begin
      logic [BANKS-1:0] down_bit;
      logic [BANKS-1:0] up_bit;
      for (int unsigned k = 0; k < BANKS; k++) begin
        down_bit[k] = down_low_r[k][b-1];
        up_bit[k]   = up_low_r[k][b-1];
      end
      down_final = step_down(down_final, down_bit, 2 ** (b - 1));
      up_final   = step_up(up_final, up_bit, 2 ** (b - 1));
    end
    for (int unsigned z = 0; z < LANES; z++) begin
      if (!inside_r[z]) begin
        selected[z] = '0;
      end else if (from_down_r[z]) begin
        selected[z] = down_final[z];
      end else begin
        selected[z] = up_final[z];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= selected;
  end

`ifndef SYNTHESIS
  initial begin
    assert (LANES % BANKS == 0)
    else $fatal(1, "lane count %0d is not a multiple of %0d banks", LANES, BANKS);
  end
`endif

endmodule
`default_nettype wire
