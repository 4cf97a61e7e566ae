rtl/enc/bt_enc_seg_tbcrc.sv
rtl/enc/bt_enc_seg_pack.sv
rtl/enc/bt_enc_seg.sv
