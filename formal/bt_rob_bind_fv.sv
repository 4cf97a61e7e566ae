// The top registers the blocks, statuses and slot returns between bt_disp and bt_out, so the
// checker follows the slots at bt_out's ports, and the dispatch unit's offers with the slots that
// are still in those registers.
bind bt_top bt_rob_fv rob_fv (
    .i_clk,
    .i_rst_n,
    .i_task_valid(disp_task_valid),
    .i_task_ready(disp_task_ready),
    .i_task_desc_err(disp_task.job.desc_err),
    .i_alloc_valid(out_cmd_valid && out_cmd_ready),
    .i_alloc_rob(out_cmd.rob),
    .i_alloc_skip(out_cmd_skip),
    .i_status_valid(out_status_valid && out_status_ready),
    .i_status_rob(out_status_rob),
    .i_status(out_status),
    .i_head_valid(u_out.blk_head_valid),
    .i_head_rob(u_out.blk_head.rob),
    .i_head_skip(u_out.blk_head.skip),
    .i_drain_start(u_out.drain.start),
    .i_drain_status(u_out.head_status),
    .i_drain_held(u_out.drain.state_r != 2'd0 && !u_out.drain.space_ok),
    .i_free_valid(rob_free_valid),
    .i_unseen(2'(u_out_blk_slice.out_valid_r) + 2'(u_out_blk_slice.skid_valid_r) + 2'(rob_free_valid_r))
);
