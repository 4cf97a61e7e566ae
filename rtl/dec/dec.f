rtl/pkg/bt_pkg.sv
rtl/pkg/bt_bg_pkg.sv
rtl/pkg/bt_order_pkg.sv
rtl/dec/bt_dec_pkg.sv
rtl/dec/bt_dsched_pkg.sv
rtl/common/bt_ram_1r1w.sv
rtl/common/bt_ram_macro_1rw.sv
rtl/common/bt_ram_macro_1r1w.sv
rtl/macros/bt_fakeram_model.sv
rtl/macros/bt_fakeregfile_model.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_32x46.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram_64x20.sv
rtl/macros/fakeram_64x22.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/bt_rr_arb.sv
rtl/common/bt_shift_mod.sv
rtl/dec/bt_bg_rom.sv
rtl/dec/bt_dsched_fill.sv
rtl/dec/bt_dsched_front.sv
rtl/dec/bt_dsched_issue.sv
rtl/dec/bt_dsched_slot.sv
rtl/dec/bt_dsched_ctrl.sv
rtl/dec/bt_dsched.sv
rtl/common/bt_dpath_seg_shift.sv
rtl/dec/bt_dpath_cnu.sv
rtl/dec/bt_dpath.sv
rtl/dec/bt_dec.sv
