rtl/pkg/bt_pkg.sv
rtl/pkg/bt_bg_pkg.sv
rtl/pkg/bt_order_pkg.sv
rtl/dec/bt_dec_pkg.sv
rtl/common/bt_ram_1r1w.sv
rtl/common/bt_rr_arb.sv
rtl/dec/bt_bg_rom.sv
rtl/dec/bt_dsched_fill.sv
rtl/dec/bt_dsched_front.sv
rtl/dec/bt_dsched_issue.sv
rtl/dec/bt_dsched_ctrl.sv
rtl/dec/bt_dsched.sv
rtl/dec/bt_dpath_shift.sv
rtl/dec/bt_dpath_cnu.sv
rtl/dec/bt_dpath.sv
rtl/dec/bt_dec.sv
