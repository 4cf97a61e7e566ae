`default_nettype none
module bt_csr
  import bt_pkg::*;
  import bt_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4 subordinate
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // protection is ignored
    input  logic [           2:0] i_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // rings, to and from the job queue
    output logic                              o_enable,
    output logic  [         31:0]             o_age_limit,
    output logic  [NUM_RINGS-1:0]             o_ring_enable,
    output logic  [NUM_RINGS-1:0]             o_ring_restart,
    output addr_t [NUM_RINGS-1:0]             o_ring_base,
    output logic  [NUM_RINGS-1:0][RIDX_W-1:0] o_ring_size,
    output logic  [NUM_RINGS-1:0][RIDX_W-1:0] o_ring_tail,
    output logic  [NUM_RINGS-1:0]             o_ring_halted,
    input  logic                              i_desc_rd_err_valid,
    input  ring_t                             i_desc_rd_err_ring,
    input  logic                              i_idle,
    input  logic  [NUM_RINGS-1:0]             i_read_start,
    input  logic  [NUM_RINGS-1:0]             i_read_job,
    input  logic  [NUM_RINGS-1:0]             i_read_drop,

    // abort
    output logic               o_abort_req_valid,
    output ring_t              o_abort_req_ring,
    output logic  [RIDX_W-1:0] o_abort_req_index,
    input  logic               i_abort_rsp_valid,
    input  logic               i_abort_rsp_found,

    // harq slot view and commands
    output slot_t                   o_slot_sel,
    input  slot_state_e             i_slot_state,
    input  gen_t                    i_slot_gen,
    input  logic                    i_slot_rec_valid,
    input  cb_t                     i_slot_rec_c,
    input  logic        [NCB_W-1:0] i_slot_rec_ncb,
    input  harq_fmt_e               i_slot_rec_fmt,
    input  harq_scale_t             i_slot_rec_scale,
    output logic                    o_slot_clear_valid,
    output slot_t                   o_slot_clear_slot,
    input  logic                    i_slot_clear_done,
    input  logic                    i_harq_err_valid,
    input  slot_t                   i_harq_err_slot,

    // completions and head writes through the output unit
    input  logic             i_job_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // completions of a ring arrive in ring order, so the ring counts them by ring alone
    input  job_done_t        i_job_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             i_wr_err_valid,
    input  ring_t            i_wr_err_ring,
    output logic             o_hwb_valid,
    input  logic             i_hwb_ready,
    output addr_t            o_hwb_addr,
    output logic      [31:0] o_hwb_data,
    input  logic             i_hwb_done_valid,
    input  logic             i_hwb_done_err,

    // counters
    input logic [NUM_CORES-1:0] i_core_busy,
    input logic [NUM_CORES-1:0] i_core_iter_pulse,
    input logic [NUM_CORES-1:0] i_core_block_pulse,
    input logic [NUM_CORES-1:0] i_pack_start,

    // packing, to the dispatcher
    output logic      o_pack_enable,
    output pack_log_t o_pack_max_log,

    output logic o_irq
);

  localparam int unsigned GLOBAL_REGS = 1 << (RING_STRIDE_W - 2);
  localparam int unsigned CLEARS_W = $clog2(SLOT_CLEARS + 1);

  logic global_write;
  logic global_hit;
  logic [11:0] offset_r;
  logic setup_read;
  // the harq registers take only the low bits of a write, the counters only a word offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic [11:0] offset;
  logic [31:0] merged;
  logic [31:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_RINGS-1:0] ring_write;
  ring_reg_e ring_reg;
  ring_reg_e read_reg;
  logic [GLOBAL_REGS-1:0][31:0] global_image;
  logic [31:0] slot_rdata;
  logic [31:0] count_rdata;
  logic [NUM_RINGS-1:0][31:0] ring_rdata;
  logic count_clear;
  logic [IRQ_W-1:0] irq_set;
  // the interrupt status stays visible under this name to the unit bench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IRQ_W-1:0] irq_status_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic info_read_r;
  logic record_read_r;
  logic harq_err_seen_r;
  slot_t harq_err_slot_r;
  slot_t slot_sel_r;
  logic slot_clear_r;
  logic [CLEARS_W-1:0] clears_r;
  logic pwrite_r;
  logic slot_hold;
  logic harq_err_clear;
  logic pack_enable_r;
  pack_log_t pack_max_log_r;

  logic [NUM_RINGS-1:0] ring_done;
  logic [NUM_RINGS-1:0] ring_wr_err;
  logic [NUM_RINGS-1:0] ring_desc_err;
  logic [NUM_RINGS-1:0] irq_done;
  logic [NUM_RINGS-1:0] irq_error;
  logic [NUM_RINGS-1:0] wb_req;
  addr_t [NUM_RINGS-1:0] wb_addr;
  logic [NUM_RINGS-1:0][RIDX_W-1:0] wb_head;
  logic [NUM_RINGS-1:0] wb_take;
  logic [NUM_RINGS-1:0] wb_done;
  logic wb_err;

  // apb decode, global registers, interrupt and abort
  bt_csr_regs regs (
      .i_clk,
      .i_rst_n,
      .i_apb_psel,
      .i_apb_penable,
      .i_apb_pwrite,
      .i_apb_paddr,
      .i_apb_pwdata,
      .i_apb_pstrb,
      .o_apb_pready,
      .o_apb_prdata,
      .o_apb_pslverr,
      .i_hold(slot_hold),
      .o_global_write(global_write),
      .o_global_hit(global_hit),
      .o_offset(offset_r),
      .o_read_offset(offset),
      .o_setup_read(setup_read),
      .o_merged(merged),
      .o_write_bits(write_bits),
      .o_ring_write(ring_write),
      .o_ring_reg(ring_reg),
      .o_read_reg(read_reg),
      .i_global_image(global_image),
      .i_late_rdata(slot_rdata),
      .i_ring_rdata(ring_rdata),
      .i_count_rdata(count_rdata),
      .o_count_clear(count_clear),
      .o_enable,
      .o_age_limit,
      .i_ring_halted(o_ring_halted),
      .i_idle,
      .o_abort_req_valid,
      .o_abort_req_ring,
      .o_abort_req_index,
      .i_abort_rsp_valid,
      .i_abort_rsp_found,
      .i_irq_set(irq_set),
      .o_irq_status(irq_status_r),
      .o_irq
  );

  // harq registers of the global block
  always_comb begin
    global_image = '0;
    global_image[REG_HARQ_ERR[5:2]] = {16'd0, harq_err_slot_r, 7'd0, harq_err_seen_r};
    global_image[REG_SLOT_SEL[5:2]] = 32'(slot_sel_r);
    global_image[REG_PACK_CTRL[5:2]] = (32'(pack_max_log_r) << PACK_MAX_LSB)
        | (32'(pack_enable_r) << PACK_ENABLE_BIT);
  end

  // packing control, read by the dispatcher when a pack opens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_enable_r  <= PACK_ENABLE_RESET;
      pack_max_log_r <= PACK_MAX_RESET;
    end else if (global_write && offset_r == REG_PACK_CTRL) begin
      pack_enable_r  <= merged[PACK_ENABLE_BIT];
      pack_max_log_r <= merged[PACK_MAX_LSB+:PACK_LOG_W];
    end
  end

  assign o_pack_enable  = pack_enable_r;
  assign o_pack_max_log = pack_max_log_r;

  // A clear waits in the HARQ unit until its slot table is free, for 256 cycles after reset
  // and behind the table's other operations. SLOT_CMD waits while every entry of its queue
  // is taken, and a read of the slot view waits until no clear is left, so that no clear is
  // lost and a read after a clear shows it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clears_r <= '0;
      pwrite_r <= 1'b0;
    end else begin
      clears_r <= clears_r + CLEARS_W'(slot_clear_r) - CLEARS_W'(i_slot_clear_done);
      pwrite_r <= i_apb_pwrite;
    end
  end

  assign slot_hold = global_hit && (pwrite_r ? offset_r == REG_SLOT_CMD
      && clears_r == CLEARS_W'(SLOT_CLEARS) : (offset_r == REG_SLOT_INFO
      || offset_r == REG_SLOT_RECORD) && clears_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_read_r   <= 1'b0;
      record_read_r <= 1'b0;
    end else begin
      info_read_r   <= setup_read && i_apb_paddr == APB_ADDR_W'(REG_SLOT_INFO)
          || info_read_r && slot_hold;
      record_read_r <= setup_read && i_apb_paddr == APB_ADDR_W'(REG_SLOT_RECORD)
          || record_read_r && slot_hold;
    end
  end

  // The slot view is read in the last cycle of the access phase, as a read right after a
  // SLOT_SEL write would otherwise see the old slot.
  always_comb begin
    slot_rdata = '0;
    if (info_read_r) begin
      slot_rdata = (32'(i_slot_rec_valid) << SLOT_INFO_VALID_BIT)
          | (32'(i_slot_gen) << SLOT_INFO_GEN_LSB) | 32'(i_slot_state);
    end
    if (record_read_r) begin
      slot_rdata = (32'(i_slot_rec_ncb) << SLOT_RECORD_NCB_LSB)
          | (32'(i_slot_rec_scale) << SLOT_RECORD_SCALE_LSB)
          | (32'(i_slot_rec_fmt) << SLOT_RECORD_FMT_LSB) | 32'(i_slot_rec_c);
    end
  end

  // SLOT_SEL is written in the setup phase, because the slot view of bt_harq arrives two
  // cycles after it and is read in the access phase of the next transfer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_sel_r <= '0;
    end else if (i_apb_psel && !i_apb_penable && i_apb_pwrite
                 && i_apb_paddr == APB_ADDR_W'(REG_SLOT_SEL)) begin
      slot_sel_r <= SLOT_W'(merge(32'(slot_sel_r), i_apb_pwdata, i_apb_pstrb));
    end
  end

  assign harq_err_clear = global_write && offset_r == REG_HARQ_ERR && write_bits[0];

  // interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE_LSB+:NUM_RINGS] = irq_done;
    irq_set[IRQ_ERROR_LSB+:NUM_RINGS] = irq_error;
    irq_set[IRQ_HARQ_BIT] = i_harq_err_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_err_seen_r <= 1'b0;
      harq_err_slot_r <= '0;
    end else begin
      if (harq_err_clear) begin
        harq_err_seen_r <= 1'b0;
        harq_err_slot_r <= '0;
      end
      if (i_harq_err_valid && (!harq_err_seen_r || harq_err_clear)) begin
        harq_err_seen_r <= 1'b1;
        harq_err_slot_r <= i_harq_err_slot;
      end
    end
  end

  // slot clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_clear_r <= 1'b0;
    else slot_clear_r <= global_write && offset_r == REG_SLOT_CMD && write_bits[0];
  end

  assign o_slot_sel = slot_sel_r;
  assign o_slot_clear_valid = slot_clear_r;
  assign o_slot_clear_slot = slot_sel_r;

  // counters
  bt_csr_count count (
      .i_clk,
      .i_rst_n,
      .i_clear(count_clear),
      .i_busy(i_core_busy),
      .i_iter_pulse(i_core_iter_pulse),
      .i_block_pulse(i_core_block_pulse),
      .i_pack_pulse(i_pack_start),
      .i_core(offset[CNT_STRIDE_W+CORE_W-1:CNT_STRIDE_W]),
      .i_reg(offset[3:2]),
      .o_rdata(count_rdata)
  );

  // rings
  always_comb begin
    ring_done = '0;
    ring_wr_err = '0;
    ring_desc_err = '0;
    if (i_job_done_valid) ring_done[i_job_done.ring] = 1'b1;
    if (i_wr_err_valid) ring_wr_err[i_wr_err_ring] = 1'b1;
    if (i_desc_rd_err_valid) ring_desc_err[i_desc_rd_err_ring] = 1'b1;
  end

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    bt_csr_ring ring_regs (
        .i_clk,
        .i_rst_n,
        .i_write(ring_write[ring]),
        .i_reg(ring_reg),
        .i_wdata(i_apb_pwdata),
        .i_wstrb(i_apb_pstrb),
        .i_read_reg(read_reg),
        .o_rdata(ring_rdata[ring]),
        .o_enable(o_ring_enable[ring]),
        .o_restart(o_ring_restart[ring]),
        .o_base(o_ring_base[ring]),
        .o_size(o_ring_size[ring]),
        .o_tail(o_ring_tail[ring]),
        .o_halted(o_ring_halted[ring]),
        .i_desc_rd_err(ring_desc_err[ring]),
        .i_read_start(i_read_start[ring]),
        .i_read_job(i_read_job[ring]),
        .i_read_drop(i_read_drop[ring]),
        .i_done(ring_done[ring]),
        .i_wr_err(ring_wr_err[ring]),
        .o_wb_req(wb_req[ring]),
        .o_wb_addr(wb_addr[ring]),
        .o_wb_head(wb_head[ring]),
        .i_wb_take(wb_take[ring]),
        .i_wb_done(wb_done[ring]),
        .i_wb_err(wb_err),
        .o_irq_done(irq_done[ring]),
        .o_irq_error(irq_error[ring])
    );
  end

  bt_csr_hwb hwb (
      .i_clk,
      .i_rst_n,
      .i_req(wb_req),
      .i_addr(wb_addr),
      .i_head(wb_head),
      .o_take(wb_take),
      .o_done(wb_done),
      .o_done_err(wb_err),
      .o_hwb_valid,
      .i_hwb_ready,
      .o_hwb_addr,
      .o_hwb_data,
      .i_hwb_done_valid,
      .i_hwb_done_err
  );

`ifndef SYNTHESIS
  a_slot_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_clear_valid |=> !o_slot_clear_valid);
  a_clear_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(clears_r) <= SLOT_CLEARS && !(i_slot_clear_done && clears_r == '0 && !slot_clear_r));
  a_one_ring_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ring_write));
`endif

endmodule
`default_nettype wire
