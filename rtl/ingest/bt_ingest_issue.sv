`default_nettype none
module bt_ingest_issue
  import bt_pkg::*;
  import bt_ingest_pkg::*;
#(
    parameter int unsigned BUF_BEATS = DEFAULT_BUF_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // read requests
    input  logic            i_req_valid,
    output logic            o_req_ready,
    input  addr_t           i_req_addr,
    input  logic  [E_W-1:0] i_req_bytes,

    // block to the output stream
    output logic        o_info_valid,
    input  logic        i_info_ready,
    output block_info_t o_info,

    // soft-bit bursts
    output logic              o_burst_valid,
    input  logic              i_burst_ready,
    output addr_t             o_burst_addr,
    output logic  [LEN_W-1:0] o_burst_len,

    // buffer beat read out, burst fully received
    input logic i_release,
    input logic i_burst_done
);

  localparam int unsigned CMD_W = ADDR_W + E_W;
  localparam int unsigned CREDIT_W = $clog2(BUF_BEATS + 1);
  localparam logic [CREDIT_W-1:0] ALL_CREDITS = CREDIT_W'(BUF_BEATS);
  localparam logic [BURSTS_W-1:0] ALL_BURSTS = BURSTS_W'(MAX_BURSTS);

  logic                    cmd_valid;
  logic                    cmd_pop;
  logic  [      CMD_W-1:0] cmd_data;
  addr_t                   cmd_addr;
  logic  [        E_W-1:0] cmd_e;

  logic                    active_r;
  logic  [BEAT_ADDR_W-1:0] beat_addr_r;
  logic  [   NBEATS_W-1:0] remain_r;
  logic  [   CREDIT_W-1:0] credit_r;
  logic  [   CREDIT_W-1:0] credit_nxt;
  logic  [   BURSTS_W-1:0] bursts_r;
  logic  [   BURSTS_W-1:0] bursts_nxt;

  logic  [      LEN_W-1:0] to_boundary;
  logic  [      LEN_W-1:0] len;
  logic                    issue;
  logic  [   NBEATS_W-1:0] block_beats;
  logic  [   NBEATS_W-1:0] out_beats;

  bt_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(BLOCK_QUEUE)
  ) u_commands (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(o_req_ready),
      .i_data ({i_req_addr, i_req_bytes}),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd_data),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {cmd_addr, cmd_e} = cmd_data;

  // block shape: buffer beats read and output beats produced
  assign block_beats = NBEATS_W'(({1'b0, cmd_e} + (E_W + 1)'(cmd_addr[BYTE_W-1:0])
      + (E_W + 1)'(LLR_PER_BEAT - 1)) >> BYTE_W);
  assign out_beats = NBEATS_W'(({1'b0, cmd_e} + (E_W + 1)'(LLR_PER_BEAT - 1)) >> BYTE_W);

  assign cmd_pop = !active_r && cmd_valid && i_info_ready;
  assign o_info_valid = !active_r && cmd_valid;
  assign o_info.offset = cmd_addr[BYTE_W-1:0];
  assign o_info.e = cmd_e;
  assign o_info.beats = block_beats;
  assign o_info.flush = (block_beats == out_beats);

  // bursts end at 1 KB boundaries, so none crosses 4 KB
  assign to_boundary = LEN_W'(SOFT_BURST_BEATS) - LEN_W'(beat_addr_r[LEN_W-2:0]);
  assign len = (remain_r < NBEATS_W'(to_boundary)) ? LEN_W'(remain_r) : to_boundary;
  assign o_burst_valid = active_r && (credit_r >= CREDIT_W'(len)) && (bursts_r != ALL_BURSTS);
  assign o_burst_addr = {beat_addr_r, BYTE_W'(0)};
  assign o_burst_len = len;
  assign issue = o_burst_valid && i_burst_ready;

  always_comb begin
    credit_nxt = credit_r + CREDIT_W'(i_release);
    if (issue) begin
      credit_nxt = credit_nxt - CREDIT_W'(len);
    end
    bursts_nxt = bursts_r;
    if (issue && !i_burst_done) begin
      bursts_nxt = bursts_r + 1'b1;
    end else if (!issue && i_burst_done) begin
      bursts_nxt = bursts_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      credit_r <= ALL_CREDITS;
      bursts_r <= '0;
    end else begin
      credit_r <= credit_nxt;
      bursts_r <= bursts_nxt;
      if (cmd_pop) begin
        active_r <= 1'b1;
      end else if (issue && remain_r == NBEATS_W'(len)) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_pop) begin
      beat_addr_r <= cmd_addr[ADDR_W-1:BYTE_W];
      remain_r <= block_beats;
    end else if (issue) begin
      beat_addr_r <= beat_addr_r + BEAT_ADDR_W'(len);
      remain_r <= remain_r - NBEATS_W'(len);
    end
  end

`ifndef SYNTHESIS
  block_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_pop |-> cmd_e != '0)
  else $error("read of length 0");

  credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= ALL_CREDITS)
  else $error("receive buffer credits past its size");

  bursts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bursts_r <= ALL_BURSTS && !(i_burst_done && bursts_r == '0 && !issue))
  else $error("soft-bit burst count out of range");

  burst_in_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> len != '0 && 13'(o_burst_addr[11:0]) + 13'({len, BYTE_W'(0)}) <= 13'h1000)
  else $error("soft-bit burst crosses 4 KB");

  burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready |=> o_burst_valid
      && $stable(
      o_burst_addr
  ) && $stable(
      o_burst_len
  ))
  else $error("soft-bit burst withdrawn");
`endif

endmodule
`default_nettype wire
