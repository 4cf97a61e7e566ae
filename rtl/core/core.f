rtl/core/bt_lane_shift.sv
rtl/core/bt_col_unpack.sv
rtl/core/bt_load.sv
rtl/core/bt_chk_bank.sv
rtl/core/bt_chk.sv
rtl/core/bt_core_pack.sv
rtl/core/bt_core.sv
