`default_nettype none
module bt_out
  import bt_pkg::*;
  import bt_out_pkg::*;
#(
    parameter  int unsigned SLOTS  = ROB_SLOTS,
    parameter  int unsigned PACK   = PACK_SLOTS,
    localparam int unsigned BLOCKS = SLOTS * PACK
) (
    input logic i_clk,
    input logic i_rst_n,

    // dispatched blocks; skip marks a block that is complete on arrival
    input  logic i_blk_valid,
    output logic o_blk_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the drain keeps only the fields it needs
    input  blk_t i_blk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic i_blk_skip,

    // hard bits
    input  logic      [NUM_CORES-1:0]             i_rob_valid,
    output logic      [NUM_CORES-1:0]             o_rob_ready,
    input  rob_t      [NUM_CORES-1:0]             i_rob_slot,
    input  logic      [NUM_CORES-1:0][ROBW_W-1:0] i_rob_word,
    input  rob_word_t [NUM_CORES-1:0]             i_rob_data,

    // block status from dispatch, flags and generation from the HARQ unit
    input  logic       i_status_valid,
    output logic       o_status_ready,
    input  blkid_t     i_status_blk,
    input  cb_status_t i_status,
    input  logic       i_flags_valid,
    input  blkid_t     i_flags_blk,
    input  blk_flags_t i_flags,
    input  logic       i_gen_valid,
    input  job_id_t    i_gen_job,
    input  gen_t       i_gen,

    input logic    i_abort_valid,
    input job_id_t i_abort_job,
    input logic    i_abort_lookup,

    // pack sizes from dispatch, before or after the pack's blocks
    input  logic        i_close_valid,
    output logic        o_close_ready,
    input  pack_close_t i_close,

    // a reorder slot returns once every block of its pack is drained
    output logic o_rob_free_valid,

    // completion
    output logic      o_job_done_valid,
    output job_done_t o_job_done,
    output logic      o_job_free_valid,
    output job_id_t   o_job_free_id,
    output logic      o_jobend_valid,
    output job_id_t   o_jobend_job,
    output logic      o_jobend_pass,
    output logic      o_hdr_issue_valid,
    output job_id_t   o_hdr_issue_job,

    // ring head writes
    input  logic         i_hwb_valid,
    output logic         o_hwb_ready,
    input  addr_t        i_hwb_addr,
    input  logic  [31:0] i_hwb_data,
    output logic         o_hwb_done_valid,
    output logic         o_hwb_done_err,

    output logic  o_wr_err_valid,
    output ring_t o_wr_err_ring,

    // system write port
    output logic  [  SYS_ID_W-1:0] o_sys_awid,
    output addr_t                  o_sys_awaddr,
    output logic  [           7:0] o_sys_awlen,
    output logic  [           2:0] o_sys_awsize,
    output logic  [           1:0] o_sys_awburst,
    output logic                   o_sys_awvalid,
    input  logic                   i_sys_awready,
    output logic  [SYS_DATA_W-1:0] o_sys_wdata,
    output logic  [SYS_STRB_W-1:0] o_sys_wstrb,
    output logic                   o_sys_wlast,
    output logic                   o_sys_wvalid,
    input  logic                   i_sys_wready,
    input  logic  [  SYS_ID_W-1:0] i_sys_bid,
    input  logic  [           1:0] i_sys_bresp,
    input  logic                   i_sys_bvalid,
    output logic                   o_sys_bready
);

  out_blk_t blk_in;
  out_blk_t blk_head;
  logic blk_head_valid;
  logic abort_lookup_r;
  logic hdr_hold;
  logic blk_pop;
  logic blk_accept;
  logic [$clog2(BLOCKS+1)-1:0] blk_count;
  blkid_t head_blk;
  blkid_t alloc_blk;

  logic head_done;
  cb_status_t head_status;
  blk_flags_t head_flags;
  logic release_valid;

  logic rd_en;
  rob_t rd_slot;
  logic [ROBW_W-1:0] rd_word;
  rob_word_t rd_data;

  logic [JOB_SLOTS-1:0] abort_mask;
  logic [SPACE_W-1:0] space;
  logic beat_valid;
  beat_t beat;
  logic job_start_valid;
  job_id_t job_start_job;
  logic rec_valid;
  job_rec_t rec;
  logic crc_valid;
  logic crc_ok;

  logic burst_valid;
  logic burst_ready;
  burst_t burst;
  logic wbeat_valid;
  logic wbeat_ready;
  wbeat_t wbeat;

  logic hdr_valid;
  logic hdr_ready;
  addr_t hdr_addr;
  logic [SYS_DATA_W-1:0] hdr_data;
  job_id_t hdr_job;
  ring_t hdr_ring;

  logic resp_valid;
  wr_tag_t resp_tag;
  logic resp_err;

  // block queue in dispatch order
  always_comb begin
    blk_in.rob = i_blk.rob;
    blk_in.lane_slot = i_blk.pack.lane_slot;
    blk_in.slots_log = i_blk.pack.slots_log;
    blk_in.job = i_blk.task_info.job.job;
    blk_in.r = i_blk.task_info.r;
    blk_in.c = i_blk.task_info.job.c;
    blk_in.first = i_blk.task_info.first;
    blk_in.last = i_blk.task_info.last;
    blk_in.skip = i_blk_skip;
    blk_in.desc_err = i_blk.task_info.job.desc_err;
    blk_in.harq_en = i_blk.task_info.job.harq_en;
    blk_in.a = i_blk.task_info.job.a;
    blk_in.kp = i_blk.task_info.job.kp;
    blk_in.out_addr = i_blk.task_info.job.out_addr;
    blk_in.status_addr = i_blk.task_info.job.status_addr;
    blk_in.tag = i_blk.task_info.job.tag;
    blk_in.ring = i_blk.task_info.job.ring;
    blk_in.ring_index = i_blk.task_info.job.ring_index;
    blk_in.slot = i_blk.task_info.job.slot;
  end

  assign blk_accept = i_blk_valid && o_blk_ready;

  // blocks in flight, at most one pack of PACK blocks in each reorder slot
  if (BLOCKS > FLOP_BLOCKS) begin : g_ram_queue
    bt_fifo_ram #(
        .WIDTH($bits(out_blk_t)),
        .DEPTH(BLOCKS)
    ) blk_fifo (
        .i_clk,
        .i_rst_n,
        .i_valid(i_blk_valid),
        .o_ready(o_blk_ready),
        .i_data (blk_in),
        .o_valid(blk_head_valid),
        .i_ready(blk_pop),
        .o_data (blk_head),
        .o_count(blk_count)
    );
  end else begin : g_flop_queue
    bt_fifo #(
        .WIDTH($bits(out_blk_t)),
        .DEPTH(BLOCKS)
    ) blk_fifo (
        .i_clk,
        .i_rst_n,
        .i_valid(i_blk_valid),
        .o_ready(o_blk_ready),
        .i_data (blk_in),
        .o_valid(blk_head_valid),
        .i_ready(blk_pop),
        .o_data (blk_head),
        .o_count(blk_count)
    );
  end

  assign alloc_blk.rob = i_blk.rob;
  assign alloc_blk.lane_slot = i_blk.pack.lane_slot;
  assign head_blk.rob = blk_head.rob;
  assign head_blk.lane_slot = blk_head.lane_slot;

  bt_out_rob #(
      .SLOTS(SLOTS),
      .PACK (PACK)
  ) rob (
      .i_clk,
      .i_rst_n,
      .i_rob_valid,
      .o_rob_ready,
      .i_rob_slot,
      .i_rob_word,
      .i_rob_data,
      .i_rd_en(rd_en),
      .i_rd_slot(rd_slot),
      .i_rd_word(rd_word),
      .o_rd_data(rd_data),
      .i_alloc_valid(blk_accept),
      .i_alloc_blk(alloc_blk),
      .i_status_valid,
      .i_status_blk,
      .i_status,
      .i_flags_valid,
      .i_flags_blk,
      .i_flags,
      .i_release_valid(release_valid),
      .i_release_blk(head_blk),
      .i_close_valid,
      .i_close,
      .i_drained_valid(blk_pop),
      .i_drained_rob(blk_head.rob),
      .o_free_valid(o_rob_free_valid),
      .i_head_blk(head_blk),
      .o_head_done(head_done),
      .o_head_status(head_status),
      .o_head_flags(head_flags)
  );

  assign o_status_ready = 1'b1;
  assign o_close_ready  = 1'b1;

  bt_out_drain drain (
      .i_clk,
      .i_rst_n,
      .i_blk_valid(blk_head_valid),
      .o_blk_pop(blk_pop),
      .i_blk(blk_head),
      .i_head_done(head_done),
      .i_head_status(head_status),
      .i_head_flags(head_flags),
      .o_release_valid(release_valid),
      .i_abort_mask(abort_mask),
      .o_rd_en(rd_en),
      .o_rd_slot(rd_slot),
      .o_rd_word(rd_word),
      .i_rd_data(rd_data),
      .i_space(space),
      .o_beat_valid(beat_valid),
      .o_beat(beat),
      .o_job_start_valid(job_start_valid),
      .o_job_start_job(job_start_job),
      .o_rec_valid(rec_valid),
      .o_rec(rec),
      .o_crc_valid(crc_valid),
      .o_crc_ok(crc_ok)
  );

  bt_out_burst burst_former (
      .i_clk,
      .i_rst_n,
      .i_beat_valid(beat_valid),
      .i_beat(beat),
      .o_space(space),
      .o_burst_valid(burst_valid),
      .i_burst_ready(burst_ready),
      .o_burst(burst),
      .o_wbeat_valid(wbeat_valid),
      .i_wbeat_ready(wbeat_ready),
      .o_wbeat(wbeat)
  );

  bt_out_hdr hdr (
      .i_clk,
      .i_rst_n,
      .i_job_start_valid(job_start_valid),
      .i_job_start_job(job_start_job),
      .i_rec_valid(rec_valid),
      .i_rec(rec),
      .i_crc_valid(crc_valid),
      .i_crc_ok(crc_ok),
      .i_job_new_valid(blk_accept && i_blk.task_info.first),
      .i_job_new_job(i_blk.task_info.job.job),
      .i_gen_valid,
      .i_gen_job,
      .i_gen,
      .i_abort_valid,
      .i_abort_job,
      .o_abort_mask(abort_mask),
      .i_resp_valid(resp_valid),
      .i_resp_tag(resp_tag),
      .i_resp_err(resp_err),
      .o_hdr_valid(hdr_valid),
      .i_hdr_ready(hdr_ready),
      .o_hdr_addr(hdr_addr),
      .o_hdr_data(hdr_data),
      .o_hdr_job(hdr_job),
      .o_hdr_ring(hdr_ring),
      .o_job_done_valid,
      .o_job_done,
      .o_job_free_valid,
      .o_job_free_id,
      .o_jobend_valid,
      .o_jobend_job,
      .o_jobend_pass
  );

  bt_out_wr wr (
      .i_clk,
      .i_rst_n,
      .i_burst_valid(burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst(burst),
      .i_wbeat_valid(wbeat_valid),
      .o_wbeat_ready(wbeat_ready),
      .i_wbeat(wbeat),
      .i_hdr_valid(hdr_valid),
      .i_hdr_hold(hdr_hold),
      .o_hdr_ready(hdr_ready),
      .i_hdr_addr(hdr_addr),
      .i_hdr_data(hdr_data),
      .i_hdr_job(hdr_job),
      .i_hdr_ring(hdr_ring),
      .i_hwb_valid,
      .o_hwb_ready,
      .i_hwb_addr,
      .i_hwb_data,
      .o_resp_valid(resp_valid),
      .o_resp_tag(resp_tag),
      .o_resp_err(resp_err),
      .o_sys_awid,
      .o_sys_awaddr,
      .o_sys_awlen,
      .o_sys_awsize,
      .o_sys_awburst,
      .o_sys_awvalid,
      .i_sys_awready,
      .o_sys_wdata,
      .o_sys_wstrb,
      .o_sys_wlast,
      .o_sys_wvalid,
      .i_sys_wready,
      .i_sys_bid,
      .i_sys_bresp,
      .i_sys_bvalid,
      .o_sys_bready
  );

  // No header is issued in the cycle of an abort lookup or the next, when the broadcast
  // arrives, because the lookup no longer sees headers issued in those two cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_lookup_r <= 1'b0;
    end else begin
      abort_lookup_r <= i_abort_lookup;
    end
  end

  assign hdr_hold = i_abort_lookup || abort_lookup_r;

  // the header image is fixed here, so the job is complete for an abort from this cycle on
  assign o_hdr_issue_valid = hdr_valid && hdr_ready;
  assign o_hdr_issue_job = hdr_job;

  // response routing
  assign o_hwb_done_valid = resp_valid && resp_tag.kind == WR_HEAD;
  assign o_hwb_done_err = resp_err;
  assign o_wr_err_valid = resp_valid && resp_err && resp_tag.kind != WR_HEAD;
  assign o_wr_err_ring = resp_tag.ring;

`ifndef SYNTHESIS
  a_blk_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |-> o_blk_ready);
  a_blk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(blk_count) <= BLOCKS);
  a_head_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk_pop |=> !blk_head_valid
      || (blk_head.rob == $past(
      blk_head.rob
  ) && blk_head.lane_slot == $past(
      blk_head.lane_slot
  ) + 1'b1) || (32'(blk_head.rob) == (32'($past(
      blk_head.rob
  )) + 1) % SLOTS && blk_head.lane_slot == '0));
  a_pack_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_blk_valid |-> i_blk.pack.first == (i_blk.pack.lane_slot == '0)
      && 32'(i_blk.pack.lane_slot) < (1 << i_blk.pack.slots_log));
  a_status_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status_ready);
  a_close_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close_ready);
`endif

endmodule
`default_nettype wire
