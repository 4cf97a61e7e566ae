`default_nettype none
module tb_cover
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pslverr,

    input logic  task_valid,
    input logic  task_ready,
    input task_t task_info,

    input logic       [NUM_CORES-1:0] done_valid,
    input logic       [NUM_CORES-1:0] done_ready,
    input core_done_t [NUM_CORES-1:0] done,

    input logic       status_valid,
    input logic       status_ready,
    input blkid_t     status_blk,
    input cb_status_t status,

    input logic       flags_valid,
    input blkid_t     flags_blk,
    input blk_flags_t flags,

    input logic desc_rd_err_valid,
    input logic wr_err_valid,
    input logic hwb_done_valid,
    input logic hwb_done_err,
    input logic harq_err_valid,
    input logic abort_rsp_valid,
    input logic abort_rsp_found
);

  typedef enum logic [3:0] {
    ERR_DESC_FIELD,
    ERR_DESC_SEGMENT,
    ERR_DESC_READ,
    ERR_SOFT_READ,
    ERR_HARQ_READ,
    ERR_HARQ_WRITE,
    ERR_OUT_WRITE,
    ERR_HEAD_WRITE,
    ERR_DOORBELL,
    ERR_APB
  } error_kind_e;

  typedef enum logic [1:0] {
    HARQ_OFF,
    HARQ_NEW_DATA,
    HARQ_RETX
  } harq_use_e;

  typedef enum logic [1:0] {
    STOP_EARLY_PASS,
    STOP_LIMIT_PASS,
    STOP_LIMIT_FAIL
  } stop_e;

  typedef enum logic [1:0] {
    SLOT_STOP_EARLY,
    SLOT_STOP_LIMIT,
    SLOT_STOP_ABORT
  } slot_stop_e;

  // per-job facts kept from the parse, by job slot
  logic [ITER_W-1:0] job_limit[JOB_SLOTS];
  logic [1:0] job_rv[JOB_SLOTS];
  logic job_adaptive[JOB_SLOTS];
  logic job_aborted_in_core[JOB_SLOTS];
  logic job_slot_invalid[JOB_SLOTS];

  // front-end flags of each reorder slot, gathered until its status
  blk_flags_t blk_flags[ROB_SLOTS*PACK_SLOTS];

  covergroup cg_job with function sample (
      logic bg2,
      logic [QM_W-1:0] qm,
      logic [NL_W-1:0] layers,
      logic [1:0] rv,
      logic lbrm,
      harq_use_e harq_use,
      logic adaptive,
      logic early_stop
  );
    cp_bg: coverpoint bg2 {bins bg1 = {0}; bins bg2 = {1};}
    cp_qm: coverpoint qm {bins qm[] = {1, 2, 4, 6, 8};}
    cp_layers: coverpoint layers {bins layers[] = {[1 : 4]};}
    cp_rv: coverpoint rv {bins rv[] = {[0 : 3]};}
    cp_lbrm: coverpoint lbrm {bins full = {0}; bins limited = {1};}
    cp_harq: coverpoint harq_use {bins off = {HARQ_OFF}; bins new_data = {HARQ_NEW_DATA}; bins retx = {HARQ_RETX};}
    cp_norm: coverpoint adaptive {bins table_norm = {0}; bins adaptive = {1};}
    cp_early_stop: coverpoint early_stop {bins off = {0}; bins on = {1};}
    x_bg_rv: cross cp_bg, cp_rv;
    x_rv_lbrm: cross cp_rv, cp_lbrm;
  endgroup

  covergroup cg_block with function sample (
      logic bg2,
      logic [ILS_W-1:0] ils,
      logic multi,
      logic [1:0] smallest,
      logic lbrm_rv3_wrap
  );
    cp_bg: coverpoint bg2 {bins bg1 = {0}; bins bg2 = {1};}
    cp_ils: coverpoint ils {bins ils[] = {[0 : 7]};}
    cp_c: coverpoint multi {bins single = {0}; bins multiple = {1};}
    cp_smallest_zc: coverpoint smallest {bins bg1_zc2 = {2'b01}; bins bg2_zc7 = {2'b11};}
    cp_lbrm_rv3_wrap: coverpoint lbrm_rv3_wrap {bins hit = {1};}
    x_bg_ils: cross cp_bg, cp_ils;
    x_bg_c: cross cp_bg, cp_c;
  endgroup

  covergroup cg_outcome with function sample (
      stop_e stop_reason,
      logic adaptive,
      logic aborted
  );
    cp_stop: coverpoint stop_reason {
      bins early_pass = {STOP_EARLY_PASS}; bins limit_pass = {STOP_LIMIT_PASS}; bins limit_fail = {STOP_LIMIT_FAIL};
    }
    cp_norm: coverpoint adaptive {bins table_norm = {0}; bins adaptive = {1};}
    cp_aborted: coverpoint aborted {bins decoded = {0}; bins aborted = {1};}
    x_stop_norm: cross cp_stop, cp_norm;
  endgroup

  // a lane slot above 3 is only used in a pack of eight, above 1 in a pack of four or more
  covergroup cg_pack_slot with function sample (
      lane_slot_t lane_slot,
      slot_stop_e slot_stop
  );
    cp_lane_slot: coverpoint lane_slot {bins slot[] = {[0 : PACK_SLOTS - 1]};}
    cp_stop: coverpoint slot_stop {
      bins early = {SLOT_STOP_EARLY}; bins limit = {SLOT_STOP_LIMIT}; bins aborted = {SLOT_STOP_ABORT};
    }
    x_slot_stop: cross cp_lane_slot, cp_stop;
  endgroup

  covergroup cg_status with function sample (
      logic pass,
      logic combined,
      logic restarted
  );
    cp_pass: coverpoint pass {bins fail = {0}; bins pass = {1};}
    cp_combine: coverpoint {combined, restarted} {bins plain = {2'b00}; bins combined = {2'b10}; bins restarted = {2'b01};}
    x_pass_combine: cross cp_pass, cp_combine;
  endgroup

  covergroup cg_error with function sample (error_kind_e kind);
    cp_kind: coverpoint kind {
      bins desc_field = {ERR_DESC_FIELD};
      bins desc_segment = {ERR_DESC_SEGMENT};
      bins desc_read = {ERR_DESC_READ};
      bins soft_read = {ERR_SOFT_READ};
      bins harq_read = {ERR_HARQ_READ};
      bins harq_write = {ERR_HARQ_WRITE};
      bins out_write = {ERR_OUT_WRITE};
      bins head_write = {ERR_HEAD_WRITE};
      bins doorbell = {ERR_DOORBELL};
      bins apb = {ERR_APB};
    }
  endgroup

  covergroup cg_abort with function sample (logic found);
    cp_found: coverpoint found {bins missed = {0}; bins found = {1};}
  endgroup

  covergroup cg_retx_behind_wb with function sample (logic waits);
    cp_waits: coverpoint waits {bins hit = {1};}
  endgroup

  covergroup cg_abort_invalid with function sample (logic invalid);
    cp_invalid: coverpoint invalid {bins hit = {1};}
  endgroup

  cg_job job_cover = new;
  cg_block block_cover = new;
  cg_outcome outcome_cover = new;
  cg_pack_slot pack_slot_cover = new;
  cg_status status_cover = new;
  cg_error error_cover = new;
  cg_abort abort_cover = new;
  cg_retx_behind_wb retx_cover = new;
  cg_abort_invalid abort_invalid_cover = new;

  // parsed descriptors
  logic parse_take;
  job_t parse_job;
  seg_in_t parse_seg;
  harq_use_e parse_harq;

  assign parse_take = u_jobq.u_parse.o_valid && u_jobq.u_parse.i_ready;
  assign parse_job = u_jobq.u_parse.o_job;
  assign parse_seg = u_jobq.u_parse.o_seg;
  assign parse_harq = !parse_job.harq_en ? HARQ_OFF : parse_job.new_data ? HARQ_NEW_DATA : HARQ_RETX;

  always @(posedge clk) begin
    if (rst_n && parse_take) begin
      job_limit[parse_job.job] <= parse_job.iter_limit;
      job_rv[parse_job.job] <= parse_seg.rv;
      job_adaptive[parse_job.job] <= parse_job.adapt_en;
      job_aborted_in_core[parse_job.job] <= 1'b0;
      job_slot_invalid[parse_job.job] <= 1'b0;
      if (u_jobq.u_parse.o_field_err) begin
        error_cover.sample(ERR_DESC_FIELD);
      end else begin
        job_cover.sample(parse_job.bg2, parse_seg.qm, parse_seg.layers, parse_seg.rv, parse_seg.tbs_lbrm != '0,
                         parse_harq, parse_job.adapt_en, parse_job.et_en);
      end
    end
  end

  // code-block tasks
  logic [NCB_W:0] full_ncb;
  logic [NCB_W:0] filler_start;
  logic [NCB_W:0] first_virtual;
  logic [NCB_W+E_W:0] virtual_end;
  logic lbrm_rv3_wrap;
  logic [1:0] smallest;

  // the virtual index skips the filler, so a block wraps once its reads pass Ncb - F
  always_comb begin
    full_ncb = (task_info.job.bg2 ? (NCB_W + 1)'(50) : (NCB_W + 1)'(66)) * (NCB_W + 1)'(task_info.job.zc);
    filler_start = (NCB_W + 1)'(task_info.job.kp) - 2 * (NCB_W + 1)'(task_info.job.zc);
    if ((NCB_W + 1)'(task_info.job.k0) < filler_start) begin
      first_virtual = (NCB_W + 1)'(task_info.job.k0);
    end else if ((NCB_W + 1)'(task_info.job.k0) < filler_start + (NCB_W + 1)'(task_info.job.f)) begin
      first_virtual = filler_start;
    end else begin
      first_virtual = (NCB_W + 1)'(task_info.job.k0) - (NCB_W + 1)'(task_info.job.f);
    end
    virtual_end = (NCB_W + E_W + 1)'(first_virtual) + (NCB_W + E_W + 1)'(task_info.e);
    lbrm_rv3_wrap = job_rv[task_info.job.job] == 2'd3 && (NCB_W + 1)'(task_info.job.ncb) < full_ncb
        && virtual_end > (NCB_W + E_W + 1)'(task_info.job.ncb - task_info.job.f);
    smallest = {task_info.job.bg2, task_info.job.zc == (task_info.job.bg2 ? ZC_W'(7) : ZC_W'(2))};
  end

  always @(posedge clk) begin
    if (rst_n && task_valid && task_ready) begin
      if (task_info.job.desc_err) begin
        if (task_info.first) error_cover.sample(ERR_DESC_SEGMENT);
      end else begin
        block_cover.sample(task_info.job.bg2, task_info.job.ils, task_info.job.c > 1, smallest, lbrm_rv3_wrap);
      end
    end
  end

  // core results
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (done_valid[core] && done_ready[core]) begin
          pack_slot_cover.sample(done[core].lane_slot, done[core].aborted ? SLOT_STOP_ABORT :
                                 done[core].iterations < job_limit[done[core].job] ? SLOT_STOP_EARLY :
                                 SLOT_STOP_LIMIT);
          if (done[core].aborted) begin
            job_aborted_in_core[done[core].job] <= 1'b1;
            if (job_slot_invalid[done[core].job]) abort_invalid_cover.sample(1'b1);
            outcome_cover.sample(STOP_LIMIT_FAIL, job_adaptive[done[core].job], 1'b1);
          end else begin
            outcome_cover.sample(done[core].iterations < job_limit[done[core].job] ? STOP_EARLY_PASS :
                                 done[core].pass ? STOP_LIMIT_PASS : STOP_LIMIT_FAIL,
                                 job_adaptive[done[core].job], 1'b0);
          end
        end
      end
    end
  end

  // block status and errors
  logic tail_error;
  blk_flags_t status_flags;

  assign tail_error = u_csr.g_ring[0].ring_regs.write_tail && u_csr.g_ring[0].ring_regs.tail_bad
      || u_csr.g_ring[1].ring_regs.write_tail && u_csr.g_ring[1].ring_regs.tail_bad
      || u_csr.g_ring[2].ring_regs.write_tail && u_csr.g_ring[2].ring_regs.tail_bad
      || u_csr.g_ring[3].ring_regs.write_tail && u_csr.g_ring[3].ring_regs.tail_bad;

  assign status_flags = blk_flags[status_blk] | (flags_valid && flags_blk == status_blk ? flags : '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int block = 0; block < ROB_SLOTS * PACK_SLOTS; block++) blk_flags[block] <= '0;
    end else begin
      if (flags_valid) begin
        blk_flags[flags_blk] <= blk_flags[flags_blk] | flags;
        if (flags.bus_err) error_cover.sample(ERR_SOFT_READ);
        if (flags.harq_rd_err) error_cover.sample(ERR_HARQ_READ);
      end
      if (status_valid && status_ready) begin
        blk_flags[status_blk] <= '0;
        if (!status.aborted) status_cover.sample(status.pass, status_flags.combined, status_flags.restarted);
      end
      if (desc_rd_err_valid) error_cover.sample(ERR_DESC_READ);
      if (harq_err_valid) error_cover.sample(ERR_HARQ_WRITE);
      if (wr_err_valid) error_cover.sample(ERR_OUT_WRITE);
      if (hwb_done_valid && hwb_done_err) error_cover.sample(ERR_HEAD_WRITE);
      if (tail_error) error_cover.sample(ERR_DOORBELL);
      if (apb_psel && apb_penable && apb_pslverr) error_cover.sample(ERR_APB);
      if (abort_rsp_valid) abort_cover.sample(abort_rsp_found);
    end
  end

  // a retransmission's read allocated while an older write-back of its region is in flight
  always @(posedge clk) begin
    if (rst_n && u_harq.hazards.i_alloc_valid && u_harq.hazards.i_alloc_read && |u_harq.hazards.older_writes) begin
      retx_cover.sample(1'b1);
    end
  end

  // the slot of a job with a block aborted in a core goes INVALID, before or after the core reports
  logic jobend_invalidates;

  assign jobend_invalidates = u_harq.jobend_take && u_harq.job_live_r[u_harq.jobend_head.job]
      && (u_harq.abort_pending_r[u_harq.jobend_head.job] || u_harq.invalid_pending_r[u_harq.jobend_head.job]);

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harq.invalid_take) begin
        job_slot_invalid[u_harq.invalid_job] <= 1'b1;
        if (job_aborted_in_core[u_harq.invalid_job]) abort_invalid_cover.sample(1'b1);
      end
      if (jobend_invalidates) begin
        job_slot_invalid[u_harq.jobend_head.job] <= 1'b1;
        if (job_aborted_in_core[u_harq.jobend_head.job]) abort_invalid_cover.sample(1'b1);
      end
    end
  end

endmodule

bind bt_top tb_cover u_cover (
    .clk(i_clk),
    .rst_n(i_rst_n),
    .apb_psel(i_apb_psel),
    .apb_penable(i_apb_penable),
    .apb_pslverr(o_apb_pslverr),
    .task_valid(task_valid),
    .task_ready(task_ready),
    .task_info(task_info),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done(done),
    .status_valid(status_valid),
    .status_ready(status_ready),
    .status_blk(status_blk),
    .status(status),
    .flags_valid(flags_valid),
    .flags_blk(flags_blk),
    .flags(flags),
    .desc_rd_err_valid(desc_rd_err_valid),
    .wr_err_valid(wr_err_valid),
    .hwb_done_valid(hwb_done_valid),
    .hwb_done_err(hwb_done_err),
    .harq_err_valid(harq_err_valid),
    .abort_rsp_valid(abort_rsp_valid),
    .abort_rsp_found(abort_rsp_found)
);
`default_nettype wire
