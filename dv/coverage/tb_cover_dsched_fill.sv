`default_nettype none
module tb_cover_dsched_fill
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    reduce_valid,
    input logic                                    bg2,
    input slot_mask_t                              used,
    input slot_shift_t                             zc,
    input logic        [PACK_SLOTS-1:0][ILS_W-1:0] ils,
    input rom_word_t                               raw
);

  covergroup cg_shift_modulo with function sample (logic bg2_block, shift_t lifting_size);
    cp_bg: coverpoint bg2_block {bins bg1 = {0}; bins bg2 = {1};}
    cp_zc: coverpoint lifting_size {
      bins zc2 = {2}; bins zc3_to_7 = {[3 : 7]}; bins above = {[8 : 384]};
    }
    x_bg_zc: cross cp_bg, cp_zc;
  endgroup

  cg_shift_modulo shift_cover = new;

  // a slot's value at or above its lifting size needs the reduction
  always @(posedge clk) begin
    if (rst_n && reduce_valid) begin
      for (int slot = 0; slot < PACK_SLOTS; slot++) begin
        if (used[slot] && raw[ils[slot]] >= zc[slot]) shift_cover.sample(bg2, zc[slot]);
      end
    end
  end

endmodule

bind bt_dsched_fill tb_cover_dsched_fill u_cover (
    .clk(i_clk),
    .rst_n(i_rst_n),
    .reduce_valid(i_rom_valid),
    .bg2(bg2_r),
    .used(used_r),
    .zc(zc_r),
    .ils(ils_r),
    .raw(i_rom_data)
);
`default_nettype wire
