`default_nettype none
module bt_enc_pack_fv #(
    parameter  int unsigned IN_W    = 4,
    parameter  int unsigned OUT_W   = 16,
    // stream positions wrap at four words, more than the bits a packer can hold
    parameter  int unsigned POS_W   = $clog2(4 * OUT_W),
    localparam int unsigned COUNT_W = $clog2(IN_W + 1),
    localparam int unsigned FILL_W  = $clog2(OUT_W),
    localparam int unsigned STRB_W  = OUT_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // the one stream position under watch
    input logic [POS_W-1:0] i_watch,

    // packer ports
    input logic               i_accept,
    input logic               i_flush,
    input logic [   IN_W-1:0] i_data,
    input logic [COUNT_W-1:0] i_count,
    input logic               i_take,
    input logic [  OUT_W-1:0] i_out_data,
    input logic [ STRB_W-1:0] i_out_strb,
    input logic               i_out_last,
    input logic               i_empty,

    // packer state
    input logic [ OUT_W-1:0] i_acc,
    input logic [FILL_W-1:0] i_fill,
    input logic              i_out_valid,
    input logic              i_out_sealed
);

  localparam int unsigned WORD_W = POS_W - FILL_W;
  localparam int unsigned LANE_IN_W = (IN_W > 1) ? $clog2(IN_W) : 1;

  logic [ POS_W-1:0] in_pos_r;
  logic [WORD_W-1:0] out_word_r;
  logic              armed_r;
  logic              bit_r;
  logic              strobe_r;
  logic              pad_r;

  logic [ POS_W-1:0] offset;
  logic [FILL_W-1:0] in_fill;
  logic [ POS_W-1:0] pad_count;
  logic [ POS_W-1:0] in_pos_up;
  logic              data_hit;
  logic              pad_hit;
  logic              hit;
  logic              hit_bit;
  logic              hit_strobe;
  logic [WORD_W-1:0] watch_word;
  logic [FILL_W-1:0] watch_lane;
  logic [FILL_W-4:0] watch_byte;
  logic [WORD_W-1:0] in_word;
  logic              emit_hit;
  logic [ POS_W-1:0] rel_watch;
  logic [ POS_W-1:0] rel_in;

  // the input side: data bits take the next positions, a flush pads to the word end
  assign offset = i_watch - in_pos_r;
  assign in_fill = in_pos_r[FILL_W-1:0];
  assign pad_count = (in_fill == '0) ? '0 : POS_W'(OUT_W) - POS_W'(in_fill);
  assign in_pos_up = in_pos_r + pad_count;
  assign data_hit = i_accept && !i_flush && offset < POS_W'(i_count);
  assign pad_hit = i_accept && i_flush && offset < pad_count;
  assign hit = data_hit || pad_hit;
  assign hit_bit = data_hit && i_data[LANE_IN_W'(offset)];
  assign hit_strobe = data_hit
                      || (i_watch[POS_W-1:3] == in_pos_r[POS_W-1:3] && in_pos_r[2:0] != '0);

  // the output side: one word per beat
  assign watch_word = i_watch[POS_W-1:FILL_W];
  assign watch_lane = i_watch[FILL_W-1:0];
  assign watch_byte = i_watch[FILL_W-1:3];
  assign in_word = in_pos_r[POS_W-1:FILL_W];
  assign emit_hit = i_take && watch_word == out_word_r;
  assign rel_watch = i_watch - {out_word_r, FILL_W'(0)};
  assign rel_in = in_pos_r - {out_word_r, FILL_W'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pos_r <= '0;
      out_word_r <= '0;
      armed_r <= 1'b0;
      bit_r <= 1'b0;
      strobe_r <= 1'b0;
      pad_r <= 1'b0;
    end else begin
      if (i_accept) in_pos_r <= i_flush ? in_pos_up : in_pos_r + POS_W'(i_count);
      if (i_take) out_word_r <= out_word_r + 1'b1;
      if (hit) begin
        armed_r <= 1'b1;
        bit_r <= hit_bit;
        strobe_r <= hit_strobe;
        pad_r <= pad_hit;
      end else if (emit_hit) begin
        armed_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL

  always_comb begin
    if (i_rst_n) begin
      // every bit leaves once, at its own position, with its byte strobe
      f_not_lost : assert (!(hit && armed_r));
      f_once : assert (!emit_hit || armed_r);
      f_bit : assert (!emit_hit || i_out_data[watch_lane] == bit_r);
      f_strobe : assert (!emit_hit || i_out_strb[watch_byte] == strobe_r);
      f_pad_last : assert (!(emit_hit && pad_r) || i_out_last);
      f_drained : assert (!i_empty || !armed_r);

      // lemmas for the induction step
      l_fill : assert (i_fill == in_fill);
      l_clean : assert ((i_acc >> i_fill) == '0);
      l_words : assert (out_word_r + WORD_W'(i_out_valid) == in_word);
      l_sealed : assert (!(i_out_valid && !i_out_sealed) || i_fill == '0);
      l_armed : assert (armed_r == (rel_watch < rel_in));
      l_acc :
      assert (!(armed_r && watch_word == in_word)
              || (i_acc[watch_lane] == bit_r && strobe_r && !pad_r));
      l_out :
      assert (!(armed_r && i_out_valid && watch_word == out_word_r)
              || (i_out_data[watch_lane] == bit_r && i_out_strb[watch_byte] == strobe_r
                  && (!pad_r || (i_out_sealed && i_out_last))));

      c_wrap_flush : cover (emit_hit && pad_r && strobe_r);
      c_exact_end : cover (emit_hit && i_out_last && !pad_r && watch_lane == '1);
    end
  end

`else

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); f_not_lost :
  assert property (!(hit && armed_r))
  else $error("packed bit overwritten before it left");
  f_once :
  assert property (emit_hit |-> armed_r)
  else $error("word position written without a bit behind it");
  f_bit :
  assert property (emit_hit |-> i_out_data[watch_lane] == bit_r)
  else $error("bit at the wrong position");
  f_strobe :
  assert property (emit_hit |-> i_out_strb[watch_byte] == strobe_r)
  else $error("byte strobe wrong");
  f_pad_last :
  assert property (emit_hit && pad_r |-> i_out_last)
  else $error("padded word not marked last");
  f_drained :
  assert property (i_empty |-> !armed_r)
  else $error("packer empty with a bit not yet written");
  l_fill :
  assert property (i_fill == in_fill)
  else $error("fill differs from the stream position");
  l_clean :
  assert property ((i_acc >> i_fill) == '0)
  else $error("bits held past the fill");
  l_words :
  assert property (out_word_r + WORD_W'(i_out_valid) == in_word)
  else $error("word count differs from the stream position");
  l_sealed :
  assert property (i_out_valid && !i_out_sealed |-> i_fill == '0)
  else $error("unsealed word with bits behind it");
  l_armed :
  assert property (armed_r == (rel_watch < rel_in))
  else $error("watched bit held out of its range");
  l_acc :
  assert property (armed_r && watch_word == in_word
      |-> i_acc[watch_lane] == bit_r && strobe_r && !pad_r)
  else $error("held bit differs");
  l_out :
  assert property (armed_r && i_out_valid && watch_word == out_word_r
      |-> i_out_data[watch_lane] == bit_r && i_out_strb[watch_byte] == strobe_r
      && (!pad_r || (i_out_sealed && i_out_last)))
  else $error("word in the output register differs");

`endif

endmodule
`default_nettype wire
