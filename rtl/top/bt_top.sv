module bt_top
  import bt_pkg::*;
  import bt_dec_pkg::ROM_INDEX_W;
  import bt_dec_pkg::rom_word_t;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_apb_psel,
    input  logic                   i_apb_penable,
    input  logic                   i_apb_pwrite,
    input  logic [ APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [           31:0] i_apb_pwdata,
    input  logic [            3:0] i_apb_pstrb,
    input  logic [            2:0] i_apb_pprot,
    output logic                   o_apb_pready,
    output logic [           31:0] o_apb_prdata,
    output logic                   o_apb_pslverr,
    output logic [   SYS_ID_W-1:0] o_sys_arid,
    output logic [     ADDR_W-1:0] o_sys_araddr,
    output logic [            7:0] o_sys_arlen,
    output logic [            2:0] o_sys_arsize,
    output logic [            1:0] o_sys_arburst,
    output logic                   o_sys_arvalid,
    input  logic                   i_sys_arready,
    input  logic [   SYS_ID_W-1:0] i_sys_rid,
    input  logic [ SYS_DATA_W-1:0] i_sys_rdata,
    input  logic [            1:0] i_sys_rresp,
    input  logic                   i_sys_rlast,
    input  logic                   i_sys_rvalid,
    output logic                   o_sys_rready,
    output logic [   SYS_ID_W-1:0] o_sys_awid,
    output logic [     ADDR_W-1:0] o_sys_awaddr,
    output logic [            7:0] o_sys_awlen,
    output logic [            2:0] o_sys_awsize,
    output logic [            1:0] o_sys_awburst,
    output logic                   o_sys_awvalid,
    input  logic                   i_sys_awready,
    output logic [ SYS_DATA_W-1:0] o_sys_wdata,
    output logic [ SYS_STRB_W-1:0] o_sys_wstrb,
    output logic                   o_sys_wlast,
    output logic                   o_sys_wvalid,
    input  logic                   i_sys_wready,
    input  logic [   SYS_ID_W-1:0] i_sys_bid,
    input  logic [            1:0] i_sys_bresp,
    input  logic                   i_sys_bvalid,
    output logic                   o_sys_bready,
    output logic [  HARQ_ID_W-1:0] o_harq_arid,
    output logic [     ADDR_W-1:0] o_harq_araddr,
    output logic [            7:0] o_harq_arlen,
    output logic [            2:0] o_harq_arsize,
    output logic [            1:0] o_harq_arburst,
    output logic                   o_harq_arvalid,
    input  logic                   i_harq_arready,
    input  logic [  HARQ_ID_W-1:0] i_harq_rid,
    input  logic [HARQ_DATA_W-1:0] i_harq_rdata,
    input  logic [            1:0] i_harq_rresp,
    input  logic                   i_harq_rlast,
    input  logic                   i_harq_rvalid,
    output logic                   o_harq_rready,
    output logic [  HARQ_ID_W-1:0] o_harq_awid,
    output logic [     ADDR_W-1:0] o_harq_awaddr,
    output logic [            7:0] o_harq_awlen,
    output logic [            2:0] o_harq_awsize,
    output logic [            1:0] o_harq_awburst,
    output logic                   o_harq_awvalid,
    input  logic                   i_harq_awready,
    output logic [HARQ_DATA_W-1:0] o_harq_wdata,
    output logic [HARQ_STRB_W-1:0] o_harq_wstrb,
    output logic                   o_harq_wlast,
    output logic                   o_harq_wvalid,
    input  logic                   i_harq_wready,
    input  logic [  HARQ_ID_W-1:0] i_harq_bid,
    input  logic [            1:0] i_harq_bresp,
    input  logic                   i_harq_bvalid,
    output logic                   o_harq_bready,
    output logic                   o_irq
);


  // ports held quiet in reset
  logic                                                      apb_pready_unit;
  logic                                                      sys_arvalid_unit;
  logic                                                      sys_rready_unit;
  logic                                                      sys_awvalid_unit;
  logic                                                      sys_wvalid_unit;
  logic                                                      sys_bready_unit;
  logic                                                      harq_arvalid_unit;
  logic                                                      harq_rready_unit;
  logic                                                      harq_awvalid_unit;
  logic                                                      harq_wvalid_unit;
  logic                                                      harq_bready_unit;

  // registers to job queue
  logic                                                      enable;
  logic        [                      31:0]                  age_limit;
  logic        [             NUM_RINGS-1:0]                  ring_enable;
  logic        [             NUM_RINGS-1:0]                  ring_restart;
  addr_t       [             NUM_RINGS-1:0]                  ring_base;
  logic        [             NUM_RINGS-1:0][     RIDX_W-1:0] ring_size;
  logic        [             NUM_RINGS-1:0][     RIDX_W-1:0] ring_tail;
  logic        [             NUM_RINGS-1:0]                  ring_halted;
  logic                                                      desc_rd_err_valid;
  ring_t                                                     desc_rd_err_ring;
  logic                                                      jobq_idle;

  // abort
  logic                                                      abort_req_valid;
  ring_t                                                     abort_req_ring;
  logic        [                RIDX_W-1:0]                  abort_req_index;
  logic                                                      abort_rsp_valid;
  logic                                                      abort_rsp_found;
  logic                                                      abort_valid;
  job_id_t                                                   abort_job;

  // descriptor reads
  logic                                                      desc_req_valid;
  logic                                                      desc_req_ready;
  addr_t                                                     desc_req_addr;
  logic                                                      desc_rsp_valid;
  logic        [            SYS_DATA_W-1:0]                  desc_rsp_data;
  logic                                                      desc_rsp_last;
  logic                                                      desc_rsp_err;

  // tasks and dispatch
  logic                                                      task_valid;
  logic                                                      task_ready;
  task_t                                                     task_info;
  blk_t                                                      blk;
  logic                                                      ingest_blk_valid;
  logic                                                      ingest_blk_ready;
  logic                                                      rrec_blk_valid;
  logic                                                      rrec_blk_ready;
  logic                                                      harq_blk_valid;
  logic                                                      harq_blk_ready;
  logic        [             NUM_CORES-1:0]                  core_blk_valid;
  logic        [             NUM_CORES-1:0]                  core_blk_ready;
  logic                                                      out_blk_valid;
  logic                                                      out_blk_ready;
  logic                                                      out_blk_skip;

  // front-end streams
  logic                                                      llr_valid;
  logic                                                      llr_ready;
  llr_beat_t                                                 llr;
  logic        [$clog2(LLR_PER_BEAT+1)-1:0]                  llr_count;
  logic                                                      llr_last;
  logic                                                      llr_err;
  logic                                                      sum_valid;
  logic                                                      sum_ready;
  acc_beat_t                                                 sum;
  logic                                                      sum_last;
  logic                                                      sum_err;
  logic                                                      fill_valid;
  core_t                                                     fill_core;
  logic                                                      fill_ready;
  pos_beat_t                                                 fill_data;
  logic                                                      fill_last;
  logic        [             NUM_CORES-1:0]                  core_fill_ready;

  // write-back
  logic                                                      wb_valid;
  logic                                                      wb_ready;
  rob_t                                                      wb_rob;
  core_t                                                     wb_core;
  logic                                                      wb_buffer;
  logic                                                      wb_cancel;
  logic                                                      wb_aborted;
  logic        [             NUM_CORES-1:0]                  wbrd_start_valid;
  logic        [             NUM_CORES-1:0]                  wbrd_start_ready;
  logic                                                      wbrd_start_buffer;
  logic        [               HBEAT_W-1:0]                  wbrd_start_beats;
  logic        [             NUM_CORES-1:0]                  wbrd_valid;
  logic        [             NUM_CORES-1:0]                  wbrd_ready;
  pos_beat_t   [             NUM_CORES-1:0]                  wbrd_data;
  logic        [             NUM_CORES-1:0]                  wbrd_last;
  logic                                                      release_valid;
  core_t                                                     release_core;
  logic                                                      release_buffer;

  // completion
  logic        [             NUM_CORES-1:0]                  rob_valid;
  logic        [             NUM_CORES-1:0]                  rob_ready;
  rob_t        [             NUM_CORES-1:0]                  rob_slot;
  logic        [             NUM_CORES-1:0][     ROBW_W-1:0] rob_word;
  rob_word_t   [             NUM_CORES-1:0]                  rob_data;
  logic        [             NUM_CORES-1:0]                  done_valid;
  logic        [             NUM_CORES-1:0]                  done_ready;
  core_done_t  [             NUM_CORES-1:0]                  done;
  logic                                                      status_valid;
  logic                                                      status_ready;
  rob_t                                                      status_rob;
  cb_status_t                                                status;
  logic                                                      flags_valid;
  rob_t                                                      flags_rob;
  blk_flags_t                                                flags;
  logic                                                      gen_valid;
  job_id_t                                                   gen_job;
  gen_t                                                      gen;
  logic                                                      rob_free_valid;
  logic                                                      job_done_valid;
  job_done_t                                                 job_done;
  logic                                                      job_free_valid;
  job_id_t                                                   job_free_id;
  logic                                                      jobend_valid;
  job_id_t                                                   jobend_job;
  logic                                                      jobend_pass;
  logic                                                      hdr_issue_valid;
  job_id_t                                                   hdr_issue_job;
  logic                                                      hwb_valid;
  logic                                                      hwb_ready;
  addr_t                                                     hwb_addr;
  logic        [                      31:0]                  hwb_data;
  logic                                                      hwb_done_valid;
  logic                                                      hwb_done_err;
  logic                                                      wr_err_valid;
  ring_t                                                     wr_err_ring;

  // harq slots
  slot_t                                                     slot_sel;
  slot_state_e                                               slot_state;
  gen_t                                                      slot_gen;
  logic                                                      slot_rec_valid;
  cb_t                                                       slot_rec_c;
  logic        [                 NCB_W-1:0]                  slot_rec_ncb;
  logic                                                      slot_clear_valid;
  slot_t                                                     slot_clear_slot;
  logic                                                      harq_err_valid;
  slot_t                                                     harq_err_slot;

  // cores
  logic        [             NUM_CORES-1:0]                  core_busy;
  logic        [             NUM_CORES-1:0]                  core_iter_pulse;
  logic        [             NUM_CORES-1:0]                  core_block_pulse;
  logic        [             NUM_CORES-1:0]                  rom_req;
  logic        [             NUM_CORES-1:0]                  rom_bg2;
  logic        [             NUM_CORES-1:0][      ILS_W-1:0] rom_ils;
  logic        [             NUM_CORES-1:0][ROM_INDEX_W-1:0] rom_index;
  logic        [             NUM_CORES-1:0]                  rom_gnt;
  logic        [             NUM_CORES-1:0]                  rom_valid;
  rom_word_t                                                 rom_data;

  bt_csr u_csr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_pready       (apb_pready_unit),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_enable           (enable),
      .o_age_limit        (age_limit),
      .o_ring_enable      (ring_enable),
      .o_ring_restart     (ring_restart),
      .o_ring_base        (ring_base),
      .o_ring_size        (ring_size),
      .o_ring_tail        (ring_tail),
      .o_ring_halted      (ring_halted),
      .i_desc_rd_err_valid(desc_rd_err_valid),
      .i_desc_rd_err_ring (desc_rd_err_ring),
      .i_idle             (jobq_idle),
      .o_abort_req_valid  (abort_req_valid),
      .o_abort_req_ring   (abort_req_ring),
      .o_abort_req_index  (abort_req_index),
      .i_abort_rsp_valid  (abort_rsp_valid),
      .i_abort_rsp_found  (abort_rsp_found),
      .o_slot_sel         (slot_sel),
      .i_slot_state       (slot_state),
      .i_slot_gen         (slot_gen),
      .i_slot_rec_valid   (slot_rec_valid),
      .i_slot_rec_c       (slot_rec_c),
      .i_slot_rec_ncb     (slot_rec_ncb),
      .o_slot_clear_valid (slot_clear_valid),
      .o_slot_clear_slot  (slot_clear_slot),
      .i_harq_err_valid   (harq_err_valid),
      .i_harq_err_slot    (harq_err_slot),
      .i_job_done_valid   (job_done_valid),
      .i_job_done         (job_done),
      .i_wr_err_valid     (wr_err_valid),
      .i_wr_err_ring      (wr_err_ring),
      .o_hwb_valid        (hwb_valid),
      .i_hwb_ready        (hwb_ready),
      .o_hwb_addr         (hwb_addr),
      .o_hwb_data         (hwb_data),
      .i_hwb_done_valid   (hwb_done_valid),
      .i_hwb_done_err     (hwb_done_err),
      .i_core_busy        (core_busy),
      .i_core_iter_pulse  (core_iter_pulse),
      .i_core_block_pulse (core_block_pulse),
      .o_irq              (o_irq)
  );

  bt_jobq u_jobq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (enable),
      .i_ring_enable      (ring_enable),
      .i_ring_base        (ring_base),
      .i_ring_size        (ring_size),
      .i_ring_tail        (ring_tail),
      .i_ring_halted      (ring_halted),
      .i_ring_restart     (ring_restart),
      .i_age_limit        (age_limit),
      .o_desc_rd_err_valid(desc_rd_err_valid),
      .o_desc_rd_err_ring (desc_rd_err_ring),
      .o_fetch_valid      (),
      .o_fetch_ring       (),
      .o_fetch_index      (),
      .o_fetch_job        (),
      .o_idle             (jobq_idle),
      .o_desc_req_valid   (desc_req_valid),
      .i_desc_req_ready   (desc_req_ready),
      .o_desc_req_addr    (desc_req_addr),
      .i_desc_rsp_valid   (desc_rsp_valid),
      .i_desc_rsp_data    (desc_rsp_data),
      .i_desc_rsp_last    (desc_rsp_last),
      .i_desc_rsp_err     (desc_rsp_err),
      .i_job_free_valid   (job_free_valid),
      .i_job_free_id      (job_free_id),
      .i_hdr_issue_valid  (hdr_issue_valid),
      .i_hdr_issue_job    (hdr_issue_job),
      .o_task_valid       (task_valid),
      .i_task_ready       (task_ready),
      .o_task             (task_info),
      .i_abort_req_valid  (abort_req_valid),
      .i_abort_req_ring   (abort_req_ring),
      .i_abort_req_index  (abort_req_index),
      .o_abort_rsp_valid  (abort_rsp_valid),
      .o_abort_rsp_found  (abort_rsp_found),
      .o_abort_valid      (abort_valid),
      .o_abort_job        (abort_job)
  );

  bt_disp u_disp (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_task_valid      (task_valid),
      .o_task_ready      (task_ready),
      .i_task            (task_info),
      .i_abort_valid     (abort_valid),
      .i_abort_job       (abort_job),
      .i_job_free_valid  (job_free_valid),
      .i_job_free_id     (job_free_id),
      .o_blk             (blk),
      .o_ingest_blk_valid(ingest_blk_valid),
      .i_ingest_blk_ready(ingest_blk_ready),
      .o_rrec_blk_valid  (rrec_blk_valid),
      .i_rrec_blk_ready  (rrec_blk_ready),
      .o_harq_blk_valid  (harq_blk_valid),
      .i_harq_blk_ready  (harq_blk_ready),
      .o_core_blk_valid  (core_blk_valid),
      .i_core_blk_ready  (core_blk_ready),
      .o_out_blk_valid   (out_blk_valid),
      .i_out_blk_ready   (out_blk_ready),
      .o_out_blk_skip    (out_blk_skip),
      .i_rob_free_valid  (rob_free_valid),
      .i_release_valid   (release_valid),
      .i_release_core    (release_core),
      .i_release_buffer  (release_buffer),
      .i_done_valid      (done_valid),
      .o_done_ready      (done_ready),
      .i_done            (done),
      .o_status_valid    (status_valid),
      .i_status_ready    (status_ready),
      .o_status_rob      (status_rob),
      .o_status          (status),
      .o_wb_valid        (wb_valid),
      .i_wb_ready        (wb_ready),
      .o_wb_rob          (wb_rob),
      .o_wb_core         (wb_core),
      .o_wb_buffer       (wb_buffer),
      .o_wb_cancel       (wb_cancel),
      .o_wb_aborted      (wb_aborted)
  );

  bt_ingest u_ingest (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_sys_arid      (o_sys_arid),
      .o_sys_araddr    (o_sys_araddr),
      .o_sys_arlen     (o_sys_arlen),
      .o_sys_arsize    (o_sys_arsize),
      .o_sys_arburst   (o_sys_arburst),
      .o_sys_arvalid   (sys_arvalid_unit),
      .i_sys_arready   (i_sys_arready),
      .i_sys_rid       (i_sys_rid),
      .i_sys_rdata     (i_sys_rdata),
      .i_sys_rresp     (i_sys_rresp),
      .i_sys_rlast     (i_sys_rlast),
      .i_sys_rvalid    (i_sys_rvalid),
      .o_sys_rready    (sys_rready_unit),
      .i_desc_req_valid(desc_req_valid),
      .o_desc_req_ready(desc_req_ready),
      .i_desc_req_addr (desc_req_addr),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp_data (desc_rsp_data),
      .o_desc_rsp_last (desc_rsp_last),
      .o_desc_rsp_err  (desc_rsp_err),
      .i_req_valid     (ingest_blk_valid),
      .o_req_ready     (ingest_blk_ready),
      .i_req_addr      (blk.task_info.soft_addr),
      .i_req_bytes     (blk.task_info.e),
      .o_llr_valid     (llr_valid),
      .i_llr_ready     (llr_ready),
      .o_llr           (llr),
      .o_llr_count     (llr_count),
      .o_llr_last      (llr_last),
      .o_llr_err       (llr_err)
  );

  bt_rrec u_rrec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_blk_valid(rrec_blk_valid),
      .o_blk_ready(rrec_blk_ready),
      .i_blk      (blk),
      .i_llr_valid(llr_valid),
      .o_llr_ready(llr_ready),
      .i_llr      (llr),
      .i_llr_count(llr_count),
      .i_llr_last (llr_last),
      .i_llr_err  (llr_err),
      .o_sum_valid(sum_valid),
      .i_sum_ready(sum_ready),
      .o_sum      (sum),
      .o_sum_last (sum_last),
      .o_sum_err  (sum_err)
  );

  bt_harq u_harq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_blk_valid        (harq_blk_valid),
      .o_blk_ready        (harq_blk_ready),
      .i_blk              (blk),
      .i_sum_valid        (sum_valid),
      .o_sum_ready        (sum_ready),
      .i_sum              (sum),
      .i_sum_last         (sum_last),
      .i_sum_err          (sum_err),
      .o_fill_valid       (fill_valid),
      .o_fill_core        (fill_core),
      .i_fill_ready       (fill_ready),
      .o_fill_data        (fill_data),
      .o_fill_last        (fill_last),
      .o_flags_valid      (flags_valid),
      .o_flags_rob        (flags_rob),
      .o_flags            (flags),
      .o_gen_valid        (gen_valid),
      .o_gen_job          (gen_job),
      .o_gen              (gen),
      .i_wb_valid         (wb_valid),
      .o_wb_ready         (wb_ready),
      .i_wb_rob           (wb_rob),
      .i_wb_core          (wb_core),
      .i_wb_buffer        (wb_buffer),
      .i_wb_cancel        (wb_cancel),
      .i_wb_aborted       (wb_aborted),
      .o_wbrd_start_valid (wbrd_start_valid),
      .i_wbrd_start_ready (wbrd_start_ready),
      .o_wbrd_start_buffer(wbrd_start_buffer),
      .o_wbrd_start_beats (wbrd_start_beats),
      .i_wbrd_valid       (wbrd_valid),
      .o_wbrd_ready       (wbrd_ready),
      .i_wbrd_data        (wbrd_data),
      .i_wbrd_last        (wbrd_last),
      .o_release_valid    (release_valid),
      .o_release_core     (release_core),
      .o_release_buffer   (release_buffer),
      .i_jobend_valid     (jobend_valid),
      .i_jobend_job       (jobend_job),
      .i_jobend_pass      (jobend_pass),
      .i_abort_valid      (abort_valid),
      .i_abort_job        (abort_job),
      .i_slot_sel         (slot_sel),
      .o_slot_state       (slot_state),
      .o_slot_gen         (slot_gen),
      .o_slot_rec_valid   (slot_rec_valid),
      .o_slot_rec_c       (slot_rec_c),
      .o_slot_rec_ncb     (slot_rec_ncb),
      .i_slot_clear       (slot_clear_valid),
      .i_slot_clear_slot  (slot_clear_slot),
      .o_harq_wr_err_valid(harq_err_valid),
      .o_harq_wr_err_slot (harq_err_slot),
      .o_harq_arid        (o_harq_arid),
      .o_harq_araddr      (o_harq_araddr),
      .o_harq_arlen       (o_harq_arlen),
      .o_harq_arsize      (o_harq_arsize),
      .o_harq_arburst     (o_harq_arburst),
      .o_harq_arvalid     (harq_arvalid_unit),
      .i_harq_arready     (i_harq_arready),
      .i_harq_rid         (i_harq_rid),
      .i_harq_rdata       (i_harq_rdata),
      .i_harq_rresp       (i_harq_rresp),
      .i_harq_rlast       (i_harq_rlast),
      .i_harq_rvalid      (i_harq_rvalid),
      .o_harq_rready      (harq_rready_unit),
      .o_harq_awid        (o_harq_awid),
      .o_harq_awaddr      (o_harq_awaddr),
      .o_harq_awlen       (o_harq_awlen),
      .o_harq_awsize      (o_harq_awsize),
      .o_harq_awburst     (o_harq_awburst),
      .o_harq_awvalid     (harq_awvalid_unit),
      .i_harq_awready     (i_harq_awready),
      .o_harq_wdata       (o_harq_wdata),
      .o_harq_wstrb       (o_harq_wstrb),
      .o_harq_wlast       (o_harq_wlast),
      .o_harq_wvalid      (harq_wvalid_unit),
      .i_harq_wready      (i_harq_wready),
      .i_harq_bid         (i_harq_bid),
      .i_harq_bresp       (i_harq_bresp),
      .i_harq_bvalid      (i_harq_bvalid),
      .o_harq_bready      (harq_bready_unit)
  );

  // fill stream to the selected core
  assign fill_ready = core_fill_ready[fill_core];

  bt_bg_rom u_bg_rom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (rom_req),
      .i_bg2  (rom_bg2),
      .i_ils  (rom_ils),
      .i_index(rom_index),
      .o_gnt  (rom_gnt),
      .o_valid(rom_valid),
      .o_data (rom_data)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    bt_core #(
        .CORE_ID(core)
    ) u_core (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_blk_valid        (core_blk_valid[core]),
        .o_blk_ready        (core_blk_ready[core]),
        .i_blk              (blk),
        .i_fill_valid       (fill_valid && fill_core == core_t'(core)),
        .o_fill_ready       (core_fill_ready[core]),
        .i_fill_data        (fill_data),
        .i_fill_last        (fill_last),
        .i_wbrd_start_valid (wbrd_start_valid[core]),
        .o_wbrd_start_ready (wbrd_start_ready[core]),
        .i_wbrd_start_buffer(wbrd_start_buffer),
        .i_wbrd_start_beats (wbrd_start_beats),
        .o_wbrd_valid       (wbrd_valid[core]),
        .i_wbrd_ready       (wbrd_ready[core]),
        .o_wbrd_data        (wbrd_data[core]),
        .o_wbrd_last        (wbrd_last[core]),
        .o_rob_valid        (rob_valid[core]),
        .i_rob_ready        (rob_ready[core]),
        .o_rob_slot         (rob_slot[core]),
        .o_rob_word         (rob_word[core]),
        .o_rob_data         (rob_data[core]),
        .o_done_valid       (done_valid[core]),
        .i_done_ready       (done_ready[core]),
        .o_done             (done[core]),
        .i_abort_valid      (abort_valid),
        .i_abort_job        (abort_job),
        .o_rom_req          (rom_req[core]),
        .o_rom_bg2          (rom_bg2[core]),
        .o_rom_ils          (rom_ils[core]),
        .o_rom_index        (rom_index[core]),
        .i_rom_gnt          (rom_gnt[core]),
        .i_rom_valid        (rom_valid[core]),
        .i_rom_data         (rom_data),
        .o_busy             (core_busy[core]),
        .o_iter_pulse       (core_iter_pulse[core])
    );

    assign core_block_pulse[core] = done_valid[core] && done_ready[core];
  end

  bt_out u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_blk_valid      (out_blk_valid),
      .o_blk_ready      (out_blk_ready),
      .i_blk            (blk),
      .i_blk_skip       (out_blk_skip),
      .i_rob_valid      (rob_valid),
      .o_rob_ready      (rob_ready),
      .i_rob_slot       (rob_slot),
      .i_rob_word       (rob_word),
      .i_rob_data       (rob_data),
      .i_status_valid   (status_valid),
      .o_status_ready   (status_ready),
      .i_status_rob     (status_rob),
      .i_status         (status),
      .i_flags_valid    (flags_valid),
      .i_flags_rob      (flags_rob),
      .i_flags          (flags),
      .i_gen_valid      (gen_valid),
      .i_gen_job        (gen_job),
      .i_gen            (gen),
      .i_abort_valid    (abort_valid),
      .i_abort_job      (abort_job),
      .o_rob_free_valid (rob_free_valid),
      .o_job_done_valid (job_done_valid),
      .o_job_done       (job_done),
      .o_job_free_valid (job_free_valid),
      .o_job_free_id    (job_free_id),
      .o_jobend_valid   (jobend_valid),
      .o_jobend_job     (jobend_job),
      .o_jobend_pass    (jobend_pass),
      .o_hdr_issue_valid(hdr_issue_valid),
      .o_hdr_issue_job  (hdr_issue_job),
      .i_hwb_valid      (hwb_valid),
      .o_hwb_ready      (hwb_ready),
      .i_hwb_addr       (hwb_addr),
      .i_hwb_data       (hwb_data),
      .o_hwb_done_valid (hwb_done_valid),
      .o_hwb_done_err   (hwb_done_err),
      .o_wr_err_valid   (wr_err_valid),
      .o_wr_err_ring    (wr_err_ring),
      .o_sys_awid       (o_sys_awid),
      .o_sys_awaddr     (o_sys_awaddr),
      .o_sys_awlen      (o_sys_awlen),
      .o_sys_awsize     (o_sys_awsize),
      .o_sys_awburst    (o_sys_awburst),
      .o_sys_awvalid    (sys_awvalid_unit),
      .i_sys_awready    (i_sys_awready),
      .o_sys_wdata      (o_sys_wdata),
      .o_sys_wstrb      (o_sys_wstrb),
      .o_sys_wlast      (o_sys_wlast),
      .o_sys_wvalid     (sys_wvalid_unit),
      .i_sys_wready     (i_sys_wready),
      .i_sys_bid        (i_sys_bid),
      .i_sys_bresp      (i_sys_bresp),
      .i_sys_bvalid     (i_sys_bvalid),
      .o_sys_bready     (sys_bready_unit)
  );

  // no transfer is offered or accepted while the block is in reset
  assign o_apb_pready   = apb_pready_unit && i_rst_n;
  assign o_sys_arvalid  = sys_arvalid_unit && i_rst_n;
  assign o_sys_rready   = sys_rready_unit && i_rst_n;
  assign o_sys_awvalid  = sys_awvalid_unit && i_rst_n;
  assign o_sys_wvalid   = sys_wvalid_unit && i_rst_n;
  assign o_sys_bready   = sys_bready_unit && i_rst_n;
  assign o_harq_arvalid = harq_arvalid_unit && i_rst_n;
  assign o_harq_rready  = harq_rready_unit && i_rst_n;
  assign o_harq_awvalid = harq_awvalid_unit && i_rst_n;
  assign o_harq_wvalid  = harq_wvalid_unit && i_rst_n;
  assign o_harq_bready  = harq_bready_unit && i_rst_n;

`ifndef SYNTHESIS
  property held_until_ready(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // system port
  sys_ar_held :
  assert property (held_until_ready(
      o_sys_arvalid,
      i_sys_arready,
      {
        o_sys_arid, o_sys_araddr, o_sys_arlen, o_sys_arsize, o_sys_arburst
      }
  ))
  else $error("system AR changed before ARREADY");

  sys_r_held :
  assert property (held_until_ready(
      i_sys_rvalid, o_sys_rready, {i_sys_rid, i_sys_rdata, i_sys_rresp, i_sys_rlast}
  ))
  else $error("system R changed before RREADY");

  sys_aw_held :
  assert property (held_until_ready(
      o_sys_awvalid,
      i_sys_awready,
      {
        o_sys_awid, o_sys_awaddr, o_sys_awlen, o_sys_awsize, o_sys_awburst
      }
  ))
  else $error("system AW changed before AWREADY");

  sys_w_held :
  assert property (held_until_ready(
      o_sys_wvalid, i_sys_wready, {o_sys_wdata, o_sys_wstrb, o_sys_wlast}
  ))
  else $error("system W changed before WREADY");

  sys_b_held :
  assert property (held_until_ready(i_sys_bvalid, o_sys_bready, {i_sys_bid, i_sys_bresp}))
  else $error("system B changed before BREADY");

  // harq port
  harq_ar_held :
  assert property (held_until_ready(
      o_harq_arvalid,
      i_harq_arready,
      {
        o_harq_arid, o_harq_araddr, o_harq_arlen, o_harq_arsize, o_harq_arburst
      }
  ))
  else $error("HARQ AR changed before ARREADY");

  harq_aw_held :
  assert property (held_until_ready(
      o_harq_awvalid,
      i_harq_awready,
      {
        o_harq_awid, o_harq_awaddr, o_harq_awlen, o_harq_awsize, o_harq_awburst
      }
  ))
  else $error("HARQ AW changed before AWREADY");

  harq_b_held :
  assert property (held_until_ready(i_harq_bvalid, o_harq_bready, {i_harq_bid, i_harq_bresp}))
  else $error("HARQ B changed before BREADY");

  harq_r_held :
  assert property (held_until_ready(
      i_harq_rvalid, o_harq_rready, {i_harq_rid, i_harq_rdata, i_harq_rresp, i_harq_rlast}
  ))
  else $error("HARQ R changed before RREADY");

  harq_w_held :
  assert property (held_until_ready(
      o_harq_wvalid, i_harq_wready, {o_harq_wdata, o_harq_wstrb, o_harq_wlast}
  ))
  else $error("HARQ W changed before WREADY");

  // register port
  apb_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable |-> o_apb_pready)
  else $error("APB access phase without PREADY");

  apb_error_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pslverr |-> i_apb_psel && i_apb_penable && o_apb_pready)
  else $error("PSLVERR outside the last cycle of an access");

  // reset
  quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_apb_pready || o_sys_arvalid || o_sys_rready
      || o_sys_awvalid || o_sys_wvalid || o_sys_bready || o_harq_arvalid || o_harq_rready
      || o_harq_awvalid || o_harq_wvalid || o_harq_bready))
  else $error("handshake offered during reset");
`endif

endmodule
