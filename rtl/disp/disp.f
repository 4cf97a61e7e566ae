rtl/disp/bt_disp_buf.sv
rtl/disp/bt_disp_region.sv
rtl/disp/bt_disp_done.sv
rtl/disp/bt_disp.sv
