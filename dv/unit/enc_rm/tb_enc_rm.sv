`default_nettype none
module tb_enc_rm
  import bt_pkg::*;
  import bt_enc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_cb_we,
    input  logic [ CB_ADDR_W-1:0] i_cb_waddr,
    input  logic [ CB_WORD_W-1:0] i_cb_wdata,
    output logic                  o_cb_free,
    output logic [    EBUF_W-1:0] o_cb_wbuf,
    input  logic                  i_cb_push,
    input  logic [       K_W-1:0] i_kp,
    input  logic [      ZC_W-1:0] i_zc,
    input  logic [       K_W-1:0] i_f,
    input  logic [     NCB_W-1:0] i_ncb,
    input  logic [     NCB_W-1:0] i_k0,
    input  logic [      QM_W-1:0] i_qm,
    input  logic [       E_W-1:0] i_e,
    input  logic [      CB_W-1:0] i_r,
    input  logic [     JOB_W-1:0] i_job,
    input  logic                  i_drop,
    input  logic [          63:0] i_noise,
    input  logic [ JOB_SLOTS-1:0] i_aborted,
    output logic                  o_blk_valid,
    input  logic                  i_blk_ready,
    output logic [       E_W-1:0] o_blk_e,
    output logic [      CB_W-1:0] o_blk_r,
    output logic [     JOB_W-1:0] o_blk_job,
    output logic                  o_blk_drop,
    output logic                  o_bits_valid,
    input  logic                  i_bits_ready,
    output logic [   RM_BITS-1:0] o_bits,
    output logic [RM_COUNT_W-1:0] o_bits_count,
    output logic                  o_bits_last,
    output logic                  o_busy
);

  localparam int unsigned BLK_W = $bits(enc_blk_t);
  localparam int unsigned NOISE_COPIES = (BLK_W + 63) / 64;

  // fields the unit must ignore carry a pattern from the bench
  enc_blk_t push_rec;
  logic full;
  logic [EBUF_W-1:0] rbuf;
  enc_blk_t rec;
  logic next_full;
  logic [EBUF_W-1:0] next_buf;
  enc_blk_t next_rec;
  logic pop;
  enc_blk_t blk;

  always_comb begin
    push_rec = enc_blk_t'({NOISE_COPIES{i_noise}});
    push_rec.job.kp = i_kp;
    push_rec.job.zc = i_zc;
    push_rec.job.f = i_f;
    push_rec.job.ncb = i_ncb;
    push_rec.job.k0 = i_k0;
    push_rec.job.qm = i_qm;
    push_rec.job.job = i_job;
    push_rec.e = i_e;
    push_rec.r = i_r;
    push_rec.drop = i_drop;
  end

  bt_enc_hand #(
      .BUFS (ENC_BUFS),
      .WIDTH(BLK_W)
  ) u_hand (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free     (o_cb_free),
      .o_wbuf     (o_cb_wbuf),
      .i_push     (i_cb_push),
      .i_rec      (push_rec),
      .o_full     (full),
      .o_rbuf     (rbuf),
      .o_rec      (rec),
      .o_next_full(next_full),
      .o_next_buf (next_buf),
      .o_next_rec (next_rec),
      .i_pop      (pop)
  );

  bt_enc_rm u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cb_we       (i_cb_we),
      .i_cb_wbuf     (o_cb_wbuf),
      .i_cb_waddr    (i_cb_waddr),
      .i_cb_wdata    (i_cb_wdata),
      .i_cb_full     (full),
      .i_cb_rbuf     (rbuf),
      .i_cb_rec      (rec),
      .i_cb_next_full(next_full),
      .i_cb_next_buf (next_buf),
      .i_cb_next_rec (next_rec),
      .o_cb_pop      (pop),
      .i_aborted     (i_aborted),
      .o_blk_valid   (o_blk_valid),
      .i_blk_ready   (i_blk_ready),
      .o_blk         (blk),
      .o_bits_valid  (o_bits_valid),
      .i_bits_ready  (i_bits_ready),
      .o_bits        (o_bits),
      .o_bits_count  (o_bits_count),
      .o_bits_last   (o_bits_last),
      .o_busy        (o_busy)
  );

  assign o_blk_e = blk.e;
  assign o_blk_r = blk.r;
  assign o_blk_job = blk.job.job;
  assign o_blk_drop = blk.drop;

endmodule
`default_nettype wire
