`default_nettype none
module bt_csr_regs
  import bt_pkg::*;
  import bt_csr_pkg::*;
#(
    parameter logic [31:0] ID = ID_VALUE,
    parameter logic [31:0] VERSION = VERSION_VALUE,
    // one bit per mapped word of 0x000 to 0x03C
    parameter logic [15:0] GLOBAL_MAP = 16'hFFFF,
    parameter int unsigned IRQ_BITS = IRQ_W,
    // counter groups at 0x080 + 0x10 * group, of CNT_WORDS words each
    parameter int unsigned CNT_GROUPS = NUM_CORES,
    parameter int unsigned CNT_WORDS = CNT_REGS,
    localparam int unsigned GLOBAL_REGS = 1 << (RING_STRIDE_W - 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 subordinate
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,
    // wait states asked for by the enclosing unit in an access phase
    input  logic                  i_hold,

    // decode for the registers of the enclosing unit
    output logic                              o_global_write,
    output logic                              o_global_hit,
    output logic      [           11:0]       o_offset,
    output logic      [           11:0]       o_read_offset,
    output logic                              o_setup_read,
    output logic      [           31:0]       o_merged,
    output logic      [           31:0]       o_write_bits,
    output logic      [  NUM_RINGS-1:0]       o_ring_write,
    output ring_reg_e                         o_ring_reg,
    output ring_reg_e                         o_read_reg,
    input  logic      [GLOBAL_REGS-1:0][31:0] i_global_image,
    input  logic      [           31:0]       i_late_rdata,
    input  logic      [  NUM_RINGS-1:0][31:0] i_ring_rdata,
    input  logic      [           31:0]       i_count_rdata,
    output logic                              o_count_clear,

    // global control
    output logic                 o_enable,
    output logic [         31:0] o_age_limit,
    input  logic [NUM_RINGS-1:0] i_ring_halted,
    input  logic                 i_idle,

    // abort
    output logic               o_abort_req_valid,
    output ring_t              o_abort_req_ring,
    output logic  [RIDX_W-1:0] o_abort_req_index,
    input  logic               i_abort_rsp_valid,
    input  logic               i_abort_rsp_found,

    // interrupt
    input  logic [IRQ_BITS-1:0] i_irq_set,
    output logic [IRQ_BITS-1:0] o_irq_status,
    output logic                o_irq
);

  // the counters fill one 64-byte window
  localparam int unsigned CNT_WINDOW_W = 6;
  localparam int unsigned CNT_GROUP_W = CNT_WINDOW_W - CNT_STRIDE_W;

  logic ready_r;
  logic access;
  logic waiting;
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
  ring_t ring_sel;
  ring_t read_ring;

  logic enable_r;
  logic [31:0] age_limit_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] clear_mask;
  logic irq_r;
  logic abort_busy_r;
  logic abort_found_r;
  logic abort_done_r;
  logic abort_req_r;
  ring_t abort_ring_r;
  logic [RIDX_W-1:0] abort_index_r;
  logic abort_start;

  // no transfer is accepted in reset or in the cycle it ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  // address decode
  assign offset = i_apb_paddr[11:0];
  assign global_hit = i_apb_paddr[APB_ADDR_W-1:6] == '0 && GLOBAL_MAP[offset[5:2]];
  assign count_hit = i_apb_paddr[APB_ADDR_W-1:CNT_WINDOW_W] == 10'(CNT_BASE >> CNT_WINDOW_W)
      && 32'(i_apb_paddr[CNT_STRIDE_W+CNT_GROUP_W-1:CNT_STRIDE_W]) < CNT_GROUPS
      && 32'(i_apb_paddr[3:2]) < CNT_WORDS;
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
  assign access = i_apb_psel && i_apb_penable && ready_r && !i_hold;
  assign waiting = i_apb_psel && i_apb_penable && ready_r && i_hold;
  assign write = access && i_apb_pwrite && mapped_r;
  assign setup = i_apb_psel && !i_apb_penable;

  assign ring_sel = offset_r[RING_STRIDE_W+RING_W-1:RING_STRIDE_W];
  assign read_ring = offset[RING_STRIDE_W+RING_W-1:RING_STRIDE_W];

  // global registers by word, with the words of the enclosing unit
  always_comb begin
    global_image = i_global_image;
    global_image[REG_ID[5:2]] = ID;
    global_image[REG_VERSION[5:2]] = VERSION;
    global_image[REG_CTRL[5:2]] = {31'd0, enable_r};
    global_image[REG_STATUS[5:2]] = {24'd0, i_ring_halted, 3'd0, i_idle};
    global_image[REG_AGE_LIMIT[5:2]] = age_limit_r;
    global_image[REG_IRQ_STATUS[5:2]] = 32'(irq_status_r);
    global_image[REG_IRQ_ENABLE[5:2]] = 32'(irq_enable_r);
    global_image[REG_ABORT_STATUS[5:2]] = {29'd0, abort_done_r, abort_found_r, abort_busy_r};
  end

  // read data, taken in the setup phase
  always_comb begin
    rdata = '0;
    if (global_hit) rdata = global_image[offset[5:2]];
    if (count_hit) rdata = i_count_rdata;
    if (ring_hit) rdata = i_ring_rdata[read_ring];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r  <= '0;
      slverr_r <= 1'b0;
    end else begin
      rdata_r  <= (setup && !i_apb_pwrite && mapped) ? rdata : '0;
      slverr_r <= setup && !mapped;
    end
  end

  assign o_apb_pready = ready_r && !i_hold;
  assign o_apb_prdata = rdata_r | i_late_rdata;
  assign o_apb_pslverr = slverr_r;

  assign o_merged = merge(global_image[offset_r[5:2]], i_apb_pwdata, i_apb_pstrb);
  assign o_write_bits = i_apb_pwdata & strobe_mask(i_apb_pstrb);
  assign clear_mask = IRQ_BITS'(o_write_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      age_limit_r <= AGE_LIMIT_RESET;
      irq_enable_r <= '0;
    end else if (write && global_hit_r) begin
      case (offset_r)
        REG_CTRL: enable_r <= o_merged[0];
        REG_AGE_LIMIT: age_limit_r <= o_merged;
        REG_IRQ_ENABLE: irq_enable_r <= o_merged[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  assign abort_start = write && global_hit_r && offset_r == REG_ABORT && i_apb_pstrb[3]
                       && i_apb_pwdata[31];

  // interrupt status, a clear in the cycle of a new event loses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      if (write && global_hit_r && offset_r == REG_IRQ_STATUS) begin
        irq_status_r <= (irq_status_r & ~clear_mask) | i_irq_set;
      end else begin
        irq_status_r <= irq_status_r | i_irq_set;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;
  assign o_irq_status = irq_status_r;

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
        abort_index_r <= RIDX_W'(o_write_bits);
      end else if (i_abort_rsp_valid) begin
        abort_busy_r  <= 1'b0;
        abort_found_r <= i_abort_rsp_found;
        abort_done_r  <= 1'b1;
      end
    end
  end

  assign o_abort_req_valid = abort_req_r;
  assign o_abort_req_ring = abort_ring_r;
  assign o_abort_req_index = abort_index_r;
  assign o_enable = enable_r;
  assign o_age_limit = age_limit_r;

  // decode for the enclosing unit
  always_comb begin
    o_ring_write = '0;
    if (write && ring_hit_r) o_ring_write[ring_sel] = 1'b1;
  end

  assign o_global_write = write && global_hit_r;
  assign o_global_hit = global_hit_r;
  assign o_offset = offset_r;
  assign o_read_offset = offset;
  assign o_setup_read = setup && !i_apb_pwrite;
  assign o_ring_reg = ring_reg_e'(offset_r[RING_STRIDE_W-1:2]);
  assign o_read_reg = ring_reg_e'(offset[RING_STRIDE_W-1:2]);
  assign o_count_clear = write && global_hit_r && offset_r == REG_CNT_CTRL && o_write_bits[0];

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup || waiting));
  a_hold_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting |=> i_apb_psel && i_apb_penable);
  a_error_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> !write);
`endif

endmodule
`default_nettype wire
