`default_nettype none
bind bt_harq_slot bt_slot_fv slot_fv (
    .i_clk,
    .i_rst_n,
    .i_watch('0),
    .i_sweep(sweep_r),
    .i_op_valid(s1_valid_r),
    .i_op(s1_op_r),
    .i_current(current),
    .i_we(ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata)
);
`default_nettype wire
