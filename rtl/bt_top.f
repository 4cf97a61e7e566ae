rtl/pkg/bt_pkg.sv
rtl/pkg/bt_bg_pkg.sv
rtl/pkg/bt_order_pkg.sv
rtl/dec/bt_dec_pkg.sv
rtl/dec/bt_dsched_pkg.sv
rtl/jobq/bt_jobq_pkg.sv
rtl/ingest/bt_ingest_pkg.sv
rtl/rrec/bt_rrec_pkg.sv
rtl/harq/bt_harq_pkg.sv
rtl/out/bt_out_pkg.sv
rtl/csr/bt_csr_pkg.sv
rtl/common/bt_ram_1rw.sv
rtl/common/bt_ram_1r1w.sv
rtl/common/bt_ram_macro_1rw.sv
rtl/common/bt_ram_macro_1r1w.sv
rtl/macros/bt_fakeram_model.sv
rtl/macros/bt_fakeregfile_model.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_32x46.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram_64x20.sv
rtl/macros/fakeram_64x22.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/bt_fifo.sv
rtl/common/bt_fifo_ram.sv
rtl/common/bt_reg_slice.sv
rtl/common/bt_rr_arb.sv
rtl/common/bt_divider.sv
rtl/common/bt_crc.sv
rtl/csr/bt_csr_count.sv
rtl/csr/bt_csr_ring.sv
rtl/csr/bt_csr_hwb.sv
rtl/csr/bt_csr_regs.sv
rtl/csr/bt_csr.sv
rtl/jobq/bt_jobq_fetch.sv
rtl/jobq/bt_jobq_ids.sv
rtl/jobq/bt_jobq_parse.sv
rtl/jobq/bt_jobq_segment.sv
rtl/jobq/bt_jobq_sched.sv
rtl/jobq/bt_jobq_emit.sv
rtl/jobq/bt_jobq.sv
rtl/disp/bt_disp_buf.sv
rtl/disp/bt_disp_region.sv
rtl/disp/bt_disp_done.sv
rtl/disp/bt_disp.sv
rtl/ingest/bt_ingest_issue.sv
rtl/ingest/bt_ingest_stream.sv
rtl/ingest/bt_ingest.sv
rtl/rrec/bt_rrec_setup.sv
rtl/rrec/bt_rrec_tile.sv
rtl/rrec/bt_rrec_place.sv
rtl/rrec/bt_rrec_bank.sv
rtl/rrec/bt_rrec.sv
rtl/harq/bt_harq_slot.sv
rtl/harq/bt_harq_haz.sv
rtl/harq/bt_harq_read.sv
rtl/harq/bt_harq_comb.sv
rtl/harq/bt_harq_wb.sv
rtl/harq/bt_harq.sv
rtl/out/bt_out_rob.sv
rtl/out/bt_out_drain.sv
rtl/out/bt_out_burst.sv
rtl/out/bt_out_hdr.sv
rtl/out/bt_out_wr.sv
rtl/out/bt_out.sv
rtl/common/bt_shift_mod.sv
rtl/dec/bt_bg_rom.sv
rtl/dec/bt_dsched_fill.sv
rtl/dec/bt_dsched_front.sv
rtl/dec/bt_dsched_issue.sv
rtl/dec/bt_dsched_slot.sv
rtl/dec/bt_dsched_ctrl.sv
rtl/dec/bt_dsched.sv
rtl/common/bt_dpath_seg_shift.sv
rtl/dec/bt_dpath_cnu.sv
rtl/dec/bt_dpath.sv
rtl/dec/bt_dec.sv
rtl/core/bt_lane_shift.sv
rtl/core/bt_col_unpack.sv
rtl/core/bt_load.sv
rtl/core/bt_chk_bank.sv
rtl/core/bt_chk.sv
rtl/core/bt_core_pack.sv
rtl/core/bt_core.sv
rtl/top/bt_top.sv
