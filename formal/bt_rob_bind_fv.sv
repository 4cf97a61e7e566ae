bind bt_top bt_rob_fv #(
    // a hang detector only, because the memory models add latency and stalls that the proofs
    // leave out
    .PROGRESS_BOUND(4096)
) rob_fv (
    .i_clk,
    .i_rst_n,
    .i_task_valid(task_valid),
    .i_task_ready(task_ready),
    .i_task_desc_err(task_info.job.desc_err),
    .i_alloc_valid(out_blk_valid && out_blk_ready),
    .i_alloc_rob(blk.rob),
    .i_alloc_skip(out_blk_skip),
    .i_status_valid(status_valid && status_ready),
    .i_status_rob(status_rob),
    .i_status(status),
    .i_head_valid(u_out.blk_head_valid),
    .i_head_rob(u_out.blk_head.rob),
    .i_head_skip(u_out.blk_head.skip),
    .i_drain_start(u_out.drain.start),
    .i_drain_status(u_out.head_status),
    .i_free_valid(rob_free_valid)
);
