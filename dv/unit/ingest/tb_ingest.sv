`default_nettype none
module tb_ingest
  import bt_pkg::*;
  import bt_ingest_pkg::*;
#(
    parameter bit          MAP_LLR   = 1'b1,
    parameter int unsigned BUF_BEATS = DEFAULT_BUF_BEATS
) (
    input logic clk,
    input logic rst_n,

    output logic [  SYS_ID_W-1:0] sys_arid,
    output logic [    ADDR_W-1:0] sys_araddr,
    output logic [           7:0] sys_arlen,
    output logic [           2:0] sys_arsize,
    output logic [           1:0] sys_arburst,
    output logic                  sys_arvalid,
    input  logic                  sys_arready,
    input  logic [  SYS_ID_W-1:0] sys_rid,
    input  logic [SYS_DATA_W-1:0] sys_rdata,
    input  logic [           1:0] sys_rresp,
    input  logic                  sys_rlast,
    input  logic                  sys_rvalid,
    output logic                  sys_rready,

    input  logic                  desc_req_valid,
    output logic                  desc_req_ready,
    input  logic [    ADDR_W-1:0] desc_req_addr,
    output logic                  desc_rsp_valid,
    output logic [SYS_DATA_W-1:0] desc_rsp_data,
    output logic                  desc_rsp_last,
    output logic                  desc_rsp_err,

    input  logic              blk_valid,
    output logic              blk_ready,
    input  logic [ADDR_W-1:0] blk_soft_addr,
    input  logic [   E_W-1:0] blk_e,

    output logic                  llr_valid,
    input  logic                  llr_ready,
    output logic [SYS_DATA_W-1:0] llr,
    output logic [   COUNT_W-1:0] llr_count,
    output logic                  llr_last,
    output logic                  llr_err
);

  llr_beat_t llr_beat;

  // the simulator may see a clock edge while inputs still hold random start values, so the
  // design stays in reset until the bench has driven the first edge
  logic      started = 1'b0;
  logic      dut_rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  assign llr = llr_beat;

  bt_ingest #(
      .MAP_LLR  (MAP_LLR),
      .BUF_BEATS(BUF_BEATS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (dut_rst_n),
      .o_sys_arid      (sys_arid),
      .o_sys_araddr    (sys_araddr),
      .o_sys_arlen     (sys_arlen),
      .o_sys_arsize    (sys_arsize),
      .o_sys_arburst   (sys_arburst),
      .o_sys_arvalid   (sys_arvalid),
      .i_sys_arready   (sys_arready),
      .i_sys_rid       (sys_rid),
      .i_sys_rdata     (sys_rdata),
      .i_sys_rresp     (sys_rresp),
      .i_sys_rlast     (sys_rlast),
      .i_sys_rvalid    (sys_rvalid),
      .o_sys_rready    (sys_rready),
      .i_desc_req_valid(desc_req_valid),
      .o_desc_req_ready(desc_req_ready),
      .i_desc_req_addr (desc_req_addr),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp_data (desc_rsp_data),
      .o_desc_rsp_last (desc_rsp_last),
      .o_desc_rsp_err  (desc_rsp_err),
      .i_req_valid     (blk_valid),
      .o_req_ready     (blk_ready),
      .i_req_addr      (blk_soft_addr),
      .i_req_bytes     (blk_e),
      .o_llr_valid     (llr_valid),
      .i_llr_ready     (llr_ready),
      .o_llr           (llr_beat),
      .o_llr_count     (llr_count),
      .o_llr_last      (llr_last),
      .o_llr_err       (llr_err)
  );

endmodule
`default_nettype wire
