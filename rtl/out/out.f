rtl/out/bt_out_pkg.sv
rtl/out/bt_out_rob.sv
rtl/out/bt_out_drain.sv
rtl/out/bt_out_burst.sv
rtl/out/bt_out_hdr.sv
rtl/out/bt_out_wr.sv
rtl/out/bt_out.sv
