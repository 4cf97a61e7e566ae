`default_nettype none
bind bt_enc_hand bt_enc_hand_fv #(
    .BUFS (BUFS),
    .WIDTH(WIDTH)
) hand_fv (
    .i_clk,
    .i_rst_n,
    .i_free     (o_free),
    .i_wbuf     (o_wbuf),
    .i_push     (i_push),
    .i_push_rec (i_rec),
    .i_full     (o_full),
    .i_rbuf     (o_rbuf),
    .i_rec      (o_rec),
    .i_next_full(o_next_full),
    .i_next_buf (o_next_buf),
    .i_next_rec (o_next_rec),
    .i_pop      (i_pop)
);
`default_nettype wire
