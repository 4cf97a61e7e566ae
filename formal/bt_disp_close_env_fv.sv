`default_nettype none
module bt_disp_close_env_fv
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // every input of the unit left free, except the close readies
    input logic                       i_task_valid,
    input task_t                      i_task,
    input logic                       i_pack_enable,
    input pack_log_t                  i_pack_max_log,
    input logic                       i_abort_valid,
    input job_id_t                    i_abort_job,
    input logic                       i_job_free_valid,
    input job_id_t                    i_job_free_id,
    input logic                       i_ingest_blk_ready,
    input logic                       i_rrec_blk_ready,
    input logic                       i_harq_blk_ready,
    input logic       [NUM_CORES-1:0] i_core_blk_ready,
    input logic                       i_out_blk_ready,
    input logic       [NUM_CORES-1:0] i_core_busy,
    input work_t      [NUM_CORES-1:0] i_core_work_left,
    input logic       [NUM_CORES-1:0] i_core_pack_start,
    input logic       [NUM_CORES-1:0] i_core_pack_start_buffer,
    input logic                       i_rob_free_valid,
    input logic                       i_release_valid,
    input core_t                      i_release_core,
    input logic                       i_release_buffer,
    input logic       [NUM_CORES-1:0] i_done_valid,
    input core_done_t [NUM_CORES-1:0] i_done,
    input logic                       i_status_ready,
    input logic                       i_wb_ready
);

  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  logic out_close_valid;

  // the receivers of the close are ready, so that only the unit's own rules decide
  bt_disp u_disp (
      .i_clk,
      .i_rst_n,
      .i_task_valid,
      .o_task_ready(),
      .i_task,
      .i_pack_enable,
      .i_pack_max_log,
      .i_abort_valid,
      .i_abort_job,
      .i_job_free_valid,
      .i_job_free_id,
      .o_abort_mask(),
      .o_blk(),
      .o_ingest_blk_valid(),
      .i_ingest_blk_ready,
      .o_rrec_blk_valid(),
      .i_rrec_blk_ready,
      .o_harq_blk_valid(),
      .i_harq_blk_ready,
      .o_core_blk_valid(),
      .i_core_blk_ready,
      .o_out_blk_valid(),
      .i_out_blk_ready,
      .o_out_blk_skip(),
      .o_core_close_valid(),
      .i_core_close_ready('1),
      .o_out_close_valid(out_close_valid),
      .i_out_close_ready(1'b1),
      .o_close(),
      .i_core_busy,
      .i_core_work_left,
      .i_core_pack_start,
      .i_core_pack_start_buffer,
      .i_rob_free_valid,
      .i_release_valid,
      .i_release_core,
      .i_release_buffer,
      .i_done_valid,
      .o_done_ready(),
      .i_done,
      .o_status_valid(),
      .i_status_ready,
      .o_status_blk(),
      .o_status(),
      .o_wb_valid(),
      .i_wb_ready,
      .o_wb_blk(),
      .o_wb_core(),
      .o_wb_buffer(),
      .o_wb_cancel(),
      .o_wb_aborted()
  );

  bt_disp_close_fv close_fv (
      .i_clk,
      .i_rst_n,
      .i_open(u_disp.open_r),
      .i_core_free(!i_core_busy[u_disp.pack_core_r] && !u_disp.waiting[u_disp.pack_core_r]),
      .i_close_valid(u_disp.close_valid_r),
      .i_close_sent(out_close_valid)
  );

endmodule
`default_nettype wire
