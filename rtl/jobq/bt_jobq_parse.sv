`default_nettype none
module bt_jobq_parse
  import bt_pkg::*;
  import bt_jobq_pkg::*;
#(
    // the encoder's rules: no iteration limit, no harq fields
    parameter bit ENCODER = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_fetched_valid,
    output logic     o_fetched_ready,
    input  fetched_t i_fetched,

    // job with its descriptor fields filled in, derived fields still 0
    output logic    o_valid,
    input  logic    i_ready,
    output job_t    o_job,
    output seg_in_t o_seg,
    output logic    o_field_err
);

  // g at or above 2^26 cannot meet the E limit, so the divider never sees it
  localparam int unsigned G_SCREEN = DIVIDEND_W;

  // reserved fields and address bits 63:40 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t   desc;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t    job;
  seg_in_t seg;
  logic    field_err;
  logic    qm_ok;
  logic    format_err;
  logic    decoder_err;

  logic    valid_r;
  job_t    job_r;
  seg_in_t seg_r;
  logic    field_err_r;

  assign desc = i_fetched.desc;

  // field checks that need no segmentation
  always_comb begin
    case (desc.qm)
      4'd1, 4'd2, 4'd4, 4'd6, 4'd8: qm_ok = 1'b1;
      default: qm_ok = 1'b0;
    endcase
    format_err = (desc.harq_fmt == HARQ_FMT_RESERVED)
        || (desc.harq_fmt != HARQ_FMT_8 && desc.harq_scale > SCALE_W'(HARQ_SCALE_MAX));
    decoder_err = (desc.iter_limit == '0) || (desc.harq_addr[5:0] != '0) || format_err;
    field_err = (desc.tbs < TBS_W'(24)) || (desc.tbs[2:0] != '0) || !qm_ok
        || (desc.layers == '0) || (desc.layers > NL_W'(4))
        || (desc.out_addr[4:0] != '0) || (desc.status_addr[4:0] != '0)
        || (desc.g[G_W-1:G_SCREEN] != '0) || (!ENCODER && decoder_err);
  end

  // descriptor fields of the job
  always_comb begin
    job = '0;
    job.tag = desc.tag;
    job.ring = i_fetched.ring;
    job.ring_index = i_fetched.index;
    job.job = i_fetched.job;
    job.bg2 = desc.bg2;
    job.a = desc.tbs;
    job.qm = desc.qm;
    job.soft_addr = desc.soft_addr[ADDR_W-1:0];
    job.out_addr = desc.out_addr[ADDR_W-1:0];
    job.status_addr = desc.status_addr[ADDR_W-1:0];
    if (!ENCODER) begin
      job.harq_addr = desc.harq_addr[ADDR_W-1:0];
      job.slot = desc.harq_slot;
      job.new_data = desc.new_data;
      job.harq_en = desc.harq_en;
      job.et_en = desc.et_en;
      job.adapt_en = desc.adapt_en;
      job.iter_limit = desc.iter_limit;
      job.harq_fmt = desc.harq_fmt;
      job.harq_scale = (desc.harq_fmt == HARQ_FMT_8) ? '0 : desc.harq_scale;
      for (int entry = 0; entry < NORM_ENTRIES; entry++) begin
        job.norm[entry] = norm_t'(desc.norm[4*entry+:4]) + 1'b1;
      end
    end

    seg.bg2 = desc.bg2;
    seg.g = desc.g;
    seg.qm = desc.qm;
    seg.layers = desc.layers;
    seg.rv = desc.rv;
    seg.tbs_lbrm = desc.tbs_lbrm;
  end

  assign o_fetched_ready = !valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      field_err_r <= 1'b0;
    end else if (o_fetched_ready) begin
      valid_r <= i_fetched_valid;
      if (i_fetched_valid) field_err_r <= field_err;
    end
  end

  // The descriptor fields are data, held while valid_r is set. They load whenever the stage
  // can take a job, so that the fetch's slot choice does not drive the wide load enable.
  always_ff @(posedge i_clk) begin
    if (o_fetched_ready) begin
      job_r <= job;
      seg_r <= seg;
    end
  end

  assign o_valid = valid_r;
  assign o_job = job_r;
  assign o_seg = seg_r;
  assign o_field_err = field_err_r;

`ifndef SYNTHESIS
  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_job
  ) && $stable(
      o_seg
  ) && $stable(
      o_field_err
  ))
  else $error("parsed job changed while stalled");
`endif

endmodule
`default_nettype wire
