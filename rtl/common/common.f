rtl/common/bt_ram_1rw.sv
rtl/common/bt_ram_1r1w.sv
rtl/common/bt_fifo.sv
rtl/common/bt_fifo_ram.sv
rtl/common/bt_reg_slice.sv
rtl/common/bt_rr_arb.sv
rtl/common/bt_divider.sv
rtl/common/bt_crc.sv
