`default_nettype none
module bt_slot_env_fv
  import bt_pkg::*;
  import bt_harq_pkg::*;
#(
    // start just after the reset sweep, which is too deep for a cover search
    parameter bit SWEPT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_op_valid,
    input slot_op_t i_op,
    input slot_t    i_view_slot,
    input slot_t    i_watch
);

  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  // reset in the first cycle only, or never when the run starts swept
  if (SWEPT) begin : g_no_reset
    always_comb assume (i_rst_n);
  end else begin : g_reset
    always_comb assume (started_r ? i_rst_n : !i_rst_n);
  end

  // design under proof
  logic op_ready;

  bt_harq_slot u_slot (
      .i_clk,
      .i_rst_n,
      .i_op_valid,
      .o_op_ready(op_ready),
      .i_op,
      .o_result_valid(),
      .o_result(),
      .o_wr_err_valid(),
      .o_wr_err_slot(),
      .i_view_slot,
      .o_view()
  );

  bt_slot_fv #(
      .ALL_SLOTS(1'b0)
  ) slot_fv (
      .i_clk,
      .i_rst_n,
      .i_watch,
      .i_sweep(u_slot.sweep_r),
      .i_op_valid(u_slot.s1_valid_r),
      .i_op(u_slot.s1_op_r),
      .i_current(u_slot.current),
      .i_we(u_slot.ram_we),
      .i_waddr(u_slot.ram_waddr),
      .i_wdata(u_slot.ram_wdata)
  );

  // one free slot, the same in every cycle
  slot_t watch_r;
  always_ff @(posedge i_clk) watch_r <= i_watch;
  always_comb begin
    if (started_r) assume (i_watch == watch_r);
  end

  // bit indices stay below MAX_CB, as the table's own assertion requires
  always_comb assume (32'(i_op.r) < MAX_CB);

  // The table RAM is cut away and only the watched slot is modelled: a read returns the
  // slot's word as it was before a write in the same cycle.
  slot_word_t read_word_r;
  always_ff @(posedge i_clk) begin
    if (u_slot.take && i_op.slot == i_watch) read_word_r <= slot_fv.shadow_r[0];
  end

  always_comb begin
    if (u_slot.s1_valid_r && u_slot.s1_op_r.slot == i_watch) begin
      assume (slot_word_t'(u_slot.ram_rdata) == read_word_r);
    end
  end

  if (SWEPT) begin : g_swept
    localparam slot_word_t swept = '{
        info: '{gen: '0, state: SLOT_INVALID, rec_fmt: HARQ_FMT_8, default: '0},
        bitmap: '0
    };
    always_comb begin
      if (!started_r) begin
        assume (!u_slot.sweep_r && !u_slot.s1_valid_r && !u_slot.fwd_valid_r);
        assume (!u_slot.o_result_valid && !u_slot.o_wr_err_valid);
        assume (slot_fv.known_r[0] && !slot_fv.prev_retire_r && !slot_fv.prev_clear_r);
        assume (slot_fv.shadow_r[0] == swept);
      end
    end
  end

`ifdef FORMAL

  // lemmas for induction: the sweep, the forwarding register and the read data
  always_comb begin
    if (i_rst_n) begin
      l_sweep : assert (!u_slot.sweep_r || (!u_slot.s1_valid_r && !u_slot.fwd_valid_r));
      l_known :
      assert (SWEPT || slot_fv.known_r[0] == (!u_slot.sweep_r || i_watch < u_slot.sweep_slot_r));
      l_clean :
      assert (!slot_fv.known_r[0] || slot_fv.shadow_r[0].info.state != SLOT_INVALID
              || (!slot_fv.shadow_r[0].info.rec_valid && slot_fv.shadow_r[0].bitmap == '0));
      l_forward :
      assert (!(u_slot.fwd_valid_r && u_slot.fwd_slot_r == i_watch)
              || u_slot.fwd_word_r == slot_fv.shadow_r[0]);
      l_read :
      assert (!(u_slot.s1_valid_r && u_slot.s1_op_r.slot == i_watch)
              || (u_slot.fwd_valid_r && u_slot.fwd_slot_r == i_watch)
              || read_word_r == slot_fv.shadow_r[0]);
      c_forwarded :
      cover (u_slot.s1_valid_r && u_slot.s1_op_r.slot == i_watch && u_slot.fwd_valid_r
             && u_slot.fwd_slot_r == i_watch);
    end
  end

`endif

endmodule
`default_nettype wire
