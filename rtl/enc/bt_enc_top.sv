`default_nettype none
module bt_enc_top
  import bt_pkg::*;
  import bt_jobq_pkg::*;
  import bt_ingest_pkg::COUNT_W;
  import bt_enc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,
    output logic [  SYS_ID_W-1:0] o_sys_arid,
    output logic [    ADDR_W-1:0] o_sys_araddr,
    output logic [           7:0] o_sys_arlen,
    output logic [           2:0] o_sys_arsize,
    output logic [           1:0] o_sys_arburst,
    output logic                  o_sys_arvalid,
    input  logic                  i_sys_arready,
    input  logic [  SYS_ID_W-1:0] i_sys_rid,
    input  logic [SYS_DATA_W-1:0] i_sys_rdata,
    input  logic [           1:0] i_sys_rresp,
    input  logic                  i_sys_rlast,
    input  logic                  i_sys_rvalid,
    output logic                  o_sys_rready,
    output logic [  SYS_ID_W-1:0] o_sys_awid,
    output logic [    ADDR_W-1:0] o_sys_awaddr,
    output logic [           7:0] o_sys_awlen,
    output logic [           2:0] o_sys_awsize,
    output logic [           1:0] o_sys_awburst,
    output logic                  o_sys_awvalid,
    input  logic                  i_sys_awready,
    output logic [SYS_DATA_W-1:0] o_sys_wdata,
    output logic [SYS_STRB_W-1:0] o_sys_wstrb,
    output logic                  o_sys_wlast,
    output logic                  o_sys_wvalid,
    input  logic                  i_sys_wready,
    input  logic [  SYS_ID_W-1:0] i_sys_bid,
    input  logic [           1:0] i_sys_bresp,
    input  logic                  i_sys_bvalid,
    output logic                  o_sys_bready,
    output logic                  o_irq
);

  localparam int unsigned BLK_W = $bits(enc_blk_t);

  // ports held quiet in reset
  logic                                        apb_pready_unit;
  logic                                        sys_arvalid_unit;
  logic                                        sys_rready_unit;
  logic                                        sys_awvalid_unit;
  logic                                        sys_wvalid_unit;
  logic                                        sys_bready_unit;

  // registers to job queue
  logic                                        enable;
  logic    [         31:0]                     age_limit;
  logic    [NUM_RINGS-1:0]                     ring_enable;
  logic    [NUM_RINGS-1:0]                     ring_restart;
  addr_t   [NUM_RINGS-1:0]                     ring_base;
  logic    [NUM_RINGS-1:0][RIDX_W-1:0]         ring_size;
  logic    [NUM_RINGS-1:0][RIDX_W-1:0]         ring_tail;
  logic    [NUM_RINGS-1:0]                     ring_halted;
  logic                                        desc_rd_err_valid;
  ring_t                                       desc_rd_err_ring;
  logic                                        jobq_idle;

  // abort
  logic                                        abort_req_valid;
  ring_t                                       abort_req_ring;
  logic    [   RIDX_W-1:0]                     abort_req_index;
  logic                                        abort_rsp_valid;
  logic                                        abort_rsp_found;
  logic    [JOB_SLOTS-1:0]                     aborted;

  // descriptor reads
  logic                                        desc_req_valid;
  logic                                        desc_req_ready;
  addr_t                                       desc_req_addr;
  logic                                        desc_rsp_valid;
  logic    [SYS_DATA_W-1:0]                    desc_rsp_data;
  logic                                        desc_rsp_last;
  logic                                        desc_rsp_err;

  // transport-block reads and their bytes
  logic                                        tb_req_valid;
  logic                                        tb_req_ready;
  addr_t                                       tb_req_addr;
  logic    [TB_BYTES_W-1:0]                    tb_req_bytes;
  logic                                        tb_valid;
  logic                                        tb_ready;
  llr_beat_t                                   tb_data;
  logic    [   COUNT_W-1:0]                    tb_count;
  logic                                        tb_last;
  logic                                        tb_err;

  // jobs to the segmenter
  logic                                        job_valid;
  logic                                        job_ready;
  enc_job_t                                    job;

  // info buffers
  logic                                        info_free;
  logic    [   EBUF_W-1:0]                     info_wbuf;
  logic                                        info_we;
  logic    [INFO_COL_W-1:0]                    info_col;
  logic    [     LANES-1:0]                    info_wdata;
  logic                                        info_push;
  enc_blk_t                                    info_push_rec;
  logic                                        info_full;
  logic    [   EBUF_W-1:0]                     info_rbuf;
  enc_blk_t                                    info_rec;
  logic                                        info_pop;

  // the encoder takes one info buffer at a time, so it does not look ahead
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        info_next_full;
  logic    [   EBUF_W-1:0]                     info_next_buf;
  enc_blk_t                                    info_next_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // circular-buffer buffers
  logic                                        cb_free;
  logic    [   EBUF_W-1:0]                     cb_wbuf;
  logic                                        cb_we;
  logic    [ CB_ADDR_W-1:0]                    cb_waddr;
  logic    [ CB_WORD_W-1:0]                    cb_wdata;
  logic                                        cb_push;
  enc_blk_t                                    cb_push_rec;
  logic                                        cb_full;
  logic    [   EBUF_W-1:0]                     cb_rbuf;
  enc_blk_t                                    cb_rec;
  logic                                        cb_next_full;
  logic    [   EBUF_W-1:0]                     cb_next_buf;
  enc_blk_t                                    cb_next_rec;
  logic                                        cb_pop;

  // rate-matched stream
  logic                                        blk_valid;
  logic                                        blk_ready;
  enc_blk_t                                    blk;
  logic                                        bits_valid;
  logic                                        bits_ready;
  logic    [   RM_BITS-1:0]                    bits;
  logic    [RM_COUNT_W-1:0]                    bits_count;
  logic                                        bits_last;

  // completions and head writes
  logic                                        job_done_valid;
  job_done_t                                   job_done;
  logic                                        wr_err_valid;
  ring_t                                       wr_err_ring;
  logic                                        hwb_valid;
  logic                                        hwb_ready;
  addr_t                                       hwb_addr;
  logic    [        31:0]                      hwb_data;
  logic                                        hwb_done_valid;
  logic                                        hwb_done_err;
  logic                                        hdr_issue_valid;
  job_id_t                                     hdr_issue_job;

  // counters
  logic                                        busy;
  logic                                        seg_busy;
  logic                                        ldpc_busy;
  logic                                        rm_busy;
  logic                                        out_busy;
  logic                                        block_pulse;
  logic                                        job_pulse;
  logic    [NUM_RINGS-1:0]                     read_start;
  logic    [NUM_RINGS-1:0]                     read_job;
  logic    [NUM_RINGS-1:0]                     read_drop;

  bt_enc_csr u_csr (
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
      .i_read_start       (read_start),
      .i_read_job         (read_job),
      .i_read_drop        (read_drop),
      .o_abort_req_valid  (abort_req_valid),
      .o_abort_req_ring   (abort_req_ring),
      .o_abort_req_index  (abort_req_index),
      .i_abort_rsp_valid  (abort_rsp_valid),
      .i_abort_rsp_found  (abort_rsp_found),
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
      .i_busy             (busy),
      .i_block_pulse      (block_pulse),
      .i_job_pulse        (job_pulse),
      .o_irq              (o_irq)
  );

  bt_enc_jobq u_jobq (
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
      .o_idle             (jobq_idle),
      .o_read_start       (read_start),
      .o_read_job         (read_job),
      .o_read_drop        (read_drop),
      .o_desc_req_valid   (desc_req_valid),
      .i_desc_req_ready   (desc_req_ready),
      .o_desc_req_addr    (desc_req_addr),
      .i_desc_rsp_valid   (desc_rsp_valid),
      .i_desc_rsp_data    (desc_rsp_data),
      .i_desc_rsp_last    (desc_rsp_last),
      .i_desc_rsp_err     (desc_rsp_err),
      .o_tb_req_valid     (tb_req_valid),
      .i_tb_req_ready     (tb_req_ready),
      .o_tb_req_addr      (tb_req_addr),
      .o_tb_req_bytes     (tb_req_bytes),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .i_hdr_issue_valid  (hdr_issue_valid),
      .i_hdr_issue_job    (hdr_issue_job),
      .i_abort_req_valid  (abort_req_valid),
      .i_abort_req_ring   (abort_req_ring),
      .i_abort_req_index  (abort_req_index),
      .o_abort_rsp_valid  (abort_rsp_valid),
      .o_abort_rsp_found  (abort_rsp_found),
      .o_aborted          (aborted)
  );

  bt_ingest #(
      .MAP_LLR  (1'b0),
      .BUF_BEATS(ENC_RX_BEATS)
  ) u_ingest (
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
      .i_req_valid     (tb_req_valid),
      .o_req_ready     (tb_req_ready),
      .i_req_addr      (tb_req_addr),
      .i_req_bytes     (tb_req_bytes),
      .o_llr_valid     (tb_valid),
      .i_llr_ready     (tb_ready),
      .o_llr           (tb_data),
      .o_llr_count     (tb_count),
      .o_llr_last      (tb_last),
      .o_llr_err       (tb_err)
  );

  bt_enc_seg u_seg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (job_valid),
      .o_job_ready (job_ready),
      .i_job       (job),
      .i_tb_valid  (tb_valid),
      .o_tb_ready  (tb_ready),
      .i_tb_data   (tb_data),
      .i_tb_count  (tb_count),
      .i_tb_last   (tb_last),
      .i_tb_err    (tb_err),
      .i_aborted   (aborted),
      .i_info_free (info_free),
      .i_info_wbuf (info_wbuf),
      .o_info_we   (info_we),
      .o_info_col  (info_col),
      .o_info_wdata(info_wdata),
      .o_info_push (info_push),
      .o_info_rec  (info_push_rec),
      .o_busy      (seg_busy)
  );

  bt_enc_hand #(
      .BUFS (ENC_BUFS),
      .WIDTH(BLK_W)
  ) u_info_hand (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free     (info_free),
      .o_wbuf     (info_wbuf),
      .i_push     (info_push),
      .i_rec      (info_push_rec),
      .o_full     (info_full),
      .o_rbuf     (info_rbuf),
      .o_rec      (info_rec),
      .o_next_full(info_next_full),
      .o_next_buf (info_next_buf),
      .o_next_rec (info_next_rec),
      .i_pop      (info_pop)
  );

  bt_enc_ldpc u_ldpc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_info_we   (info_we),
      .i_info_wbuf (info_wbuf),
      .i_info_col  (info_col),
      .i_info_wdata(info_wdata),
      .i_info_full (info_full),
      .i_info_rbuf (info_rbuf),
      .i_info_rec  (info_rec),
      .o_info_pop  (info_pop),
      .i_aborted   (aborted),
      .i_cb_free   (cb_free),
      .i_cb_wbuf   (cb_wbuf),
      .o_cb_we     (cb_we),
      .o_cb_waddr  (cb_waddr),
      .o_cb_wdata  (cb_wdata),
      .o_cb_push   (cb_push),
      .o_cb_rec    (cb_push_rec),
      .o_busy      (ldpc_busy)
  );

  bt_enc_hand #(
      .BUFS (ENC_BUFS),
      .WIDTH(BLK_W)
  ) u_cb_hand (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free     (cb_free),
      .o_wbuf     (cb_wbuf),
      .i_push     (cb_push),
      .i_rec      (cb_push_rec),
      .o_full     (cb_full),
      .o_rbuf     (cb_rbuf),
      .o_rec      (cb_rec),
      .o_next_full(cb_next_full),
      .o_next_buf (cb_next_buf),
      .o_next_rec (cb_next_rec),
      .i_pop      (cb_pop)
  );

  bt_enc_rm u_rm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cb_we      (cb_we),
      .i_cb_wbuf    (cb_wbuf),
      .i_cb_waddr   (cb_waddr),
      .i_cb_wdata   (cb_wdata),
      .i_cb_full    (cb_full),
      .i_cb_rbuf    (cb_rbuf),
      .i_cb_rec     (cb_rec),
      .i_cb_next_full(cb_next_full),
      .i_cb_next_buf(cb_next_buf),
      .i_cb_next_rec(cb_next_rec),
      .o_cb_pop     (cb_pop),
      .i_aborted    (aborted),
      .o_blk_valid  (blk_valid),
      .i_blk_ready  (blk_ready),
      .o_blk        (blk),
      .o_bits_valid (bits_valid),
      .i_bits_ready (bits_ready),
      .o_bits       (bits),
      .o_bits_count (bits_count),
      .o_bits_last  (bits_last),
      .o_busy       (rm_busy)
  );

  bt_enc_out u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_blk_valid      (blk_valid),
      .o_blk_ready      (blk_ready),
      .i_blk            (blk),
      .i_bits_valid     (bits_valid),
      .o_bits_ready     (bits_ready),
      .i_bits           (bits),
      .i_bits_count     (bits_count),
      .i_bits_last      (bits_last),
      .i_aborted        (aborted),
      .i_hwb_valid      (hwb_valid),
      .o_hwb_ready      (hwb_ready),
      .i_hwb_addr       (hwb_addr),
      .i_hwb_data       (hwb_data),
      .o_hwb_done_valid (hwb_done_valid),
      .o_hwb_done_err   (hwb_done_err),
      .o_job_done_valid (job_done_valid),
      .o_job_done       (job_done),
      .o_wr_err_valid   (wr_err_valid),
      .o_wr_err_ring    (wr_err_ring),
      .o_hdr_issue_valid(hdr_issue_valid),
      .o_hdr_issue_job  (hdr_issue_job),
      .o_block_pulse    (block_pulse),
      .o_job_pulse      (job_pulse),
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
      .o_sys_bready     (sys_bready_unit),
      .o_busy           (out_busy)
  );

  assign busy = seg_busy || ldpc_busy || rm_busy || out_busy;

  assign o_apb_pready  = apb_pready_unit && i_rst_n;
  assign o_sys_arvalid = sys_arvalid_unit && i_rst_n;
  assign o_sys_rready  = sys_rready_unit && i_rst_n;
  assign o_sys_awvalid = sys_awvalid_unit && i_rst_n;
  assign o_sys_wvalid  = sys_wvalid_unit && i_rst_n;
  assign o_sys_bready  = sys_bready_unit && i_rst_n;

`ifndef SYNTHESIS
  property held_until_ready(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  sys_ar_held :
  assert property (held_until_ready(
      o_sys_arvalid,
      i_sys_arready,
      {
        o_sys_arid, o_sys_araddr, o_sys_arlen, o_sys_arsize, o_sys_arburst
      }
  ))
  else $error("system AR changed before ARREADY");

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

  // internal streams
  job_held :
  assert property (held_until_ready(job_valid, job_ready, job))
  else $error("job changed before the segmenter took it");

  tb_req_held :
  assert property (held_until_ready(tb_req_valid, tb_req_ready, {tb_req_addr, tb_req_bytes}))
  else $error("transport-block read changed before it was taken");

  blk_held :
  assert property (held_until_ready(blk_valid, blk_ready, blk))
  else $error("block record changed before the output unit took it");

  bits_held :
  assert property (held_until_ready(bits_valid, bits_ready, {bits, bits_count, bits_last}))
  else $error("bit beat changed before the output unit took it");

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
      || o_sys_awvalid || o_sys_wvalid || o_sys_bready))
  else $error("handshake offered during reset");
`endif

endmodule
`default_nettype wire
