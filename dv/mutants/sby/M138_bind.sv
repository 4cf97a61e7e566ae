`default_nettype none
module m138_check
  import bt_enc_ldpc_pkg::*;
#(
    parameter int unsigned STAGES = (bt_pkg::ZC_W - 1 + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic start,
    input logic take,
    input logic running,
    input logic popped,
    input logic bg2,
    input logic fetching,
    input logic [STEP_W-1:0] position,
    input logic [STEP_W-1:0] final_position,
    input logic select_valid,
    input step_kind_e select_kind,
    input logic select_final,
    input logic [STAGES-1:0] mod_valid,
    input logic [STAGES-1:0][$bits(step_tag_t):0] mod_tag,
    input logic issue_valid,
    input step_tag_t issue_tag,
    input logic x1_valid,
    input step_kind_e x1_kind,
    input logic x2_valid,
    input step_kind_e x2_kind
);

  localparam int unsigned COUNT_W = STEP_W + 2;

  logic started_r = 1'b0;
  logic [COUNT_W-1:0] taken_r;
  step_kind_e last_r;
  step_kind_e before_last_r;

  function automatic step_kind_e list_kind(input logic graph, input logic [COUNT_W-1:0] index);
    if (index >= COUNT_W'(LIST_ENTRIES)) return STEP_EXT;
    return graph ? BG2_STEP_LIST[STEP_W'(index)].kind : BG1_STEP_LIST[STEP_W'(index)].kind;
  endfunction

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n || start) taken_r <= '0;
    else if (take) taken_r <= taken_r + 1'b1;
    if (take) begin
      last_r <= issue_tag.kind;
      before_last_r <= last_r;
    end
  end

  // front stages from the oldest: issue, the modulo stages, select
  logic [STAGES+1:0] stage_valid;
  step_kind_e [STAGES+1:0] stage_kind;
  logic [STAGES+1:0] stage_final;
  logic [COUNT_W-1:0] younger;
  logic [COUNT_W-1:0] fetched;
  logic [COUNT_W-1:0] stage_position;
  step_tag_t mod_step;

  always_comb begin
    stage_valid[0] = issue_valid;
    stage_kind[0] = issue_tag.kind;
    stage_final[0] = issue_tag.final_step;
    for (int stage = 0; stage < STAGES; stage++) begin
      mod_step = step_tag_t'(mod_tag[STAGES-1-stage][$bits(step_tag_t)-1:0]);
      stage_valid[stage+1] = mod_valid[STAGES-1-stage];
      stage_kind[stage+1] = mod_step.kind;
      stage_final[stage+1] = mod_step.final_step;
    end
    stage_valid[STAGES+1] = select_valid;
    stage_kind[STAGES+1] = select_kind;
    stage_final[STAGES+1] = select_final;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      // every stage is empty outside a block's steps
      if (!running || popped) assert (stage_valid == '0 && !fetching);

      if (running && !popped) begin
        fetched = fetching ? COUNT_W'(position) : COUNT_W'(final_position) + 1'b1;
        assert (!fetching || position <= final_position);
        assert (fetched == taken_r + COUNT_W'($countones(stage_valid)));
        younger = '0;
        for (int stage = STAGES + 1; stage >= 0; stage--) begin
          if (stage_valid[stage]) begin
            younger = younger + 1'b1;
            stage_position = fetched - younger;
            assert (stage_kind[stage] == list_kind(bg2, stage_position));
            assert (stage_final[stage] == (stage_position == COUNT_W'(final_position)));
          end
        end
      end

      if (taken_r >= COUNT_W'(1) && running) assert (last_r == list_kind(bg2, taken_r - 1'b1));
      if (taken_r >= COUNT_W'(2) && running) assert (before_last_r == list_kind(bg2, taken_r - 2'd2));
      if (x1_valid) assert (x1_kind == last_r);
      if (x2_valid) assert (x2_kind == (x1_valid ? before_last_r : last_r));

      assert (!(issue_valid && (issue_tag.kind == STEP_PARITY_A || issue_tag.kind == STEP_PARITY_0) &&
                ((x1_valid && x1_kind == STEP_CORE) || (x2_valid && x2_kind == STEP_CORE))));
    end
  end

endmodule

bind bt_enc_ldpc m138_check u_m138_check (
    .i_clk,
    .i_rst_n,
    .start,
    .take,
    .running(state_r == RUN),
    .popped(popped_r),
    .bg2(bg2_r),
    .fetching(u_front.fetching_r),
    .position(u_front.position_r),
    .final_position(u_front.final_position),
    .select_valid(u_front.select_valid_r),
    .select_kind(u_front.select_step_r.kind),
    .select_final(u_front.select_final_r),
    .mod_valid(u_front.u_mod.valid_r),
    .mod_tag(u_front.u_mod.tag_r),
    .issue_valid,
    .issue_tag,
    .x1_valid(x1_valid_r),
    .x1_kind(x1_tag_r.kind),
    .x2_valid(x2_valid_r),
    .x2_kind(x2_tag_r.kind)
);
`default_nettype wire
