`default_nettype none
module bt_harq_unpack
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // blocks that combine, in the order of their reads
    input  logic        i_cmd_valid,
    output logic        o_cmd_ready,
    input  beats_t      i_cmd_groups,
    input  harq_fmt_e   i_cmd_fmt,
    input  harq_scale_t i_cmd_scale,

    // landed beats, data one cycle after the take
    input  logic                   i_land_valid,
    output logic                   o_land_take,
    input  logic [HARQ_DATA_W-1:0] i_land_data,
    input  logic                   i_land_err,

    input  logic i_block_err_valid,
    output logic o_block_err_take,
    input  logic i_block_err,

    // stored values of 64 positions a cycle, the block's read error with its last group
    output logic      o_group_valid,
    input  logic      i_group_take,
    output pos_beat_t o_group_data,
    output logic      o_group_last,
    output logic      o_group_err
);

  localparam int unsigned WINDOW = 3;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CODE_W = 8;
  // positions 85 and 170 of a 6-bit unit, lane 21 of its second group and 42 of its third
  localparam int unsigned STRADDLE_SECOND = 21;
  localparam int unsigned STRADDLE_THIRD = 42;

  typedef struct packed {
    beats_t groups;
    harq_fmt_e fmt;
    harq_scale_t scale;
  } cmd_t;

  typedef struct packed {
    logic err;
    logic [HARQ_DATA_W-1:0] data;
  } beat_t;

  typedef struct packed {
    pos_beat_t data;
    logic last;
    logic err;
  } group_t;

  typedef logic signed [CODE_W-1:0] code_t;

  logic cmd_valid;
  cmd_t cmd;
  logic cmd_pop;

  beat_t [WINDOW-1:0] window_r;
  logic [1:0] count_r;
  logic arriving_r;
  beat_t arriving;

  logic first_r;
  beats_t left_r;
  logic [1:0] phase_r;
  logic [CREDIT_W-1:0] credits_r;

  logic need_two;
  logic enough;
  logic last;
  logic fire;
  logic [1:0] pop_count;
  logic [1:0] pop;
  logic [1:0] next_phase;
  code_t [POS_PER_BEAT-1:0] codes;

  logic sel_valid_r;
  code_t [POS_PER_BEAT-1:0] sel_codes_r;
  harq_scale_t sel_scale_r;
  logic sel_last_r;
  logic sel_err_r;
  pos_beat_t values;
  logic out_ready;

  bt_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(ROB_SLOTS)
  ) cmd_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (cmd_t'{groups: i_cmd_groups, fmt: i_cmd_fmt, scale: i_cmd_scale}),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // window of landed beats, refilled from the landing buffer on registered state only
  assign o_land_take = i_land_valid && 32'(count_r) + 32'(arriving_r) < WINDOW;
  assign arriving = '{err: i_land_err, data: i_land_data};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arriving_r <= 1'b0;
      count_r <= '0;
    end else begin
      arriving_r <= o_land_take;
      count_r <= count_r - pop + 2'(arriving_r);
    end
  end

  // each place takes the beat that the pops move into it, or the beat that arrives there
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WINDOW; i++) begin
      logic [2:0] source;
      source = 3'(i) + 3'(pop);
      if (source < 3'(count_r)) begin
        if (source == 3'd1) window_r[i] <= window_r[1];
        else if (source == 3'd2) window_r[i] <= window_r[2];
      end else if (source == 3'(count_r) && arriving_r) begin
        window_r[i] <= arriving;
      end
    end
  end

  // one group per cycle: a 6-bit unit's middle groups need two beats of the window
  assign need_two = cmd.fmt == HARQ_FMT_6 && (phase_r == 2'd1 || phase_r == 2'd2);
  assign enough = need_two ? count_r >= 2'd2 : count_r != '0;
  assign last = first_r ? cmd.groups == beats_t'(1) : left_r == beats_t'(1);
  assign fire = cmd_valid && credits_r != '0 && enough && (!last || i_block_err_valid);
  assign cmd_pop = fire && last;
  assign o_block_err_take = fire && last;

  // beats done with after this group, the rest of the block's last unit included
  always_comb begin
    case (cmd.fmt)
      HARQ_FMT_6: begin
        case (phase_r)
          2'd0: pop_count = last ? 2'd1 : 2'd0;
          2'd1, 2'd2: pop_count = last ? 2'd2 : 2'd1;
          default: pop_count = 2'd1;
        endcase
        next_phase = phase_r + 1'b1;
      end
      HARQ_FMT_4: begin
        pop_count = (phase_r[0] || last) ? 2'd1 : 2'd0;
        next_phase = {1'b0, !phase_r[0]};
      end
      default: begin
        pop_count = 2'd1;
        next_phase = '0;
      end
    endcase
  end

  assign pop = fire ? pop_count : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      phase_r <= '0;
    end else if (fire) begin
      first_r <= last;
      phase_r <= last ? '0 : next_phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) left_r <= (first_r ? cmd.groups : left_r) - 1'b1;
  end

  // select the codes of one group, each sign-extended, and 0 where a failed beat holds a bit
  always_comb begin
    logic [2*HARQ_DATA_W-1:0] pair;
    pair = {window_r[1].data, window_r[0].data};
    for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
      logic [5:0] six;
      logic [3:0] four;
      logic failed;
      case (phase_r)
        2'd0: six = pair[lane*6+:6];
        2'd1: six = pair[384+lane*6+:6];
        2'd2: six = pair[256+lane*6+:6];
        default: six = pair[128+lane*6+:6];
      endcase
      four = phase_r[0] ? window_r[0].data[256+lane*4+:4] : window_r[0].data[lane*4+:4];
      failed = window_r[0].err;
      if (cmd.fmt == HARQ_FMT_6 && phase_r == 2'd1) begin
        if (lane > STRADDLE_SECOND) failed = window_r[1].err;
        else if (lane == STRADDLE_SECOND) failed = window_r[0].err || window_r[1].err;
      end
      if (cmd.fmt == HARQ_FMT_6 && phase_r == 2'd2) begin
        if (lane > STRADDLE_THIRD) failed = window_r[1].err;
        else if (lane == STRADDLE_THIRD) failed = window_r[0].err || window_r[1].err;
      end
      case (cmd.fmt)
        HARQ_FMT_6: codes[lane] = code_t'($signed(six));
        HARQ_FMT_4: codes[lane] = code_t'($signed(four));
        default: codes[lane] = window_r[0].data[lane*8+:8];
      endcase
      if (failed) codes[lane] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      sel_codes_r <= codes;
      sel_scale_r <= cmd.fmt == HARQ_FMT_8 ? '0 : cmd.scale;
      sel_last_r <= last;
      sel_err_r <= last && i_block_err;
    end
  end

  // decompress: |c| << k saturated to 127, with the sign of c; a code of -128 reads as -127
  always_comb begin
    for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
      logic [CODE_W-1:0] magnitude;
      logic [CODE_W+HARQ_SCALE_MAX-1:0] shifted;
      logic [LLR_W-1:0] limited;
      magnitude = sel_codes_r[lane][CODE_W-1] ? -sel_codes_r[lane] : sel_codes_r[lane];
      shifted = (CODE_W + HARQ_SCALE_MAX)'(magnitude) << sel_scale_r;
      limited = shifted > (CODE_W + HARQ_SCALE_MAX)'(LLR_MAX) ? LLR_MAX : shifted[LLR_W-1:0];
      values[lane] = sel_codes_r[lane][CODE_W-1] ? -limited : limited;
    end
  end

  // the credits count the output places not yet promised, so the stages never stall
  bt_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(OUT_DEPTH)
  ) out_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(sel_valid_r),
      .o_ready(out_ready),
      .i_data (group_t'{data: values, last: sel_last_r, err: sel_err_r}),
      .o_valid(o_group_valid),
      .i_ready(i_group_take),
      .o_data ({o_group_data, o_group_last, o_group_err}),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credits_r <= credits_r - CREDIT_W'(fire) + CREDIT_W'(i_group_take);
    end
  end

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r |-> out_ready);
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(arriving_r) <= WINDOW);
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> pop_count <= count_r);
  a_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> i_cmd_groups != '0 && i_cmd_fmt != HARQ_FMT_RESERVED);
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_take |-> o_group_valid);
  a_take_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_land_take |-> i_land_valid);
`endif

endmodule
`default_nettype wire
