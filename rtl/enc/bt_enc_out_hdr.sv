`default_nettype none
module bt_enc_out_hdr
  import bt_pkg::*;
  import bt_out_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job start and jobs whose data are all sent
    input  logic         i_start_valid,
    input  job_id_t      i_start_job,
    input  logic         i_rec_valid,
    output logic         o_rec_ready,
    input  enc_job_rec_t i_rec,

    input logic [JOB_SLOTS-1:0] i_aborted,

    // write responses
    input logic    i_resp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the ring of a response is routed in bt_enc_out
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
    output logic      o_pending
);

  localparam int unsigned JOB_COUNT_W = $clog2(JOB_SLOTS + 1);

  logic         [  JOB_SLOTS-1:0] written_r;
  logic         [  JOB_SLOTS-1:0] wr_err_r;

  logic                           rec_valid;
  enc_job_rec_t                   rec;
  logic         [JOB_COUNT_W-1:0] rec_count;
  logic                           wait_valid;
  logic                           wait_ready;
  hdr_wait_t                      wait_head;
  hdr_wait_t                      wait_in;
  logic         [JOB_COUNT_W-1:0] wait_count;

  logic                           resp_data;
  logic                           resp_header;
  logic                           issue;
  logic                           aborted;
  logic                           bus_err;
  logic                           error;
  logic                           done_error;
  enc_hdr_t                       header;

  assign resp_data   = i_resp_valid && i_resp_tag.kind == WR_DRAIN;
  assign resp_header = i_resp_valid && i_resp_tag.kind == WR_HEADER;

  // jobs in completion order
  bt_fifo_ram #(
      .WIDTH($bits(enc_job_rec_t)),
      .DEPTH(JOB_SLOTS)
  ) rec_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(i_rec_valid),
      .o_ready(o_rec_ready),
      .i_data (i_rec),
      .o_valid(rec_valid),
      .i_ready(issue),
      .o_data (rec),
      .o_count(rec_count)
  );

  // data written and data errors per job identifier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      wr_err_r  <= '0;
    end else begin
      for (int job = 0; job < JOB_SLOTS; job++) begin
        if (i_start_valid && i_start_job == job_id_t'(job)) begin
          written_r[job] <= 1'b0;
          wr_err_r[job]  <= 1'b0;
        end
        if (resp_data && i_resp_tag.job == job_id_t'(job)) begin
          if (i_resp_tag.job_last) written_r[job] <= 1'b1;
          if (i_resp_err) wr_err_r[job] <= 1'b1;
        end
      end
    end
  end

  // header image, fixed when the write port takes it
  assign aborted = i_aborted[rec.job];
  assign bus_err = rec.bus_err || wr_err_r[rec.job];
  assign error   = rec.desc_err || aborted || bus_err;

  always_comb begin
    header = '0;
    header.tag = rec.tag;
    header.done = 1'b1;
    header.desc_err = rec.desc_err;
    header.aborted = aborted;
    header.bus_err = bus_err;
    header.c = rec.desc_err ? cb_t'(0) : rec.c;
    header.ring_index = rec.ring_index;
    header.ring = rec.ring;
  end

  // the last data burst of a job is answered after every earlier one, because all use one ID
  assign o_hdr_valid = rec_valid && (written_r[rec.job] || !rec.has_data) && wait_ready;
  // a descriptor error may come from a misaligned status address, so the header goes to its beat
  assign o_hdr_addr = {rec.status_addr[ADDR_W-1:HDR_ALIGN_W], HDR_ALIGN_W'(0)};
  assign o_hdr_data = SYS_DATA_W'(header);
  assign o_hdr_job = rec.job;
  assign o_hdr_ring = rec.ring;
  assign issue = o_hdr_valid && i_hdr_ready;

  assign wait_in.ring = rec.ring;
  assign wait_in.ring_index = rec.ring_index;
  assign wait_in.job = rec.job;
  assign wait_in.error = error;

  bt_fifo #(
      .WIDTH($bits(hdr_wait_t)),
      .DEPTH(JOB_SLOTS)
  ) wait_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(issue),
      .o_ready(wait_ready),
      .i_data (wait_in),
      .o_valid(wait_valid),
      .i_ready(resp_header),
      .o_data (wait_head),
      .o_count(wait_count)
  );

  // completion on the header response
  assign o_job_done_valid = resp_header;
  assign o_job_done.ring = wait_head.ring;
  assign o_job_done.ring_index = wait_head.ring_index;
  assign done_error = wait_head.error || i_resp_err;
  assign o_job_done.error = done_error;
  assign o_job_done.tb_pass = !done_error;
  assign o_pending = (rec_count != '0) || wait_valid;

`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> o_rec_ready)
  else $error("job record pushed into a full queue");

  a_header_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_header |-> wait_valid && i_resp_tag.job == wait_head.job)
  else $error("header response for no header or another job");

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(rec_count) <= JOB_SLOTS && 32'(wait_count) <= JOB_SLOTS)
  else $error("job queues past their depth");
`endif

endmodule
`default_nettype wire
