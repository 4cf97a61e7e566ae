`default_nettype none
module bt_out_burst
  import bt_pkg::*;
  import bt_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_beat_valid,
    input  beat_t               i_beat,
    output logic  [SPACE_W-1:0] o_space,

    output logic   o_burst_valid,
    input  logic   i_burst_ready,
    output burst_t o_burst,

    output logic   o_wbeat_valid,
    input  logic   i_wbeat_ready,
    output wbeat_t o_wbeat
);

  localparam int unsigned COUNT_W = $clog2(BURST_BEATS);
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_DEPTH + 1);

  // newest beat, held until it is known whether it ends its burst
  logic held_valid_r;
  beat_t held_r;
  addr_t burst_addr_r;
  logic [COUNT_W-1:0] burst_count_r;

  logic held_closes;
  logic joins;
  logic push;
  logic push_last;

  logic wdata_ready;
  logic burst_fifo_ready;
  logic [SPACE_W-1:0] wdata_count;
  logic [BURST_COUNT_W-1:0] burst_fifo_count;
  logic [SPACE_W-1:0] wdata_free;
  logic [SPACE_W-1:0] burst_free;
  wbeat_t push_beat;
  burst_t push_burst;

  assign held_closes = held_r.status || burst_count_r == COUNT_W'(BURST_BEATS - 1)
                       || held_r.addr[11:5] == '1;
  assign joins = held_valid_r && !held_closes && i_beat_valid && !i_beat.status
                 && i_beat.job == held_r.job && i_beat.addr == held_r.addr + ADDR_W'(SYS_STRB_W);
  assign push = held_valid_r && (i_beat_valid || held_closes);
  assign push_last = !joins;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r  <= 1'b0;
      burst_count_r <= '0;
    end else begin
      if (i_beat_valid) held_valid_r <= 1'b1;
      else if (push) held_valid_r <= 1'b0;
      if (i_beat_valid) burst_count_r <= joins ? burst_count_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      held_r <= i_beat;
      if (!joins) burst_addr_r <= i_beat.addr;
    end
  end

  assign push_beat.data = held_r.data;
  assign push_beat.strb = held_r.strb;
  assign push_beat.last = push_last;
  assign push_burst.addr = burst_addr_r;
  assign push_burst.len = 8'(burst_count_r);
  assign push_burst.job = held_r.job;
  assign push_burst.ring = held_r.ring;
  assign push_burst.job_last = held_r.job_last;

  bt_fifo_ram #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WDATA_DEPTH)
  ) wdata_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(push),
      .o_ready(wdata_ready),
      .i_data (push_beat),
      .o_valid(o_wbeat_valid),
      .i_ready(i_wbeat_ready),
      .o_data (o_wbeat),
      .o_count(wdata_count)
  );

  bt_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) burst_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(push && push_last),
      .o_ready(burst_fifo_ready),
      .i_data (push_burst),
      .o_valid(o_burst_valid),
      .i_ready(i_burst_ready),
      .o_data (o_burst),
      .o_count(burst_fifo_count)
  );

  // free space seen by the drain, less the held beat
  assign wdata_free = SPACE_W'(WDATA_DEPTH) - wdata_count;
  assign burst_free = SPACE_W'(BURST_DEPTH) - SPACE_W'(burst_fifo_count);
  assign o_space = ((wdata_free < burst_free) ? wdata_free : burst_free) - SPACE_W'(held_valid_r);

`ifndef SYNTHESIS
  a_wdata_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> wdata_ready);
  a_burst_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && push_last |-> burst_fifo_ready);
  a_status_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> i_beat.strb != '0);
  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> i_beat.addr[4:0] == '0);
  a_space_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wdata_free >= SPACE_W'(held_valid_r) && burst_free >= SPACE_W'(held_valid_r));
`endif

endmodule
`default_nettype wire
