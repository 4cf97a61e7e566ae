`default_nettype none
module tb_bt_out
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    blk_valid,
    output logic                    blk_ready,
    input  logic                    blk_skip,
    input  rob_t                    blk_rob,
    input  lane_slot_t              blk_lane_slot,
    input  pack_log_t               blk_slots_log,
    input  job_id_t                 blk_job,
    input  cb_t                     blk_r,
    input  cb_t                     blk_c,
    input  logic                    blk_first,
    input  logic                    blk_last,
    input  logic                    blk_desc_err,
    input  logic                    blk_harq_en,
    input  logic       [ TBS_W-1:0] blk_a,
    input  logic       [   K_W-1:0] blk_kp,
    input  addr_t                   blk_out_addr,
    input  addr_t                   blk_status_addr,
    input  logic       [ TAG_W-1:0] blk_tag,
    input  ring_t                   blk_ring,
    input  logic       [RIDX_W-1:0] blk_ring_index,
    input  slot_t                   blk_slot,

    input  logic [           NUM_CORES-1:0] rob_valid,
    output logic [           NUM_CORES-1:0] rob_ready,
    input  logic [     NUM_CORES*ROB_W-1:0] rob_slot,
    input  logic [    NUM_CORES*ROBW_W-1:0] rob_word,
    input  logic [NUM_CORES*ROB_WORD_W-1:0] rob_data,

    input  logic                    status_valid,
    output logic                    status_ready,
    input  rob_t                    status_rob,
    input  lane_slot_t              status_lane_slot,
    input  logic       [ITER_W-1:0] status_iterations,
    input  logic                    status_pass,
    input  logic                    status_crc_ok,
    input  logic                    status_syndrome_ok,
    input  logic                    status_check_pass,
    input  logic                    status_aborted,

    input logic       flags_valid,
    input rob_t       flags_rob,
    input lane_slot_t flags_lane_slot,
    input logic       flags_bus_err,
    input logic       flags_harq_rd_err,
    input logic       flags_combined,
    input logic       flags_restarted,

    input logic    gen_valid,
    input job_id_t gen_job,
    input gen_t    gen,
    input logic    abort_valid,
    input job_id_t abort_job,

    input  logic        close_valid,
    output logic        close_ready,
    input  rob_t        close_rob,
    input  pack_count_t close_count,

    output logic                 rob_free_valid,
    output logic                 job_done_valid,
    output ring_t                job_done_ring,
    output logic    [RIDX_W-1:0] job_done_ring_index,
    output logic                 job_done_tb_pass,
    output logic                 job_done_error,
    output logic                 job_free_valid,
    output job_id_t              job_free_id,
    output logic                 jobend_valid,
    output job_id_t              jobend_job,
    output logic                 jobend_pass,
    output logic                 hdr_issue_valid,
    output job_id_t              hdr_issue_job,

    input  logic         hwb_valid,
    output logic         hwb_ready,
    input  addr_t        hwb_addr,
    input  logic  [31:0] hwb_data,
    output logic         hwb_done_valid,
    output logic         hwb_done_err,
    output logic         wr_err_valid,
    output ring_t        wr_err_ring,

    output logic  [  SYS_ID_W-1:0] sys_awid,
    output addr_t                  sys_awaddr,
    output logic  [           7:0] sys_awlen,
    output logic  [           2:0] sys_awsize,
    output logic  [           1:0] sys_awburst,
    output logic                   sys_awvalid,
    input  logic                   sys_awready,
    output logic  [SYS_DATA_W-1:0] sys_wdata,
    output logic  [SYS_STRB_W-1:0] sys_wstrb,
    output logic                   sys_wlast,
    output logic                   sys_wvalid,
    input  logic                   sys_wready,
    input  logic  [  SYS_ID_W-1:0] sys_bid,
    input  logic  [           1:0] sys_bresp,
    input  logic                   sys_bvalid,
    output logic                   sys_bready,

    // memory model response, delayed by the testbench before it reaches the block
    input logic [SYS_ID_W-1:0] ram_bid,
    input logic [         1:0] ram_bresp,
    input logic                ram_bvalid,
    input logic                ram_bready
);

  blk_t blk;
  blkid_t status_blk;
  blkid_t flags_blk;
  pack_close_t close;
  cb_status_t status;
  blk_flags_t flags;
  job_done_t job_done;

  always_comb begin
    blk = '0;
    blk.rob = blk_rob;
    blk.pack.lane_slot = blk_lane_slot;
    blk.pack.slots_log = blk_slots_log;
    blk.pack.first = blk_lane_slot == '0;
    status_blk.rob = status_rob;
    status_blk.lane_slot = status_lane_slot;
    flags_blk.rob = flags_rob;
    flags_blk.lane_slot = flags_lane_slot;
    close = '0;
    close.rob = close_rob;
    close.count = close_count;
    blk.task_info.r = blk_r;
    blk.task_info.first = blk_first;
    blk.task_info.last = blk_last;
    blk.task_info.job.job = blk_job;
    blk.task_info.job.c = blk_c;
    blk.task_info.job.desc_err = blk_desc_err;
    blk.task_info.job.harq_en = blk_harq_en;
    blk.task_info.job.a = blk_a;
    blk.task_info.job.kp = blk_kp;
    blk.task_info.job.out_addr = blk_out_addr;
    blk.task_info.job.status_addr = blk_status_addr;
    blk.task_info.job.tag = blk_tag;
    blk.task_info.job.ring = blk_ring;
    blk.task_info.job.ring_index = blk_ring_index;
    blk.task_info.job.slot = blk_slot;
    status = '0;
    status.iterations = status_iterations;
    status.pass = status_pass;
    status.crc_ok = status_crc_ok;
    status.syndrome_ok = status_syndrome_ok;
    status.check_pass = status_check_pass;
    status.aborted = status_aborted;
    flags.bus_err = flags_bus_err;
    flags.harq_rd_err = flags_harq_rd_err;
    flags.combined = flags_combined;
    flags.restarted = flags_restarted;
  end

  assign job_done_ring = job_done.ring;
  assign job_done_ring_index = job_done.ring_index;
  assign job_done_tb_pass = job_done.tb_pass;
  assign job_done_error = job_done.error;

  bt_out dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_blk_valid(blk_valid),
      .o_blk_ready(blk_ready),
      .i_blk(blk),
      .i_blk_skip(blk_skip),
      .i_rob_valid(rob_valid),
      .o_rob_ready(rob_ready),
      .i_rob_slot(rob_slot),
      .i_rob_word(rob_word),
      .i_rob_data(rob_data),
      .i_status_valid(status_valid),
      .o_status_ready(status_ready),
      .i_status_blk(status_blk),
      .i_status(status),
      .i_flags_valid(flags_valid),
      .i_flags_blk(flags_blk),
      .i_flags(flags),
      .i_gen_valid(gen_valid),
      .i_gen_job(gen_job),
      .i_gen(gen),
      .i_abort_valid(abort_valid),
      .i_abort_job(abort_job),
      .i_abort_lookup(1'b0),
      .i_close_valid(close_valid),
      .o_close_ready(close_ready),
      .i_close(close),
      .o_rob_free_valid(rob_free_valid),
      .o_job_done_valid(job_done_valid),
      .o_job_done(job_done),
      .o_job_free_valid(job_free_valid),
      .o_job_free_id(job_free_id),
      .o_jobend_valid(jobend_valid),
      .o_jobend_job(jobend_job),
      .o_jobend_pass(jobend_pass),
      .o_hdr_issue_valid(hdr_issue_valid),
      .o_hdr_issue_job(hdr_issue_job),
      .i_hwb_valid(hwb_valid),
      .o_hwb_ready(hwb_ready),
      .i_hwb_addr(hwb_addr),
      .i_hwb_data(hwb_data),
      .o_hwb_done_valid(hwb_done_valid),
      .o_hwb_done_err(hwb_done_err),
      .o_wr_err_valid(wr_err_valid),
      .o_wr_err_ring(wr_err_ring),
      .o_sys_awid(sys_awid),
      .o_sys_awaddr(sys_awaddr),
      .o_sys_awlen(sys_awlen),
      .o_sys_awsize(sys_awsize),
      .o_sys_awburst(sys_awburst),
      .o_sys_awvalid(sys_awvalid),
      .i_sys_awready(sys_awready),
      .o_sys_wdata(sys_wdata),
      .o_sys_wstrb(sys_wstrb),
      .o_sys_wlast(sys_wlast),
      .o_sys_wvalid(sys_wvalid),
      .i_sys_wready(sys_wready),
      .i_sys_bid(sys_bid),
      .i_sys_bresp(sys_bresp),
      .i_sys_bvalid(sys_bvalid),
      .o_sys_bready(sys_bready)
  );

endmodule
`default_nettype wire
