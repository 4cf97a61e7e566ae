`default_nettype none
module tb_enc_jobq
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // rings
    input  logic         enable,
    input  logic [  3:0] ring_enable,
    input  logic [159:0] ring_base,
    input  logic [ 63:0] ring_size,
    input  logic [ 63:0] ring_tail,
    input  logic [  3:0] ring_halted,
    input  logic [  3:0] ring_restart,
    input  logic [ 31:0] age_limit,
    output logic         desc_rd_err_valid,
    output logic [  1:0] desc_rd_err_ring,
    output logic         idle,
    output logic [  3:0] read_start,
    output logic [  3:0] read_job,
    output logic [  3:0] read_drop,

    // descriptors handed to the parser, for the read reports
    output logic         fetch_valid,
    output logic [  1:0] fetch_ring,
    output logic [ 15:0] fetch_index,
    output logic [JOB_W-1:0] fetch_job,

    // descriptor reads
    output logic         desc_req_valid,
    input  logic         desc_req_ready,
    output logic [ 39:0] desc_req_addr,
    input  logic         desc_rsp_valid,
    input  logic [255:0] desc_rsp_data,
    input  logic         desc_rsp_last,
    input  logic         desc_rsp_err,

    // transport-block reads
    output logic        tb_req_valid,
    input  logic        tb_req_ready,
    output logic [39:0] tb_req_addr,
    output logic [18:0] tb_req_bytes,

    // returns and headers
    input logic             hdr_issue_valid,
    input logic [JOB_W-1:0] hdr_issue_job,

    // abort
    input  logic                 abort_req_valid,
    input  logic [          1:0] abort_req_ring,
    input  logic [         15:0] abort_req_index,
    output logic                 abort_rsp_valid,
    output logic                 abort_rsp_found,
    output logic [JOB_SLOTS-1:0] aborted,

    // jobs
    output logic             job_valid,
    input  logic             job_ready,
    output logic             job_read,

    // job record
    output logic [     15:0] job_tag,
    output logic [      1:0] job_ring,
    output logic [     15:0] job_ring_index,
    output logic [JOB_W-1:0] job_job,
    output logic             job_desc_err,
    output logic             job_bg2,
    output logic             job_crc16,
    output logic [     23:0] job_a,
    output logic [      7:0] job_c,
    output logic [     13:0] job_kp,
    output logic [      8:0] job_zc,
    output logic [      2:0] job_ils,
    output logic [      4:0] job_kb,
    output logic [     13:0] job_f,
    output logic [     14:0] job_ncb,
    output logic [     14:0] job_k0,
    output logic [      3:0] job_qm,
    output logic [     18:0] job_e_lo,
    output logic [      7:0] job_r_split,
    output logic [     18:0] job_e_hi,
    output logic [     39:0] job_soft_addr,
    output logic [     39:0] job_out_addr,
    output logic [     39:0] job_status_addr,
    output logic             job_decoder_fields,

    // scheduler picks, for the read decision
    output logic             pick_valid,
    output logic [JOB_W-1:0] pick_job
);

  // the design stays in reset until the bench has driven the first edge
  logic started = 1'b0;
  logic dut_rst_n;
  enc_job_t job;
  job_t job_info;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  bt_enc_jobq dut (
      .i_clk              (clk),
      .i_rst_n            (dut_rst_n),
      .i_enable           (enable),
      .i_ring_enable      (ring_enable),
      .i_ring_base        (ring_base),
      .i_ring_size        (ring_size),
      .i_ring_tail        (ring_tail),
      .i_ring_halted      (ring_halted),
      .i_ring_restart     (ring_restart),
      .i_age_limit        (age_limit),
      .o_desc_rd_err_valid(desc_rd_err_valid),
      .o_desc_rd_err_ring (desc_rd_err_ring),
      .o_idle             (idle),
      .o_read_start       (read_start),
      .o_read_job         (read_job),
      .o_read_drop        (read_drop),
      .o_desc_req_valid   (desc_req_valid),
      .i_desc_req_ready   (desc_req_ready),
      .o_desc_req_addr    (desc_req_addr),
      .i_desc_rsp_valid   (desc_rsp_valid),
      .i_desc_rsp_data    (desc_rsp_data),
      .i_desc_rsp_last    (desc_rsp_last),
      .i_desc_rsp_err     (desc_rsp_err),
      .o_tb_req_valid     (tb_req_valid),
      .i_tb_req_ready     (tb_req_ready),
      .o_tb_req_addr      (tb_req_addr),
      .o_tb_req_bytes     (tb_req_bytes),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .i_hdr_issue_valid  (hdr_issue_valid),
      .i_hdr_issue_job    (hdr_issue_job),
      .i_abort_req_valid  (abort_req_valid),
      .i_abort_req_ring   (abort_req_ring),
      .i_abort_req_index  (abort_req_index),
      .o_abort_rsp_valid  (abort_rsp_valid),
      .o_abort_rsp_found  (abort_rsp_found),
      .o_aborted          (aborted)
  );

  assign job_read = job.read;

  assign fetch_valid = dut.fetched_valid && dut.fetched_ready;
  assign fetch_ring = dut.fetched.ring;
  assign fetch_index = dut.fetched.index;
  assign fetch_job = dut.fetched.job;

  // job record
  assign job_info = job.queued.job;
  assign job_tag = job_info.tag;
  assign job_ring = job_info.ring;
  assign job_ring_index = job_info.ring_index;
  assign job_job = job_info.job;
  assign job_desc_err = job_info.desc_err;
  assign job_bg2 = job_info.bg2;
  assign job_crc16 = job_info.crc16;
  assign job_a = job_info.a;
  assign job_c = job_info.c;
  assign job_kp = job_info.kp;
  assign job_zc = job_info.zc;
  assign job_ils = job_info.ils;
  assign job_kb = job_info.kb;
  assign job_f = job_info.f;
  assign job_ncb = job_info.ncb;
  assign job_k0 = job_info.k0;
  assign job_qm = job_info.qm;
  assign job_e_lo = job_info.e_lo;
  assign job_r_split = job_info.r_split;
  assign job_e_hi = job.queued.e_hi;
  assign job_soft_addr = job_info.soft_addr;
  assign job_out_addr = job_info.out_addr;
  assign job_status_addr = job_info.status_addr;

  // the decoder's fields, which an encoder job must carry as 0
  assign job_decoder_fields = |{job_info.harq_fmt, job_info.harq_scale, job_info.harq_addr,
                                job_info.slot, job_info.new_data, job_info.harq_en,
                                job_info.et_en, job_info.adapt_en, job_info.iter_limit,
                                job_info.norm};

  // scheduler picks
  assign pick_valid = dut.pick_valid;
  assign pick_job = dut.pick.job.job;

endmodule
`default_nettype wire
