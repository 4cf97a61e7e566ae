`default_nettype none
module bt_csr_hwb
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [NUM_RINGS-1:0]             i_req,
    input  addr_t [NUM_RINGS-1:0]             i_addr,
    input  logic  [NUM_RINGS-1:0][RIDX_W-1:0] i_head,
    output logic  [NUM_RINGS-1:0]             o_take,
    output logic  [NUM_RINGS-1:0]             o_done,
    output logic                              o_done_err,

    output logic         o_hwb_valid,
    input  logic         i_hwb_ready,
    output addr_t        o_hwb_addr,
    output logic  [31:0] o_hwb_data,
    input  logic         i_hwb_done_valid,
    input  logic         i_hwb_done_err
);

  logic valid_r;
  ring_t ring_r;
  addr_t addr_r;
  logic [RIDX_W-1:0] head_r;

  logic [NUM_RINGS-1:0] grant;
  ring_t grant_ring;
  logic load;

  logic wait_ready;
  logic wait_valid;
  ring_t wait_ring;
  logic [$clog2(NUM_RINGS+1)-1:0] wait_count;

  // one request register, loaded from the rings in turn
  bt_rr_arb #(
      .N(NUM_RINGS)
  ) ring_arb (
      .i_clk,
      .i_rst_n,
      .i_req,
      .i_accept(load),
      .o_grant(grant),
      .o_grant_index(grant_ring)
  );

  assign load   = !valid_r && |i_req;
  assign o_take = load ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (load) begin
      valid_r <= 1'b1;
    end else if (i_hwb_ready) begin
      valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
      addr_r <= '0;
      head_r <= '0;
    end else if (load) begin
      ring_r <= grant_ring;
      addr_r <= i_addr[grant_ring];
      head_r <= i_head[grant_ring];
    end
  end

  assign o_hwb_valid = valid_r;
  assign o_hwb_addr  = addr_r;
  assign o_hwb_data  = 32'(head_r);

  // responses return in request order
  bt_fifo #(
      .WIDTH(RING_W),
      .DEPTH(NUM_RINGS)
  ) wait_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(valid_r && i_hwb_ready),
      .o_ready(wait_ready),
      .i_data (ring_r),
      .o_valid(wait_valid),
      .i_ready(i_hwb_done_valid),
      .o_data (wait_ring),
      .o_count(wait_count)
  );

  always_comb begin
    o_done = '0;
    if (i_hwb_done_valid) o_done[wait_ring] = 1'b1;
  end
  assign o_done_err = i_hwb_done_err;

`ifndef SYNTHESIS
  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && i_hwb_ready |-> wait_ready);
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hwb_done_valid |-> wait_valid);
  a_wait_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_count) <= NUM_RINGS);
`endif

endmodule
`default_nettype wire
