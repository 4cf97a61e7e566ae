`default_nettype none
module bt_enc_ldpc_front
  import bt_pkg::*;
  import bt_bg_pkg::BG_SETS;
  import bt_bg_pkg::BG_SHIFT_W;
  import bt_enc_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block constants, held while the block runs
    input logic             i_start,
    input logic             i_bg2,
    input logic [ILS_W-1:0] i_ils,
    input logic [ ZC_W-1:0] i_zc,

    // issue stage
    output logic                 o_valid,
    output step_tag_t            o_tag,
    output logic      [ZC_W-1:0] o_down,
    output logic      [ZC_W-1:0] o_up,
    input  logic                 i_take
);

  localparam int unsigned MOD_TAG_W = $bits(step_tag_t) + 1;

  logic                   advance;

  // step list
  logic                   fetching_r;
  logic      [STEP_W-1:0] position_r;
  logic      [STEP_W-1:0] final_position;
  step_t                  list_step;

  // set select
  logic                   select_valid_r;
  step_t                  select_step_r;
  logic                   select_final_r;
  step_tag_t              select_tag;

  // modulo stages
  logic                   reduced_valid;
  logic      [  ZC_W-1:0] reduced_shift;
  logic      [  ZC_W-1:0] reduced_zc;
  step_tag_t              reduced_tag;
  logic                   reduced_negate;

  // issue stage
  logic                   issue_valid_r;
  step_tag_t              issue_tag_r;
  logic      [  ZC_W-1:0] issue_down_r;
  logic      [  ZC_W-1:0] issue_up_r;
  logic      [  ZC_W-1:0] down;

  // the whole front end waits while the issue stage holds a step
  assign advance = !issue_valid_r || i_take;

  assign final_position = i_bg2 ? STEP_W'(BG2_STEPS - 1) : STEP_W'(BG1_STEPS - 1);
  assign list_step = i_bg2 ? BG2_STEP_LIST[position_r] : BG1_STEP_LIST[position_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetching_r <= 1'b0;
      position_r <= '0;
    end else if (i_start) begin
      fetching_r <= 1'b1;
      position_r <= '0;
    end else if (advance && fetching_r) begin
      position_r <= position_r + 1'b1;
      if (position_r == final_position) begin
        fetching_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else if (advance) begin
      select_valid_r <= fetching_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      select_step_r  <= list_step;
      select_final_r <= position_r == final_position;
    end
  end

  // set select
  always_comb begin
    select_tag.kind = select_step_r.kind;
    select_tag.column = select_step_r.column;
    select_tag.row = select_step_r.row;
    select_tag.first = select_step_r.first;
    select_tag.last = select_step_r.last;
    select_tag.capture = select_step_r.capture;
    select_tag.final_step = select_final_r;
  end

  bt_shift_mod #(
      .VALUE_W(ZC_W),
      .TAG_W  (MOD_TAG_W)
  ) u_mod (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (advance),
      .i_valid  (select_valid_r),
      .i_value  (select_step_r.shift[i_ils]),
      .i_modulus(i_zc),
      .i_tag    ({select_step_r.negate[i_ils], select_tag}),
      .o_valid  (reduced_valid),
      .o_value  (reduced_shift),
      .o_modulus(reduced_zc),
      .o_tag    ({reduced_negate, reduced_tag})
  );

  // downward shift and its complement
  always_comb begin
    down = reduced_shift;
    if (reduced_negate && reduced_shift != '0) begin
      down = reduced_zc - reduced_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else if (advance) begin
      issue_valid_r <= reduced_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      issue_tag_r  <= reduced_tag;
      issue_down_r <= down;
      issue_up_r   <= reduced_zc - down;
    end
  end

  assign o_valid = issue_valid_r;
  assign o_tag   = issue_tag_r;
  assign o_down  = issue_down_r;
  assign o_up    = issue_up_r;

`ifndef SYNTHESIS
  start_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !fetching_r && !select_valid_r && !reduced_valid && !issue_valid_r)
  else $error("step list restarted with steps in flight");

  take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> issue_valid_r)
  else $error("empty issue stage taken");

  shift_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_down_r < ZC_W'(LANES) && issue_down_r + issue_up_r <= ZC_W'(LANES))
  else $error("shift %0d out of range", issue_down_r);
`endif

endmodule
`default_nettype wire
