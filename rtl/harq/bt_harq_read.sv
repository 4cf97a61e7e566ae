`default_nettype none
module bt_harq_read
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // blocks that combine, in dispatch order, by read entry
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  read_cmd_t i_cmd,
    // storage beats that hold positions below Ncb, the rest is read and dropped
    input  beats_t    i_cmd_keep,

    output logic [HAZ_ENTRIES-1:0] o_read_retire,

    // landed beats, data one cycle after the take
    output logic                   o_land_valid,
    input  logic                   i_land_take,
    output logic [HARQ_DATA_W-1:0] o_land_data,
    output logic                   o_land_err,

    // an error response on any beat of a block, once its last beat is in
    output logic                   o_block_err_valid,
    input  logic                   i_block_err_take,
    output logic                   o_block_err,

    output logic [  HARQ_ID_W-1:0] o_harq_arid,
    output logic [     ADDR_W-1:0] o_harq_araddr,
    output logic [            7:0] o_harq_arlen,
    output logic [            2:0] o_harq_arsize,
    output logic [            1:0] o_harq_arburst,
    output logic                   o_harq_arvalid,
    input  logic                   i_harq_arready,
    input  logic [  HARQ_ID_W-1:0] i_harq_rid,
    input  logic [HARQ_DATA_W-1:0] i_harq_rdata,
    // SLVERR and DECERR both set bit 1, EXOKAY is never asked for
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            1:0] i_harq_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_harq_rlast,
    input  logic                   i_harq_rvalid,
    output logic                   o_harq_rready
);

  localparam int unsigned FREE_W = $clog2(LAND_BEATS + 1);

  // the block's entry and last-burst flag in the low bits, as the proofs read them
  typedef struct packed {
    logic [BURST_W-1:0] land;
    haz_t entry;
    logic last;
  } burst_t;

  logic cur_valid_r;
  haz_t cur_entry_r;
  unit_t cur_unit_r;
  beats_t cur_left_r;
  beats_t cur_keep_r;
  logic [BURST_W-1:0] length_r;
  logic [BURST_W-1:0] land_length_r;
  logic final_r;

  logic ar_valid_r;
  unit_t ar_unit_r;
  logic [BURST_W-1:0] ar_beats_r;
  logic rready_r;
  logic [BURST_W-1:0] r_beat_r;
  logic err_seen_r;

  logic [FREE_W-1:0] free_r;
  logic [FREE_W-1:0] avail_r;
  logic [LAND_W-1:0] wr_ptr_r;
  logic [LAND_W-1:0] rd_ptr_r;

  unit_t next_unit;
  beats_t next_left;
  beats_t next_keep;
  logic load;
  logic beat;
  logic land_beat;
  logic beat_err;
  logic block_err_ready;
  logic burst_done;
  logic burst_ready;
  logic burst_valid;
  burst_t burst_head;
  logic [HARQ_DATA_W:0] land_rdata;

  // current block, with the length of its next burst and the beats of it to land
  assign o_cmd_ready = !cur_valid_r;
  assign load = cur_valid_r && (!ar_valid_r || i_harq_arready) && burst_ready
      && free_r >= FREE_W'(land_length_r);
  assign next_unit = cur_unit_r + unit_t'(length_r);
  assign next_left = cur_left_r - beats_t'(length_r);
  assign next_keep = cur_keep_r - beats_t'(land_length_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      cur_valid_r <= 1'b1;
    end else if (load && final_r) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid && o_cmd_ready) begin
      cur_entry_r   <= i_cmd.entry;
      cur_unit_r    <= i_cmd.start;
      cur_left_r    <= i_cmd.beats;
      cur_keep_r    <= i_cmd_keep;
      length_r      <= burst_beats(i_cmd.start[5:0], i_cmd.beats);
      land_length_r <= burst_beats(i_cmd.start[5:0], i_cmd_keep);
      final_r       <= i_cmd.beats == beats_t'(burst_beats(i_cmd.start[5:0], i_cmd.beats));
    end else if (load) begin
      cur_unit_r    <= next_unit;
      cur_left_r    <= next_left;
      cur_keep_r    <= next_keep;
      length_r      <= burst_beats(next_unit[5:0], next_left);
      land_length_r <= burst_beats(next_unit[5:0], next_keep);
      final_r       <= next_left == beats_t'(burst_beats(next_unit[5:0], next_left));
    end
  end

  // address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (load) begin
      ar_valid_r <= 1'b1;
    end else if (i_harq_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      ar_unit_r  <= cur_unit_r;
      ar_beats_r <= length_r;
    end
  end

  assign o_harq_arid = ID_HARQ;
  assign o_harq_araddr = {ar_unit_r, 6'b0};
  assign o_harq_arlen = 8'(ar_beats_r - 1'b1);
  assign o_harq_arsize = 3'd6;
  assign o_harq_arburst = 2'b01;
  assign o_harq_arvalid = ar_valid_r;

  // bursts in flight, the block's last one retires its read entry
  bt_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(READ_BURSTS)
  ) burst_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(load),
      .o_ready(burst_ready),
      .i_data (burst_t'{land: land_length_r, entry: cur_entry_r, last: final_r}),
      .o_valid(burst_valid),
      .i_ready(burst_done),
      .o_data (burst_head),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ready from a register, so low in the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= 1'b1;
    end
  end

  assign o_harq_rready = rready_r;
  assign beat = i_harq_rvalid && rready_r;
  assign burst_done = beat && i_harq_rlast;
  assign land_beat = beat && r_beat_r < burst_head.land;
  assign beat_err = i_harq_rresp[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_beat_r <= '0;
    end else if (beat) begin
      r_beat_r <= burst_done ? '0 : r_beat_r + 1'b1;
    end
  end

  // error of the whole block, dropped beats included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r <= 1'b0;
    end else if (beat) begin
      err_seen_r <= (burst_done && burst_head.last) ? 1'b0 : err_seen_r || beat_err;
    end
  end

  bt_fifo #(
      .WIDTH(1),
      .DEPTH(ROB_SLOTS)
  ) block_err_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(burst_done && burst_head.last),
      .o_ready(block_err_ready),
      .i_data (err_seen_r || beat_err),
      .o_valid(o_block_err_valid),
      .i_ready(i_block_err_take),
      .o_data (o_block_err),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_retire <= '0;
    end else begin
      o_read_retire <= '0;
      if (burst_done && burst_head.last) o_read_retire[burst_head.entry] <= 1'b1;
    end
  end

  // landing buffer
  bt_ram_1r1w #(
      .WIDTH(HARQ_DATA_W + 1),
      .DEPTH(LAND_BEATS)
  ) land_ram (
      .i_clk,
      .i_we   (land_beat),
      .i_waddr(wr_ptr_r),
      .i_wdata({beat_err, i_harq_rdata}),
      .i_re   (i_land_take),
      .i_raddr(rd_ptr_r),
      .o_rdata(land_rdata)
  );

  assign o_land_valid = avail_r != '0;
  assign o_land_err   = land_rdata[HARQ_DATA_W];
  assign o_land_data  = land_rdata[HARQ_DATA_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r   <= FREE_W'(LAND_BEATS);
      avail_r  <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      free_r  <= free_r - (load ? FREE_W'(land_length_r) : '0) + FREE_W'(i_land_take);
      avail_r <= avail_r + FREE_W'(land_beat) - FREE_W'(i_land_take);
      if (land_beat) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_land_take) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_harq_arvalid && !i_harq_arready |=> o_harq_arvalid && $stable(
      o_harq_araddr
  ) && $stable(
      o_harq_arlen
  ));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> burst_valid);
  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> i_harq_rid == ID_HARQ);
  a_land_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_r) + 32'(avail_r) <= LAND_BEATS);
  a_take_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_take |-> o_land_valid);
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> 32'(cur_unit_r[5:0]) + 32'(length_r) <= 64);
  a_lengths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r |-> length_r == burst_beats(cur_unit_r[5:0], cur_left_r)
        && land_length_r == burst_beats(cur_unit_r[5:0], cur_keep_r)
        && final_r == (cur_left_r == beats_t'(length_r)));
  a_cmd_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && o_cmd_ready |-> i_cmd.beats != '0 && i_cmd_keep != '0 && i_cmd_keep <= i_cmd.beats);
  a_block_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_done && burst_head.last |-> block_err_ready);
  a_land_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> land_length_r <= length_r);
`endif

endmodule
`default_nettype wire
