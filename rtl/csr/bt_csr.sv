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
    output logic                    o_slot_clear_valid,
    output slot_t                   o_slot_clear_slot,
    input  logic                    i_harq_err_valid,
    input  slot_t                   i_harq_err_slot,

    // completions and head writes through the output unit
    input  logic             i_job_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // completions of a ring arrive in ring order, so only the ring is needed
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

    output logic o_irq
);

  localparam int unsigned GLOBAL_REGS = 1 << (RING_STRIDE_W - 2);

  logic ready_r;
  logic access;
  logic write;
  logic setup;
  logic [11:0] offset;
  logic global_hit;
  logic count_hit;
  logic ring_hit;
  logic mapped;
  logic [11:0] offset_r;
  logic global_hit_r;
  logic count_hit_r;
  logic ring_hit_r;
  logic mapped_r;
  logic [GLOBAL_REGS-1:0][31:0] global_image;
  logic [31:0] rdata;
  logic [31:0] rdata_r;
  logic slverr_r;
  logic info_read_r;
  logic record_read_r;
  logic [31:0] slot_rdata;
  logic [31:0] merged;
  logic [IRQ_W-1:0] clear_mask;
  logic [31:0] count_rdata;
  ring_t ring_sel;
  ring_reg_e ring_reg;
  ring_t read_ring;
  ring_reg_e read_reg;
  logic [NUM_RINGS-1:0][31:0] ring_rdata;

  logic enable_r;
  logic [31:0] age_limit_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic harq_err_seen_r;
  slot_t harq_err_slot_r;
  logic abort_busy_r;
  logic abort_found_r;
  logic abort_done_r;
  logic abort_req_r;
  ring_t abort_ring_r;
  logic [RIDX_W-1:0] abort_index_r;
  slot_t slot_sel_r;
  logic slot_clear_r;
  logic irq_r;
  logic harq_err_clear;
  logic abort_start;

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
  logic [IRQ_W-1:0] irq_set;

  // no transfer is accepted in reset or in the cycle it ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  // address decode
  assign offset = i_apb_paddr[11:0];
  assign global_hit = i_apb_paddr[APB_ADDR_W-1:6] == '0 && offset <= REG_CNT_CTRL;
  assign count_hit = i_apb_paddr[APB_ADDR_W-1:6] == 10'(CNT_BASE >> 6)
      && i_apb_paddr[3:2] != 2'(CNT_REGS);
  assign ring_hit = i_apb_paddr[APB_ADDR_W-1:8] == 8'(RING_BASE >> 8)
      && i_apb_paddr[RING_STRIDE_W-1:2] < RING_REG_W'(RING_REGS);
  assign mapped = offset[1:0] == '0 && (global_hit || count_hit || ring_hit);

  // The decode is registered in every cycle, so that the access phase writes with the
  // decode of its setup phase. PADDR holds the same address in both.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      global_hit_r <= 1'b0;
      count_hit_r <= 1'b0;
      ring_hit_r <= 1'b0;
    end else begin
      offset_r <= offset;
      global_hit_r <= global_hit;
      count_hit_r <= count_hit;
      ring_hit_r <= ring_hit;
    end
  end

  assign mapped_r = offset_r[1:0] == '0 && (global_hit_r || count_hit_r || ring_hit_r);
  assign access = i_apb_psel && i_apb_penable && ready_r;
  assign write = access && i_apb_pwrite && mapped_r;
  assign setup = i_apb_psel && !i_apb_penable;

  assign ring_sel = offset_r[RING_STRIDE_W+RING_W-1:RING_STRIDE_W];
  assign ring_reg = ring_reg_e'(offset_r[RING_STRIDE_W-1:2]);
  assign read_ring = offset[RING_STRIDE_W+RING_W-1:RING_STRIDE_W];
  assign read_reg = ring_reg_e'(offset[RING_STRIDE_W-1:2]);

  // global registers, by word
  always_comb begin
    global_image = '0;
    global_image[REG_ID[5:2]] = ID_VALUE;
    global_image[REG_VERSION[5:2]] = VERSION_VALUE;
    global_image[REG_CTRL[5:2]] = {31'd0, enable_r};
    global_image[REG_STATUS[5:2]] = {24'd0, o_ring_halted, 3'd0, i_idle};
    global_image[REG_AGE_LIMIT[5:2]] = age_limit_r;
    global_image[REG_IRQ_STATUS[5:2]] = 32'(irq_status_r);
    global_image[REG_IRQ_ENABLE[5:2]] = 32'(irq_enable_r);
    global_image[REG_HARQ_ERR[5:2]] = {16'd0, harq_err_slot_r, 7'd0, harq_err_seen_r};
    global_image[REG_ABORT_STATUS[5:2]] = {29'd0, abort_done_r, abort_found_r, abort_busy_r};
    global_image[REG_SLOT_SEL[5:2]] = 32'(slot_sel_r);
  end

  // read data, taken in the setup phase
  always_comb begin
    rdata = '0;
    if (global_hit) rdata = global_image[offset[5:2]];
    if (count_hit) rdata = count_rdata;
    if (ring_hit) rdata = ring_rdata[read_ring];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      slverr_r <= 1'b0;
      info_read_r <= 1'b0;
      record_read_r <= 1'b0;
    end else begin
      rdata_r <= (setup && !i_apb_pwrite && mapped) ? rdata : '0;
      slverr_r <= setup && !mapped;
      info_read_r <= setup && !i_apb_pwrite && global_hit && offset == REG_SLOT_INFO;
      record_read_r <= setup && !i_apb_pwrite && global_hit && offset == REG_SLOT_RECORD;
    end
  end

  // The slot view is read in the access phase, as a read right after a SLOT_SEL write would
  // otherwise see the old slot.
  always_comb begin
    slot_rdata = '0;
    if (info_read_r) slot_rdata = {15'd0, i_slot_rec_valid, 3'd0, i_slot_gen, 6'd0, i_slot_state};
    if (record_read_r) slot_rdata = {1'b0, i_slot_rec_ncb, 8'd0, i_slot_rec_c};
  end

  assign o_apb_pready = ready_r;
  assign o_apb_prdata = rdata_r | slot_rdata;
  assign o_apb_pslverr = slverr_r;

  assign merged = merge(global_image[offset_r[5:2]], i_apb_pwdata, i_apb_pstrb);
  assign clear_mask = IRQ_W'(i_apb_pwdata & strobe_mask(i_apb_pstrb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      age_limit_r <= AGE_LIMIT_RESET;
      irq_enable_r <= '0;
    end else if (write && global_hit_r) begin
      case (offset_r)
        REG_CTRL: enable_r <= merged[0];
        REG_AGE_LIMIT: age_limit_r <= merged;
        REG_IRQ_ENABLE: irq_enable_r <= merged[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // SLOT_SEL is written in the setup phase, because the slot view of bt_harq arrives two
  // cycles after it and is read in the access phase of the next transfer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_sel_r <= '0;
    end else if (setup && i_apb_pwrite && global_hit && offset == REG_SLOT_SEL) begin
      slot_sel_r <= SLOT_W'(merge(32'(slot_sel_r), i_apb_pwdata, i_apb_pstrb));
    end
  end

  assign harq_err_clear = write && global_hit_r && offset_r == REG_HARQ_ERR && clear_mask[0];
  assign abort_start = write && global_hit_r && offset_r == REG_ABORT && i_apb_pstrb[3]
                       && i_apb_pwdata[31];

  // interrupt status, a clear in the cycle of a new event loses
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE_LSB+:NUM_RINGS] = irq_done;
    irq_set[IRQ_ERROR_LSB+:NUM_RINGS] = irq_error;
    irq_set[IRQ_HARQ_BIT] = i_harq_err_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
      harq_err_seen_r <= 1'b0;
      harq_err_slot_r <= '0;
    end else begin
      if (write && global_hit_r && offset_r == REG_IRQ_STATUS) begin
        irq_status_r <= (irq_status_r & ~clear_mask) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      irq_r <= |(irq_status_r & irq_enable_r);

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

  assign o_irq = irq_r;

  // abort command, one at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_busy_r  <= 1'b0;
      abort_found_r <= 1'b0;
      abort_done_r  <= 1'b0;
      abort_req_r   <= 1'b0;
      abort_ring_r  <= '0;
      abort_index_r <= '0;
    end else begin
      abort_req_r <= 1'b0;
      if (abort_start && !abort_busy_r) begin
        abort_busy_r  <= 1'b1;
        abort_found_r <= 1'b0;
        abort_done_r  <= 1'b0;
        abort_req_r   <= 1'b1;
        abort_ring_r  <= i_apb_pstrb[2] ? i_apb_pwdata[16+:RING_W] : '0;
        abort_index_r <= RIDX_W'(i_apb_pwdata & strobe_mask(i_apb_pstrb));
      end else if (i_abort_rsp_valid) begin
        abort_busy_r  <= 1'b0;
        abort_found_r <= i_abort_rsp_found;
        abort_done_r  <= 1'b1;
      end
    end
  end

  assign o_abort_req_valid = abort_req_r;
  assign o_abort_req_ring  = abort_ring_r;
  assign o_abort_req_index = abort_index_r;

  // slot clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_clear_r <= 1'b0;
    else slot_clear_r <= write && global_hit_r && offset_r == REG_SLOT_CMD && clear_mask[0];
  end

  assign o_slot_sel = slot_sel_r;
  assign o_slot_clear_valid = slot_clear_r;
  assign o_slot_clear_slot = slot_sel_r;
  assign o_enable = enable_r;
  assign o_age_limit = age_limit_r;

  // counters
  bt_csr_count count (
      .i_clk,
      .i_rst_n,
      .i_clear(write && global_hit_r && offset_r == REG_CNT_CTRL && clear_mask[0]),
      .i_busy(i_core_busy),
      .i_iter_pulse(i_core_iter_pulse),
      .i_block_pulse(i_core_block_pulse),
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
        .i_write(write && ring_hit_r && ring_sel == ring_t'(ring)),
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
  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_abort_req_valid |=> !o_abort_req_valid);
  a_abort_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_rsp_valid |-> abort_busy_r);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready);
  a_address_from_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(i_apb_paddr));
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup));
`endif

endmodule
