`default_nettype none
module tb_harq
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  blk_valid,
    output logic                  blk_ready,
    input  logic [     ROB_W-1:0] blk_rob,
    input  logic [    PACK_W-1:0] blk_lane_slot,
    input  logic [PACK_LOG_W-1:0] blk_slots_log,
    input  logic [    CORE_W-1:0] blk_core,
    input  logic                  blk_buffer,
    input  logic [     JOB_W-1:0] blk_job,
    input  logic [    SLOT_W-1:0] blk_slot,
    input  logic [      CB_W-1:0] blk_r,
    input  logic [      CB_W-1:0] blk_c,
    input  logic                  blk_first,
    input  logic                  blk_harq_en,
    input  logic                  blk_new_data,
    input  logic                  blk_bg2,
    input  logic [     NCB_W-1:0] blk_ncb,
    input  logic [       K_W-1:0] blk_kp,
    input  logic [      ZC_W-1:0] blk_zc,
    input  logic [   HBEAT_W-1:0] blk_beats,
    input  logic [   HBEAT_W-1:0] blk_groups,
    input  logic [           1:0] blk_fmt,
    input  logic [   SCALE_W-1:0] blk_scale,
    input  logic [    ADDR_W-1:0] blk_harq_addr,

    input  logic                          sum_valid,
    output logic                          sum_ready,
    input  logic [POS_PER_BEAT*ACC_W-1:0] sum,
    input  logic                          sum_last,
    input  logic                          sum_err,

    output logic                   fill_valid,
    output logic [     CORE_W-1:0] fill_core,
    input  logic                   fill_ready,
    output logic [HARQ_DATA_W-1:0] fill_data,
    output logic                   fill_last,

    output logic               flags_valid,
    output logic [BLKID_W-1:0] flags_blk,
    output logic [        3:0] flags,

    output logic             gen_valid,
    output logic [JOB_W-1:0] gen_job,
    output logic [GEN_W-1:0] gen,

    input  logic               wb_valid,
    output logic               wb_ready,
    input  logic [BLKID_W-1:0] wb_blk,
    input  logic [ CORE_W-1:0] wb_core,
    input  logic               wb_buffer,
    input  logic               wb_cancel,
    input  logic               wb_aborted,

    output logic [            NUM_CORES-1:0] wbrd_start_valid,
    input  logic [            NUM_CORES-1:0] wbrd_start_ready,
    output logic                             wbrd_start_buffer,
    output logic [              HBEAT_W-1:0] wbrd_start_beats,
    output logic [               PACK_W-1:0] wbrd_start_slot,
    output logic [           PACK_LOG_W-1:0] wbrd_start_slots_log,
    input  logic [            NUM_CORES-1:0] wbrd_valid,
    output logic [            NUM_CORES-1:0] wbrd_ready,
    input  logic [NUM_CORES*HARQ_DATA_W-1:0] wbrd_data,
    input  logic [            NUM_CORES-1:0] wbrd_last,

    output logic              release_valid,
    output logic [CORE_W-1:0] release_core,
    output logic              release_buffer,

    input logic             jobend_valid,
    input logic [JOB_W-1:0] jobend_job,
    input logic             jobend_pass,
    input logic             abort_valid,
    input logic [JOB_W-1:0] abort_job,

    input  logic [SLOT_W-1:0] slot_sel,
    output logic [       1:0] slot_state,
    output logic [ GEN_W-1:0] slot_gen,
    output logic              slot_rec_valid,
    output logic [  CB_W-1:0] slot_rec_c,
    output logic [ NCB_W-1:0] slot_rec_ncb,
    output logic [       1:0] slot_rec_fmt,
    output logic [SCALE_W-1:0] slot_rec_scale,
    input  logic              slot_clear,
    input  logic [SLOT_W-1:0] slot_clear_slot,
    output logic              slot_clear_done,
    output logic              wr_err_valid,
    output logic [SLOT_W-1:0] wr_err_slot,

    output logic [  HARQ_ID_W-1:0] harq_arid,
    output logic [     ADDR_W-1:0] harq_araddr,
    output logic [            7:0] harq_arlen,
    output logic [            2:0] harq_arsize,
    output logic [            1:0] harq_arburst,
    output logic                   harq_arvalid,
    input  logic                   harq_arready,
    input  logic [  HARQ_ID_W-1:0] harq_rid,
    input  logic [HARQ_DATA_W-1:0] harq_rdata,
    input  logic [            1:0] harq_rresp,
    input  logic                   harq_rlast,
    input  logic                   harq_rvalid,
    output logic                   harq_rready,
    output logic [  HARQ_ID_W-1:0] harq_awid,
    output logic [     ADDR_W-1:0] harq_awaddr,
    output logic [            7:0] harq_awlen,
    output logic [            2:0] harq_awsize,
    output logic [            1:0] harq_awburst,
    output logic                   harq_awvalid,
    input  logic                   harq_awready,
    output logic [HARQ_DATA_W-1:0] harq_wdata,
    output logic [HARQ_STRB_W-1:0] harq_wstrb,
    output logic                   harq_wlast,
    output logic                   harq_wvalid,
    input  logic                   harq_wready,
    input  logic [  HARQ_ID_W-1:0] harq_bid,
    input  logic [            1:0] harq_bresp,
    input  logic                   harq_bvalid,
    output logic                   harq_bready
);

  blk_t blk;
  blk_flags_t flags_bits;
  slot_state_e state;
  pos_beat_t fill_beat;
  harq_fmt_e rec_fmt;

  // the design stays in reset until the bench has driven the first edge
  logic started = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  always_comb begin
    blk = '0;
    blk.rob = blk_rob;
    blk.pack.lane_slot = blk_lane_slot;
    blk.pack.slots_log = blk_slots_log;
    blk.pack.first = blk_lane_slot == '0;
    blk.core = blk_core;
    blk.buffer = blk_buffer;
    blk.harq_read = blk_harq_en && !blk_new_data;
    blk.task_info.r = blk_r;
    blk.task_info.first = blk_first;
    blk.task_info.last = blk_r == blk_c - 1'b1;
    blk.task_info.harq_addr = blk_harq_addr;
    blk.task_info.job.job = blk_job;
    blk.task_info.job.slot = blk_slot;
    blk.task_info.job.c = blk_c;
    blk.task_info.job.harq_en = blk_harq_en;
    blk.task_info.job.new_data = blk_new_data;
    blk.task_info.job.bg2 = blk_bg2;
    blk.task_info.job.ncb = blk_ncb;
    blk.task_info.job.kp = blk_kp;
    blk.task_info.job.zc = blk_zc;
    blk.task_info.job.harq_beats = blk_beats;
    blk.task_info.job.harq_groups = blk_groups;
    blk.task_info.job.harq_fmt = harq_fmt_e'(blk_fmt);
    blk.task_info.job.harq_scale = blk_scale;
  end

  assign flags = {
    flags_bits.bus_err, flags_bits.harq_rd_err, flags_bits.combined, flags_bits.restarted
  };
  assign slot_state = state;
  assign fill_data = fill_beat;
  assign slot_rec_fmt = rec_fmt;

  bt_harq dut (
      .i_clk                 (clk),
      .i_rst_n               (dut_rst_n),
      .i_blk_valid           (blk_valid),
      .o_blk_ready           (blk_ready),
      .i_blk                 (blk),
      .i_sum_valid           (sum_valid),
      .o_sum_ready           (sum_ready),
      .i_sum                 (sum),
      .i_sum_last            (sum_last),
      .i_sum_err             (sum_err),
      .o_fill_valid          (fill_valid),
      .o_fill_core           (fill_core),
      .i_fill_ready          (fill_ready),
      .o_fill_data           (fill_beat),
      .o_fill_last           (fill_last),
      .o_flags_valid         (flags_valid),
      .o_flags_blk           (flags_blk),
      .o_flags               (flags_bits),
      .o_gen_valid           (gen_valid),
      .o_gen_job             (gen_job),
      .o_gen                 (gen),
      .i_wb_valid            (wb_valid),
      .o_wb_ready            (wb_ready),
      .i_wb_blk              (wb_blk),
      .i_wb_core             (wb_core),
      .i_wb_buffer           (wb_buffer),
      .i_wb_cancel           (wb_cancel),
      .i_wb_aborted          (wb_aborted),
      .o_wbrd_start_valid    (wbrd_start_valid),
      .i_wbrd_start_ready    (wbrd_start_ready),
      .o_wbrd_start_buffer   (wbrd_start_buffer),
      .o_wbrd_start_beats    (wbrd_start_beats),
      .o_wbrd_start_slot     (wbrd_start_slot),
      .o_wbrd_start_slots_log(wbrd_start_slots_log),
      .i_wbrd_valid          (wbrd_valid),
      .o_wbrd_ready          (wbrd_ready),
      .i_wbrd_data           (wbrd_data),
      .i_wbrd_last           (wbrd_last),
      .o_release_valid       (release_valid),
      .o_release_core        (release_core),
      .o_release_buffer      (release_buffer),
      .i_jobend_valid        (jobend_valid),
      .i_jobend_job          (jobend_job),
      .i_jobend_pass         (jobend_pass),
      .i_abort_valid         (abort_valid),
      .i_abort_job           (abort_job),
      .i_abort_mask          ('0),
      .i_slot_sel            (slot_sel),
      .o_slot_state          (state),
      .o_slot_gen            (slot_gen),
      .o_slot_rec_valid      (slot_rec_valid),
      .o_slot_rec_c          (slot_rec_c),
      .o_slot_rec_ncb        (slot_rec_ncb),
      .o_slot_rec_fmt        (rec_fmt),
      .o_slot_rec_scale      (slot_rec_scale),
      .i_slot_clear          (slot_clear),
      .i_slot_clear_slot     (slot_clear_slot),
      .o_slot_clear_done     (slot_clear_done),
      .o_harq_wr_err_valid   (wr_err_valid),
      .o_harq_wr_err_slot    (wr_err_slot),
      .o_harq_arid           (harq_arid),
      .o_harq_araddr         (harq_araddr),
      .o_harq_arlen          (harq_arlen),
      .o_harq_arsize         (harq_arsize),
      .o_harq_arburst        (harq_arburst),
      .o_harq_arvalid        (harq_arvalid),
      .i_harq_arready        (harq_arready),
      .i_harq_rid            (harq_rid),
      .i_harq_rdata          (harq_rdata),
      .i_harq_rresp          (harq_rresp),
      .i_harq_rlast          (harq_rlast),
      .i_harq_rvalid         (harq_rvalid),
      .o_harq_rready         (harq_rready),
      .o_harq_awid           (harq_awid),
      .o_harq_awaddr         (harq_awaddr),
      .o_harq_awlen          (harq_awlen),
      .o_harq_awsize         (harq_awsize),
      .o_harq_awburst        (harq_awburst),
      .o_harq_awvalid        (harq_awvalid),
      .i_harq_awready        (harq_awready),
      .o_harq_wdata          (harq_wdata),
      .o_harq_wstrb          (harq_wstrb),
      .o_harq_wlast          (harq_wlast),
      .o_harq_wvalid         (harq_wvalid),
      .i_harq_wready         (harq_wready),
      .i_harq_bid            (harq_bid),
      .i_harq_bresp          (harq_bresp),
      .i_harq_bvalid         (harq_bvalid),
      .o_harq_bready         (harq_bready)
  );

  // storage formats: each format and scale that a block reads, the failed beat beside a
  // straddling position of a 6-bit unit, and the restarts on a format or scale change
  typedef enum logic [1:0] {
    STRADDLE_85_FIRST,
    STRADDLE_85_SECOND,
    STRADDLE_170_FIRST,
    STRADDLE_170_SECOND
  } straddle_e;

  covergroup cg_harq_store with function sample (logic [1:0] fmt, logic [SCALE_W-1:0] scale);
    cp_store: coverpoint {fmt, scale} {
      bins fmt8 = {{2'd0, 3'd0}};
      bins fmt6[] = {[{2'd1, 3'd0} : {2'd1, 3'd4}]};
      bins fmt4[] = {[{2'd2, 3'd0} : {2'd2, 3'd4}]};
    }
  endgroup

  covergroup cg_harq_straddle with function sample (straddle_e failed);
    cp_failed: coverpoint failed;
  endgroup

  covergroup cg_harq_restart with function sample (logic fmt_change, logic scale_change);
    cp_fmt: coverpoint fmt_change {bins changed = {1'b1};}
    cp_scale: coverpoint scale_change {bins changed = {1'b1};}
  endgroup

  cg_harq_store store_cover = new;
  cg_harq_straddle straddle_cover = new;
  cg_harq_restart restart_cover = new;

  always @(posedge clk) begin
    if (dut_rst_n && dut.unpack.fire) begin
      if (dut.unpack.first_r) store_cover.sample(dut.unpack.cmd.fmt, dut.unpack.cmd.scale);
      if (dut.unpack.need_two && dut.unpack.window_r[0].err != dut.unpack.window_r[1].err) begin
        straddle_cover.sample(straddle_e'({dut.unpack.phase_r == 2'd2, dut.unpack.window_r[1].err}));
      end
    end
    if (dut_rst_n && dut.slots.s1_valid_r && dut.slots.s1_op_r.kind == bt_harq_pkg::OP_DECIDE
        && !dut.slots.s1_op_r.new_data && dut.slots.current.info.rec_valid
        && dut.slots.current.info.state != SLOT_INVALID
        && dut.slots.current.info.rec_c == dut.slots.s1_op_r.c
        && dut.slots.current.info.rec_ncb == dut.slots.s1_op_r.ncb) begin
      restart_cover.sample(dut.slots.current.info.rec_fmt != dut.slots.s1_op_r.fmt,
                           dut.slots.current.info.rec_scale != dut.slots.s1_op_r.scale);
    end
  end

endmodule
`default_nettype wire
