rtl/enc/bt_enc_ldpc_pkg.sv
rtl/common/bt_shift_mod.sv
rtl/common/bt_dpath_seg_shift.sv
rtl/enc/bt_enc_ldpc_front.sv
rtl/enc/bt_enc_ldpc_pack.sv
rtl/enc/bt_enc_ldpc.sv
