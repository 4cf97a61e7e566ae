`default_nettype none
bind bt_top bt_rob_fv rob_fv (
    .i_clk,
    .i_rst_n,
    .i_alloc_valid(u_out.i_blk_valid && u_out.o_blk_ready),
    .i_alloc_blk(u_out.alloc_blk),
    .i_alloc_first(u_out.i_blk.pack.first),
    .i_alloc_skip(u_out.i_blk_skip),
    .i_close_valid(u_out.i_close_valid && u_out.o_close_ready),
    .i_close(u_out.i_close),
    .i_status_valid(u_out.i_status_valid && u_out.o_status_ready),
    .i_status_blk(u_out.i_status_blk),
    .i_status(u_out.i_status),
    .i_head_valid(u_out.blk_head_valid),
    .i_head_blk(u_out.head_blk),
    .i_head_skip(u_out.blk_head.skip),
    .i_drain_start(u_out.drain.start),
    .i_drain_status(u_out.head_status),
    .i_drain_held(u_out.drain.state_r != 2'd0 && !u_out.drain.space_ok),
    .i_drained(u_out.blk_pop),
    .i_free_valid(u_out.o_rob_free_valid)
);
`default_nettype wire
