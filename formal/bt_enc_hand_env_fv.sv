`default_nettype none
module bt_enc_hand_env_fv #(
    parameter  int unsigned BUFS  = 2,
    localparam int unsigned SEQ_W = 3,
    localparam int unsigned BUF_W = (BUFS > 1) ? $clog2(BUFS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push_want,
    input logic i_pop_want
);

  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  logic             free;
  logic [BUF_W-1:0] wbuf;
  logic             push;
  logic             full;
  logic [BUF_W-1:0] rbuf;
  logic [SEQ_W-1:0] rec;
  logic             next_full;
  logic [BUF_W-1:0] next_buf;
  logic [SEQ_W-1:0] next_rec;
  logic             pop;

  // blocks numbered in the order they are handed over
  logic [SEQ_W-1:0] pushed_r;
  logic [SEQ_W-1:0] popped_r;

  assign push = i_push_want && free;
  assign pop  = i_pop_want && full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      popped_r <= '0;
    end else begin
      if (push) pushed_r <= pushed_r + 1'b1;
      if (pop) popped_r <= popped_r + 1'b1;
    end
  end

  bt_enc_hand #(
      .BUFS (BUFS),
      .WIDTH(SEQ_W)
  ) u_hand (
      .i_clk,
      .i_rst_n,
      .o_free     (free),
      .o_wbuf     (wbuf),
      .i_push     (push),
      .i_rec      (pushed_r),
      .o_full     (full),
      .o_rbuf     (rbuf),
      .o_rec      (rec),
      .o_next_full(next_full),
      .o_next_buf (next_buf),
      .o_next_rec (next_rec),
      .i_pop      (pop)
  );

  bt_enc_hand_fv #(
      .BUFS (BUFS),
      .WIDTH(SEQ_W)
  ) hand_fv (
      .i_clk,
      .i_rst_n,
      .i_free     (free),
      .i_wbuf     (wbuf),
      .i_push     (push),
      .i_push_rec (pushed_r),
      .i_full     (full),
      .i_rbuf     (rbuf),
      .i_rec      (rec),
      .i_next_full(next_full),
      .i_next_buf (next_buf),
      .i_next_rec (next_rec),
      .i_pop      (pop)
  );

  // a buffer is full exactly when it lies between the read and the write pointer
  logic [BUFS-1:0] full_expected;
  always_comb begin
    for (int unsigned buffer = 0; buffer < BUFS; buffer++) begin
      full_expected[buffer] = ((buffer + BUFS - 32'(rbuf)) % BUFS) < 32'(hand_fv.count_r);
    end
  end

  // blocks leave in the order they came, none lost and none twice
  always_comb begin
    if (i_rst_n) begin
      f_full_flags : assert (u_hand.full_r == full_expected);
      f_in_order : assert (!full || rec == popped_r);
      f_next_in_order : assert (!next_full || next_rec == popped_r + 1'b1);
      f_count : assert (SEQ_W'(pushed_r - popped_r) == SEQ_W'(hand_fv.count_r));
    end
  end

endmodule
`default_nettype wire
