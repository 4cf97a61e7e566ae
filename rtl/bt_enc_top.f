rtl/pkg/bt_pkg.sv
rtl/pkg/bt_bg_pkg.sv
rtl/pkg/bt_order_pkg.sv
rtl/jobq/bt_jobq_pkg.sv
rtl/out/bt_out_pkg.sv
rtl/csr/bt_csr_pkg.sv
rtl/enc/bt_enc_pkg.sv
-f rtl/common/ram.f
rtl/common/bt_fifo.sv
rtl/common/bt_fifo_ram.sv
rtl/common/bt_reg_slice.sv
rtl/common/bt_rr_arb.sv
rtl/common/bt_divider.sv
rtl/common/bt_crc.sv
rtl/enc/bt_enc_hand.sv
-f rtl/enc/bt_enc_csr.f
-f rtl/enc/bt_enc_jobq.f
-f rtl/ingest/ingest.f
-f rtl/enc/bt_enc_seg.f
-f rtl/enc/bt_enc_ldpc.f
-f rtl/enc/bt_enc_rm.f
-f rtl/enc/bt_enc_out.f
rtl/enc/bt_enc_top.sv
