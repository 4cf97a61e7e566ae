`default_nettype none
module tb_enc_ldpc
  import bt_pkg::*;
  import bt_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // producer side
    output logic                  info_free,
    output logic [    EBUF_W-1:0] info_wbuf,
    input  logic                  info_we,
    input  logic [INFO_COL_W-1:0] info_col,
    input  logic [     LANES-1:0] info_wdata,
    input  logic                  info_push,
    input  logic                  push_bg2,
    input  logic [      ZC_W-1:0] push_zc,
    input  logic [     ILS_W-1:0] push_ils,
    input  logic [     JOB_W-1:0] push_job,
    input  logic [      CB_W-1:0] push_tag,
    input  logic                  push_drop,
    input  logic [ JOB_SLOTS-1:0] aborted,

    // consumer side
    output logic                 cb_full,
    output logic [   EBUF_W-1:0] cb_rbuf,
    output logic [     CB_W-1:0] cb_tag,
    output logic                 cb_drop,
    input  logic                 cb_pop,
    output logic [   EBUF_W-1:0] cb_wbuf,
    output logic                 cb_we,
    output logic [CB_ADDR_W-1:0] cb_waddr,
    output logic [CB_WORD_W-1:0] cb_wdata,
    output logic                 busy,
    output logic                 info_re
);

  localparam int unsigned BLK_W = $bits(enc_blk_t);

  // the simulator may see a clock edge while inputs still hold random start values, so the
  // design stays in reset until the bench has driven the first edge
  logic started = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  enc_blk_t              push_rec;
  logic                  info_full;
  logic     [EBUF_W-1:0] info_rbuf;
  enc_blk_t              info_rec;
  logic                  info_pop;
  logic                  cb_free;
  logic                  cb_push;
  enc_blk_t              cb_push_rec;
  enc_blk_t              cb_rec;

  always_comb begin
    push_rec = '0;
    push_rec.job.bg2 = push_bg2;
    push_rec.job.zc = push_zc;
    push_rec.job.ils = push_ils;
    push_rec.job.job = push_job;
    push_rec.r = push_tag;
    push_rec.drop = push_drop;
  end

  bt_enc_hand #(
      .BUFS (ENC_BUFS),
      .WIDTH(BLK_W)
  ) u_info_hand (
      .i_clk      (clk),
      .i_rst_n    (dut_rst_n),
      .o_free     (info_free),
      .o_wbuf     (info_wbuf),
      .i_push     (info_push),
      .i_rec      (push_rec),
      .o_full     (info_full),
      .o_rbuf     (info_rbuf),
      .o_rec      (info_rec),
      .o_next_full(),
      .o_next_buf (),
      .o_next_rec (),
      .i_pop      (info_pop)
  );

  bt_enc_ldpc u_dut (
      .i_clk       (clk),
      .i_rst_n     (dut_rst_n),
      .i_info_we   (info_we),
      .i_info_wbuf (info_wbuf),
      .i_info_col  (info_col),
      .i_info_wdata(info_wdata),
      .i_info_full (info_full),
      .i_info_rbuf (info_rbuf),
      .i_info_rec  (info_rec),
      .o_info_pop  (info_pop),
      .i_aborted   (aborted),
      .i_cb_free   (cb_free),
      .i_cb_wbuf   (cb_wbuf),
      .o_cb_we     (cb_we),
      .o_cb_waddr  (cb_waddr),
      .o_cb_wdata  (cb_wdata),
      .o_cb_push   (cb_push),
      .o_cb_rec    (cb_push_rec),
      .o_busy      (busy)
  );

  bt_enc_hand #(
      .BUFS (ENC_BUFS),
      .WIDTH(BLK_W)
  ) u_cb_hand (
      .i_clk      (clk),
      .i_rst_n    (dut_rst_n),
      .o_free     (cb_free),
      .o_wbuf     (cb_wbuf),
      .i_push     (cb_push),
      .i_rec      (cb_push_rec),
      .o_full     (cb_full),
      .o_rbuf     (cb_rbuf),
      .o_rec      (cb_rec),
      .o_next_full(),
      .o_next_buf (),
      .o_next_rec (),
      .i_pop      (cb_pop)
  );

  assign cb_tag  = cb_rec.r;
  assign cb_drop = cb_rec.drop;

  // the encode-time measurement starts at the first info-column read
  assign info_re = u_dut.info_re;

endmodule
`default_nettype wire
