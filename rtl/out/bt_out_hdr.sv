`default_nettype none
module bt_out_hdr
  import bt_pkg::*;
  import bt_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // from the drain
    input logic     i_job_start_valid,
    input job_id_t  i_job_start_job,
    input logic     i_rec_valid,
    input job_rec_t i_rec,
    input logic     i_crc_valid,
    input logic     i_crc_ok,

    // slot generation and abort
    input  logic                    i_job_new_valid,
    input  job_id_t                 i_job_new_job,
    input  logic                    i_gen_valid,
    input  job_id_t                 i_gen_job,
    input  gen_t                    i_gen,
    input  logic                    i_abort_valid,
    input  job_id_t                 i_abort_job,
    output logic    [JOB_SLOTS-1:0] o_abort_mask,

    // write responses
    input logic    i_resp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the ring of a response is routed in bt_out
    input wr_tag_t i_resp_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic    i_resp_err,

    // header write
    output logic                     o_hdr_valid,
    input  logic                     i_hdr_ready,
    output addr_t                    o_hdr_addr,
    output logic    [SYS_DATA_W-1:0] o_hdr_data,
    output job_id_t                  o_hdr_job,
    output ring_t                    o_hdr_ring,

    // completion
    output logic      o_job_done_valid,
    output job_done_t o_job_done,
    output logic      o_job_free_valid,
    output job_id_t   o_job_free_id,
    output logic      o_jobend_valid,
    output job_id_t   o_jobend_job,
    output logic      o_jobend_pass
);

  logic [JOB_SLOTS-1:0] written_r;
  logic [JOB_SLOTS-1:0] wr_err_r;
  logic [JOB_SLOTS-1:0] abort_r;
  gen_t [JOB_SLOTS-1:0] gen_r;

  logic rec_valid;
  job_rec_t rec;
  logic crc_valid;
  logic crc_ok;
  logic done_valid;
  hdr_done_t done_head;
  hdr_done_t done_in;
  logic done_ready;

  logic resp_drain;
  logic resp_header;

  logic tb_crc_ok;
  logic aborted;
  logic bus_err;
  logic tb_pass;
  logic [SYS_DATA_W-1:0] header;

  logic [$clog2(JOB_SLOTS+1)-1:0] rec_count;
  logic [$clog2(JOB_SLOTS+1)-1:0] crc_count;
  logic [$clog2(JOB_SLOTS+1)-1:0] done_count;
  logic rec_ready;
  logic crc_ready;

  assign resp_drain  = i_resp_valid && i_resp_tag.kind == WR_DRAIN;
  assign resp_header = i_resp_valid && i_resp_tag.kind == WR_HEADER;

  // jobs waiting for their data responses, in drain order
  bt_fifo_ram #(
      .WIDTH($bits(job_rec_t)),
      .DEPTH(JOB_SLOTS)
  ) rec_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(i_rec_valid),
      .o_ready(rec_ready),
      .i_data (i_rec),
      .o_valid(rec_valid),
      .i_ready(o_hdr_valid && i_hdr_ready),
      .o_data (rec),
      .o_count(rec_count)
  );

  bt_fifo #(
      .WIDTH(1),
      .DEPTH(JOB_SLOTS)
  ) crc_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(i_crc_valid),
      .o_ready(crc_ready),
      .i_data (i_crc_ok),
      .o_valid(crc_valid),
      .i_ready(o_hdr_valid && i_hdr_ready),
      .o_data (crc_ok),
      .o_count(crc_count)
  );

  // per-job state, indexed by job identifier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      wr_err_r  <= '0;
      abort_r   <= '0;
    end else begin
      for (int job = 0; job < JOB_SLOTS; job++) begin
        if (i_job_start_valid && i_job_start_job == job_id_t'(job)) begin
          written_r[job] <= 1'b0;
          wr_err_r[job]  <= 1'b0;
        end
        if (i_rec_valid && i_rec.desc_err && i_rec.job == job_id_t'(job)) written_r[job] <= 1'b1;
        if (resp_drain && i_resp_tag.job == job_id_t'(job)) begin
          if (i_resp_tag.job_last) written_r[job] <= 1'b1;
          if (i_resp_err) wr_err_r[job] <= 1'b1;
        end
        if (i_abort_valid && i_abort_job == job_id_t'(job)) abort_r[job] <= 1'b1;
        if (o_job_free_valid && o_job_free_id == job_id_t'(job)) abort_r[job] <= 1'b0;
      end
    end
  end

  // cleared at the dispatch of a job's first block, so a job without HARQ keeps generation 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
    end else begin
      for (int job = 0; job < JOB_SLOTS; job++) begin
        if (i_job_new_valid && i_job_new_job == job_id_t'(job)) gen_r[job] <= '0;
        if (i_gen_valid && i_gen_job == job_id_t'(job)) gen_r[job] <= i_gen;
      end
    end
  end

  assign o_abort_mask = abort_r;

  // header image
  assign aborted = rec.aborted || abort_r[rec.job];
  assign bus_err = rec.bus_err || wr_err_r[rec.job];
  assign tb_crc_ok = !rec.desc_err && !rec.aborted
                     && ((rec.c == cb_t'(1)) ? rec.single_crc_ok : crc_ok);
  assign tb_pass = tb_crc_ok && !aborted && rec.passed == rec.c;

  always_comb begin
    header = '0;
    header[15:0] = rec.tag;
    header[16] = 1'b1;
    header[17] = tb_pass;
    header[18] = tb_crc_ok;
    header[19] = rec.desc_err;
    header[20] = aborted;
    header[21] = bus_err;
    header[22] = rec.harq_rd_err;
    header[23] = rec.restarted;
    header[32+:CB_W] = rec.c;
    header[40+:CB_W] = rec.passed;
    header[48+:ITER_W] = rec.max_iter;
    header[64+:RIDX_W] = rec.ring_index;
    header[80+:RING_W] = rec.ring;
    header[96+:ITER_SUM_W] = rec.iter_sum;
    header[128+:SLOT_W] = rec.slot;
    header[136+:GEN_W] = rec.desc_err ? gen_t'(0) : gen_r[rec.job];
  end

  // the header waits for the responses of every data and block-word write of its job
  assign o_hdr_valid = rec_valid && crc_valid && written_r[rec.job] && done_ready;
  assign o_hdr_addr = rec.status_addr;
  assign o_hdr_data = header;
  assign o_hdr_job = rec.job;
  assign o_hdr_ring = rec.ring;

  assign done_in.job = rec.job;
  assign done_in.ring = rec.ring;
  assign done_in.ring_index = rec.ring_index;
  assign done_in.tb_pass = tb_pass;
  assign done_in.error = rec.desc_err || aborted || bus_err || rec.harq_rd_err;
  assign done_in.harq_seen = rec.harq_seen;

  bt_fifo #(
      .WIDTH($bits(hdr_done_t)),
      .DEPTH(JOB_SLOTS)
  ) done_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(o_hdr_valid && i_hdr_ready),
      .o_ready(done_ready),
      .i_data (done_in),
      .o_valid(done_valid),
      .i_ready(resp_header),
      .o_data (done_head),
      .o_count(done_count)
  );

  // completion on the header response
  assign o_job_done_valid = resp_header;
  assign o_job_done.ring = done_head.ring;
  assign o_job_done.ring_index = done_head.ring_index;
  assign o_job_done.tb_pass = done_head.tb_pass;
  assign o_job_done.error = done_head.error || i_resp_err;
  assign o_job_free_valid = resp_header;
  assign o_job_free_id = done_head.job;
  assign o_jobend_valid = resp_header && done_head.harq_seen;
  assign o_jobend_job = done_head.job;
  assign o_jobend_pass = done_head.tb_pass;

`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> rec_ready);
  a_crc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_valid |-> crc_ready);
  a_header_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resp_header |-> done_valid && i_resp_tag.job == done_head.job);
  a_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_count <= rec_count);
  a_done_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(done_count) <= JOB_SLOTS);
`endif

endmodule
`default_nettype wire
