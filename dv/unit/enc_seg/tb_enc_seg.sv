`default_nettype none
module tb_enc_seg
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_ingest_pkg::COUNT_W;
  import bt_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             job_valid,
    output logic             job_ready,
    input  logic             job_read,
    input  logic             job_desc_err,
    input  logic [JOB_W-1:0] job_id,
    input  logic             job_bg2,
    input  logic             job_crc16,
    input  logic [TBS_W-1:0] job_a,
    input  logic [ CB_W-1:0] job_c,
    input  logic [  K_W-1:0] job_kp,
    input  logic [ ZC_W-1:0] job_zc,
    input  logic [ KB_W-1:0] job_kb,
    input  logic [  K_W-1:0] job_f,
    input  logic [  E_W-1:0] job_e_lo,
    input  logic [ CB_W-1:0] job_r_split,
    input  logic [  E_W-1:0] job_e_hi,

    input  logic                  tb_valid,
    output logic                  tb_ready,
    input  logic [SYS_DATA_W-1:0] tb_data,
    input  logic [   COUNT_W-1:0] tb_count,
    input  logic                  tb_last,
    input  logic                  tb_err,

    input logic [JOB_SLOTS-1:0] aborted,

    input  logic                  info_pop,
    output logic                  info_full,
    output logic                  info_free,
    output logic [    EBUF_W-1:0] info_wbuf,
    output logic                  info_we,
    output logic [INFO_COL_W-1:0] info_col,
    output logic [     LANES-1:0] info_wdata,
    output logic                  info_push,
    output logic [     JOB_W-1:0] rec_job,
    output logic [       E_W-1:0] rec_e,
    output logic [      CB_W-1:0] rec_r,
    output logic                  rec_first,
    output logic                  rec_last,
    output logic                  rec_drop,
    output logic                  rec_bus_err,
    output logic                  busy
);

  enc_job_t job;
  enc_blk_t rec;
  llr_beat_t tb_beat;

  // the simulator may see a clock edge while inputs still hold random start values, so the
  // design stays in reset until the bench has driven the first edge
  logic started = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  always_comb begin
    job = '0;
    job.read = job_read;
    job.queued.job.desc_err = job_desc_err;
    job.queued.job.job = job_id;
    job.queued.job.bg2 = job_bg2;
    job.queued.job.crc16 = job_crc16;
    job.queued.job.a = job_a;
    job.queued.job.c = job_c;
    job.queued.job.kp = job_kp;
    job.queued.job.zc = job_zc;
    job.queued.job.kb = job_kb;
    job.queued.job.f = job_f;
    job.queued.job.e_lo = job_e_lo;
    job.queued.job.r_split = job_r_split;
    job.queued.e_hi = job_e_hi;
  end

  assign tb_beat = tb_data;

  bt_enc_seg u_dut (
      .i_clk       (clk),
      .i_rst_n     (dut_rst_n),
      .i_job_valid (job_valid),
      .o_job_ready (job_ready),
      .i_job       (job),
      .i_tb_valid  (tb_valid),
      .o_tb_ready  (tb_ready),
      .i_tb_data   (tb_beat),
      .i_tb_count  (tb_count),
      .i_tb_last   (tb_last),
      .i_tb_err    (tb_err),
      .i_aborted   (aborted),
      .i_info_free (info_free),
      .i_info_wbuf (info_wbuf),
      .o_info_we   (info_we),
      .o_info_col  (info_col),
      .o_info_wdata(info_wdata),
      .o_info_push (info_push),
      .o_info_rec  (rec),
      .o_busy      (busy)
  );

  bt_enc_hand #(
      .BUFS (ENC_BUFS),
      .WIDTH($bits(enc_blk_t))
  ) u_hand (
      .i_clk      (clk),
      .i_rst_n    (dut_rst_n),
      .o_free     (info_free),
      .o_wbuf     (info_wbuf),
      .i_push     (info_push),
      .i_rec      (rec),
      .o_full     (info_full),
      .o_rbuf     (),
      .o_rec      (),
      .o_next_full(),
      .o_next_buf (),
      .o_next_rec (),
      .i_pop      (info_pop)
  );

  assign rec_job = rec.job.job;
  assign rec_e = rec.e;
  assign rec_r = rec.r;
  assign rec_first = rec.first;
  assign rec_last = rec.last;
  assign rec_drop = rec.drop;
  assign rec_bus_err = rec.bus_err;

endmodule
`default_nettype wire
