`default_nettype none
module bt_dpath_shift #(
    parameter int unsigned LANES = bt_pkg::LANES,
    parameter int unsigned WIDTH = bt_pkg::APP_W,
    localparam int unsigned SHIFT_W = bt_pkg::ZC_W,
    localparam int unsigned FIRST_BITS = SHIFT_W / 2
) (
    input  logic                          i_clk,
    input  logic [  LANES-1:0][WIDTH-1:0] i_data,
    input  logic [SHIFT_W-1:0]            i_down,
    input  logic [SHIFT_W-1:0]            i_up,
    input  logic [SHIFT_W-1:0]            i_zc,
    output logic [  LANES-1:0][WIDTH-1:0] o_data
);

  // Lane z of the result is lane (z + down) mod zc of the input, for z below zc, and zero
  // above. Two plain shifters run side by side: lanes below up = zc - down come from the
  // downward shift by down, the rest from the upward shift by up.

  typedef logic [LANES-1:0][WIDTH-1:0] vector_t;

  function automatic vector_t shift_down(vector_t value, int unsigned amount);
    vector_t result;
    for (int unsigned z = 0; z < LANES; z++) begin
      result[z] = (z + amount < LANES) ? value[z+amount] : '0;
    end
    return result;
  endfunction

  function automatic vector_t shift_up(vector_t value, int unsigned amount);
    vector_t result;
    for (int unsigned z = 0; z < LANES; z++) begin
      result[z] = (z >= amount) ? value[z-amount] : '0;
    end
    return result;
  endfunction

  // stage 1: upper shift bits and lane masks
  vector_t down_stage;
  vector_t up_stage;
  vector_t down_r;
  vector_t up_r;
  logic [FIRST_BITS-1:0] down_low_r;
  logic [FIRST_BITS-1:0] up_low_r;
  logic [LANES-1:0] from_down_r;
  logic [LANES-1:0] inside_r;

  always_comb begin
    down_stage = i_data;
    up_stage   = i_data;
    for (int unsigned b = SHIFT_W; b > FIRST_BITS; b--) begin
      if (i_down[b-1]) begin
        down_stage = shift_down(down_stage, 2 ** (b - 1));
      end
      if (i_up[b-1]) begin
        up_stage = shift_up(up_stage, 2 ** (b - 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    down_r <= down_stage;
    up_r <= up_stage;
    down_low_r <= i_down[FIRST_BITS-1:0];
    up_low_r <= i_up[FIRST_BITS-1:0];
    for (int unsigned z = 0; z < LANES; z++) begin
      from_down_r[z] <= (SHIFT_W + 1)'(z) < {1'b0, i_up};
      inside_r[z] <= (SHIFT_W + 1)'(z) < {1'b0, i_zc};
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
      if (down_low_r[b-1]) begin
        down_final = shift_down(down_final, 2 ** (b - 1));
      end
      if (up_low_r[b-1]) begin
        up_final = shift_up(up_final, 2 ** (b - 1));
      end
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

endmodule
`default_nettype wire
