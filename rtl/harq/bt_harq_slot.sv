`default_nettype none
module bt_harq_slot
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one operation per cycle, read in the first cycle and written in the second
    input  logic     i_op_valid,
    output logic     o_op_ready,
    input  slot_op_t i_op,

    // decision and query results, two cycles after the operation
    output logic         o_result_valid,
    output slot_result_t o_result,

    output logic  o_wr_err_valid,
    output slot_t o_wr_err_slot,

    // software view
    input  slot_t      i_view_slot,
    output slot_info_t o_view
);

  localparam int unsigned WORD_W = $bits(slot_word_t);
  localparam int unsigned INFO_W = $bits(slot_info_t);

  logic sweep_r;
  slot_t sweep_slot_r;

  logic s1_valid_r;
  slot_op_t s1_op_r;
  logic fwd_valid_r;
  slot_t fwd_slot_r;
  slot_word_t fwd_word_r;

  logic [WORD_W-1:0] ram_rdata;
  logic [INFO_W-1:0] view_rdata;
  logic view_unswept_r;
  slot_word_t current;
  slot_word_t next;
  logic write;
  logic same_gen;
  logic record_match;
  logic restart;
  logic combine;
  logic take;

  logic ram_we;
  slot_t ram_waddr;
  slot_word_t ram_wdata;

  assign o_op_ready = !sweep_r;
  assign take = i_op_valid && o_op_ready;

  // invalid at generation 0 after reset, one slot per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_slot_r <= '0;
    end else if (sweep_r) begin
      sweep_slot_r <= sweep_slot_r + 1'b1;
      if (sweep_slot_r == slot_t'(HARQ_SLOTS - 1)) sweep_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) s1_op_r <= i_op;
  end

  bt_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(HARQ_SLOTS)
  ) slot_ram (
      .i_clk,
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (take),
      .i_raddr(i_op.slot),
      .o_rdata(ram_rdata)
  );

  // the write of the previous cycle is not yet in the read data
  assign current = (fwd_valid_r && fwd_slot_r == s1_op_r.slot) ? fwd_word_r : slot_word_t'(ram_rdata);
  assign same_gen = current.info.gen == s1_op_r.gen;
  assign record_match = current.info.rec_valid && current.info.state != SLOT_INVALID
      && current.info.rec_c == s1_op_r.c && current.info.rec_ncb == s1_op_r.ncb
      && current.info.rec_fmt == s1_op_r.fmt && current.info.rec_scale == s1_op_r.scale;
  assign restart = s1_op_r.new_data || !record_match;

  always_comb begin
    next = current;
    write = 1'b0;
    combine = 1'b0;
    case (s1_op_r.kind)
      OP_DECIDE: begin
        write = 1'b1;
        next.info.state = SLOT_HELD;
        if (restart) begin
          next.info.gen = current.info.gen + 1'b1;
          next.info.rec_valid = 1'b1;
          next.info.rec_c = s1_op_r.c;
          next.info.rec_ncb = s1_op_r.ncb;
          next.info.rec_fmt = s1_op_r.fmt;
          next.info.rec_scale = s1_op_r.scale;
          next.bitmap = '0;
        end else begin
          combine = current.bitmap[s1_op_r.r];
        end
      end
      OP_QUERY: begin
        combine = same_gen && current.info.state != SLOT_INVALID && current.bitmap[s1_op_r.r];
      end
      OP_SET: begin
        write = same_gen && current.info.state != SLOT_INVALID;
        next.bitmap[s1_op_r.r] = 1'b1;
      end
      OP_UNSET: begin
        write = same_gen;
        next.bitmap[s1_op_r.r] = 1'b0;
      end
      OP_WRITE_ERR, OP_INVALID: begin
        write = same_gen;
        next.info = '{gen: current.info.gen, state: SLOT_INVALID, rec_fmt: HARQ_FMT_8, default: '0};
        next.bitmap = '0;
      end
      OP_JOBEND: begin
        write = same_gen && current.info.state != SLOT_INVALID;
        if (s1_op_r.force_invalid) begin
          next.info   = '{gen: current.info.gen, state: SLOT_INVALID, rec_fmt: HARQ_FMT_8, default: '0};
          next.bitmap = '0;
        end else begin
          next.info.state = s1_op_r.pass ? SLOT_DONE : SLOT_HELD;
        end
      end
      OP_SW_CLEAR: begin
        write = 1'b1;
        next.info = '{gen: current.info.gen + 1'b1, state: SLOT_EMPTY, rec_fmt: HARQ_FMT_8, default: '0};
        next.bitmap = '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    ram_we = sweep_r || (s1_valid_r && write);
    ram_waddr = sweep_r ? sweep_slot_r : s1_op_r.slot;
    ram_wdata = next;
    if (sweep_r) begin
      ram_wdata = '{info: '{gen: '0, state: SLOT_INVALID, rec_fmt: HARQ_FMT_8, default: '0}, bitmap: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= s1_valid_r && write;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_slot_r <= s1_op_r.slot;
    fwd_word_r <= next;
  end

  // results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result_valid <= 1'b0;
      o_wr_err_valid <= 1'b0;
    end else begin
      o_result_valid <= s1_valid_r && (s1_op_r.kind == OP_DECIDE || s1_op_r.kind == OP_QUERY);
      o_wr_err_valid <= s1_valid_r && s1_op_r.kind == OP_WRITE_ERR;
    end
  end

  always_ff @(posedge i_clk) begin
    o_result.gen <= next.info.gen;
    o_result.restarted <= s1_op_r.kind == OP_DECIDE && restart && !s1_op_r.new_data;
    o_result.combine <= combine;
    o_wr_err_slot <= s1_op_r.slot;
  end

  // software view, a copy of the slot information
  bt_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(HARQ_SLOTS)
  ) view_ram (
      .i_clk,
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata.info),
      .i_re   (1'b1),
      .i_raddr(i_view_slot),
      .o_rdata(view_rdata)
  );

  // a slot the sweep has not reached yet still holds its state from before reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) view_unswept_r <= 1'b1;
    else view_unswept_r <= sweep_r && i_view_slot >= sweep_slot_r;
  end

  assign o_view = view_unswept_r ?
      '{gen: '0, state: SLOT_INVALID, rec_fmt: HARQ_FMT_8, default: '0}
      : slot_info_t'(view_rdata);

`ifndef SYNTHESIS
  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !s1_valid_r);
  a_bit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_op_r.kind != OP_SW_CLEAR && s1_op_r.kind != OP_INVALID |-> 32'(s1_op_r.r) < MAX_CB);
  a_result_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid);
`endif

endmodule
`default_nettype wire
