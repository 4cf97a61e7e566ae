rtl/csr/bt_csr_pkg.sv
rtl/csr/bt_csr_count.sv
rtl/csr/bt_csr_ring.sv
rtl/csr/bt_csr_hwb.sv
rtl/csr/bt_csr_regs.sv
rtl/csr/bt_csr.sv
