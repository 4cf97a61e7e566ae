`default_nettype none
module m45_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic s1_valid_r,
    input logic s1_read_r,
    input logic s1_emit_r,
    input logic info_valid,
    input logic info_empty
);

  logic started_r = 1'b0;
  logic loaded_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // previous_r taken from the buffer since reset ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= 1'b0;
    else if (s1_valid_r && s1_read_r) loaded_r <= 1'b1;
  end

  // segmentation gives every block at least one soft bit, so at least one buffer beat
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (info_valid) assume (!info_empty);
    if (started_r && i_rst_n && s1_emit_r) assert (loaded_r);
  end

endmodule

bind bt_ingest_stream m45_check u_m45_check (
    .i_clk,
    .i_rst_n,
    .s1_valid_r,
    .s1_read_r,
    .s1_emit_r,
    .info_valid(i_info_valid),
    .info_empty(i_info.beats == '0)
);
`default_nettype wire
