module tb_cover_dsched_fill
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      reduce_valid,
    input logic      bg2,
    input shift_t    zc,
    input rom_word_t raw
);

  logic reduced;

  always_comb begin
    reduced = 1'b0;
    for (int k = 0; k < SHIFTS_PER_WORD; k++) begin
      if (raw[k] >= zc) reduced = 1'b1;
    end
  end

  covergroup cg_shift_modulo with function sample (logic bg2_block, shift_t lifting_size);
    cp_bg: coverpoint bg2_block {bins bg1 = {0}; bins bg2 = {1};}
    cp_zc: coverpoint lifting_size {bins zc2 = {2}; bins zc3_to_7 = {[3 : 7]}; bins above = {[8 : 384]};}
    x_bg_zc: cross cp_bg, cp_zc;
  endgroup

  cg_shift_modulo shift_cover = new;

  always @(posedge clk) begin
    if (rst_n && reduce_valid && reduced) shift_cover.sample(bg2, zc);
  end

endmodule

bind bt_dsched_fill tb_cover_dsched_fill u_cover (
    .clk(i_clk),
    .rst_n(i_rst_n),
    .reduce_valid(stage_valid_r[0]),
    .bg2(bg2_r),
    .zc(zc_r),
    .raw(stage_value_r[0])
);
