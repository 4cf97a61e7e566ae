`default_nettype none
module bt_harq_pack
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block setup, taken while idle
    input  logic        i_start,
    input  harq_fmt_e   i_fmt,
    input  harq_scale_t i_scale,
    input  pos_t        i_ncb,
    input  beats_t      i_groups,
    output logic        o_idle,

    // combined values, 64 positions a cycle
    input  logic      i_valid,
    output logic      o_ready,
    input  pos_beat_t i_data,
    input  logic      i_last,

    // storage beats
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [HARQ_DATA_W-1:0] o_data,
    output logic                   o_last
);

  localparam int unsigned UNIT_BITS = 3 * HARQ_DATA_W / 4;

  typedef struct packed {
    logic [POS_PER_BEAT-1:0] sign;
    logic [POS_PER_BEAT-1:0][8:0] shifted;
    logic last;
  } source_t;

  typedef struct packed {
    logic [HARQ_DATA_W-1:0] data;
    logic last;
  } beat_t;

  // block setup
  harq_fmt_e fmt_r;
  logic whole_r;
  harq_scale_t scale_r;
  logic [6:0] limit_r;
  logic [6:0] limit;
  pos_t pos_left_r;
  beats_t in_left_r;
  logic more_r;
  logic [1:0] pad_left_r;
  logic [1:0] pad_groups;

  // input buffer
  logic source_take;
  logic [POS_PER_BEAT-1:0][7:0] magnitude;
  source_t source_in;
  logic head_valid_r;
  logic head_pop;
  source_t head_r;
  logic spare_valid_r;
  source_t spare_r;

  // compression stage
  logic pad_take;
  logic group_load;
  logic group_last;
  logic [POS_PER_BEAT-1:0] keep;
  logic [POS_PER_BEAT-1:0][7:0] code;
  logic [HARQ_DATA_W-1:0] word;
  logic group_valid_r;
  logic group_last_r;
  logic [HARQ_DATA_W-1:0] group_r;

  // packing stage
  logic [1:0] phase_r;
  logic [UNIT_BITS-1:0] hold_r;
  logic emit;
  logic group_take;
  logic group_ready;
  logic slice_ready;
  logic [HARQ_DATA_W-1:0] beat;

  // a short last unit is made whole with zero groups
  always_comb begin
    case (i_fmt)
      HARQ_FMT_6: pad_groups = 2'(3'd4 - {1'b0, i_groups[1:0]});
      HARQ_FMT_4: pad_groups = {1'b0, i_groups[0]};
      default:    pad_groups = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r <= '0;
      more_r <= 1'b0;
      pad_left_r <= '0;
    end else if (i_start) begin
      in_left_r <= i_groups;
      more_r <= i_groups != '0;
      pad_left_r <= pad_groups;
    end else begin
      if (source_take) begin
        in_left_r <= in_left_r - 1'b1;
        more_r <= in_left_r != beats_t'(1);
      end
      if (pad_take) pad_left_r <= pad_left_r - 1'b1;
    end
  end

  // the 8-bit flag is kept apart from the format, whose fan-out is large, for the ready path
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fmt_r <= i_fmt;
      whole_r <= i_fmt == HARQ_FMT_8;
      scale_r <= (i_fmt == HARQ_FMT_8) ? '0 : i_scale;
      limit_r <= limit;
      pos_left_r <= i_ncb;
    end else if (group_load) begin
      pos_left_r <= (pos_left_r > pos_t'(POS_PER_BEAT)) ? pos_left_r - pos_t'(POS_PER_BEAT) : '0;
    end
  end

  always_comb begin
    case (i_fmt)
      HARQ_FMT_6: limit = 7'd31;
      HARQ_FMT_4: limit = 7'd7;
      default:    limit = 7'd127;
    endcase
  end

  // The input buffer holds two groups, so that the ready to the read-out comes from registers,
  // and its registers load whenever they have room, so that the late valid drives no enable.
  assign o_ready = more_r && !spare_valid_r;
  assign source_take = i_valid && o_ready;
  assign head_pop = head_valid_r && group_ready;

  // The magnitude is shifted here, where the scale's fan-out tree has the time that the late
  // read-out leaves, and the bit kept below it rounds the half up in the next stage.
  always_comb begin
    for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
      magnitude[lane] = i_data[lane][7] ? 8'd0 - 8'(i_data[lane]) : 8'(i_data[lane]);
      source_in.sign[lane] = i_data[lane][7];
      source_in.shifted[lane] = {magnitude[lane], 1'b0} >> scale_r;
    end
    source_in.last = in_left_r == beats_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (!head_valid_r || head_pop) head_valid_r <= spare_valid_r || source_take;
      if (spare_valid_r) spare_valid_r <= !head_pop;
      else spare_valid_r <= source_take && head_valid_r && !head_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!head_valid_r || head_pop) head_r <= spare_valid_r ? spare_r : source_in;
    if (!spare_valid_r) spare_r <= source_in;
  end

  // groups from the read-out, then the padding
  assign pad_take   = !more_r && !head_valid_r && pad_left_r != '0 && group_ready;
  assign group_load = head_pop || pad_take;
  assign group_last = head_valid_r ? head_r.last && pad_left_r == '0 : pad_left_r == 2'd1;

  // compression, positions from Ncb on as 0
  always_comb begin
    for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
      keep[lane] = pos_left_r > pos_t'(lane);
      code[lane] = compress(head_r.sign[lane], keep[lane] ? head_r.shifted[lane] : '0, limit_r);
    end
  end

  always_comb begin
    word = '0;
    for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
      case (fmt_r)
        HARQ_FMT_6: word[6*lane+:6] = code[lane][5:0];
        HARQ_FMT_4: word[4*lane+:4] = code[lane][3:0];
        default:    word[8*lane+:8] = code[lane];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else if (group_ready) begin
      group_valid_r <= group_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_load) begin
      group_r <= word;
      group_last_r <= group_last;
    end
  end

  // packing: 6-bit groups fill beats over 4 phases, 4-bit over 2
  assign emit = whole_r || phase_r != '0;
  assign group_take = group_valid_r && (!emit || slice_ready);
  assign group_ready = !group_valid_r || group_take;

  always_comb begin
    case (fmt_r)
      HARQ_FMT_6: begin
        case (phase_r)
          2'd1:    beat = {group_r[127:0], hold_r[383:0]};
          2'd2:    beat = {group_r[255:0], hold_r[255:0]};
          default: beat = {group_r[383:0], hold_r[127:0]};
        endcase
      end
      HARQ_FMT_4: beat = {group_r[255:0], hold_r[255:0]};
      default:    beat = group_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (group_take) begin
      case (fmt_r)
        HARQ_FMT_6: phase_r <= phase_r + 1'b1;
        HARQ_FMT_4: phase_r <= {1'b0, !phase_r[0]};
        default:    phase_r <= '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_take) begin
      case ({
        fmt_r, phase_r
      })
        {HARQ_FMT_6, 2'd0} : hold_r <= group_r[383:0];
        {HARQ_FMT_6, 2'd1} : hold_r[255:0] <= group_r[383:128];
        {HARQ_FMT_6, 2'd2} : hold_r[127:0] <= group_r[383:256];
        {HARQ_FMT_4, 2'd0} : hold_r[255:0] <= group_r[255:0];
        default: ;
      endcase
    end
  end

  bt_reg_slice #(
      .WIDTH($bits(beat_t))
  ) beat_slice (
      .i_clk,
      .i_rst_n,
      .i_valid(group_valid_r && emit),
      .o_ready(slice_ready),
      .i_data (beat_t'{data: beat, last: group_last_r}),
      .o_valid,
      .i_ready,
      .o_data ({o_data, o_last})
  );

  assign o_idle = !more_r && pad_left_r == '0 && !head_valid_r && !group_valid_r && !o_valid;

  function automatic logic [7:0] compress(input logic sign, input logic [8:0] shifted,
                                          input logic [6:0] limit_value);
    logic [7:0] rounded;
    logic [6:0] clipped;
    rounded = shifted[8:1] + 8'(shifted[0]);
    clipped = (rounded > {1'b0, limit_value}) ? limit_value : rounded[6:0];
    return sign ? 8'd0 - {1'b0, clipped} : {1'b0, clipped};
  endfunction

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_fmt != HARQ_FMT_RESERVED);
  a_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> 32'(i_groups) * 64 >= 32'(i_ncb) && 32'(i_groups) * 64 < 32'(i_ncb) + 64);
  a_more :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) more_r == (in_left_r != '0));
  a_source_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    source_take |-> i_last == (in_left_r == beats_t'(1)))
  else $error("write-back read-out length differs from the block's position groups");
  a_unit_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_take && group_last_r |-> emit
        && phase_r == (fmt_r == HARQ_FMT_6 ? 2'd3 : fmt_r == HARQ_FMT_4 ? 2'd1 : 2'd0));
`endif

endmodule
`default_nettype wire
