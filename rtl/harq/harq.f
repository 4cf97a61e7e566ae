rtl/harq/bt_harq_pkg.sv
rtl/harq/bt_harq_slot.sv
rtl/harq/bt_harq_haz.sv
rtl/harq/bt_harq_read.sv
rtl/harq/bt_harq_unpack.sv
rtl/harq/bt_harq_comb.sv
rtl/harq/bt_harq_pack.sv
rtl/harq/bt_harq_wb.sv
rtl/harq/bt_harq.sv
