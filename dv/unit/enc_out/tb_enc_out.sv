`default_nettype none
module tb_enc_out
  import bt_pkg::*;
  import bt_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     blk_valid,
    output logic                     blk_ready,
    input  job_id_t                  blk_job,
    input  addr_t                    blk_out_addr,
    input  addr_t                    blk_status_addr,
    input  logic    [     TAG_W-1:0] blk_tag,
    input  ring_t                    blk_ring,
    input  logic    [    RIDX_W-1:0] blk_ring_index,
    input  cb_t                      blk_c,
    input  logic                     blk_desc_err,
    input  logic    [       E_W-1:0] blk_e,
    input  cb_t                      blk_r,
    input  logic                     blk_first,
    input  logic                     blk_last,
    input  logic                     blk_drop,
    input  logic                     blk_bus_err,
    input  logic                     bits_valid,
    output logic                     bits_ready,
    input  logic    [   RM_BITS-1:0] bits,
    input  logic    [RM_COUNT_W-1:0] bits_count,
    input  logic                     bits_last,
    input  logic    [ JOB_SLOTS-1:0] aborted,
    input  logic    [           9:0] watch,

    input  logic         hwb_valid,
    output logic         hwb_ready,
    input  addr_t        hwb_addr,
    input  logic  [31:0] hwb_data,
    output logic         hwb_done_valid,
    output logic         hwb_done_err,

    output logic                 job_done_valid,
    output ring_t                job_done_ring,
    output logic    [RIDX_W-1:0] job_done_ring_index,
    output logic                 job_done_tb_pass,
    output logic                 job_done_error,
    output logic                 wr_err_valid,
    output ring_t                wr_err_ring,
    output logic                 hdr_issue_valid,
    output job_id_t              hdr_issue_job,
    output logic                 block_pulse,
    output logic                 job_pulse,
    output logic                 busy,

    // read channels of the memory model, unused
    output logic  [  SYS_ID_W-1:0] sys_arid,
    output addr_t                  sys_araddr,
    output logic  [           7:0] sys_arlen,
    output logic  [           2:0] sys_arsize,
    output logic  [           1:0] sys_arburst,
    output logic                   sys_arvalid,
    input  logic                   sys_arready,
    input  logic  [  SYS_ID_W-1:0] sys_rid,
    input  logic  [SYS_DATA_W-1:0] sys_rdata,
    input  logic  [           1:0] sys_rresp,
    input  logic                   sys_rlast,
    input  logic                   sys_rvalid,
    output logic                   sys_rready,

    output logic  [  SYS_ID_W-1:0] sys_awid,
    output addr_t                  sys_awaddr,
    output logic  [           7:0] sys_awlen,
    output logic  [           2:0] sys_awsize,
    output logic  [           1:0] sys_awburst,
    output logic                   sys_awvalid,
    input  logic                   sys_awready,
    output logic  [SYS_DATA_W-1:0] sys_wdata,
    output logic  [SYS_STRB_W-1:0] sys_wstrb,
    output logic                   sys_wlast,
    output logic                   sys_wvalid,
    input  logic                   sys_wready,
    input  logic  [  SYS_ID_W-1:0] sys_bid,
    input  logic  [           1:0] sys_bresp,
    input  logic                   sys_bvalid,
    output logic                   sys_bready
);

  enc_blk_t  blk;
  job_done_t job_done;

  // the simulator may see a clock edge while inputs still hold random start values, so the
  // design stays in reset until the bench has driven the first edge
  logic      started = 1'b0;
  logic      dut_rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  always_comb begin
    blk = '0;
    blk.job.job = blk_job;
    blk.job.out_addr = blk_out_addr;
    blk.job.status_addr = blk_status_addr;
    blk.job.tag = blk_tag;
    blk.job.ring = blk_ring;
    blk.job.ring_index = blk_ring_index;
    blk.job.c = blk_c;
    blk.job.desc_err = blk_desc_err;
    blk.e = blk_e;
    blk.r = blk_r;
    blk.first = blk_first;
    blk.last = blk_last;
    blk.drop = blk_drop;
    blk.bus_err = blk_bus_err;
  end

  assign job_done_ring = job_done.ring;
  assign job_done_ring_index = job_done.ring_index;
  assign job_done_tb_pass = job_done.tb_pass;
  assign job_done_error = job_done.error;

  assign sys_arid = '0;
  assign sys_araddr = '0;
  assign sys_arlen = '0;
  assign sys_arsize = 3'd5;
  assign sys_arburst = 2'd1;
  assign sys_arvalid = 1'b0;
  assign sys_rready = 1'b1;

  bt_enc_out dut (
      .i_clk            (clk),
      .i_rst_n          (dut_rst_n),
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
      .o_sys_awid       (sys_awid),
      .o_sys_awaddr     (sys_awaddr),
      .o_sys_awlen      (sys_awlen),
      .o_sys_awsize     (sys_awsize),
      .o_sys_awburst    (sys_awburst),
      .o_sys_awvalid    (sys_awvalid),
      .i_sys_awready    (sys_awready),
      .o_sys_wdata      (sys_wdata),
      .o_sys_wstrb      (sys_wstrb),
      .o_sys_wlast      (sys_wlast),
      .o_sys_wvalid     (sys_wvalid),
      .i_sys_wready     (sys_wready),
      .i_sys_bid        (sys_bid),
      .i_sys_bresp      (sys_bresp),
      .i_sys_bvalid     (sys_bvalid),
      .o_sys_bready     (sys_bready),
      .o_busy           (busy)
  );

  // the packer's proof properties, on a position the bench picks
  bt_enc_pack_fv #(
      .IN_W (RM_BITS),
      .OUT_W(SYS_DATA_W),
      .POS_W(10)
  ) pack_fv (
      .i_clk       (clk),
      .i_rst_n     (dut_rst_n),
      .i_watch     (watch),
      .i_accept    (dut.pack_valid && dut.pack_ready),
      .i_flush     (dut.pack_flush),
      .i_data      (bits),
      .i_count     (bits_count),
      .i_take      (dut.pack_out_valid && dut.pack_out_ready),
      .i_out_data  (dut.pack_out_data),
      .i_out_strb  (dut.pack_out_strb),
      .i_out_last  (dut.pack_out_last),
      .i_empty     (dut.pack_empty),
      .i_acc       (dut.u_pack.acc_r),
      .i_fill      (dut.u_pack.fill_r),
      .i_out_valid (dut.u_pack.out_valid_r),
      .i_out_sealed(dut.u_pack.out_sealed_r)
  );

endmodule
`default_nettype wire
