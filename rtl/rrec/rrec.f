rtl/rrec/bt_rrec_pkg.sv
rtl/rrec/bt_rrec_setup.sv
rtl/rrec/bt_rrec_tile.sv
rtl/rrec/bt_rrec_place.sv
rtl/rrec/bt_rrec_bank.sv
rtl/rrec/bt_rrec.sv
