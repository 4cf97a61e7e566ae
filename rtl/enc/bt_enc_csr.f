rtl/csr/bt_csr_count.sv
rtl/csr/bt_csr_ring.sv
rtl/csr/bt_csr_hwb.sv
rtl/csr/bt_csr_regs.sv
rtl/enc/bt_enc_csr.sv
