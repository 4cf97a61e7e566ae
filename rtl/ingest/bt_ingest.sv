`default_nettype none
module bt_ingest
  import bt_pkg::*;
  import bt_ingest_pkg::*;
#(
    parameter bit          MAP_LLR   = 1'b1,
    parameter int unsigned BUF_BEATS = DEFAULT_BUF_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // system read port
    output logic  [  SYS_ID_W-1:0] o_sys_arid,
    output addr_t                  o_sys_araddr,
    output logic  [           7:0] o_sys_arlen,
    output logic  [           2:0] o_sys_arsize,
    output logic  [           1:0] o_sys_arburst,
    output logic                   o_sys_arvalid,
    input  logic                   i_sys_arready,
    input  logic  [  SYS_ID_W-1:0] i_sys_rid,
    input  logic  [SYS_DATA_W-1:0] i_sys_rdata,
    // only bit 1 tells an error; EXOKAY does not occur on these reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [           1:0] i_sys_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_sys_rlast,
    input  logic                   i_sys_rvalid,
    output logic                   o_sys_rready,

    // descriptor reads for bt_jobq
    input  logic                   i_desc_req_valid,
    output logic                   o_desc_req_ready,
    input  addr_t                  i_desc_req_addr,
    output logic                   o_desc_rsp_valid,
    output logic  [SYS_DATA_W-1:0] o_desc_rsp_data,
    output logic                   o_desc_rsp_last,
    output logic                   o_desc_rsp_err,

    input  logic            i_req_valid,
    output logic            o_req_ready,
    input  addr_t           i_req_addr,
    input  logic  [E_W-1:0] i_req_bytes,

    output logic                    o_llr_valid,
    input  logic                    i_llr_ready,
    output llr_beat_t               o_llr,
    output logic      [COUNT_W-1:0] o_llr_count,
    output logic                    o_llr_last,
    output logic                    o_llr_err
);

  localparam logic [7:0] DESC_LEN = 8'(DESC_BEATS - 1);
  localparam logic [2:0] SIZE_FULL = 3'($clog2(SYS_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic                         desc_valid;
  logic                         desc_take;
  addr_t                        desc_addr;

  logic                         burst_valid;
  logic                         burst_take;
  addr_t                        burst_addr;
  logic        [     LEN_W-1:0] burst_len;

  logic                         ar_valid_r;
  logic        [  SYS_ID_W-1:0] ar_id_r;
  addr_t                        ar_addr_r;
  logic        [           7:0] ar_len_r;
  logic                         ar_free;

  logic                         rready_r;
  logic                         r_valid_r;
  logic        [  SYS_ID_W-1:0] r_id_r;
  logic        [SYS_DATA_W-1:0] r_data_r;
  logic                         r_err_r;
  logic                         r_last_r;
  logic                         soft_beat;

  logic                         info_valid;
  logic                         info_ready;
  block_info_t                  info;
  logic                         release_beat;

  // descriptor requests pass a register slice so bt_jobq never sees ARREADY combinationally
  bt_reg_slice #(
      .WIDTH(ADDR_W)
  ) u_desc_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_req_valid),
      .o_ready(o_desc_req_ready),
      .i_data (i_desc_req_addr),
      .o_valid(desc_valid),
      .i_ready(desc_take),
      .o_data (desc_addr)
  );

  // read address channel, descriptors first
  assign ar_free = !ar_valid_r || i_sys_arready;
  assign desc_take = ar_free && desc_valid;
  assign burst_take = ar_free && !desc_valid && burst_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_free) begin
      ar_valid_r <= desc_valid || burst_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_take) begin
      ar_id_r   <= ARID_DESC;
      ar_addr_r <= desc_addr;
      ar_len_r  <= DESC_LEN;
    end else if (burst_take) begin
      ar_id_r   <= ARID_SOFT;
      ar_addr_r <= burst_addr;
      ar_len_r  <= 8'(burst_len - 1'b1);
    end
  end

  assign o_sys_arvalid = ar_valid_r;
  assign o_sys_arid = ar_id_r;
  assign o_sys_araddr = ar_addr_r;
  assign o_sys_arlen = ar_len_r;
  assign o_sys_arsize = SIZE_FULL;
  assign o_sys_arburst = BURST_INCR;

  // read data, registered on entry; RREADY rises in the cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_sys_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_sys_rid;
    r_data_r <= i_sys_rdata;
    r_err_r  <= i_sys_rresp[1];
    r_last_r <= i_sys_rlast;
  end

  assign o_sys_rready = rready_r;

  assign o_desc_rsp_valid = r_valid_r && (r_id_r == ARID_DESC);
  assign o_desc_rsp_data = r_data_r;
  assign o_desc_rsp_last = r_last_r;
  assign o_desc_rsp_err = r_err_r;
  assign soft_beat = r_valid_r && (r_id_r == ARID_SOFT);

  bt_ingest_issue #(
      .BUF_BEATS(BUF_BEATS)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .o_req_ready  (o_req_ready),
      .i_req_addr   (i_req_addr),
      .i_req_bytes  (i_req_bytes),
      .o_info_valid (info_valid),
      .i_info_ready (info_ready),
      .o_info       (info),
      .o_burst_valid(burst_valid),
      .i_burst_ready(burst_take),
      .o_burst_addr (burst_addr),
      .o_burst_len  (burst_len),
      .i_release    (release_beat),
      .i_burst_done (soft_beat && r_last_r)
  );

  bt_ingest_stream #(
      .MAP_LLR  (MAP_LLR),
      .BUF_BEATS(BUF_BEATS)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_info_valid(info_valid),
      .o_info_ready(info_ready),
      .i_info      (info),
      .i_beat_valid(soft_beat),
      .i_beat_data (r_data_r),
      .i_beat_err  (r_err_r),
      .o_release   (release_beat),
      .o_llr_valid (o_llr_valid),
      .i_llr_ready (i_llr_ready),
      .o_llr       (o_llr),
      .o_llr_count (o_llr_count),
      .o_llr_last  (o_llr_last),
      .o_llr_err   (o_llr_err)
  );

`ifndef SYNTHESIS
  ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sys_arvalid && !i_sys_arready |=> o_sys_arvalid && $stable(
      o_sys_arid
  ) && $stable(
      o_sys_araddr
  ) && $stable(
      o_sys_arlen
  ))
  else $error("read address changed while stalled");

  known_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sys_rvalid && o_sys_rready |-> i_sys_rid == ARID_DESC || i_sys_rid == ARID_SOFT)
  else $error("read data with unknown RID %0d", i_sys_rid);

  no_beat_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sys_arvalid && !o_sys_rready)
  else $error("read port active in reset");
`endif

endmodule
`default_nettype wire
