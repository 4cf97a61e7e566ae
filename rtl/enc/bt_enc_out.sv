`default_nettype none
module bt_enc_out
  import bt_pkg::*;
  import bt_out_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block records and their bits
    input  logic                      i_blk_valid,
    output logic                      o_blk_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the record keeps every job parameter, and the unit needs its addresses and names only
    input  enc_blk_t                  i_blk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      i_bits_valid,
    output logic                      o_bits_ready,
    input  logic     [   RM_BITS-1:0] i_bits,
    input  logic     [RM_COUNT_W-1:0] i_bits_count,
    input  logic                      i_bits_last,

    input logic [JOB_SLOTS-1:0] i_aborted,

    // ring head writes
    input  logic         i_hwb_valid,
    output logic         o_hwb_ready,
    input  addr_t        i_hwb_addr,
    input  logic  [31:0] i_hwb_data,
    output logic         o_hwb_done_valid,
    output logic         o_hwb_done_err,

    // completion
    output logic      o_job_done_valid,
    output job_done_t o_job_done,
    output logic      o_wr_err_valid,
    output ring_t     o_wr_err_ring,
    output logic      o_hdr_issue_valid,
    output job_id_t   o_hdr_issue_job,
    output logic      o_block_pulse,
    output logic      o_job_pulse,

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
    input  logic  [           1:0] i_sys_bresp,
    input  logic                   i_sys_bvalid,
    output logic                   o_sys_bready,

    output logic o_busy
);

  typedef enum logic [1:0] {
    ST_RECORD,
    ST_BITS,
    ST_FLUSH
  } state_e;

  localparam int unsigned SIDE_W = $bits(word_tag_t);

  state_e state_r;
  state_e state_nxt;

  // job context
  job_id_t job_r;
  addr_t word_addr_r;
  addr_t status_addr_r;
  logic [TAG_W-1:0] tag_r;
  ring_t ring_r;
  logic [RIDX_W-1:0] ring_index_r;
  cb_t c_r;
  logic desc_err_r;
  logic bus_err_r;
  logic has_data_r;
  logic stopped_r;
  logic job_open_r;

  // current record
  logic discard_r;
  logic last_rec_r;

  logic blk_take;
  logic bits_take;
  logic stop_now;
  logic flush_take;

  // packer
  logic pack_valid;
  logic pack_ready;
  logic pack_flush;
  logic pack_wrap;
  word_tag_t pack_side_in;
  logic pack_out_valid;
  logic pack_out_ready;
  logic [PACK_OUT_W-1:0] pack_out_data;
  logic [SYS_STRB_W-1:0] pack_out_strb;
  logic pack_out_last;
  word_tag_t pack_side_out;
  logic pack_empty;

  // burst former and write port
  logic [SPACE_W-1:0] space;
  logic space_ok;
  logic beat_valid;
  beat_t beat;
  logic burst_valid;
  logic burst_ready;
  burst_t burst;
  logic wbeat_valid;
  logic wbeat_ready;
  wbeat_t wbeat;

  // headers
  logic rec_valid;
  logic rec_ready;
  enc_job_rec_t rec;
  logic hdr_valid;
  logic hdr_ready;
  addr_t hdr_addr;
  logic [SYS_DATA_W-1:0] hdr_data;
  job_id_t hdr_job;
  ring_t hdr_ring;
  logic hdr_pending;

  logic resp_valid;
  wr_tag_t resp_tag;
  logic resp_err;

  // records
  assign o_blk_ready = state_r == ST_RECORD;
  assign blk_take = i_blk_valid && o_blk_ready;
  assign stop_now = i_blk.drop || i_aborted[i_blk.job.job] || (!i_blk.first && stopped_r);

  // bits of a record that is stopped here are taken and thrown away
  assign o_bits_ready = state_r == ST_BITS && (discard_r || pack_ready);
  assign bits_take = i_bits_valid && o_bits_ready;

  // a flush ends the job's data at each stop and at its last record
  assign rec_valid = state_r == ST_FLUSH && last_rec_r && pack_ready;
  assign flush_take = state_r == ST_FLUSH && pack_ready && (!last_rec_r || rec_ready);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_RECORD: begin
        if (blk_take) state_nxt = i_blk.drop ? ST_FLUSH : ST_BITS;
      end
      ST_BITS: begin
        if (bits_take && i_bits_last) begin
          state_nxt = (last_rec_r || discard_r) ? ST_FLUSH : ST_RECORD;
        end
      end
      ST_FLUSH: begin
        if (flush_take) state_nxt = ST_RECORD;
      end
      default: state_nxt = ST_RECORD;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_RECORD;
      job_open_r <= 1'b0;
      stopped_r <= 1'b0;
      has_data_r <= 1'b0;
      bus_err_r <= 1'b0;
      discard_r <= 1'b0;
      last_rec_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (blk_take) begin
        discard_r  <= stop_now;
        last_rec_r <= i_blk.last;
        stopped_r  <= stop_now;
        if (i_blk.first) begin
          job_open_r <= 1'b1;
          has_data_r <= 1'b0;
          bus_err_r  <= i_blk.bus_err;
        end else begin
          bus_err_r <= bus_err_r || i_blk.bus_err;
        end
      end
      if (bits_take && !discard_r) has_data_r <= 1'b1;
      if (flush_take && last_rec_r) job_open_r <= 1'b0;
    end
  end

  // job fields, loaded with the first record
  always_ff @(posedge i_clk) begin
    if (blk_take && i_blk.first) begin
      job_r <= i_blk.job.job;
      status_addr_r <= i_blk.job.status_addr;
      tag_r <= i_blk.job.tag;
      ring_r <= i_blk.job.ring;
      ring_index_r <= i_blk.job.ring_index;
      c_r <= i_blk.job.c;
      desc_err_r <= i_blk.job.desc_err;
    end
  end

  // address of the word being filled
  always_ff @(posedge i_clk) begin
    if (blk_take && i_blk.first) word_addr_r <= i_blk.job.out_addr;
    else if (pack_wrap) word_addr_r <= word_addr_r + ADDR_W'(SYS_STRB_W);
  end

  // packer
  assign pack_valid = (state_r == ST_BITS && i_bits_valid && !discard_r)
                      || (state_r == ST_FLUSH && (!last_rec_r || rec_ready));
  assign pack_flush = state_r == ST_FLUSH;
  assign pack_side_in.addr = word_addr_r;
  assign pack_side_in.job = job_r;
  assign pack_side_in.ring = ring_r;

  bt_enc_out_pack #(
      .IN_W  (RM_BITS),
      .OUT_W (PACK_OUT_W),
      .SIDE_W(SIDE_W)
  ) u_pack (
      .i_clk,
      .i_rst_n,
      .i_valid(pack_valid),
      .o_ready(pack_ready),
      .i_flush(pack_flush),
      .i_data (i_bits),
      .i_count(i_bits_count),
      .i_side (pack_side_in),
      .o_wrap (pack_wrap),
      .o_valid(pack_out_valid),
      .i_ready(pack_out_ready),
      .o_data (pack_out_data),
      .o_strb (pack_out_strb),
      .o_last (pack_out_last),
      .o_side (pack_side_out),
      .o_empty(pack_empty)
  );

  // beats into the burst former, against its free space
  assign space_ok = space > SPACE_W'(1);
  assign pack_out_ready = space_ok;
  assign beat_valid = pack_out_valid && space_ok;

  // The job's last beat is marked as a status beat, because the burst former holds its newest
  // beat until a later one arrives and only a status beat closes a burst by itself.
  always_comb begin
    beat.data = flip_bytes(pack_out_data);
    beat.strb = pack_out_strb;
    beat.addr = pack_side_out.addr;
    beat.status = pack_out_last;
    beat.job = pack_side_out.job;
    beat.ring = pack_side_out.ring;
    beat.job_last = pack_out_last;
  end

  bt_out_burst u_burst (
      .i_clk,
      .i_rst_n,
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .o_space      (space),
      .o_burst_valid(burst_valid),
      .i_burst_ready(burst_ready),
      .o_burst      (burst),
      .o_wbeat_valid(wbeat_valid),
      .i_wbeat_ready(wbeat_ready),
      .o_wbeat      (wbeat)
  );

  // job headers
  assign rec.job = job_r;
  assign rec.status_addr = status_addr_r;
  assign rec.tag = tag_r;
  assign rec.ring = ring_r;
  assign rec.ring_index = ring_index_r;
  assign rec.c = c_r;
  assign rec.desc_err = desc_err_r;
  assign rec.bus_err = bus_err_r;
  assign rec.has_data = has_data_r;

  bt_enc_out_hdr u_hdr (
      .i_clk,
      .i_rst_n,
      .i_start_valid(blk_take && i_blk.first),
      .i_start_job  (i_blk.job.job),
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_aborted,
      .i_resp_valid (resp_valid),
      .i_resp_tag   (resp_tag),
      .i_resp_err   (resp_err),
      .o_hdr_valid  (hdr_valid),
      .i_hdr_ready  (hdr_ready),
      .o_hdr_addr   (hdr_addr),
      .o_hdr_data   (hdr_data),
      .o_hdr_job    (hdr_job),
      .o_hdr_ring   (hdr_ring),
      .o_job_done_valid,
      .o_job_done,
      .o_pending    (hdr_pending)
  );

  bt_out_wr u_wr (
      .i_clk,
      .i_rst_n,
      .i_burst_valid(burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst      (burst),
      .i_wbeat_valid(wbeat_valid),
      .o_wbeat_ready(wbeat_ready),
      .i_wbeat      (wbeat),
      .i_hdr_valid  (hdr_valid),
      .i_hdr_hold   (1'b0),
      .o_hdr_ready  (hdr_ready),
      .i_hdr_addr   (hdr_addr),
      .i_hdr_data   (hdr_data),
      .i_hdr_job    (hdr_job),
      .i_hdr_ring   (hdr_ring),
      .i_hwb_valid,
      .o_hwb_ready,
      .i_hwb_addr,
      .i_hwb_data,
      .o_resp_valid (resp_valid),
      .o_resp_tag   (resp_tag),
      .o_resp_err   (resp_err),
      .o_sys_awid,
      .o_sys_awaddr,
      .o_sys_awlen,
      .o_sys_awsize,
      .o_sys_awburst,
      .o_sys_awvalid,
      .i_sys_awready,
      .o_sys_wdata,
      .o_sys_wstrb,
      .o_sys_wlast,
      .o_sys_wvalid,
      .i_sys_wready,
      .i_sys_bid,
      .i_sys_bresp,
      .i_sys_bvalid,
      .o_sys_bready
  );

  // completion and errors
  assign o_hdr_issue_valid = hdr_valid && hdr_ready;
  assign o_hdr_issue_job = hdr_job;
  assign o_job_pulse = o_job_done_valid;
  assign o_block_pulse = bits_take && i_bits_last && !discard_r;
  assign o_hwb_done_valid = resp_valid && resp_tag.kind == WR_HEAD;
  assign o_hwb_done_err = resp_err;
  assign o_wr_err_valid = resp_valid && resp_err && resp_tag.kind != WR_HEAD;
  assign o_wr_err_ring = resp_tag.ring;

  assign o_busy = state_r != ST_RECORD || job_open_r || !pack_empty || hdr_pending;

`ifndef SYNTHESIS
  a_blk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      i_blk
  ))
  else $error("block record changed before it was taken");

  a_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bits_valid && !o_bits_ready |=> i_bits_valid && $stable(
      {i_bits, i_bits_count, i_bits_last}
  ))
  else $error("bit beat changed before it was taken");

  a_job_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_take |-> i_blk.first == !job_open_r)
  else $error("job started inside another or continued after its end");

  a_out_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_take && i_blk.first && !i_blk.job.desc_err
      |-> i_blk.job.out_addr[4:0] == '0 && i_blk.job.status_addr[4:0] == '0)
  else $error("output or status address not 32-byte aligned");

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> space != '0)
  else $error("beat sent without room in the burst former");
`endif

endmodule
`default_nettype wire
