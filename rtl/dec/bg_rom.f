rtl/pkg/bt_pkg.sv
rtl/pkg/bt_bg_pkg.sv
rtl/pkg/bt_order_pkg.sv
rtl/dec/bt_dec_pkg.sv
rtl/common/bt_rr_arb.sv
rtl/dec/bt_bg_rom.sv
