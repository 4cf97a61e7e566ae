`default_nettype none
module bt_shift_mod #(
    parameter  int unsigned VALUE_W     = bt_pkg::ZC_W,
    parameter  int unsigned TAG_W       = 1,
    parameter  int unsigned STAGE_STEPS = 2,
    localparam int unsigned STEPS       = VALUE_W - 1,
    localparam int unsigned STAGES      = (STEPS + STAGE_STEPS - 1) / STAGE_STEPS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input logic               i_valid,
    input logic [VALUE_W-1:0] i_value,
    input logic [VALUE_W-1:0] i_modulus,
    input logic [  TAG_W-1:0] i_tag,

    output logic               o_valid,
    output logic [VALUE_W-1:0] o_value,
    output logic [VALUE_W-1:0] o_modulus,
    output logic [  TAG_W-1:0] o_tag
);

  localparam int unsigned WIDE_W = 2 * VALUE_W;

  logic [STAGES-1:0]              valid_r;
  logic [STAGES-1:0][VALUE_W-1:0] value_r;
  logic [STAGES-1:0][VALUE_W-1:0] modulus_r;
  logic [STAGES-1:0][  TAG_W-1:0] tag_r;
  logic [STAGES-1:0][VALUE_W-1:0] value_nxt;

  // Quotient bit q of value / modulus is taken at step STEPS - 1 - q, so the value leaves below
  // the modulus for any modulus of 2 or more.
  function automatic logic [VALUE_W-1:0] reduce(input logic [VALUE_W-1:0] value,
                                                input logic [VALUE_W-1:0] modulus,
                                                input int unsigned first_step);
    logic [VALUE_W-1:0] result;
    result = value;
    for (int unsigned step = first_step; step < first_step + STAGE_STEPS; step++) begin
      if (step < STEPS) begin
        logic [WIDE_W-1:0] divisor;
        divisor = WIDE_W'(modulus) << (STEPS - 1 - step);
        if (WIDE_W'(result) >= divisor) begin
          result = VALUE_W'(WIDE_W'(result) - divisor);
        end
      end
    end
    return result;
  endfunction

  always_comb begin
    value_nxt[0] = reduce(i_value, i_modulus, 0);
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      value_nxt[stage] = reduce(value_r[stage-1], modulus_r[stage-1], stage * STAGE_STEPS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      value_r <= value_nxt;
      modulus_r <= {modulus_r[STAGES-2:0], i_modulus};
      tag_r <= {tag_r[STAGES-2:0], i_tag};
    end
  end

  assign o_valid   = valid_r[STAGES-1];
  assign o_value   = value_r[STAGES-1];
  assign o_modulus = modulus_r[STAGES-1];
  assign o_tag     = tag_r[STAGES-1];

`ifndef SYNTHESIS
  modulus_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_valid |-> i_modulus >= VALUE_W'(2))
  else $error("modulus %0d below 2", i_modulus);

  value_reduced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_value < o_modulus)
  else $error("value %0d not reduced below %0d", o_value, o_modulus);
`endif

endmodule
`default_nettype wire
