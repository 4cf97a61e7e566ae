`default_nettype none
module bt_enc_hand_fv #(
    parameter  int unsigned BUFS  = 2,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned BUF_W = (BUFS > 1) ? $clog2(BUFS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_free,
    input logic [BUF_W-1:0] i_wbuf,
    input logic             i_push,
    input logic [WIDTH-1:0] i_push_rec,
    input logic             i_full,
    input logic [BUF_W-1:0] i_rbuf,
    input logic [WIDTH-1:0] i_rec,
    input logic             i_next_full,
    input logic [BUF_W-1:0] i_next_buf,
    input logic [WIDTH-1:0] i_next_rec,
    input logic             i_pop
);

  localparam int unsigned COUNT_W = $clog2(BUFS + 1);

  // reference queue of handed-over blocks, kept apart from the design's flags
  logic [COUNT_W-1:0]            count_r;
  logic [  BUF_W-1:0]            head_r;
  logic [  BUF_W-1:0]            tail_r;
  logic [   BUFS-1:0][WIDTH-1:0] shadow_r;

  function automatic logic [BUF_W-1:0] advance(input logic [BUF_W-1:0] pointer);
    return (pointer == BUF_W'(BUFS - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      if (i_push) tail_r <= advance(tail_r);
      if (i_pop) head_r <= advance(head_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) shadow_r[tail_r] <= i_push_rec;
  end

  logic owners_apart;
  logic flags_match;
  logic order_kept;
  logic next_kept;

  logic pointers_apart;
  assign pointers_apart = 32'(tail_r) == (32'(head_r) + 32'(count_r)) % BUFS;

  assign owners_apart = !(i_free && i_full) || (i_wbuf != i_rbuf);
  assign flags_match = (i_full == (count_r != '0)) && (i_free == (count_r != COUNT_W'(BUFS)))
      && (i_next_full == (count_r > COUNT_W'(1))) && (i_rbuf == head_r) && (i_wbuf == tail_r)
      && (i_next_buf == advance(head_r));
  assign order_kept = !i_full || (i_rec == shadow_r[head_r]);
  assign next_kept = !i_next_full || (i_next_rec == shadow_r[advance(head_r)]);

`ifdef FORMAL

  always_comb begin
    if (i_rst_n) begin
      f_count_range : assert (count_r <= COUNT_W'(BUFS));
      f_pointers : assert (pointers_apart);
      f_owners_apart : assert (owners_apart);
      f_flags : assert (flags_match);
      f_order : assert (order_kept);
      f_next : assert (next_kept);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_both_full : cover (count_r == COUNT_W'(BUFS) && i_pop);
      c_push_pop_one : cover (count_r == COUNT_W'(1) && i_pop && i_push);
    end
  end

`elsif BT_SVA

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  a_count_range :
  assert property (count_r <= COUNT_W'(BUFS));
  a_pointers :
  assert property (pointers_apart);
  a_owners_apart :
  assert property (owners_apart);
  a_flags :
  assert property (flags_match);
  a_order :
  assert property (order_kept);
  a_next :
  assert property (next_kept);
  c_both_full :
  cover property (count_r == COUNT_W'(BUFS) && i_pop);
  c_push_pop_one :
  cover property (count_r == COUNT_W'(1) && i_pop && i_push);

`endif

endmodule
`default_nettype wire
