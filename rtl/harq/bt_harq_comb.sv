`default_nettype none
module bt_harq_comb
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // blocks past the read stage, in dispatch order
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  comb_cmd_t i_cmd,

    input  logic      i_sum_valid,
    output logic      o_sum_ready,
    input  acc_beat_t i_sum,
    input  logic      i_sum_last,
    input  logic      i_sum_err,

    // stored values, the block's read error with its last group
    input  logic      i_group_valid,
    output logic      o_group_take,
    input  pos_beat_t i_group_data,
    input  logic      i_group_last,
    input  logic      i_group_err,

    output logic      o_fill_valid,
    output core_t     o_fill_core,
    input  logic      i_fill_ready,
    output pos_beat_t o_fill_data,
    output logic      o_fill_last,

    output logic       o_flags_valid,
    output blkid_t     o_flags_blk,
    output blk_flags_t o_flags,

    // a soft-bit or HARQ read error of a HARQ block
    output logic    o_invalid_valid,
    output job_id_t o_invalid_job
);

  typedef struct packed {
    core_t core;
    pos_beat_t data;
    logic last;
  } fill_t;

  beats_t beat_r;
  logic take;

  logic s1_valid_r;
  acc_beat_t s1_sum_r;
  logic s1_last_r;
  logic s1_sum_err_r;
  logic s1_rd_err_r;
  logic s1_combine_r;
  pos_beat_t s1_stored_r;
  // the beat limits are taken from the command before this stage
  /* verilator lint_off UNUSEDSIGNAL */
  comb_cmd_t s1_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANE_W-1:0] s1_filler_lo_r;
  logic [LANE_W-1:0] s1_filler_hi_r;
  logic [LANE_W-1:0] s1_valid_lanes_r;

  logic s1_ready;
  logic s1_move;
  logic slice_ready;
  pos_beat_t combined;

  // pair each sum beat with its group of stored values
  assign o_sum_ready = i_cmd_valid && (!i_cmd.combine || i_group_valid) && s1_ready;
  assign take = i_sum_valid && o_sum_ready;
  assign o_group_take = take && i_cmd.combine;
  assign o_cmd_ready = take && i_sum_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (take) begin
      beat_r <= i_sum_last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_sum_r <= i_sum;
      s1_last_r <= i_sum_last;
      s1_sum_err_r <= i_sum_err && i_sum_last;
      s1_rd_err_r <= i_cmd.combine && i_group_err && i_sum_last;
      s1_combine_r <= i_cmd.combine;
      s1_stored_r <= i_cmd.combine ? i_group_data : '0;
      s1_cmd_r <= i_cmd;
      s1_filler_lo_r <= lanes_below(i_cmd.filler_start, beat_r);
      s1_filler_hi_r <= lanes_below(i_cmd.filler_end, beat_r);
      s1_valid_lanes_r <= lanes_below(i_cmd.ncb, beat_r);
    end
  end

  // h = sat(p + s), fillers 127, positions from Ncb on 0
  always_comb begin
    for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
      logic signed [ACC_W:0] sum;
      sum = (ACC_W + 1)'(s1_stored_r[lane]) + (ACC_W + 1)'(s1_sum_r[lane]);
      if (LANE_W'(lane) >= s1_valid_lanes_r) begin
        combined[lane] = '0;
      end else if (LANE_W'(lane) >= s1_filler_lo_r && LANE_W'(lane) < s1_filler_hi_r) begin
        combined[lane] = LLR_MAX;
      end else begin
        combined[lane] = sat_llr(sum);
      end
    end
  end

  bt_reg_slice #(
      .WIDTH($bits(fill_t))
  ) fill_slice (
      .i_clk,
      .i_rst_n,
      .i_valid(s1_valid_r),
      .o_ready(slice_ready),
      .i_data (fill_t'{core: s1_cmd_r.core, data: combined, last: s1_last_r}),
      .o_valid(o_fill_valid),
      .i_ready(i_fill_ready),
      .o_data ({o_fill_core, o_fill_data, o_fill_last})
  );

  assign s1_ready = !s1_valid_r || slice_ready;
  assign s1_move  = s1_valid_r && slice_ready;

  // flags with the block's last beat, before the core can see it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flags_valid <= 1'b0;
      o_invalid_valid <= 1'b0;
    end else begin
      o_flags_valid <= s1_move && s1_last_r;
      o_invalid_valid <= s1_move && s1_last_r && s1_cmd_r.harq_en && (s1_sum_err_r || s1_rd_err_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move && s1_last_r) begin
      o_flags_blk <= s1_cmd_r.blk;
      o_flags.bus_err <= s1_sum_err_r;
      o_flags.harq_rd_err <= s1_rd_err_r;
      o_flags.combined <= s1_combine_r;
      o_flags.restarted <= s1_cmd_r.restarted;
      o_invalid_job <= s1_cmd_r.job;
    end
  end

`ifndef SYNTHESIS
  a_sum_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_sum_last == (beat_r == i_cmd.beats - 1'b1))
  else $error("sum beats do not match ceil(Ncb/64)");
  a_group_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_group_take |-> i_group_last == i_sum_last)
  else $error("stored groups do not match the sum beats");
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill_data
  ) && $stable(
      o_fill_core
  ));
  a_sum_only_for_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum_ready |-> i_cmd_valid);
`endif

endmodule
`default_nettype wire
