`default_nettype none
module tb_bt_disp
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                task_valid,
    output logic                task_ready,
    input  job_id_t             task_job,
    input  cb_t                 task_r,
    input  cb_t                 task_c,
    input  logic                task_first,
    input  logic                task_last,
    input  logic                task_desc_err,
    input  logic                task_harq_en,
    input  logic                task_new_data,
    input  logic                task_bg2,
    input  logic    [ ZC_W-1:0] task_zc,
    input  logic    [NCB_W-1:0] task_ncb,
    input  addr_t               task_harq_addr,
    input  logic    [ITER_W-1:0] task_iter_limit,

    input logic      pack_enable,
    input pack_log_t pack_max_log,

    input logic    abort_valid,
    input job_id_t abort_job,
    input logic    job_free_valid,
    input job_id_t job_free_id,

    output rob_t                       blk_rob,
    output core_t                      blk_core,
    output logic                       blk_buffer,
    output job_id_t                    blk_job,
    output cb_t                        blk_r,
    output logic                       blk_first,
    output pack_log_t                  blk_slots_log,
    output lane_slot_t                 blk_lane_slot,
    output logic                       blk_harq_read,
    output logic                       ingest_blk_valid,
    input  logic                       ingest_blk_ready,
    output logic                       rrec_blk_valid,
    input  logic                       rrec_blk_ready,
    output logic                       harq_blk_valid,
    input  logic                       harq_blk_ready,
    output logic       [NUM_CORES-1:0] core_blk_valid,
    input  logic       [NUM_CORES-1:0] core_blk_ready,
    output logic                       out_blk_valid,
    input  logic                       out_blk_ready,
    output logic                       out_blk_skip,

    output logic        [NUM_CORES-1:0] core_close_valid,
    input  logic        [NUM_CORES-1:0] core_close_ready,
    output logic                        out_close_valid,
    input  logic                        out_close_ready,
    output rob_t                        close_rob,
    output core_t                       close_core,
    output logic                        close_buffer,
    output pack_count_t                 close_count,

    input logic [NUM_CORES-1:0] core_busy,
    input logic [NUM_CORES*WORK_W-1:0] core_work_left,
    input logic [NUM_CORES-1:0] core_pack_start,
    input logic [NUM_CORES-1:0] core_pack_start_buffer,

    input logic  rob_free_valid,
    input logic  release_valid,
    input core_t release_core,
    input logic  release_buffer,

    input  logic [       NUM_CORES-1:0] done_valid,
    output logic [       NUM_CORES-1:0] done_ready,
    input  logic [ NUM_CORES*ROB_W-1:0] done_rob,
    input  logic [       NUM_CORES-1:0] done_buffer,
    input  logic [NUM_CORES*PACK_W-1:0] done_lane_slot,
    input  logic [ NUM_CORES*JOB_W-1:0] done_job,
    input  logic [       NUM_CORES-1:0] done_pass,
    input  logic [       NUM_CORES-1:0] done_aborted,
    input  logic [NUM_CORES*ITER_W-1:0] done_iterations,

    output logic                    status_valid,
    input  logic                    status_ready,
    output rob_t                    status_rob,
    output lane_slot_t              status_lane_slot,
    output logic       [ITER_W-1:0] status_iterations,
    output logic                    status_pass,
    output logic                    status_aborted,
    output logic                    wb_valid,
    input  logic                    wb_ready,
    output rob_t                    wb_rob,
    output lane_slot_t              wb_lane_slot,
    output core_t                   wb_core,
    output logic                    wb_buffer,
    output logic                    wb_cancel,
    output logic                    wb_aborted
);

  task_t task_in;
  blk_t blk;
  core_done_t [NUM_CORES-1:0] done;
  cb_status_t status;
  work_t [NUM_CORES-1:0] work_left;
  pack_close_t close;
  blkid_t status_blk;
  blkid_t wb_blk;

  always_comb begin
    task_in = '0;
    task_in.job.job = task_job;
    task_in.job.c = task_c;
    task_in.job.desc_err = task_desc_err;
    task_in.job.harq_en = task_harq_en;
    task_in.job.new_data = task_new_data;
    task_in.job.bg2 = task_bg2;
    task_in.job.zc = task_zc;
    task_in.job.iter_limit = task_iter_limit;
    task_in.job.ncb = task_ncb;
    task_in.job.harq_beats = HBEAT_W'((32'(task_ncb) + 63) / 64);
    task_in.harq_addr = task_harq_addr;
    task_in.r = task_r;
    task_in.first = task_first;
    task_in.last = task_last;
    for (int core = 0; core < NUM_CORES; core++) begin
      done[core] = '0;
      done[core].rob = done_rob[core*ROB_W+:ROB_W];
      done[core].core = core_t'(core);
      done[core].buffer = done_buffer[core];
      done[core].lane_slot = done_lane_slot[core*PACK_W+:PACK_W];
      done[core].job = done_job[core*JOB_W+:JOB_W];
      done[core].pass = done_pass[core];
      done[core].aborted = done_aborted[core];
      done[core].iterations = done_iterations[core*ITER_W+:ITER_W];
      work_left[core] = core_work_left[core*WORK_W+:WORK_W];
    end
  end

  assign blk_first = blk.pack.first;
  assign blk_slots_log = blk.pack.slots_log;
  assign blk_lane_slot = blk.pack.lane_slot;
  assign blk_harq_read = blk.harq_read;
  assign close_rob = close.rob;
  assign close_core = close.core;
  assign close_buffer = close.buffer;
  assign close_count = close.count;
  assign status_rob = status_blk.rob;
  assign status_lane_slot = status_blk.lane_slot;
  assign wb_rob = wb_blk.rob;
  assign wb_lane_slot = wb_blk.lane_slot;
  assign blk_rob = blk.rob;
  assign blk_core = blk.core;
  assign blk_buffer = blk.buffer;
  assign blk_job = blk.task_info.job.job;
  assign blk_r = blk.task_info.r;
  assign status_iterations = status.iterations;
  assign status_pass = status.pass;
  assign status_aborted = status.aborted;

  bt_disp dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_task_valid(task_valid),
      .o_task_ready(task_ready),
      .i_task(task_in),
      .i_pack_enable(pack_enable),
      .i_pack_max_log(pack_max_log),
      .i_abort_valid(abort_valid),
      .i_abort_job(abort_job),
      .i_job_free_valid(job_free_valid),
      .i_job_free_id(job_free_id),
      .o_abort_mask(),
      .o_blk(blk),
      .o_ingest_blk_valid(ingest_blk_valid),
      .i_ingest_blk_ready(ingest_blk_ready),
      .o_rrec_blk_valid(rrec_blk_valid),
      .i_rrec_blk_ready(rrec_blk_ready),
      .o_harq_blk_valid(harq_blk_valid),
      .i_harq_blk_ready(harq_blk_ready),
      .o_core_blk_valid(core_blk_valid),
      .i_core_blk_ready(core_blk_ready),
      .o_out_blk_valid(out_blk_valid),
      .i_out_blk_ready(out_blk_ready),
      .o_out_blk_skip(out_blk_skip),
      .o_core_close_valid(core_close_valid),
      .i_core_close_ready(core_close_ready),
      .o_out_close_valid(out_close_valid),
      .i_out_close_ready(out_close_ready),
      .o_close(close),
      .i_core_busy(core_busy),
      .i_core_work_left(work_left),
      .i_core_pack_start(core_pack_start),
      .i_core_pack_start_buffer(core_pack_start_buffer),
      .i_rob_free_valid(rob_free_valid),
      .i_release_valid(release_valid),
      .i_release_core(release_core),
      .i_release_buffer(release_buffer),
      .i_done_valid(done_valid),
      .o_done_ready(done_ready),
      .i_done(done),
      .o_status_valid(status_valid),
      .i_status_ready(status_ready),
      .o_status_blk(status_blk),
      .o_status(status),
      .o_wb_valid(wb_valid),
      .i_wb_ready(wb_ready),
      .o_wb_blk(wb_blk),
      .o_wb_core(wb_core),
      .o_wb_buffer(wb_buffer),
      .o_wb_cancel(wb_cancel),
      .o_wb_aborted(wb_aborted)
  );

endmodule
`default_nettype wire
