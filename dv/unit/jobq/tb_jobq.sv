`default_nettype none
module tb_jobq
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // rings
    input  logic             enable,
    input  logic [      3:0] ring_enable,
    input  logic [    159:0] ring_base,
    input  logic [     63:0] ring_size,
    input  logic [     63:0] ring_tail,
    input  logic [      3:0] ring_halted,
    input  logic [      3:0] ring_restart,
    input  logic [     31:0] age_limit,
    output logic             desc_rd_err_valid,
    output logic [      1:0] desc_rd_err_ring,
    output logic             fetch_valid,
    output logic [      1:0] fetch_ring,
    output logic [     15:0] fetch_index,
    output logic [JOB_W-1:0] fetch_job,
    output logic             idle,
    output logic [      3:0] read_start,
    output logic [      3:0] read_job,
    output logic [      3:0] read_drop,

    // descriptor reads
    output logic [  SYS_ID_W-1:0] sys_arid,
    output logic [    ADDR_W-1:0] sys_araddr,
    output logic [           7:0] sys_arlen,
    output logic [           2:0] sys_arsize,
    output logic [           1:0] sys_arburst,
    output logic                  sys_arvalid,
    input  logic                  sys_arready,
    input  logic [  SYS_ID_W-1:0] sys_rid,
    input  logic [SYS_DATA_W-1:0] sys_rdata,
    input  logic [           1:0] sys_rresp,
    input  logic                  sys_rlast,
    input  logic                  sys_rvalid,
    output logic                  sys_rready,

    // returns and headers
    input logic             job_free_valid,
    input logic [JOB_W-1:0] job_free_id,
    input logic             hdr_issue_valid,
    input logic [JOB_W-1:0] hdr_issue_job,

    // abort
    input  logic             abort_req_valid,
    input  logic [      1:0] abort_req_ring,
    input  logic [     15:0] abort_req_index,
    output logic             abort_rsp_valid,
    output logic             abort_rsp_found,
    output logic             abort_valid,
    output logic [JOB_W-1:0] abort_job,

    // tasks
    output logic             task_valid,
    input  logic             task_ready,
    output logic [      7:0] task_r,
    output logic             task_first,
    output logic             task_last,
    output logic [     18:0] task_e,
    output logic [     39:0] task_soft_addr,
    output logic [     39:0] task_harq_addr,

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
    output logic [      8:0] job_harq_beats,
    output logic [      8:0] job_harq_groups,
    output logic [      1:0] job_harq_fmt,
    output logic [      2:0] job_harq_scale,
    output logic [     39:0] job_soft_addr,
    output logic [     39:0] job_out_addr,
    output logic [     39:0] job_status_addr,
    output logic [     39:0] job_harq_addr,
    output logic [      7:0] job_slot,
    output logic             job_new_data,
    output logic             job_harq_en,
    output logic             job_et_en,
    output logic             job_adapt_en,
    output logic [      4:0] job_iter_limit,
    output logic [     79:0] job_norm,

    // queue entries, for the scheduler model
    output logic             enq_valid,
    output logic [JOB_W-1:0] enq_job
);

  // the design stays in reset until the bench has driven the first edge
  logic started = 1'b0;
  logic dut_rst_n;
  task_t task_info;
  job_t job_info;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  logic desc_req_valid;
  logic desc_req_ready;
  addr_t desc_req_addr;
  logic desc_rsp_valid;
  logic [SYS_DATA_W-1:0] desc_rsp_data;
  logic desc_rsp_last;
  logic desc_rsp_err;

  bt_jobq dut (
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
      .o_fetch_valid      (fetch_valid),
      .o_fetch_ring       (fetch_ring),
      .o_fetch_index      (fetch_index),
      .o_fetch_job        (fetch_job),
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
      .i_job_free_valid   (job_free_valid),
      .i_job_free_id      (job_free_id),
      .i_hdr_issue_valid  (hdr_issue_valid),
      .i_hdr_issue_job    (hdr_issue_job),
      .o_task_valid       (task_valid),
      .i_task_ready       (task_ready),
      .o_task             (task_info),
      .i_abort_req_valid  (abort_req_valid),
      .i_abort_req_ring   (abort_req_ring),
      .i_abort_req_index  (abort_req_index),
      .o_abort_rsp_valid  (abort_rsp_valid),
      .o_abort_rsp_found  (abort_rsp_found),
      .o_abort_valid      (abort_valid),
      .o_abort_job        (abort_job)
  );

  bt_ingest u_ingest (
      .i_clk           (clk),
      .i_rst_n         (dut_rst_n),
      .o_sys_arid      (sys_arid),
      .o_sys_araddr    (sys_araddr),
      .o_sys_arlen     (sys_arlen),
      .o_sys_arsize    (sys_arsize),
      .o_sys_arburst   (sys_arburst),
      .o_sys_arvalid   (sys_arvalid),
      .i_sys_arready   (sys_arready),
      .i_sys_rid       (sys_rid),
      .i_sys_rdata     (sys_rdata),
      .i_sys_rresp     (sys_rresp),
      .i_sys_rlast     (sys_rlast),
      .i_sys_rvalid    (sys_rvalid),
      .o_sys_rready    (sys_rready),
      .i_desc_req_valid(desc_req_valid),
      .o_desc_req_ready(desc_req_ready),
      .i_desc_req_addr (desc_req_addr),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp_data (desc_rsp_data),
      .o_desc_rsp_last (desc_rsp_last),
      .o_desc_rsp_err  (desc_rsp_err),
      .i_req_valid     (1'b0),
      .o_req_ready     (),
      .i_req_addr      ('0),
      .i_req_bytes     ('0),
      .o_llr_valid     (),
      .i_llr_ready     (1'b1),
      .o_llr           (),
      .o_llr_count     (),
      .o_llr_last      (),
      .o_llr_err       ()
  );

  assign task_r = task_info.r;
  assign task_first = task_info.first;
  assign task_last = task_info.last;
  assign task_e = task_info.e;
  assign task_soft_addr = task_info.soft_addr;
  assign task_harq_addr = task_info.harq_addr;

  // job record
  assign job_info = task_info.job;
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
  assign job_harq_beats = job_info.harq_beats;
  assign job_harq_groups = job_info.harq_groups;
  assign job_harq_fmt = job_info.harq_fmt;
  assign job_harq_scale = job_info.harq_scale;
  assign job_soft_addr = job_info.soft_addr;
  assign job_out_addr = job_info.out_addr;
  assign job_status_addr = job_info.status_addr;
  assign job_harq_addr = job_info.harq_addr;
  assign job_slot = job_info.slot;
  assign job_new_data = job_info.new_data;
  assign job_harq_en = job_info.harq_en;
  assign job_et_en = job_info.et_en;
  assign job_adapt_en = job_info.adapt_en;
  assign job_iter_limit = job_info.iter_limit;
  assign job_norm = job_info.norm;

  // queue entries
  assign enq_valid = dut.segmented_valid && dut.segmented_ready;
  assign enq_job = dut.segmented.job.job;

endmodule
`default_nettype wire
