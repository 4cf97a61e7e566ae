`default_nettype none
module bt_csr_ring
  import bt_pkg::*;
  import bt_csr_pkg::*;
#(
    parameter int unsigned JOBS = JOB_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access
    input  logic             i_write,
    input  ring_reg_e        i_reg,
    input  logic      [31:0] i_wdata,
    input  logic      [ 3:0] i_wstrb,
    input  ring_reg_e        i_read_reg,
    output logic      [31:0] o_rdata,

    // to the job queue
    output logic               o_enable,
    output logic               o_restart,
    output addr_t              o_base,
    output logic  [RIDX_W-1:0] o_size,
    output logic  [RIDX_W-1:0] o_tail,
    output logic               o_halted,
    input  logic               i_desc_rd_err,

    // descriptor reads of the ring: started, turned into a job, or dropped
    input logic i_read_start,
    input logic i_read_job,
    input logic i_read_drop,

    // completions and write errors
    input logic i_done,
    input logic i_wr_err,

    // head write-back
    output logic               o_wb_req,
    output addr_t              o_wb_addr,
    output logic  [RIDX_W-1:0] o_wb_head,
    input  logic               i_wb_take,
    input  logic               i_wb_done,
    input  logic               i_wb_err,

    // interrupt events
    output logic o_irq_done,
    output logic o_irq_error
);

  logic [ADDR_W-1:6] base_r;
  logic [RIDX_W-1:0] size_r;
  logic [RIDX_W-1:0] tail_r;
  logic [RIDX_W-1:0] head_r;
  logic [ADDR_W-1:2] wb_addr_r;
  logic enable_r;
  logic wb_en_r;
  logic halted_r;
  logic tail_err_r;
  logic desc_rd_err_r;
  logic wr_err_r;
  logic [7:0] irq_count_r;
  logic [31:0] irq_timer_r;
  logic restart_r;

  localparam int unsigned READS_W = $clog2(DESC_READS + 1);
  localparam int unsigned JOBS_W = $clog2(JOBS + 1);

  // reads and jobs in flight, and those of them fetched before the last enable
  logic [READS_W-1:0] reads_r;
  logic [JOBS_W-1:0] jobs_r;
  logic [READS_W-1:0] old_reads_r;
  logic [JOBS_W-1:0] old_jobs_r;
  logic [READS_W-1:0] reads_nxt;
  logic [JOBS_W-1:0] jobs_nxt;
  logic read_end;
  logic old_read_end;
  logic old_done;
  logic done;

  logic [PENDING_W-1:0] unwritten_r;
  logic [PENDING_W-1:0] covered_r;
  logic in_flight_r;
  logic [PENDING_W-1:0] pending_r;
  logic [31:0] timer_r;

  logic [(1 << RING_REG_W)-1:0][31:0] image;
  logic [31:0] current;
  logic [31:0] merged;
  logic [3:1] clear_mask;
  logic write_tail;
  logic tail_bad;
  logic [RIDX_W-1:0] tail_merged;
  logic tail_bad_r;
  logic enable_rise;
  logic wr_err;
  logic [PENDING_W-1:0] counted;
  logic [PENDING_W-1:0] counted_r;
  logic done_counted_r;
  logic [PENDING_W:0] pending_sum;
  logic [PENDING_W-1:0] pending_new;
  logic [PENDING_W-1:0] threshold;
  logic fire_count;
  logic fire_timer;

  // register image
  always_comb begin
    image = '0;
    image[RING_BASE_LO] = {base_r[31:6], 6'd0};
    image[RING_BASE_HI] = 32'(base_r[ADDR_W-1:32]);
    image[RING_SIZE] = 32'(size_r);
    image[RING_TAIL] = 32'(tail_r);
    image[RING_HEAD] = 32'(head_r);
    image[RING_WB_LO] = {wb_addr_r[31:2], 2'd0};
    image[RING_WB_HI] = 32'(wb_addr_r[ADDR_W-1:32]);
    image[RING_CTRL] = {30'd0, wb_en_r, enable_r};
    image[RING_STATUS] = {28'd0, wr_err_r, desc_rd_err_r, tail_err_r, halted_r};
    image[RING_IRQ_CNT] = 32'(irq_count_r);
    image[RING_IRQ_TMR] = irq_timer_r;
  end

  assign current = image[i_reg];
  assign o_rdata = image[i_read_reg];
  assign merged = merge(current, i_wdata, i_wstrb);
  assign clear_mask = i_wdata[3:1] & {3{i_wstrb[0]}};
  assign write_tail = i_write && i_reg == RING_TAIL;
  assign tail_bad = tail_bad_r;
  assign enable_rise = i_write && i_reg == RING_CTRL && merged[0] && !enable_r;
  assign wr_err = i_wr_err || (i_wb_done && i_wb_err);

  // Jobs of one ring complete in ring order, and its reads leave the job queue in the order
  // they started, so the jobs and reads in flight when the ring is enabled again are the
  // first ones to end after it. Their completions are left out of the new head and of the
  // interrupt count. One in the cycle of the enable itself needs no test, because the
  // enable clears the head, the head write state and the count in that cycle.
  assign read_end = i_read_job || i_read_drop;
  assign old_read_end = read_end && old_reads_r != '0;
  assign old_done = i_done && old_jobs_r != '0;
  assign done = i_done && !old_done;
  assign reads_nxt = reads_r + READS_W'(i_read_start) - READS_W'(read_end);
  assign jobs_nxt = jobs_r + JOBS_W'(i_read_job) - JOBS_W'(i_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
      jobs_r <= '0;
      old_reads_r <= '0;
      old_jobs_r <= '0;
    end else begin
      reads_r <= reads_nxt;
      jobs_r  <= jobs_nxt;
      if (enable_rise) begin
        old_reads_r <= reads_nxt;
        old_jobs_r  <= jobs_nxt;
      end else begin
        old_reads_r <= old_reads_r - READS_W'(old_read_end);
        old_jobs_r  <= old_jobs_r + JOBS_W'(old_read_end && i_read_job) - JOBS_W'(old_done);
      end
    end
  end

  // configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      size_r <= '0;
      wb_addr_r <= '0;
      enable_r <= 1'b0;
      wb_en_r <= 1'b0;
      irq_count_r <= '0;
      irq_timer_r <= '0;
    end else if (i_write) begin
      case (i_reg)
        RING_BASE_LO: base_r[31:6] <= merged[31:6];
        RING_BASE_HI: base_r[ADDR_W-1:32] <= merged[ADDR_W-33:0];
        RING_SIZE: size_r <= merged[RIDX_W-1:0];
        RING_WB_LO: wb_addr_r[31:2] <= merged[31:2];
        RING_WB_HI: wb_addr_r[ADDR_W-1:32] <= merged[ADDR_W-33:0];
        RING_CTRL: begin
          enable_r <= merged[0];
          wb_en_r  <= merged[1];
        end
        RING_IRQ_CNT: irq_count_r <= merged[7:0];
        RING_IRQ_TMR: irq_timer_r <= merged;
        default: ;
      endcase
    end
  end

  // pointers, halt and error bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      head_r <= '0;
      halted_r <= 1'b0;
      tail_err_r <= 1'b0;
      desc_rd_err_r <= 1'b0;
      wr_err_r <= 1'b0;
      restart_r <= 1'b0;
    end else begin
      restart_r <= enable_rise;

      if (enable_rise) begin
        tail_r <= '0;
        head_r <= '0;
      end else begin
        if (write_tail && !tail_bad) tail_r <= merged[RIDX_W-1:0];
        if (done) head_r <= (head_r + 1'b1 == size_r) ? '0 : head_r + 1'b1;
      end

      if (i_write && i_reg == RING_STATUS) begin
        if (clear_mask[1]) tail_err_r <= 1'b0;
        if (clear_mask[2]) desc_rd_err_r <= 1'b0;
        if (clear_mask[3]) wr_err_r <= 1'b0;
      end
      if (write_tail && tail_bad) tail_err_r <= 1'b1;
      if (i_desc_rd_err) desc_rd_err_r <= 1'b1;
      if (wr_err) wr_err_r <= 1'b1;

      if (enable_rise) halted_r <= 1'b0;
      else if (i_desc_rd_err || wr_err) halted_r <= 1'b1;
    end
  end

  // head write-back, one write in flight per ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unwritten_r <= '0;
      covered_r   <= '0;
      in_flight_r <= 1'b0;
    end else begin
      if (enable_rise || !wb_en_r) unwritten_r <= '0;
      else if (i_wb_take) unwritten_r <= PENDING_W'(done);
      else if (done && unwritten_r != '1) unwritten_r <= unwritten_r + 1'b1;

      if (i_wb_take) begin
        covered_r   <= unwritten_r;
        in_flight_r <= 1'b1;
      end else if (i_wb_done) begin
        in_flight_r <= 1'b0;
      end
      // a head write taken as the ring is enabled again carries the earlier period's head,
      // so its response counts nothing
      if (enable_rise) covered_r <= '0;
    end
  end

  assign o_wb_req  = wb_en_r && unwritten_r != '0 && !in_flight_r;
  assign o_wb_addr = {wb_addr_r, 2'd0};
  assign o_wb_head = head_r;

  // completions count after their head write, or at once without write-back
  always_comb begin
    counted = '0;
    if (i_wb_done) counted = covered_r;
    if (!wb_en_r) counted = counted + unwritten_r;
  end

  // The count is registered, so the coalescing below runs a cycle late and takes the enable
  // late as well (restart_r). This keeps the completion inputs off the pending and timer
  // registers at the cost of one cycle of interrupt latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r <= '0;
      done_counted_r <= 1'b0;
    end else begin
      counted_r <= counted;
      done_counted_r <= done && !wb_en_r;
    end
  end

  // a completion without write-back joins the count as its carry in, off the completion path
  assign pending_sum = (PENDING_W + 1)'(pending_r) + (PENDING_W + 1)'(counted_r)
      + (PENDING_W + 1)'(done_counted_r);
  assign pending_new = pending_sum[PENDING_W] ? '1 : pending_sum[PENDING_W-1:0];
  assign threshold   = (irq_count_r > 8'd1) ? PENDING_W'(irq_count_r) : PENDING_W'(1);
  assign fire_count  = (counted_r != '0 || done_counted_r) && pending_new >= threshold;
  assign fire_timer  = irq_timer_r != '0 && pending_r != '0 && timer_r + 1'b1 >= irq_timer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      timer_r   <= '0;
    end else if (restart_r || fire_count || fire_timer) begin
      pending_r <= '0;
      timer_r   <= '0;
    end else begin
      pending_r <= pending_new;
      timer_r   <= (pending_r == '0) ? '0 : timer_r + 1'b1;
    end
  end

  assign o_irq_done = !restart_r && (fire_count || fire_timer);
  assign o_irq_error = (write_tail && tail_bad) || i_desc_rd_err || wr_err;

  assign o_enable = enable_r;
  assign o_restart = restart_r;
  assign o_base = {base_r, 6'd0};
  assign o_size = size_r;
  assign o_tail = tail_r;
  assign o_halted = halted_r;

  // The doorbell's range check is taken in every cycle and used one cycle later, so that the
  // write data does not pass the compare in the access phase. APB holds the data and strobes
  // from the setup phase on, and the tail and the size change only in the access phase of a
  // write, so the check of the setup phase stands.
  assign tail_merged = RIDX_W'(merge(32'(tail_r), i_wdata, i_wstrb));

  always_ff @(posedge i_clk) begin
    tail_bad_r <= tail_merged >= size_r;
  end

`ifndef SYNTHESIS
  a_tail_check_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_tail |-> tail_bad == (merged[RIDX_W-1:0] >= size_r));
  a_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_take |-> o_wb_req);
  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_done |-> in_flight_r);
  a_reads_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(reads_r) <= DESC_READS && !(read_end && reads_r == '0 && !i_read_start));
  a_jobs_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(jobs_r) <= JOBS && !(i_done && jobs_r == '0));
  a_old_within_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      old_reads_r <= reads_r && old_jobs_r <= jobs_r);
  // no job of the new period can end while reads of an earlier one are still ahead of it
  a_done_after_old_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done && old_reads_r != '0 |-> old_jobs_r != '0);
  a_timer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r == '0 |-> timer_r == '0);
`endif

endmodule
`default_nettype wire
