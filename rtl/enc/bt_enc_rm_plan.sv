`default_nettype none
module bt_enc_rm_plan
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_rm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_load,
    // verilator lint_off UNUSEDSIGNAL
    // the word fetch takes the segment bounds
    input  rm_block_t               i_block,
    // verilator lint_on UNUSEDSIGNAL
    input  rm_row_t   [RM_ROWS-1:0] i_rows,
    output logic                    o_beat_valid,
    input  logic                    i_beat_take,
    output rm_beat_t                o_beat,
    output logic                    o_active
);

  localparam int unsigned PAIRS = RM_ROWS / 2;
  localparam int unsigned SMALL_W = RM_GROUP_W - 1;

  logic                                      active_r;
  logic                                      active_nxt;
  logic                                      gap_ok_r;
  logic                                      gap_ok_nxt;
  logic     [             2:0]               ahead_ok_r;
  logic     [             2:0]               ahead_ok_nxt;
  logic                                      beat_valid_r;
  logic                                      beat_valid_nxt;
  logic     [         E_W-1:0]               left_r;
  logic     [         E_W-1:0]               left_nxt;
  logic     [    RM_POS_W-1:0]               gap_r;
  logic     [    RM_POS_W-1:0]               gap_nxt;
  logic     [     RM_ROWS-1:0]               row_on_r;
  logic     [     RM_ROWS-1:0][RM_POS_W-1:0] pos_r;
  logic     [     RM_ROWS-1:0][RM_POS_W-1:0] pos_nxt;
  logic     [     RM_ROWS-1:0][RM_POS_W-1:0] dist_r;
  logic     [     RM_ROWS-1:0][RM_POS_W-1:0] dist_nxt;
  logic     [     RM_ROWS-1:0]               in_b_r;
  logic     [     RM_ROWS-1:0]               in_b_nxt;
  logic     [     RM_ROWS-1:0][RM_POS_W-1:0] after_r;
  logic     [       PAIRS-1:0][RM_POS_W-1:0] pair_min_r;
  logic     [    RM_POS_W-1:0]               ahead_gap_r;
  rm_beat_t                                  beat_r;
  rm_beat_t                                  beat_nxt;

  logic                                      advance;
  logic                                      event_hit;
  logic                                      last;
  logic     [  RM_GROUP_W-1:0]               groups;
  logic     [  RM_GROUP_W-1:0]               bounded;
  logic     [    RM_GROUP_W:0]               left_low;
  logic     [    RM_GROUP_W:0]               gap_low;
  logic     [         E_W-1:0]               left_less;
  logic     [    RM_POS_W-1:0]               gap_less;
  logic     [     RM_ROWS-1:0]               jump;
  logic     [     RM_ROWS-1:0][  RM_OFF_W:0] reach;
  // verilator lint_off UNUSEDSIGNAL
  logic     [RM_COUNT_W+2-1:0]               count_wide;
  // verilator lint_on UNUSEDSIGNAL
  logic     [    RM_POS_W-1:0]               upper_min;
  logic     [    RM_POS_W-1:0]               lower_min;
  logic     [     RM_ROWS-1:0][RM_POS_W-1:0] after;

  function automatic logic [RM_POS_W-1:0] smaller(input logic [RM_POS_W-1:0] a,
                                                  input logic [RM_POS_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_active = active_r;

  // beat length, the least of a full beat, the groups left and the gap
  always_comb begin
    bounded = i_block.groups;
    if (left_r[E_W-1:SMALL_W] == '0 && RM_GROUP_W'(left_r[SMALL_W-1:0]) < bounded) begin
      bounded = RM_GROUP_W'(left_r[SMALL_W-1:0]);
    end
    groups = bounded;
    if (gap_r[RM_POS_W-1:SMALL_W] == '0 && RM_GROUP_W'(gap_r[SMALL_W-1:0]) < groups) begin
      groups = RM_GROUP_W'(gap_r[SMALL_W-1:0]);
    end
  end

  assign advance = active_r && gap_ok_r && (!beat_valid_r || i_beat_take);

  // The beat length arrives late, so only the low bits subtract it, and the borrow selects
  // between the upper bits and their decrement, which are ready early.
  assign left_low = {1'b0, left_r[RM_GROUP_W-1:0]} - {1'b0, groups};
  assign gap_low = {1'b0, gap_r[RM_GROUP_W-1:0]} - {1'b0, groups};
  assign left_less = {
    left_low[RM_GROUP_W] ? left_r[E_W-1:RM_GROUP_W] - 1'b1 : left_r[E_W-1:RM_GROUP_W],
    left_low[RM_GROUP_W-1:0]
  };
  assign gap_less = {
    gap_low[RM_GROUP_W] ? gap_r[RM_POS_W-1:RM_GROUP_W] - 1'b1 : gap_r[RM_POS_W-1:RM_GROUP_W],
    gap_low[RM_GROUP_W-1:0]
  };
  assign event_hit = (RM_POS_W'(groups) == gap_r);
  assign last = (E_W'(groups) == left_r);

  // bits in the beat, groups times Qm
  always_comb begin
    case (i_block.qm)
      QM_W'(1): count_wide = (RM_COUNT_W + 2)'(groups);
      QM_W'(2): count_wide = (RM_COUNT_W + 2)'(groups) << 1;
      QM_W'(4): count_wide = (RM_COUNT_W + 2)'(groups) << 2;
      QM_W'(6): count_wide = ((RM_COUNT_W + 2)'(groups) << 2) + ((RM_COUNT_W + 2)'(groups) << 1);
      default:  count_wide = (RM_COUNT_W + 2)'(groups) << 3;
    endcase
  end

  // per-row steps
  always_comb begin
    beat_nxt        = beat_r;
    beat_nxt.groups = groups;
    beat_nxt.count  = RM_COUNT_W'(count_wide);
    beat_nxt.last   = last;
    pos_nxt         = pos_r;
    dist_nxt        = dist_r;
    in_b_nxt        = in_b_r;
    for (int row = 0; row < RM_ROWS; row++) begin
      jump[row] = event_hit && row_on_r[row] && (dist_r[row] == gap_r);
      reach[row] = {1'b0, pos_r[row][RM_OFF_W-1:0]} + (RM_OFF_W + 1)'(groups);
      beat_nxt.offset[row] = pos_r[row][RM_OFF_W-1:0];
      beat_nxt.two_words[row] = row_on_r[row] && (reach[row] > (RM_OFF_W + 1)'(CB_WORD_W));
      if (!row_on_r[row]) begin
        beat_nxt.pops[row] = 2'd0;
      end else if (jump[row]) begin
        beat_nxt.pops[row] = beat_nxt.two_words[row] ? 2'd2 : 2'd1;
      end else begin
        beat_nxt.pops[row] = {1'b0, reach[row][RM_OFF_W]};
      end
      if (row_on_r[row]) begin
        if (jump[row]) begin
          pos_nxt[row]  = in_b_r[row] ? '0 : i_block.jump_a;
          in_b_nxt[row] = !in_b_r[row] && i_block.has_b;
          dist_nxt[row] = in_b_nxt[row] ? i_block.len_b : i_block.len_a;
        end else begin
          pos_nxt[row]  = pos_r[row] + RM_POS_W'(groups);
          dist_nxt[row] = dist_r[row] - RM_POS_W'(groups);
        end
      end
    end
  end

  // The distance to the stop after the next one is prepared in three pipelined steps. Between
  // two stops every distance falls by the same amount, so each row's distance beyond the gap holds
  // still and the result stays valid. A stop reached before it is ready costs a restart.
  always_comb begin
    for (int row = 0; row < RM_ROWS; row++) begin
      if (!row_on_r[row]) begin
        after[row] = '1;
      end else if (dist_r[row] == gap_r) begin
        after[row] = (!in_b_r[row] && i_block.has_b) ? i_block.len_b : i_block.len_a;
      end else begin
        after[row] = dist_r[row] - gap_r;
      end
    end
  end

  assign upper_min = smaller(pair_min_r[0], pair_min_r[1]);
  assign lower_min = smaller(pair_min_r[2], pair_min_r[3]);

  always_comb begin
    active_nxt     = active_r;
    gap_ok_nxt     = gap_ok_r;
    ahead_ok_nxt   = {ahead_ok_r[1:0], 1'b1};
    beat_valid_nxt = beat_valid_r;
    left_nxt       = left_r;
    gap_nxt        = gap_r;
    if (i_beat_take) begin
      beat_valid_nxt = 1'b0;
    end
    if (!gap_ok_r && ahead_ok_r[2]) begin
      gap_ok_nxt   = 1'b1;
      gap_nxt      = ahead_gap_r;
      ahead_ok_nxt = '0;
    end
    if (advance) begin
      beat_valid_nxt = 1'b1;
      left_nxt = left_less;
      gap_nxt = gap_less;
      if (last) begin
        active_nxt = 1'b0;
      end else if (event_hit) begin
        ahead_ok_nxt = '0;
        if (ahead_ok_r[2]) begin
          gap_nxt = ahead_gap_r;
        end else begin
          gap_ok_nxt = 1'b0;
          gap_nxt = '0;
        end
      end
    end
    if (i_load) begin
      active_nxt = 1'b1;
      gap_ok_nxt = 1'b1;
      ahead_ok_nxt = '0;
      gap_nxt = i_block.first_gap;
      left_nxt = i_block.row_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      gap_ok_r     <= 1'b0;
      ahead_ok_r   <= '0;
      beat_valid_r <= 1'b0;
    end else begin
      active_r     <= active_nxt;
      gap_ok_r     <= gap_ok_nxt;
      ahead_ok_r   <= ahead_ok_nxt;
      beat_valid_r <= beat_valid_nxt;
    end
  end

  // cursor registers are loaded with every block
  always_ff @(posedge i_clk) begin
    left_r <= left_nxt;
    gap_r  <= gap_nxt;
    if (advance) begin
      beat_r <= beat_nxt;
      pos_r  <= pos_nxt;
      dist_r <= dist_nxt;
      in_b_r <= in_b_nxt;
    end
    after_r <= after;
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_min_r[pair] <= smaller(after_r[2*pair], after_r[2*pair+1]);
    end
    ahead_gap_r <= smaller(upper_min, lower_min);
    if (i_load) begin
      for (int row = 0; row < RM_ROWS; row++) begin
        row_on_r[row] <= QM_W'(row) < i_block.qm;
        pos_r[row] <= i_rows[row].pos;
        in_b_r[row] <= i_rows[row].in_b;
        dist_r[row] <= (QM_W'(row) < i_block.qm) ? i_rows[row].to_stop : '1;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); load_when_idle :
  assert property (i_load |-> !active_r && !beat_valid_r)
  else $error("block loaded into a busy planner");

  beat_not_empty :
  assert property (advance |-> groups != '0 && groups <= i_block.groups)
  else $error("planned beat without groups");

  for (genvar row = 0; row < RM_ROWS; row++) begin : g_row_checks
    cursor_inside :
    assert property (active_r && row_on_r[row] |-> pos_r[row] < i_block.ncb && dist_r[row] != '0)
    else $error("row %0d cursor outside its segment", row);

    stop_not_passed :
    assert property (active_r && row_on_r[row] && gap_ok_r |-> dist_r[row] >= gap_r)
    else $error("row %0d passed its stop", row);
  end
`endif

endmodule
`default_nettype wire
