`default_nettype none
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
  logic        [             NUM_CORES-1:0]                  core_close_valid;
  logic        [             NUM_CORES-1:0]                  core_close_ready;
  logic                                                      out_close_valid;
  logic                                                      out_close_ready;
  pack_close_t                                               close;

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
  blkid_t                                                    wb_blk;
  core_t                                                     wb_core;
  logic                                                      wb_buffer;
  logic                                                      wb_cancel;
  logic                                                      wb_aborted;
  logic        [             NUM_CORES-1:0]                  wbrd_start_valid;
  logic        [             NUM_CORES-1:0]                  wbrd_start_ready;
  logic                                                      wbrd_start_buffer;
  lane_slot_t                                                wbrd_start_slot;
  pack_log_t                                                 wbrd_start_slots_log;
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
  blkid_t                                                    status_blk;
  cb_status_t                                                status;
  logic                                                      flags_valid;
  blkid_t                                                    flags_blk;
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

  // receiving side of the unit boundaries
  logic                                                      disp_task_valid;
  logic                                                      disp_task_ready;
  task_t                                                     disp_task;
  logic                                                      ingest_req_valid;
  logic                                                      ingest_req_ready;
  addr_t                                                     ingest_req_addr;
  logic                                                      jobq_rsp_valid_r;
  logic        [            SYS_DATA_W-1:0]                  jobq_rsp_data_r;
  logic                                                      jobq_rsp_last_r;
  logic                                                      jobq_rsp_err_r;
  logic                                                      ingest_cmd_valid;
  logic                                                      ingest_cmd_ready;
  addr_t                                                     ingest_cmd_addr;
  logic        [                   E_W-1:0]                  ingest_cmd_bytes;
  logic                                                      rrec_cmd_valid;
  logic                                                      rrec_cmd_ready;
  blk_t                                                      rrec_cmd;
  logic                                                      harq_cmd_valid;
  logic                                                      harq_cmd_ready;
  blk_t                                                      harq_cmd;
  logic                                                      out_cmd_valid;
  logic                                                      out_cmd_ready;
  blk_t                                                      out_cmd;
  logic                                                      out_cmd_skip;
  logic        [             NUM_CORES-1:0]                  core_cmd_valid;
  logic        [             NUM_CORES-1:0]                  core_cmd_ready;
  blk_t        [             NUM_CORES-1:0]                  core_cmd;
  logic        [             NUM_CORES-1:0]                  core_close_cmd_valid;
  logic        [             NUM_CORES-1:0]                  core_close_cmd_ready;
  pack_close_t [             NUM_CORES-1:0]                  core_close_cmd;
  logic                                                      out_close_cmd_valid;
  logic                                                      out_close_cmd_ready;
  pack_close_t                                               out_close_cmd;
  logic                                                      rrec_llr_valid;
  logic                                                      rrec_llr_ready;
  llr_beat_t                                                 rrec_llr;
  logic        [$clog2(LLR_PER_BEAT+1)-1:0]                  rrec_llr_count;
  logic                                                      rrec_llr_last;
  logic                                                      rrec_llr_err;
  logic                                                      harq_sum_valid;
  logic                                                      harq_sum_ready;
  acc_beat_t                                                 harq_sum;
  logic                                                      harq_sum_last;
  logic                                                      harq_sum_err;
  logic                                                      core_fill_valid;
  core_t                                                     core_fill_core;
  logic                                                      core_fill_ready_any;
  pos_beat_t                                                 core_fill_data;
  logic                                                      core_fill_last;
  logic        [             NUM_CORES-1:0]                  core_start_valid;
  logic        [             NUM_CORES-1:0]                  core_start_ready;
  logic        [             NUM_CORES-1:0]                  core_start_buffer;
  lane_slot_t  [             NUM_CORES-1:0]                  core_start_slot;
  pack_log_t   [             NUM_CORES-1:0]                  core_start_slots_log;
  logic        [             NUM_CORES-1:0][    HBEAT_W-1:0] core_start_beats;
  logic        [             NUM_CORES-1:0]                  harq_wbrd_valid;
  logic        [             NUM_CORES-1:0]                  harq_wbrd_ready;
  pos_beat_t   [             NUM_CORES-1:0]                  harq_wbrd_data;
  logic        [             NUM_CORES-1:0]                  harq_wbrd_last;
  logic        [             NUM_CORES-1:0]                  core_rob_valid;
  logic        [             NUM_CORES-1:0]                  core_rob_ready;
  rob_t        [             NUM_CORES-1:0]                  core_rob_slot;
  logic        [             NUM_CORES-1:0][     ROBW_W-1:0] core_rob_word;
  rob_word_t   [             NUM_CORES-1:0]                  core_rob_data;
  logic        [             NUM_CORES-1:0]                  done_slice_ready;
  logic        [             NUM_CORES-1:0]                  disp_done_valid;
  logic        [             NUM_CORES-1:0]                  disp_done_ready;
  core_done_t  [             NUM_CORES-1:0]                  disp_done;
  logic                                                      out_status_valid;
  logic                                                      out_status_ready;
  blkid_t                                                    out_status_blk;
  cb_status_t                                                out_status;
  logic                                                      harq_wb_valid;
  logic                                                      harq_wb_ready;
  blkid_t                                                    harq_wb_blk;
  core_t                                                     harq_wb_core;
  logic                                                      harq_wb_buffer;
  logic                                                      harq_wb_cancel;
  logic                                                      harq_wb_aborted;
  logic                                                      out_hwb_valid;
  logic                                                      out_hwb_ready;
  addr_t                                                     out_hwb_addr;
  logic        [                      31:0]                  out_hwb_data;
  logic        [             NUM_CORES-1:0]                  rom_req_valid;
  logic        [             NUM_CORES-1:0]                  rom_req_bg2;
  logic        [             NUM_CORES-1:0][ROM_INDEX_W-1:0] rom_req_index;
  logic        [             NUM_CORES-1:0]                  rom_req_ready;
  logic                                                      abort_lookup;
  logic                                                      abort_valid_r;
  job_id_t                                                   abort_job_r;
  logic                                                      abort_rsp_valid_r;
  logic                                                      abort_rsp_found_r;
  logic        [             JOB_SLOTS-1:0]                  abort_mask;
  logic                                                      jobq_idle_r;
  logic        [             NUM_RINGS-1:0]                  read_start;
  logic        [             NUM_RINGS-1:0]                  read_job;
  logic        [             NUM_RINGS-1:0]                  read_drop;
  logic                                                      slot_clear_done;
  logic                                                      job_free_valid_r;
  job_id_t                                                   job_free_id_r;
  logic                                                      hdr_issue_valid_r;
  job_id_t                                                   hdr_issue_job_r;
  logic                                                      jobend_valid_r;
  job_id_t                                                   jobend_job_r;
  logic                                                      jobend_pass_r;
  logic                                                      job_done_valid_r;
  job_done_t                                                 job_done_r;
  logic                                                      rob_free_valid_r;
  logic                                                      hwb_done_valid_r;
  logic                                                      hwb_done_err_r;
  logic                                                      wr_err_valid_r;
  ring_t                                                     wr_err_ring_r;
  logic        [             NUM_CORES-1:0]                  core_busy_r;
  logic        [             NUM_CORES-1:0]                  core_iter_pulse_r;
  logic        [             NUM_CORES-1:0]                  core_block_pulse_r;
  logic        [             NUM_CORES-1:0]                  core_pack_start_r;
  logic        [             NUM_CORES-1:0]                  core_pack_start_buffer_r;
  work_t       [             NUM_CORES-1:0]                  core_work_left_r;
  logic                                                      pack_enable_r;
  pack_log_t                                                 pack_max_log_r;

  // harq slots
  slot_t                                                     slot_sel;
  slot_state_e                                               slot_state;
  gen_t                                                      slot_gen;
  logic                                                      slot_rec_valid;
  cb_t                                                       slot_rec_c;
  logic        [                 NCB_W-1:0]                  slot_rec_ncb;
  harq_fmt_e                                                 slot_rec_fmt;
  harq_scale_t                                               slot_rec_scale;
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
  logic        [             NUM_CORES-1:0]                  core_pack_start;
  logic        [             NUM_CORES-1:0]                  core_pack_start_buffer;
  work_t       [             NUM_CORES-1:0]                  core_work_left;
  logic                                                      pack_enable;
  pack_log_t                                                 pack_max_log;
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
      .i_idle             (jobq_idle_r),
      .i_read_start       (read_start),
      .i_read_job         (read_job),
      .i_read_drop        (read_drop),
      .o_abort_req_valid  (abort_req_valid),
      .o_abort_req_ring   (abort_req_ring),
      .o_abort_req_index  (abort_req_index),
      .i_abort_rsp_valid  (abort_rsp_valid_r),
      .i_abort_rsp_found  (abort_rsp_found_r),
      .o_slot_sel         (slot_sel),
      .i_slot_state       (slot_state),
      .i_slot_gen         (slot_gen),
      .i_slot_rec_valid   (slot_rec_valid),
      .i_slot_rec_c       (slot_rec_c),
      .i_slot_rec_ncb     (slot_rec_ncb),
      .i_slot_rec_fmt     (slot_rec_fmt),
      .i_slot_rec_scale   (slot_rec_scale),
      .o_slot_clear_valid (slot_clear_valid),
      .o_slot_clear_slot  (slot_clear_slot),
      .i_slot_clear_done  (slot_clear_done),
      .i_harq_err_valid   (harq_err_valid),
      .i_harq_err_slot    (harq_err_slot),
      .i_job_done_valid   (job_done_valid_r),
      .i_job_done         (job_done_r),
      .i_wr_err_valid     (wr_err_valid_r),
      .i_wr_err_ring      (wr_err_ring_r),
      .o_hwb_valid        (hwb_valid),
      .i_hwb_ready        (hwb_ready),
      .o_hwb_addr         (hwb_addr),
      .o_hwb_data         (hwb_data),
      .i_hwb_done_valid   (hwb_done_valid_r),
      .i_hwb_done_err     (hwb_done_err_r),
      .i_core_busy        (core_busy_r),
      .i_core_iter_pulse  (core_iter_pulse_r),
      .i_core_block_pulse (core_block_pulse_r),
      .i_pack_start       (core_pack_start_r),
      .o_pack_enable      (pack_enable),
      .o_pack_max_log     (pack_max_log),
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
      .o_read_start       (read_start),
      .o_read_job         (read_job),
      .o_read_drop        (read_drop),
      .o_desc_req_valid   (desc_req_valid),
      .i_desc_req_ready   (desc_req_ready),
      .o_desc_req_addr    (desc_req_addr),
      .i_desc_rsp_valid   (jobq_rsp_valid_r),
      .i_desc_rsp_data    (jobq_rsp_data_r),
      .i_desc_rsp_last    (jobq_rsp_last_r),
      .i_desc_rsp_err     (jobq_rsp_err_r),
      .i_job_free_valid   (job_free_valid_r),
      .i_job_free_id      (job_free_id_r),
      .i_hdr_issue_valid  (hdr_issue_valid_r),
      .i_hdr_issue_job    (hdr_issue_job_r),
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
      .i_pack_enable     (pack_enable_r),
      .i_pack_max_log    (pack_max_log_r),
      .i_task_valid      (disp_task_valid),
      .o_task_ready      (disp_task_ready),
      .i_task            (disp_task),
      .i_abort_valid     (abort_valid_r),
      .i_abort_job       (abort_job_r),
      .i_job_free_valid  (job_free_valid_r),
      .i_job_free_id     (job_free_id_r),
      .o_abort_mask      (abort_mask),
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
      .o_core_close_valid(core_close_valid),
      .i_core_close_ready(core_close_ready),
      .o_out_close_valid (out_close_valid),
      .i_out_close_ready (out_close_ready),
      .o_close           (close),
      .i_core_busy       (core_busy_r),
      .i_core_work_left  (core_work_left_r),
      .i_core_pack_start (core_pack_start_r),
      .i_core_pack_start_buffer(core_pack_start_buffer_r),
      .i_rob_free_valid  (rob_free_valid_r),
      .i_release_valid   (release_valid),
      .i_release_core    (release_core),
      .i_release_buffer  (release_buffer),
      .i_done_valid      (disp_done_valid),
      .o_done_ready      (disp_done_ready),
      .i_done            (disp_done),
      .o_status_valid    (status_valid),
      .i_status_ready    (status_ready),
      .o_status_blk      (status_blk),
      .o_status          (status),
      .o_wb_valid        (wb_valid),
      .i_wb_ready        (wb_ready),
      .o_wb_blk          (wb_blk),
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
      .i_desc_req_valid(ingest_req_valid),
      .o_desc_req_ready(ingest_req_ready),
      .i_desc_req_addr (ingest_req_addr),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp_data (desc_rsp_data),
      .o_desc_rsp_last (desc_rsp_last),
      .o_desc_rsp_err  (desc_rsp_err),
      .i_req_valid     (ingest_cmd_valid),
      .o_req_ready     (ingest_cmd_ready),
      .i_req_addr      (ingest_cmd_addr),
      .i_req_bytes     (ingest_cmd_bytes),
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
      .i_blk_valid(rrec_cmd_valid),
      .o_blk_ready(rrec_cmd_ready),
      .i_blk      (rrec_cmd),
      .i_llr_valid(rrec_llr_valid),
      .o_llr_ready(rrec_llr_ready),
      .i_llr      (rrec_llr),
      .i_llr_count(rrec_llr_count),
      .i_llr_last (rrec_llr_last),
      .i_llr_err  (rrec_llr_err),
      .o_sum_valid(sum_valid),
      .i_sum_ready(sum_ready),
      .o_sum      (sum),
      .o_sum_last (sum_last),
      .o_sum_err  (sum_err)
  );

  bt_harq u_harq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_blk_valid        (harq_cmd_valid),
      .o_blk_ready        (harq_cmd_ready),
      .i_blk              (harq_cmd),
      .i_sum_valid        (harq_sum_valid),
      .o_sum_ready        (harq_sum_ready),
      .i_sum              (harq_sum),
      .i_sum_last         (harq_sum_last),
      .i_sum_err          (harq_sum_err),
      .o_fill_valid       (fill_valid),
      .o_fill_core        (fill_core),
      .i_fill_ready       (fill_ready),
      .o_fill_data        (fill_data),
      .o_fill_last        (fill_last),
      .o_flags_valid      (flags_valid),
      .o_flags_blk        (flags_blk),
      .o_flags            (flags),
      .o_gen_valid        (gen_valid),
      .o_gen_job          (gen_job),
      .o_gen              (gen),
      .i_wb_valid         (harq_wb_valid),
      .o_wb_ready         (harq_wb_ready),
      .i_wb_blk           (harq_wb_blk),
      .i_wb_core          (harq_wb_core),
      .i_wb_buffer        (harq_wb_buffer),
      .i_wb_cancel        (harq_wb_cancel),
      .i_wb_aborted       (harq_wb_aborted),
      .o_wbrd_start_valid (wbrd_start_valid),
      .i_wbrd_start_ready (wbrd_start_ready),
      .o_wbrd_start_buffer(wbrd_start_buffer),
      .o_wbrd_start_slot  (wbrd_start_slot),
      .o_wbrd_start_slots_log(wbrd_start_slots_log),
      .o_wbrd_start_beats (wbrd_start_beats),
      .i_wbrd_valid       (harq_wbrd_valid),
      .o_wbrd_ready       (harq_wbrd_ready),
      .i_wbrd_data        (harq_wbrd_data),
      .i_wbrd_last        (harq_wbrd_last),
      .o_release_valid    (release_valid),
      .o_release_core     (release_core),
      .o_release_buffer   (release_buffer),
      .i_jobend_valid     (jobend_valid_r),
      .i_jobend_job       (jobend_job_r),
      .i_jobend_pass      (jobend_pass_r),
      .i_abort_valid      (abort_valid_r),
      .i_abort_job        (abort_job_r),
      .i_abort_mask       (abort_mask),
      .i_slot_sel         (slot_sel),
      .o_slot_state       (slot_state),
      .o_slot_gen         (slot_gen),
      .o_slot_rec_valid   (slot_rec_valid),
      .o_slot_rec_c       (slot_rec_c),
      .o_slot_rec_ncb     (slot_rec_ncb),
      .o_slot_rec_fmt     (slot_rec_fmt),
      .o_slot_rec_scale   (slot_rec_scale),
      .i_slot_clear       (slot_clear_valid),
      .i_slot_clear_slot  (slot_clear_slot),
      .o_slot_clear_done  (slot_clear_done),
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


  bt_bg_rom u_bg_rom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (rom_req_valid),
      .i_bg2  (rom_req_bg2),
      .i_index(rom_req_index),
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
        .i_blk_valid        (core_cmd_valid[core]),
        .o_blk_ready        (core_cmd_ready[core]),
        .i_blk              (core_cmd[core]),
        .i_close_valid      (core_close_cmd_valid[core]),
        .o_close_ready      (core_close_cmd_ready[core]),
        .i_close            (core_close_cmd[core]),
        .i_fill_valid       (core_fill_valid && core_fill_core == core_t'(core)),
        .o_fill_ready       (core_fill_ready[core]),
        .i_fill_data        (core_fill_data),
        .i_fill_last        (core_fill_last),
        .i_wbrd_start_valid (core_start_valid[core]),
        .o_wbrd_start_ready (core_start_ready[core]),
        .i_wbrd_start_buffer(core_start_buffer[core]),
        .i_wbrd_start_lane_slot(core_start_slot[core]),
        .i_wbrd_start_slots_log(core_start_slots_log[core]),
        .i_wbrd_start_beats (core_start_beats[core]),
        .o_wbrd_valid       (wbrd_valid[core]),
        .i_wbrd_ready       (wbrd_ready[core]),
        .o_wbrd_data        (wbrd_data[core]),
        .o_wbrd_last        (wbrd_last[core]),
        .o_rob_valid        (core_rob_valid[core]),
        .i_rob_ready        (core_rob_ready[core]),
        .o_rob_slot         (core_rob_slot[core]),
        .o_rob_word         (core_rob_word[core]),
        .o_rob_data         (core_rob_data[core]),
        .o_done_valid       (done_valid[core]),
        .i_done_ready       (done_ready[core]),
        .o_done             (done[core]),
        .i_abort_valid      (abort_valid_r),
        .i_abort_job        (abort_job_r),
        .i_abort_mask       (abort_mask),
        .o_rom_req          (rom_req[core]),
        .o_rom_bg2          (rom_bg2[core]),
        .o_rom_index        (rom_index[core]),
        .i_rom_gnt          (rom_req_ready[core]),
        .i_rom_valid        (rom_valid[core]),
        .i_rom_data         (rom_data),
        .o_pack_start       (core_pack_start[core]),
        .o_pack_start_buffer(core_pack_start_buffer[core]),
        .o_work_left        (core_work_left[core]),
        .o_busy             (core_busy[core]),
        .o_iter_pulse       (core_iter_pulse[core])
    );

    assign core_block_pulse[core] = done_valid[core] && done_ready[core];
  end

  bt_out u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_blk_valid      (out_cmd_valid),
      .o_blk_ready      (out_cmd_ready),
      .i_blk            (out_cmd),
      .i_blk_skip       (out_cmd_skip),
      .i_close_valid    (out_close_cmd_valid),
      .o_close_ready    (out_close_cmd_ready),
      .i_close          (out_close_cmd),
      .i_rob_valid      (rob_valid),
      .o_rob_ready      (rob_ready),
      .i_rob_slot       (rob_slot),
      .i_rob_word       (rob_word),
      .i_rob_data       (rob_data),
      .i_status_valid   (out_status_valid),
      .o_status_ready   (out_status_ready),
      .i_status_blk     (out_status_blk),
      .i_status         (out_status),
      .i_flags_valid    (flags_valid),
      .i_flags_blk      (flags_blk),
      .i_flags          (flags),
      .i_gen_valid      (gen_valid),
      .i_gen_job        (gen_job),
      .i_gen            (gen),
      .i_abort_valid    (abort_valid_r),
      .i_abort_job      (abort_job_r),
      .i_abort_lookup   (abort_lookup),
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
      .i_hwb_valid      (out_hwb_valid),
      .o_hwb_ready      (out_hwb_ready),
      .i_hwb_addr       (out_hwb_addr),
      .i_hwb_data       (out_hwb_data),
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

  // Every stream between two units passes a register slice, and every pulse or level a
  // pipeline flop, so that no path runs through the logic of two units.

  // job queue to dispatch and ingest
  bt_reg_slice #(
      .WIDTH($bits(task_t))
  ) u_task_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(task_valid),
      .o_ready(task_ready),
      .i_data (task_info),
      .o_valid(disp_task_valid),
      .i_ready(disp_task_ready),
      .o_data (disp_task)
  );

  bt_reg_slice #(
      .WIDTH($bits(addr_t))
  ) u_desc_req_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_req_valid),
      .o_ready(desc_req_ready),
      .i_data (desc_req_addr),
      .o_valid(ingest_req_valid),
      .i_ready(ingest_req_ready),
      .o_data (ingest_req_addr)
  );

  // descriptor beats have no ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobq_rsp_valid_r <= 1'b0;
    end else begin
      jobq_rsp_valid_r <= desc_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    jobq_rsp_data_r <= desc_rsp_data;
    jobq_rsp_last_r <= desc_rsp_last;
    jobq_rsp_err_r  <= desc_rsp_err;
  end

  // dispatched blocks, one slice per receiver
  // the read unit takes only the soft-bit address and length of a block
  bt_reg_slice #(
      .WIDTH(ADDR_W + E_W)
  ) u_ingest_blk_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ingest_blk_valid),
      .o_ready(ingest_blk_ready),
      .i_data ({blk.task_info.soft_addr, blk.task_info.e}),
      .o_valid(ingest_cmd_valid),
      .i_ready(ingest_cmd_ready),
      .o_data ({ingest_cmd_addr, ingest_cmd_bytes})
  );

  bt_reg_slice #(
      .WIDTH($bits(blk_t))
  ) u_rrec_blk_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rrec_blk_valid),
      .o_ready(rrec_blk_ready),
      .i_data (blk),
      .o_valid(rrec_cmd_valid),
      .i_ready(rrec_cmd_ready),
      .o_data (rrec_cmd)
  );

  bt_reg_slice #(
      .WIDTH($bits(blk_t))
  ) u_harq_blk_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(harq_blk_valid),
      .o_ready(harq_blk_ready),
      .i_data (blk),
      .o_valid(harq_cmd_valid),
      .i_ready(harq_cmd_ready),
      .o_data (harq_cmd)
  );

  bt_reg_slice #(
      .WIDTH($bits(blk_t) + 1)
  ) u_out_blk_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_blk_valid),
      .o_ready(out_blk_ready),
      .i_data ({out_blk_skip, blk}),
      .o_valid(out_cmd_valid),
      .i_ready(out_cmd_ready),
      .o_data ({out_cmd_skip, out_cmd})
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_blk
    bt_reg_slice #(
        .WIDTH($bits(blk_t))
    ) u_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(core_blk_valid[core]),
        .o_ready(core_blk_ready[core]),
        .i_data (blk),
        .o_valid(core_cmd_valid[core]),
        .i_ready(core_cmd_ready[core]),
        .o_data (core_cmd[core])
    );

    bt_reg_slice #(
        .WIDTH($bits(pack_close_t))
    ) u_close_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(core_close_valid[core]),
        .o_ready(core_close_ready[core]),
        .i_data (close),
        .o_valid(core_close_cmd_valid[core]),
        .i_ready(core_close_cmd_ready[core]),
        .o_data (core_close_cmd[core])
    );
  end

  bt_reg_slice #(
      .WIDTH($bits(pack_close_t))
  ) u_out_close_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_close_valid),
      .o_ready(out_close_ready),
      .i_data (close),
      .o_valid(out_close_cmd_valid),
      .i_ready(out_close_cmd_ready),
      .o_data (out_close_cmd)
  );

  // front-end streams
  bt_reg_slice #(
      .WIDTH($bits(llr_beat_t) + $clog2(LLR_PER_BEAT + 1) + 2)
  ) u_llr_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(llr_valid),
      .o_ready(llr_ready),
      .i_data ({llr, llr_count, llr_last, llr_err}),
      .o_valid(rrec_llr_valid),
      .i_ready(rrec_llr_ready),
      .o_data ({rrec_llr, rrec_llr_count, rrec_llr_last, rrec_llr_err})
  );

  bt_reg_slice #(
      .WIDTH($bits(acc_beat_t) + 2)
  ) u_sum_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_valid),
      .o_ready(sum_ready),
      .i_data ({sum, sum_last, sum_err}),
      .o_valid(harq_sum_valid),
      .i_ready(harq_sum_ready),
      .o_data ({harq_sum, harq_sum_last, harq_sum_err})
  );

  // combined stream, steered to its core after the slice
  bt_reg_slice #(
      .WIDTH($bits(core_t) + $bits(pos_beat_t) + 1)
  ) u_fill_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fill_valid),
      .o_ready(fill_ready),
      .i_data ({fill_core, fill_data, fill_last}),
      .o_valid(core_fill_valid),
      .i_ready(core_fill_ready_any),
      .o_data ({core_fill_core, core_fill_data, core_fill_last})
  );

  assign core_fill_ready_any = core_fill_ready[core_fill_core];

  // write-back read-out and block completion, per core
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_link
    bt_reg_slice #(
        .WIDTH(1 + $bits(lane_slot_t) + $bits(pack_log_t) + HBEAT_W)
    ) u_start_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(wbrd_start_valid[core]),
        .o_ready(wbrd_start_ready[core]),
        .i_data ({wbrd_start_buffer, wbrd_start_slot, wbrd_start_slots_log, wbrd_start_beats}),
        .o_valid(core_start_valid[core]),
        .i_ready(core_start_ready[core]),
        .o_data ({
          core_start_buffer[core],
          core_start_slot[core],
          core_start_slots_log[core],
          core_start_beats[core]
        })
    );

    bt_reg_slice #(
        .WIDTH($bits(pos_beat_t) + 1)
    ) u_wbrd_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(wbrd_valid[core]),
        .o_ready(wbrd_ready[core]),
        .i_data ({wbrd_data[core], wbrd_last[core]}),
        .o_valid(harq_wbrd_valid[core]),
        .i_ready(harq_wbrd_ready[core]),
        .o_data ({harq_wbrd_data[core], harq_wbrd_last[core]})
    );

    bt_reg_slice #(
        .WIDTH($bits(rob_t) + ROBW_W + $bits(rob_word_t))
    ) u_rob_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(core_rob_valid[core]),
        .o_ready(core_rob_ready[core]),
        .i_data ({core_rob_slot[core], core_rob_word[core], core_rob_data[core]}),
        .o_valid(rob_valid[core]),
        .i_ready(rob_ready[core]),
        .o_data ({rob_slot[core], rob_word[core], rob_data[core]})
    );

    // A done waits until the core's last word has left the slice for the reorder buffer,
    // because the output unit can read the slot as soon as the status arrives.
    assign done_ready[core] = done_slice_ready[core] && !rob_valid[core];

    bt_reg_slice #(
        .WIDTH($bits(core_done_t))
    ) u_done_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(done_valid[core] && !rob_valid[core]),
        .o_ready(done_slice_ready[core]),
        .i_data (done[core]),
        .o_valid(disp_done_valid[core]),
        .i_ready(disp_done_ready[core]),
        .o_data (disp_done[core])
    );

    bt_reg_slice #(
        .WIDTH(1 + ROM_INDEX_W)
    ) u_rom_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(rom_req[core]),
        .o_ready(rom_req_ready[core]),
        .i_data ({rom_bg2[core], rom_index[core]}),
        .o_valid(rom_req_valid[core]),
        .i_ready(rom_gnt[core]),
        .o_data ({rom_req_bg2[core], rom_req_index[core]})
    );
  end

  // completion routing out of dispatch
  bt_reg_slice #(
      .WIDTH($bits(blkid_t) + $bits(cb_status_t))
  ) u_status_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(status_valid),
      .o_ready(status_ready),
      .i_data ({status_blk, status}),
      .o_valid(out_status_valid),
      .i_ready(out_status_ready),
      .o_data ({out_status_blk, out_status})
  );

  bt_reg_slice #(
      .WIDTH($bits(blkid_t) + $bits(core_t) + 3)
  ) u_wb_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wb_valid),
      .o_ready(wb_ready),
      .i_data ({wb_blk, wb_core, wb_buffer, wb_cancel, wb_aborted}),
      .o_valid(harq_wb_valid),
      .i_ready(harq_wb_ready),
      .o_data ({harq_wb_blk, harq_wb_core, harq_wb_buffer, harq_wb_cancel, harq_wb_aborted})
  );

  // ring head writes
  bt_reg_slice #(
      .WIDTH($bits(addr_t) + 32)
  ) u_hwb_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hwb_valid),
      .o_ready(hwb_ready),
      .i_data ({hwb_addr, hwb_data}),
      .o_valid(out_hwb_valid),
      .i_ready(out_hwb_ready),
      .o_data ({out_hwb_addr, out_hwb_data})
  );

  // The abort lookup answers a cycle after the request and is broadcast a cycle later. The
  // output unit holds job headers while the lookup runs, so that the header image and the
  // lookup agree on whether the job is complete.
  assign abort_lookup = abort_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_valid_r      <= 1'b0;
      abort_rsp_valid_r  <= 1'b0;
      abort_rsp_found_r  <= 1'b0;
      jobq_idle_r        <= 1'b1;
      job_free_valid_r   <= 1'b0;
      hdr_issue_valid_r  <= 1'b0;
      jobend_valid_r     <= 1'b0;
      job_done_valid_r   <= 1'b0;
      rob_free_valid_r   <= 1'b0;
      hwb_done_valid_r   <= 1'b0;
      wr_err_valid_r     <= 1'b0;
      core_busy_r        <= '0;
      core_iter_pulse_r  <= '0;
      core_block_pulse_r <= '0;
      core_pack_start_r  <= '0;
      core_work_left_r   <= '0;
      pack_enable_r      <= 1'b1;
      pack_max_log_r     <= pack_log_t'(PACK_W);
    end else begin
      abort_valid_r      <= abort_valid;
      abort_rsp_valid_r  <= abort_rsp_valid;
      abort_rsp_found_r  <= abort_rsp_found;
      jobq_idle_r        <= jobq_idle;
      job_free_valid_r   <= job_free_valid;
      hdr_issue_valid_r  <= hdr_issue_valid;
      jobend_valid_r     <= jobend_valid;
      job_done_valid_r   <= job_done_valid;
      rob_free_valid_r   <= rob_free_valid;
      hwb_done_valid_r   <= hwb_done_valid;
      wr_err_valid_r     <= wr_err_valid;
      core_busy_r        <= core_busy;
      core_iter_pulse_r  <= core_iter_pulse;
      core_block_pulse_r <= core_block_pulse;
      core_pack_start_r  <= core_pack_start;
      core_work_left_r   <= core_work_left;
      pack_enable_r      <= pack_enable;
      pack_max_log_r     <= pack_max_log;
    end
  end

  always_ff @(posedge i_clk) begin
    abort_job_r     <= abort_job;
    job_free_id_r   <= job_free_id;
    hdr_issue_job_r <= hdr_issue_job;
    jobend_job_r    <= jobend_job;
    jobend_pass_r   <= jobend_pass;
    job_done_r      <= job_done;
    hwb_done_err_r  <= hwb_done_err;
    wr_err_ring_r   <= wr_err_ring;
    core_pack_start_buffer_r <= core_pack_start_buffer;
  end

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

  // register port, wait states only on the slot command and the slot view
  apb_wait_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && !o_apb_pready |-> i_apb_paddr[11:0] inside {
      bt_csr_pkg::REG_SLOT_CMD, bt_csr_pkg::REG_SLOT_INFO, bt_csr_pkg::REG_SLOT_RECORD})
  else $error("APB wait state on %h", i_apb_paddr);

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
`default_nettype wire
