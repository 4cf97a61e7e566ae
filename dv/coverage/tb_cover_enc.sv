`default_nettype none
module tb_cover_enc
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic apb_pslverr,

    input logic     job_valid,
    input logic     job_ready,
    input enc_job_t job,

    input logic     pick_valid,
    input job_id_t  pick_job,
    input logic     pick_read,

    input logic     blk_valid,
    input logic     blk_ready,
    input enc_blk_t blk,

    input logic tb_valid,
    input logic tb_ready,
    input logic tb_err,

    input logic                 desc_rd_err_valid,
    input logic                 hwb_done_valid,
    input logic                 hwb_done_err,
    input logic                 out_resp_valid,
    input logic                 out_resp_err,
    input logic [          1:0] out_resp_kind,
    input logic [NUM_RINGS-1:0] tail_err,

    input logic                 hdr_issue_valid,
    input job_id_t              hdr_issue_job,
    input logic [JOB_SLOTS-1:0] aborted,

    input logic [2:0] seg_state,
    input job_id_t    seg_job,
    input logic [1:0] ldpc_state,
    input job_id_t    ldpc_job,
    input logic       rm_running,
    input job_id_t    rm_job,
    input logic       out_open,
    input job_id_t    out_job
);

  localparam int unsigned CRC16_A_MAX = 3824;
  localparam logic [1:0] RESP_DATA = 2'd0;
  localparam logic [1:0] RESP_HEADER = 2'd1;

  job_t info;
  logic take;
  logic good;
  int unsigned full_ncb;
  int unsigned k0_rv3;
  int unsigned g_low;
  int unsigned info_cols;
  int unsigned info_cols_before;

  // jobs as the segmenter takes them
  assign info = job.queued.job;
  assign take = job_valid && job_ready;
  assign good = take && !info.desc_err;

  always_comb begin
    full_ncb  = (info.bg2 ? 50 : 66) * int'(info.zc);
    k0_rv3    = full_ncb == 0 ? 0 : ((info.bg2 ? 43 : 56) * int'(info.ncb) / full_ncb) * int'(info.zc);
    info_cols = info.bg2 ? int'(info.kb) : MAX_INFO_COLS;
    g_low     = (int'(info.r_split) * int'(info.e_lo) + (int'(info.c) - int'(info.r_split)) * int'(job.queued.e_hi)) % 8;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) info_cols_before <= 0;
    else if (good) info_cols_before <= info_cols;
  end

  // job stage at the time of an abort
  logic [JOB_SLOTS-1:0] aborted_before;
  logic [JOB_SLOTS-1:0] abort_rose;
  logic [JOB_SLOTS-1:0] read_issued;
  logic [JOB_SLOTS-1:0] taken;
  logic [JOB_SLOTS-1:0] in_seg;
  logic [JOB_SLOTS-1:0] in_ldpc;
  logic [JOB_SLOTS-1:0] in_rm;
  logic [JOB_SLOTS-1:0] in_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted_before <= '0;
      read_issued <= '0;
      taken <= '0;
    end else begin
      aborted_before <= aborted;
      if (pick_valid && pick_read) read_issued[pick_job] <= 1'b1;
      if (take) begin
        read_issued[info.job] <= 1'b0;
        taken[info.job] <= 1'b1;
      end
      if (hdr_issue_valid) taken[hdr_issue_job] <= 1'b0;
    end
  end

  always_comb begin
    abort_rose = aborted & ~aborted_before;
    in_seg = '0;
    in_ldpc = '0;
    in_rm = '0;
    in_out = '0;
    if (seg_state != '0) in_seg[seg_job] = 1'b1;
    if (ldpc_state != '0) in_ldpc[ldpc_job] = 1'b1;
    if (rm_running) in_rm[rm_job] = 1'b1;
    if (out_open) in_out[out_job] = 1'b1;
  end

  // tail errors as they are raised
  logic [NUM_RINGS-1:0] tail_err_before;

  always_ff @(posedge clk) begin
    if (!rst_n) tail_err_before <= '0;
    else tail_err_before <= tail_err;
  end

  // lifting size of every job, by base graph
  covergroup cg_enc_lifting with function sample (logic graph2, int unsigned size);
    // base graph 2 reaches neither 2 to 6 nor 9 and 13 from a whole number of bytes
    cp_bg1: coverpoint size iff (!graph2) {
      bins zc_2 = {2};
      bins zc_3 = {3};
      bins zc_4 = {4};
      bins zc_5 = {5};
      bins zc_6 = {6};
      bins zc_7 = {7};
      bins zc_8 = {8};
      bins zc_9 = {9};
      bins zc_10 = {10};
      bins zc_11 = {11};
      bins zc_12 = {12};
      bins zc_13 = {13};
      bins zc_14 = {14};
      bins zc_15 = {15};
      bins zc_16 = {16};
      bins zc_18 = {18};
      bins zc_20 = {20};
      bins zc_22 = {22};
      bins zc_24 = {24};
      bins zc_26 = {26};
      bins zc_28 = {28};
      bins zc_30 = {30};
      bins zc_32 = {32};
      bins zc_36 = {36};
      bins zc_40 = {40};
      bins zc_44 = {44};
      bins zc_48 = {48};
      bins zc_52 = {52};
      bins zc_56 = {56};
      bins zc_60 = {60};
      bins zc_64 = {64};
      bins zc_72 = {72};
      bins zc_80 = {80};
      bins zc_88 = {88};
      bins zc_96 = {96};
      bins zc_104 = {104};
      bins zc_112 = {112};
      bins zc_120 = {120};
      bins zc_128 = {128};
      bins zc_144 = {144};
      bins zc_160 = {160};
      bins zc_176 = {176};
      bins zc_192 = {192};
      bins zc_208 = {208};
      bins zc_224 = {224};
      bins zc_240 = {240};
      bins zc_256 = {256};
      bins zc_288 = {288};
      bins zc_320 = {320};
      bins zc_352 = {352};
      bins zc_384 = {384};
    }
    cp_bg2: coverpoint size iff (graph2) {
      bins zc_7 = {7};
      bins zc_8 = {8};
      bins zc_10 = {10};
      bins zc_11 = {11};
      bins zc_12 = {12};
      bins zc_14 = {14};
      bins zc_15 = {15};
      bins zc_16 = {16};
      bins zc_18 = {18};
      bins zc_20 = {20};
      bins zc_22 = {22};
      bins zc_24 = {24};
      bins zc_26 = {26};
      bins zc_28 = {28};
      bins zc_30 = {30};
      bins zc_32 = {32};
      bins zc_36 = {36};
      bins zc_40 = {40};
      bins zc_44 = {44};
      bins zc_48 = {48};
      bins zc_52 = {52};
      bins zc_56 = {56};
      bins zc_60 = {60};
      bins zc_64 = {64};
      bins zc_72 = {72};
      bins zc_80 = {80};
      bins zc_88 = {88};
      bins zc_96 = {96};
      bins zc_104 = {104};
      bins zc_112 = {112};
      bins zc_120 = {120};
      bins zc_128 = {128};
      bins zc_144 = {144};
      bins zc_160 = {160};
      bins zc_176 = {176};
      bins zc_192 = {192};
      bins zc_208 = {208};
      bins zc_224 = {224};
      bins zc_240 = {240};
      bins zc_256 = {256};
      bins zc_288 = {288};
      bins zc_320 = {320};
      bins zc_352 = {352};
      bins zc_384 = {384};
    }
  endgroup

  cg_enc_lifting lifting_cover = new;

  always @(posedge clk) begin
    if (rst_n && good) lifting_cover.sample(info.bg2, int'(info.zc));
  end

  // segmentation
  cov_enc_bg1_one_block :
  cover property (@(posedge clk) disable iff (!rst_n) good && !info.bg2 && info.c == 1);
  cov_enc_bg1_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) good && !info.bg2 && info.c > 1);
  cov_enc_bg2_one_block :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.bg2 && info.c == 1);
  cov_enc_bg2_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.bg2 && info.c > 1);
  cov_enc_crc16_largest :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.crc16 && 32'(info.a) > CRC16_A_MAX - 8);
  cov_enc_crc24a_smallest :
  cover property (@(posedge clk) disable iff (!rst_n) good && !info.crc16 && 32'(info.a) <= CRC16_A_MAX + 8);
  cov_enc_bg2_kb6 :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.bg2 && info.kb == 6);
  cov_enc_bg2_kb8 :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.bg2 && info.kb == 8);
  cov_enc_bg2_kb9 :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.bg2 && info.kb == 9);
  cov_enc_bg2_kb10 :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.bg2 && info.kb == 10);
  cov_enc_bg2_short_after_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      good && info.bg2 && info.kb < 10 && info_cols_before > info_cols);

  // rate matching
  cov_enc_rv3_wrap_filler :
  cover property (@(posedge clk) disable iff (!rst_n)
      good && int'(info.k0) == k0_rv3 && info.f != 0
      && int'(job.queued.e_hi) > int'(info.ncb) - int'(info.k0) + int'(info.kp) - 2 * int'(info.zc));
  cov_enc_repetition :
  cover property (@(posedge clk) disable iff (!rst_n)
      good && int'(job.queued.e_hi) > int'(info.ncb) - int'(info.f));
  cov_enc_limited_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) good && int'(info.ncb) < full_ncb);
  cov_enc_qm6 :
  cover property (@(posedge clk) disable iff (!rst_n) good && info.qm == 6);
  cov_enc_e_not_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) blk_valid && blk_ready && !blk.drop && blk.e[2:0] != 0);
  cov_enc_g_not_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) good && g_low != 0);

  // aborts by the stage that holds the job
  cov_enc_abort_queued :
  cover property (@(posedge clk) disable iff (!rst_n) |(abort_rose & read_issued & ~taken));
  cov_enc_abort_seg :
  cover property (@(posedge clk) disable iff (!rst_n) |(abort_rose & in_seg));
  cov_enc_abort_ldpc :
  cover property (@(posedge clk) disable iff (!rst_n) |(abort_rose & in_ldpc));
  cov_enc_abort_rm :
  cover property (@(posedge clk) disable iff (!rst_n) |(abort_rose & in_rm));
  cov_enc_abort_out :
  cover property (@(posedge clk) disable iff (!rst_n) |(abort_rose & in_out));

  // errors
  cov_enc_err_desc_field :
  cover property (@(posedge clk) disable iff (!rst_n) take && info.desc_err);
  cov_enc_err_desc_read :
  cover property (@(posedge clk) disable iff (!rst_n) desc_rd_err_valid);
  cov_enc_err_tb_read :
  cover property (@(posedge clk) disable iff (!rst_n) tb_valid && tb_ready && tb_err);
  cov_enc_err_out_write :
  cover property (@(posedge clk) disable iff (!rst_n) out_resp_valid && out_resp_err && out_resp_kind == RESP_DATA);
  cov_enc_err_header_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_resp_valid && out_resp_err && out_resp_kind == RESP_HEADER);
  cov_enc_err_head_write :
  cover property (@(posedge clk) disable iff (!rst_n) hwb_done_valid && hwb_done_err);
  cov_enc_err_doorbell :
  cover property (@(posedge clk) disable iff (!rst_n) |(tail_err & ~tail_err_before));
  cov_enc_err_apb :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr);

endmodule

bind bt_enc_top tb_cover_enc u_cover_enc (
    .clk(i_clk),
    .rst_n(i_rst_n),
    .apb_pslverr(o_apb_pslverr),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .pick_valid(u_jobq.u_emit.i_pick_valid),
    .pick_job(u_jobq.u_emit.i_pick.job.job),
    .pick_read(u_jobq.u_emit.read),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk(blk),
    .tb_valid(tb_valid),
    .tb_ready(tb_ready),
    .tb_err(tb_err),
    .desc_rd_err_valid(desc_rd_err_valid),
    .hwb_done_valid(hwb_done_valid),
    .hwb_done_err(hwb_done_err),
    .out_resp_valid(u_out.resp_valid),
    .out_resp_err(u_out.resp_err),
    .out_resp_kind(u_out.resp_tag.kind),
    .tail_err({
      u_csr.g_ring[3].ring_regs.tail_err_r,
      u_csr.g_ring[2].ring_regs.tail_err_r,
      u_csr.g_ring[1].ring_regs.tail_err_r,
      u_csr.g_ring[0].ring_regs.tail_err_r
    }),
    .hdr_issue_valid(hdr_issue_valid),
    .hdr_issue_job(hdr_issue_job),
    .aborted(aborted),
    .seg_state(u_seg.state_r),
    .seg_job(u_seg.job_r.queued.job.job),
    .ldpc_state(u_ldpc.state_r),
    .ldpc_job(u_ldpc.rec_r.job.job),
    .rm_running(u_rm.running_r),
    .rm_job(u_rm.blk_r.job.job),
    .out_open(u_out.job_open_r),
    .out_job(u_out.job_r)
);
`default_nettype wire
