`default_nettype none
module bt_harq_wb
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // write entry of a HARQ block
    input logic        i_alloc_valid,
    input haz_t        i_alloc_entry,
    input lane_slot_t  i_alloc_lane_slot,
    input pack_log_t   i_alloc_slots_log,
    input job_id_t     i_alloc_job,
    input slot_t       i_alloc_slot,
    input cb_t         i_alloc_r,
    input pos_t        i_alloc_ncb,
    input beats_t      i_alloc_beats,
    input beats_t      i_alloc_groups,
    input harq_fmt_e   i_alloc_fmt,
    input harq_scale_t i_alloc_scale,
    input unit_t       i_alloc_start,

    // generation, once the block has passed the read stage
    input logic i_gen_valid,
    input haz_t i_gen_entry,
    input gen_t i_gen,

    // write-back request, named by the block's write entry
    input  logic  i_wb_valid,
    output logic  o_wb_ready,
    input  haz_t  i_wb_entry,
    input  core_t i_wb_core,
    input  logic  i_wb_buffer,
    input  logic  i_wb_cancel,
    input  logic  i_wb_aborted,

    input logic    i_abort_valid,
    input job_id_t i_abort_job,
    input logic    i_jobend_valid,
    input job_id_t i_jobend_job,

    input  logic [HAZ_ENTRIES-1:0] i_blocked,
    output logic [HAZ_ENTRIES-1:0] o_write_retire,
    output logic [  JOB_SLOTS-1:0] o_job_writing,

    // slot update at retire
    output logic     o_op_valid,
    input  logic     i_op_ready,
    output slot_op_t o_op,

    output logic  o_release_valid,
    output core_t o_release_core,
    output logic  o_release_buffer,

    output logic       [NUM_CORES-1:0] o_wbrd_start_valid,
    input  logic       [NUM_CORES-1:0] i_wbrd_start_ready,
    output logic                       o_wbrd_start_buffer,
    output logic       [  HBEAT_W-1:0] o_wbrd_start_beats,
    output lane_slot_t                 o_wbrd_start_slot,
    output pack_log_t                  o_wbrd_start_slots_log,
    input  logic       [NUM_CORES-1:0] i_wbrd_valid,
    output logic       [NUM_CORES-1:0] o_wbrd_ready,
    input  pos_beat_t  [NUM_CORES-1:0] i_wbrd_data,
    input  logic       [NUM_CORES-1:0] i_wbrd_last,

    output logic [  HARQ_ID_W-1:0] o_harq_awid,
    output logic [     ADDR_W-1:0] o_harq_awaddr,
    output logic [            7:0] o_harq_awlen,
    output logic [            2:0] o_harq_awsize,
    output logic [            1:0] o_harq_awburst,
    output logic                   o_harq_awvalid,
    input  logic                   i_harq_awready,
    output logic [HARQ_DATA_W-1:0] o_harq_wdata,
    output logic [HARQ_STRB_W-1:0] o_harq_wstrb,
    output logic                   o_harq_wlast,
    output logic                   o_harq_wvalid,
    input  logic                   i_harq_wready,
    input  logic [  HARQ_ID_W-1:0] i_harq_bid,
    // SLVERR and DECERR both set bit 1, EXOKAY is never asked for
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            1:0] i_harq_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_harq_bvalid,
    output logic                   o_harq_bready
);

  typedef struct packed {
    haz_t entry;
    logic last;
  } burst_t;

  // entry table
  logic [HAZ_ENTRIES-1:0] requested_r;
  logic [HAZ_ENTRIES-1:0] issued_r;
  logic [HAZ_ENTRIES-1:0] cancel_r;
  logic [HAZ_ENTRIES-1:0] aborted_r;
  logic [HAZ_ENTRIES-1:0] ended_r;
  logic [HAZ_ENTRIES-1:0] error_r;
  core_t [HAZ_ENTRIES-1:0] core_r;
  logic [HAZ_ENTRIES-1:0] buffer_r;
  job_id_t [HAZ_ENTRIES-1:0] job_r;
  slot_t [HAZ_ENTRIES-1:0] slot_r;
  gen_t [HAZ_ENTRIES-1:0] gen_r;
  cb_t [HAZ_ENTRIES-1:0] r_r;
  pos_t [HAZ_ENTRIES-1:0] ncb_r;
  beats_t [HAZ_ENTRIES-1:0] beats_r;
  beats_t [HAZ_ENTRIES-1:0] groups_r;
  harq_fmt_e [HAZ_ENTRIES-1:0] fmt_r;
  harq_scale_t [HAZ_ENTRIES-1:0] scale_r;
  unit_t [HAZ_ENTRIES-1:0] start_r;
  lane_slot_t [HAZ_ENTRIES-1:0] lane_slot_r;
  pack_log_t [HAZ_ENTRIES-1:0] slots_log_r;

  // selection
  logic [HAZ_ENTRIES-1:0] candidate;
  logic pick_valid;
  haz_t pick;
  logic pick_fire;
  logic engine_start;

  // engine
  logic eng_valid_r;
  haz_t eng_entry_r;
  core_t eng_core_r;
  logic eng_load_r;
  logic eng_started_r;
  unit_t aw_unit_r;
  beats_t aw_left_r;
  unit_t w_unit_r;
  beats_t w_left_r;
  logic [BURST_W-1:0] w_in_burst_r;
  logic [BURST_W:0] aw_ahead_r;
  logic aw_valid_r;
  unit_t aw_addr_r;
  logic [BURST_W-1:0] aw_beats_r;

  logic [BURST_W-1:0] aw_length;
  logic aw_load;
  logic w_allowed;
  logic w_last;
  logic [BURST_W-1:0] w_next_burst;
  logic w_fire;

  // compression and packing
  logic pack_idle;
  logic pack_in_valid;
  logic pack_in_ready;
  logic pack_out_valid;
  logic pack_out_last;

  logic bq_ready;
  logic bq_valid;
  burst_t bq_head;
  logic bresp_fire;
  logic bready_r;

  logic retire_push;
  retire_t retire_in;
  logic retire_ready;
  logic retire_valid;
  retire_t retire_head;
  logic retire_pop;
  logic b_retire;

  assign o_wb_ready = 1'b1;

  // entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      requested_r <= '0;
      issued_r <= '0;
      aborted_r <= '0;
      ended_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        requested_r[i_alloc_entry] <= 1'b0;
        issued_r[i_alloc_entry] <= 1'b0;
        aborted_r[i_alloc_entry] <= 1'b0;
        ended_r[i_alloc_entry] <= 1'b0;
      end
      if (i_wb_valid) begin
        requested_r[i_wb_entry] <= 1'b1;
        if (i_wb_aborted) aborted_r[i_wb_entry] <= 1'b1;
      end

      // an abort drops every write-back of the job that has not started
      for (int e = 0; e < HAZ_ENTRIES; e++) begin
        if (i_abort_valid && job_r[e] == i_abort_job && !issued_r[e] && !ended_r[e]) begin
          aborted_r[e] <= 1'b1;
        end
        if (i_jobend_valid && job_r[e] == i_jobend_job) ended_r[e] <= 1'b1;
      end

      if (pick_fire) issued_r[pick] <= 1'b1;
      if (retire_pop) begin
        requested_r[retire_head.entry] <= 1'b0;
        issued_r[retire_head.entry] <= 1'b0;
      end
    end
  end

  // the job of an entry is compared with every abort and job end, so it is reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) job_r <= '0;
    else if (i_alloc_valid) job_r[i_alloc_entry] <= i_alloc_job;
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      slot_r[i_alloc_entry] <= i_alloc_slot;
      r_r[i_alloc_entry] <= i_alloc_r;
      ncb_r[i_alloc_entry] <= i_alloc_ncb;
      beats_r[i_alloc_entry] <= i_alloc_beats;
      groups_r[i_alloc_entry] <= i_alloc_groups;
      fmt_r[i_alloc_entry] <= i_alloc_fmt;
      scale_r[i_alloc_entry] <= i_alloc_scale;
      start_r[i_alloc_entry] <= i_alloc_start;
      lane_slot_r[i_alloc_entry] <= i_alloc_lane_slot;
      slots_log_r[i_alloc_entry] <= i_alloc_slots_log;
    end
    if (i_gen_valid) gen_r[i_gen_entry] <= i_gen;
    if (i_wb_valid) begin
      core_r[i_wb_entry]   <= i_wb_core;
      buffer_r[i_wb_entry] <= i_wb_buffer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cancel_r <= '0;
    else if (i_wb_valid) cancel_r[i_wb_entry] <= i_wb_cancel;
  end

  // jobs with a write-back under way, one decoded job per entry
  always_comb begin
    o_job_writing = '0;
    for (int e = 0; e < HAZ_ENTRIES; e++) begin
      if (issued_r[e] && !ended_r[e]) o_job_writing[job_r[e]] = 1'b1;
    end
  end

  // an aborted entry leaves at once, others wait for older overlapping accesses
  always_comb begin
    for (int e = 0; e < HAZ_ENTRIES; e++) begin
      candidate[e] = requested_r[e] && !issued_r[e]
          && (aborted_r[e] || (!i_blocked[e] && (cancel_r[e] || !eng_valid_r)));
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int e = HAZ_ENTRIES - 1; e >= 0; e--) begin
      if (candidate[e]) begin
        pick_valid = 1'b1;
        pick = haz_t'(e);
      end
    end
  end

  // a B response that ends a write-back has the retire queue first
  assign pick_fire = pick_valid && !b_retire && retire_ready;
  assign engine_start = pick_fire && !aborted_r[pick] && !cancel_r[pick];

  // Engine, one write-back at a time on AW and W. The block's counts and addresses load a cycle
  // after the start, from the entry rather than from the selection, to keep the selection's path
  // short, and the read-out starts after them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_valid_r <= 1'b0;
      eng_load_r  <= 1'b0;
    end else begin
      eng_load_r <= engine_start;
      if (engine_start) begin
        eng_valid_r <= 1'b1;
      end else if (eng_started_r && aw_left_r == '0 && w_left_r == '0) begin
        eng_valid_r <= 1'b0;
      end
    end
  end

  // the read-out start leaves from registers, loaded with the block's counts
  always_comb begin
    o_wbrd_start_valid = '0;
    o_wbrd_start_valid[eng_core_r] = eng_valid_r && !eng_load_r && !eng_started_r;
  end

  always_ff @(posedge i_clk) begin
    if (eng_load_r) begin
      o_wbrd_start_buffer <= buffer_r[eng_entry_r];
      o_wbrd_start_beats <= groups_r[eng_entry_r];
      o_wbrd_start_slot <= lane_slot_r[eng_entry_r];
      o_wbrd_start_slots_log <= slots_log_r[eng_entry_r];
    end
  end

  assign aw_length = burst_beats(aw_unit_r[5:0], aw_left_r);
  assign aw_load = eng_valid_r && aw_left_r != '0 && (!aw_valid_r || i_harq_awready) && bq_ready;

  // W beats follow their burst's address
  assign w_allowed = aw_ahead_r != '0;
  assign w_last = w_in_burst_r == BURST_W'(1);
  assign w_next_burst = burst_beats(w_unit_r[5:0] + 1'b1, w_left_r - 1'b1);
  assign w_fire = o_harq_wvalid && i_harq_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_started_r <= 1'b0;
      aw_left_r <= '0;
      w_left_r <= '0;
      w_in_burst_r <= '0;
      aw_ahead_r <= '0;
    end else begin
      if (engine_start) begin
        eng_started_r <= 1'b0;
      end else if (o_wbrd_start_valid[eng_core_r] && i_wbrd_start_ready[eng_core_r]) begin
        eng_started_r <= 1'b1;
      end

      if (eng_load_r) begin
        aw_left_r <= beats_r[eng_entry_r];
        w_left_r <= beats_r[eng_entry_r];
        w_in_burst_r <= '0;
      end else begin
        if (aw_load) aw_left_r <= aw_left_r - beats_t'(aw_length);

        // the burst length is taken ahead of its first beat, so WLAST comes from a register
        if (w_fire) begin
          w_left_r <= w_left_r - 1'b1;
          w_in_burst_r <= w_last ? w_next_burst : w_in_burst_r - 1'b1;
        end else if (w_in_burst_r == '0) begin
          w_in_burst_r <= burst_beats(w_unit_r[5:0], w_left_r);
        end
      end
      aw_ahead_r <= aw_ahead_r + (BURST_W + 1)'(aw_load) - (BURST_W + 1)'(w_fire && w_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (engine_start) begin
      eng_entry_r <= pick;
      eng_core_r  <= core_r[pick];
    end
    if (eng_load_r) begin
      aw_unit_r <= start_r[eng_entry_r];
      w_unit_r  <= start_r[eng_entry_r];
    end else begin
      if (aw_load) aw_unit_r <= aw_unit_r + unit_t'(aw_length);
      if (w_fire) w_unit_r <= w_unit_r + 1'b1;
    end
  end

  // address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (i_harq_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_addr_r  <= aw_unit_r;
      aw_beats_r <= aw_length;
    end
  end

  assign o_harq_awid = ID_HARQ;
  assign o_harq_awaddr = {aw_addr_r, 6'b0};
  assign o_harq_awlen = 8'(aw_beats_r - 1'b1);
  assign o_harq_awsize = 3'd6;
  assign o_harq_awburst = 2'b01;
  assign o_harq_awvalid = aw_valid_r;

  // data channel, the core's read-out compressed and packed into storage beats
  assign pack_in_valid = eng_started_r && i_wbrd_valid[eng_core_r];

  always_comb begin
    o_wbrd_ready = '0;
    o_wbrd_ready[eng_core_r] = eng_started_r && pack_in_ready;
  end

  bt_harq_pack pack (
      .i_clk,
      .i_rst_n,
      .i_start (eng_load_r),
      .i_fmt   (fmt_r[eng_entry_r]),
      .i_scale (scale_r[eng_entry_r]),
      .i_ncb   (ncb_r[eng_entry_r]),
      .i_groups(groups_r[eng_entry_r]),
      .o_idle  (pack_idle),
      .i_valid (pack_in_valid),
      .o_ready (pack_in_ready),
      .i_data  (i_wbrd_data[eng_core_r]),
      .i_last  (i_wbrd_last[eng_core_r]),
      .o_valid (pack_out_valid),
      .i_ready (i_harq_wready && w_allowed),
      .o_data  (o_harq_wdata),
      .o_last  (pack_out_last)
  );

  assign o_harq_wvalid = pack_out_valid && w_allowed;
  assign o_harq_wlast  = w_last;
  assign o_harq_wstrb  = '1;

  // write responses
  bt_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(WRITE_BURSTS)
  ) burst_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(aw_load),
      .o_ready(bq_ready),
      .i_data (burst_t'{entry: eng_entry_r, last: aw_left_r == beats_t'(aw_length)}),
      .o_valid(bq_valid),
      .i_ready(bresp_fire),
      .o_data (bq_head),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
    end
  end

  assign o_harq_bready = bready_r;
  assign bresp_fire = i_harq_bvalid && bready_r;
  assign b_retire = bresp_fire && bq_head.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
    end else begin
      if (engine_start) error_r[pick] <= 1'b0;
      if (bresp_fire && i_harq_bresp[1]) error_r[bq_head.entry] <= 1'b1;
    end
  end

  // retire queue, one slot update or release per cycle
  always_comb begin
    retire_push = 1'b0;
    retire_in   = '{entry: pick, kind: RET_NONE};
    if (b_retire) begin
      retire_push = 1'b1;
      retire_in.entry = bq_head.entry;
      retire_in.kind = (error_r[bq_head.entry] || i_harq_bresp[1]) ? RET_ERROR : RET_SET;
    end else if (pick_fire && !engine_start) begin
      retire_push = 1'b1;
      retire_in.kind = aborted_r[pick] ? RET_NONE : RET_UNSET;
    end
  end

  bt_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(HAZ_ENTRIES)
  ) retire_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(retire_push),
      .o_ready(retire_ready),
      .i_data (retire_in),
      .o_valid(retire_valid),
      .i_ready(retire_pop),
      .o_data (retire_head),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    o_op = '0;
    o_op.slot = slot_r[retire_head.entry];
    o_op.gen = gen_r[retire_head.entry];
    o_op.r = r_r[retire_head.entry];
    case (retire_head.kind)
      RET_SET:   o_op.kind = OP_SET;
      RET_UNSET: o_op.kind = OP_UNSET;
      default:   o_op.kind = OP_WRITE_ERR;
    endcase
  end

  assign o_op_valid = retire_valid && retire_head.kind != RET_NONE;
  assign retire_pop = retire_valid && (retire_head.kind == RET_NONE || i_op_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release_valid <= 1'b0;
      o_write_retire  <= '0;
    end else begin
      o_release_valid <= retire_pop;
      o_write_retire  <= '0;
      if (retire_pop) o_write_retire[retire_head.entry] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_pop) begin
      o_release_core   <= core_r[retire_head.entry];
      o_release_buffer <= buffer_r[retire_head.entry];
    end
  end

`ifndef SYNTHESIS
  a_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid |-> !requested_r[i_wb_entry]);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bresp_fire |-> bq_valid);
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bresp_fire |-> i_harq_bid == ID_HARQ);
  a_retire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_retire |-> retire_ready);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_harq_awvalid && !i_harq_awready |=> o_harq_awvalid && $stable(
      o_harq_awaddr
  ) && $stable(
      o_harq_awlen
  ));
  a_storage_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> pack_out_last == (w_left_r == beats_t'(1)))
  else $error("packed beats differ from the block's storage beats");
  a_w_burst_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_harq_wvalid |-> w_in_burst_r != '0);
  a_engine_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_load_r |-> aw_left_r == '0 && w_left_r == '0);
  a_engine_idle_pack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_load_r |-> pack_idle);
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_load |-> 32'(aw_unit_r[5:0]) + 32'(aw_length) <= 64);
  a_engine_entry_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_valid_r |-> issued_r[eng_entry_r]);
`endif

endmodule
`default_nettype wire
