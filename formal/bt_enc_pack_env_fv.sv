`default_nettype none
module bt_enc_pack_env_fv #(
    parameter  int unsigned IN_W    = 4,
    parameter  int unsigned OUT_W   = 16,
    localparam int unsigned POS_W   = $clog2(4 * OUT_W),
    localparam int unsigned COUNT_W = $clog2(IN_W + 1),
    localparam int unsigned STRB_W  = OUT_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_valid,
    input logic               i_flush,
    input logic [   IN_W-1:0] i_data,
    input logic [COUNT_W-1:0] i_count,
    input logic               i_ready,
    input logic [  POS_W-1:0] i_watch
);

  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  // reset in the first cycle only
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  // the watched position is fixed for the run
  logic [POS_W-1:0] watch_r;
  always_ff @(posedge i_clk) watch_r <= i_watch;
  always_comb begin
    if (started_r) assume (i_watch == watch_r);
  end

  // a data beat carries 1 to IN_W bits
  always_comb begin
    if (i_valid && !i_flush) assume (i_count != '0 && 32'(i_count) <= IN_W);
  end

  logic              ready;
  logic              out_valid;
  logic [ OUT_W-1:0] out_data;
  logic [STRB_W-1:0] out_strb;
  logic              out_last;
  logic              empty;

  bt_enc_out_pack #(
      .IN_W  (IN_W),
      .OUT_W (OUT_W),
      .SIDE_W(1)
  ) u_pack (
      .i_clk,
      .i_rst_n,
      .i_valid,
      .o_ready(ready),
      .i_flush,
      .i_data,
      .i_count,
      .i_side (1'b0),
      .o_wrap (),
      .o_valid(out_valid),
      .i_ready,
      .o_data (out_data),
      .o_strb (out_strb),
      .o_last (out_last),
      .o_side (),
      .o_empty(empty)
  );

  bt_enc_pack_fv #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) pack_fv (
      .i_clk,
      .i_rst_n,
      .i_watch,
      .i_accept    (i_valid && ready),
      .i_flush,
      .i_data,
      .i_count,
      .i_take      (out_valid && i_ready),
      .i_out_data  (out_data),
      .i_out_strb  (out_strb),
      .i_out_last  (out_last),
      .i_empty     (empty),
      .i_acc       (u_pack.acc_r),
      .i_fill      (u_pack.fill_r),
      .i_out_valid (u_pack.out_valid_r),
      .i_out_sealed(u_pack.out_sealed_r)
  );

endmodule
`default_nettype wire
