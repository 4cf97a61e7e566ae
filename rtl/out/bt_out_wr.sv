`default_nettype none
module bt_out_wr
  import bt_pkg::*;
  import bt_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // data and block-word bursts from the drain
    input  logic   i_burst_valid,
    output logic   o_burst_ready,
    input  burst_t i_burst,
    input  logic   i_wbeat_valid,
    output logic   o_wbeat_ready,
    input  wbeat_t i_wbeat,

    // job headers
    input  logic                     i_hdr_valid,
    input  logic                     i_hdr_hold,
    output logic                     o_hdr_ready,
    input  addr_t                    i_hdr_addr,
    input  logic    [SYS_DATA_W-1:0] i_hdr_data,
    input  job_id_t                  i_hdr_job,
    input  ring_t                    i_hdr_ring,

    // ring head writes
    input  logic         i_hwb_valid,
    output logic         o_hwb_ready,
    input  addr_t        i_hwb_addr,
    input  logic  [31:0] i_hwb_data,

    // write responses in issue order
    output logic    o_resp_valid,
    output wr_tag_t o_resp_tag,
    output logic    o_resp_err,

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
    // verilator lint_off UNUSEDSIGNAL
    // bresp[0] only tells OKAY from EXOKAY, and both succeed
    input  logic  [           1:0] i_sys_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   i_sys_bvalid,
    output logic                   o_sys_bready
);

  typedef struct packed {
    addr_t addr;
    logic [7:0] len;
  } aw_t;

  localparam int unsigned LANE_BITS = $clog2(SYS_STRB_W);

  logic aw_slice_ready;
  logic order_ready;
  logic tag_ready;
  logic aw_valid;
  logic aw_accept;
  logic pick_hwb;
  logic pick_hdr;
  logic pick_burst;
  aw_t aw_in;
  aw_t aw_out;
  wr_order_t order_in;
  wr_tag_t tag_in;

  logic order_valid;
  wr_order_t order_head;
  logic order_pop;
  logic tag_valid;
  logic bready_r;
  logic resp_valid_r;
  logic resp_err_r;

  logic w_slice_valid;
  logic w_slice_ready;
  wbeat_t w_slice_in;
  wbeat_t w_slice_out;

  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [$clog2(WR_OUTSTANDING+1)-1:0] tag_count;
  logic [LANE_BITS-3:0] hwb_lane;

  // address channel: head writes first, then headers, then drain bursts; a held header
  // keeps the bursts behind it
  assign pick_hwb = i_hwb_valid;
  assign pick_hdr = !i_hwb_valid && i_hdr_valid && !i_hdr_hold;
  assign pick_burst = !i_hwb_valid && !i_hdr_valid && i_burst_valid;
  assign aw_valid = (pick_hwb || pick_hdr || pick_burst) && order_ready && tag_ready;
  assign aw_accept = aw_valid && aw_slice_ready;
  assign o_hwb_ready = aw_accept && pick_hwb;
  assign o_hdr_ready = aw_accept && pick_hdr;
  assign o_burst_ready = aw_accept && pick_burst;
  assign hwb_lane = i_hwb_addr[LANE_BITS-1:2];

  always_comb begin
    aw_in = '0;
    order_in = '0;
    tag_in = '0;
    if (pick_hwb) begin
      aw_in.addr = {i_hwb_addr[ADDR_W-1:LANE_BITS], LANE_BITS'(0)};
      order_in.kind = WR_HEAD;
      order_in.data = SYS_DATA_W'(i_hwb_data) << {hwb_lane, 5'd0};
      order_in.strb = SYS_STRB_W'(4'hF) << {hwb_lane, 2'd0};
      tag_in.kind = WR_HEAD;
    end else if (pick_hdr) begin
      aw_in.addr = i_hdr_addr;
      order_in.kind = WR_HEADER;
      order_in.data = i_hdr_data;
      order_in.strb = '1;
      tag_in.kind = WR_HEADER;
      tag_in.job = i_hdr_job;
      tag_in.ring = i_hdr_ring;
    end else begin
      aw_in.addr = i_burst.addr;
      aw_in.len = i_burst.len;
      order_in.kind = WR_DRAIN;
      tag_in.kind = WR_DRAIN;
      tag_in.job = i_burst.job;
      tag_in.ring = i_burst.ring;
      tag_in.job_last = i_burst.job_last;
    end
  end

  bt_reg_slice #(
      .WIDTH($bits(aw_t))
  ) aw_slice (
      .i_clk,
      .i_rst_n,
      .i_valid(aw_valid),
      .o_ready(aw_slice_ready),
      .i_data (aw_in),
      .o_valid(o_sys_awvalid),
      .i_ready(i_sys_awready),
      .o_data (aw_out)
  );

  assign o_sys_awid = AWID_SYS;
  assign o_sys_awaddr = aw_out.addr;
  assign o_sys_awlen = aw_out.len;
  assign o_sys_awsize = AXI_SIZE_SYS;
  assign o_sys_awburst = AXI_BURST_INCR;

  // data channel follows the address order
  bt_fifo #(
      .WIDTH($bits(wr_order_t)),
      .DEPTH(ORDER_DEPTH)
  ) order_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(aw_accept),
      .o_ready(order_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_head),
      .o_count(order_count)
  );

  always_comb begin
    w_slice_valid = 1'b0;
    w_slice_in = '0;
    o_wbeat_ready = 1'b0;
    order_pop = 1'b0;
    if (order_valid) begin
      if (order_head.kind == WR_DRAIN) begin
        w_slice_valid = i_wbeat_valid;
        w_slice_in = i_wbeat;
        o_wbeat_ready = w_slice_ready;
        order_pop = i_wbeat_valid && w_slice_ready && i_wbeat.last;
      end else begin
        w_slice_valid = 1'b1;
        w_slice_in.data = order_head.data;
        w_slice_in.strb = order_head.strb;
        w_slice_in.last = 1'b1;
        order_pop = w_slice_ready;
      end
    end
  end

  bt_reg_slice #(
      .WIDTH($bits(wbeat_t))
  ) w_slice (
      .i_clk,
      .i_rst_n,
      .i_valid(w_slice_valid),
      .o_ready(w_slice_ready),
      .i_data (w_slice_in),
      .o_valid(o_sys_wvalid),
      .i_ready(i_sys_wready),
      .o_data (w_slice_out)
  );

  assign o_sys_wdata = w_slice_out.data;
  assign o_sys_wstrb = w_slice_out.strb;
  assign o_sys_wlast = w_slice_out.last;

  // responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bready_r <= 1'b0;
    else bready_r <= 1'b1;
  end
  assign o_sys_bready = bready_r;

  bt_fifo #(
      .WIDTH($bits(wr_tag_t)),
      .DEPTH(WR_OUTSTANDING)
  ) tag_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(aw_accept),
      .o_ready(tag_ready),
      .i_data (tag_in),
      .o_valid(tag_valid),
      .i_ready(o_resp_valid),
      .o_data (o_resp_tag),
      .o_count(tag_count)
  );

  // The response is registered at the port, because the job free behind it reaches the abort
  // lookup and the queue flushes of every unit, which left no time after the port's budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
      resp_err_r   <= 1'b0;
    end else begin
      resp_valid_r <= i_sys_bvalid && bready_r;
      resp_err_r   <= i_sys_bresp[1];
    end
  end

  assign o_resp_valid = resp_valid_r;
  assign o_resp_err   = resp_err_r;

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys_awvalid && !i_sys_awready |=> o_sys_awvalid && $stable(
      aw_out
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys_wvalid && !i_sys_wready |=> o_sys_wvalid && $stable(
      w_slice_out
  ));
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys_awvalid |-> (12'(o_sys_awaddr[11:5]) + 12'(o_sys_awlen)) < 12'd128);
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sys_bvalid |-> tag_valid);
  a_resp_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resp_valid |-> tag_valid);
  a_resp_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sys_bvalid |-> i_sys_bid == AWID_SYS);
  a_hwb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hwb_valid && !o_hwb_ready |=> i_hwb_valid && $stable(
      i_hwb_addr
  ) && $stable(
      i_hwb_data
  ));
  // a held header takes the aborted bit of the lookup that holds it
  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr_valid && !o_hdr_ready && !i_hdr_hold |=> i_hdr_valid && $stable(
      i_hdr_addr
  ) && $stable(
      i_hdr_data
  ));
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= ORDER_DEPTH);
  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(tag_count) <= WR_OUTSTANDING);
`endif

endmodule
`default_nettype wire
