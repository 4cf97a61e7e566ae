rtl/enc/bt_enc_out_pkg.sv
rtl/out/bt_out_burst.sv
rtl/out/bt_out_wr.sv
rtl/enc/bt_enc_out_pack.sv
rtl/enc/bt_enc_out_hdr.sv
rtl/enc/bt_enc_out.sv
