`default_nettype none
module bt_enc_rm_fetch
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_rm_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_load,
    // verilator lint_off UNUSEDSIGNAL
    // the planner takes the beat sizes and segment lengths
    input  rm_block_t                                               i_block,
    // verilator lint_on UNUSEDSIGNAL
    input  rm_row_t   [  RM_ROWS-1:0]                               i_rows,
    input  logic                                                    i_flush,
    input  logic                                                    i_take,
    input  logic      [  RM_ROWS-1:0][          1:0]                i_pops,
    output logic                                                    o_re,
    output logic      [CB_ADDR_W-1:0]                               o_raddr,
    input  logic      [CB_WORD_W-1:0]                               i_rdata,
    output logic      [  RM_ROWS-1:0][          1:0]                o_count,
    output logic      [  RM_ROWS-1:0][RM_WINDOW-1:0][CB_WORD_W-1:0] o_words
);

  logic [ RM_ROWS-1:0]                               gen_on_r;
  logic [ RM_ROWS-1:0]                               gen_on_nxt;
  logic [ RM_ROWS-1:0][CB_ADDR_W-1:0]                gen_word_r;
  logic [ RM_ROWS-1:0][CB_ADDR_W-1:0]                gen_word_nxt;
  logic [ RM_ROWS-1:0]                               gen_in_b_r;
  logic [ RM_ROWS-1:0]                               gen_in_b_nxt;
  logic [ RM_ROWS-1:0][          1:0]                count_r;
  logic [ RM_ROWS-1:0][          1:0]                count_nxt;
  logic                                              read_valid_r;
  logic [RM_ROW_W-1:0]                               read_row_r;
  logic [ RM_ROWS-1:0][RM_WINDOW-1:0][CB_WORD_W-1:0] words_r;
  logic [ RM_ROWS-1:0][RM_WINDOW-1:0][CB_WORD_W-1:0] words_nxt;

  logic [ RM_ROWS-1:0]                               want;
  logic [RM_ROW_W-1:0]                               grant_row;
  logic [ RM_ROWS-1:0][          1:0]                held;
  logic [RM_POS_W-1:0]                               stop;
  logic [  RM_POS_W:0]                               word_end;
  // verilator lint_off UNUSEDSIGNAL
  logic [RM_POS_W-1:0]                               target;
  // verilator lint_on UNUSEDSIGNAL

  assign o_count = count_r;
  assign o_words = words_r;

  // a row asks for a word while its window has room, counting the word in flight
  always_comb begin
    for (int row = 0; row < RM_ROWS; row++) begin
      held[row] = count_r[row] + 2'(read_valid_r && read_row_r == RM_ROW_W'(row));
      want[row] = gen_on_r[row] && (held[row] < 2'(RM_WINDOW));
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  bt_rr_arb #(
      .N(RM_ROWS)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (want),
      .i_accept     (1'b1),
      .o_grant      (),
      .o_grant_index(grant_row)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_re = (want != '0);
  assign o_raddr = gen_word_r[grant_row];

  // next word on the granted row's path
  assign stop = gen_in_b_r[grant_row] ? i_block.ncb : i_block.stop_a;
  assign word_end = {1'b0, gen_word_r[grant_row] + 1'b1, RM_OFF_W'(0)};
  assign target = gen_in_b_r[grant_row] ? '0 : i_block.jump_a;

  always_comb begin
    gen_on_nxt   = gen_on_r;
    gen_word_nxt = gen_word_r;
    gen_in_b_nxt = gen_in_b_r;
    if (o_re) begin
      if ({1'b0, stop} <= word_end) begin
        gen_word_nxt[grant_row] = target[RM_POS_W-1:RM_OFF_W];
        gen_in_b_nxt[grant_row] = !gen_in_b_r[grant_row] && i_block.has_b;
      end else begin
        gen_word_nxt[grant_row] = gen_word_r[grant_row] + 1'b1;
      end
    end
    if (i_flush) begin
      gen_on_nxt = '0;
    end
    if (i_load) begin
      for (int row = 0; row < RM_ROWS; row++) begin
        gen_on_nxt[row]   = QM_W'(row) < i_block.qm;
        gen_word_nxt[row] = i_rows[row].pos[RM_POS_W-1:RM_OFF_W];
        gen_in_b_nxt[row] = i_rows[row].in_b;
      end
    end
  end

  // windows: drop the words a beat used, then land the word read last cycle
  always_comb begin
    count_nxt = count_r;
    words_nxt = words_r;
    for (int row = 0; row < RM_ROWS; row++) begin
      if (i_take) begin
        case (i_pops[row])
          2'd1: begin
            words_nxt[row][0] = words_r[row][1];
            count_nxt[row] = count_r[row] - 2'd1;
          end
          2'd2: count_nxt[row] = '0;
          default: ;
        endcase
      end
      if (read_valid_r && read_row_r == RM_ROW_W'(row)) begin
        words_nxt[row][count_nxt[row][0]] = i_rdata;
        count_nxt[row] = count_nxt[row] + 2'd1;
      end
    end
    if (i_flush) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_on_r     <= '0;
      count_r      <= '0;
      read_valid_r <= 1'b0;
    end else begin
      gen_on_r     <= gen_on_nxt;
      count_r      <= count_nxt;
      read_valid_r <= o_re && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    gen_word_r <= gen_word_nxt;
    gen_in_b_r <= gen_in_b_nxt;
    read_row_r <= grant_row;
    words_r    <= words_nxt;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); read_inside :
  assert property (o_re |-> o_raddr < CB_ADDR_W'(CB_WORDS))
  else $error("circular-buffer read past the last word");

  no_read_after_flush :
  assert property (i_flush |=> !o_re)
  else $error("circular-buffer read after the block ended");

  for (genvar row = 0; row < RM_ROWS; row++) begin : g_row_checks
    window_bound :
    assert property (held[row] <= 2'(RM_WINDOW))
    else $error("row %0d window overfilled", row);

    pops_held :
    assert property (i_take && !i_flush |-> i_pops[row] <= count_r[row])
    else $error("row %0d beat used a word not yet read", row);
  end
`endif

endmodule
`default_nettype wire
