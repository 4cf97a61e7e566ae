rtl/enc/bt_enc_rm_pkg.sv
rtl/enc/bt_enc_rm_setup.sv
rtl/enc/bt_enc_rm_plan.sv
rtl/enc/bt_enc_rm_fetch.sv
rtl/enc/bt_enc_rm_pack.sv
rtl/enc/bt_enc_rm.sv
