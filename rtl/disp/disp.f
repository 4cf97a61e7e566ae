rtl/disp/bt_disp_done.sv
rtl/disp/bt_disp.sv
