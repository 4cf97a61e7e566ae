`default_nettype none
module bt_lane_shift #(
    parameter int unsigned LANE_W = 8,
    parameter int unsigned IN_LANES = 64,
    parameter int unsigned OUT_LANES = 64,
    parameter int unsigned LOW_PAD = 0,
    parameter int unsigned AMOUNT_W = 7
) (
    input  logic [ IN_LANES*LANE_W-1:0] i_data,
    input  logic [        AMOUNT_W-1:0] i_amount,
    output logic [OUT_LANES*LANE_W-1:0] o_data
);

  // o_data lane p is input lane p + i_amount - LOW_PAD, zero where that lane does not exist

  localparam int unsigned TOP_LANES = OUT_LANES + 2 ** AMOUNT_W - 1;
  localparam int unsigned USED_LANES = (IN_LANES + LOW_PAD < TOP_LANES) ? IN_LANES + LOW_PAD : TOP_LANES;

  // input placed above LOW_PAD zero lanes
  logic [TOP_LANES*LANE_W-1:0] extended;

  if (TOP_LANES > USED_LANES) begin : g_top_zero
    assign extended[TOP_LANES*LANE_W-1:USED_LANES*LANE_W] = '0;
  end
  if (LOW_PAD > 0) begin : g_low_zero
    assign extended[LOW_PAD*LANE_W-1:0] = '0;
  end
  assign extended[USED_LANES*LANE_W-1:LOW_PAD*LANE_W] = i_data[(USED_LANES-LOW_PAD)*LANE_W-1:0];

  // logarithmic shifter, widest step first
  for (genvar level = 0; level <= AMOUNT_W; level++) begin : g_level
    localparam int unsigned WIDTH = OUT_LANES + 2 ** level - 1;
    logic [WIDTH*LANE_W-1:0] data;
    if (level == AMOUNT_W) begin : g_input
      assign data = extended;
    end else begin : g_step
      localparam int unsigned STEP = 2 ** level;
      assign data = i_amount[level] ?
          g_level[level+1].data[(WIDTH+STEP)*LANE_W-1:STEP*LANE_W] :
          g_level[level+1].data[WIDTH*LANE_W-1:0];
    end
  end

  assign o_data = g_level[0].data;

`ifndef SYNTHESIS
  initial begin
    assert (LOW_PAD < TOP_LANES)
    else $fatal(1, "bt_lane_shift pad past the shifter range");
  end
`endif

endmodule
`default_nettype wire
