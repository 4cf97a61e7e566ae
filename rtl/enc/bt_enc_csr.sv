`default_nettype none
module bt_enc_csr
  import bt_pkg::*;
  import bt_csr_pkg::*;
  import bt_enc_pkg::*;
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
    input logic i_busy,
    input logic i_block_pulse,
    input logic i_job_pulse,

    output logic o_irq
);

  localparam int unsigned GLOBAL_REGS = 1 << (RING_STRIDE_W - 2);
  localparam int unsigned ENC_IRQ_W = 2 * NUM_RINGS;
  // a job identifier returns at the header issue, so a ring also counts the jobs whose header
  // write the output unit still holds
  localparam int unsigned RING_JOBS = ENC_JOB_SLOTS + JOB_SLOTS;

  // ID to IRQ_ENABLE, ABORT, ABORT_STATUS and CNT_CTRL
  localparam logic [15:0] ENC_GLOBAL_MAP = 16'h437F;

  // the encoder keeps no global register of its own and selects its counters by word alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    global_write;
  logic      [           11:0]             offset_r;
  logic                                    setup_read;
  logic      [           31:0]             merged;
  logic      [           31:0]             write_bits;
  logic      [  ENC_IRQ_W-1:0]             irq_status;
  logic      [           11:0]             offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  NUM_RINGS-1:0]             ring_write;
  ring_reg_e                               ring_reg;
  ring_reg_e                               read_reg;
  logic      [GLOBAL_REGS-1:0][      31:0] global_image;
  logic      [           31:0]             count_rdata;
  logic      [  NUM_RINGS-1:0][      31:0] ring_rdata;
  logic                                    count_clear;
  logic      [  ENC_IRQ_W-1:0]             irq_set;

  logic      [  NUM_RINGS-1:0]             ring_done;
  logic      [  NUM_RINGS-1:0]             ring_wr_err;
  logic      [  NUM_RINGS-1:0]             ring_desc_err;
  logic      [  NUM_RINGS-1:0]             irq_done;
  logic      [  NUM_RINGS-1:0]             irq_error;
  logic      [  NUM_RINGS-1:0]             wb_req;
  addr_t     [  NUM_RINGS-1:0]             wb_addr;
  logic      [  NUM_RINGS-1:0][RIDX_W-1:0] wb_head;
  logic      [  NUM_RINGS-1:0]             wb_take;
  logic      [  NUM_RINGS-1:0]             wb_done;
  logic                                    wb_err;

  assign global_image = '0;

  // apb decode, global registers, interrupt and abort
  bt_csr_regs #(
      .ID        (ENC_ID_VALUE),
      .VERSION   (ENC_VERSION_VALUE),
      .GLOBAL_MAP(ENC_GLOBAL_MAP),
      .IRQ_BITS  (ENC_IRQ_W),
      .CNT_GROUPS(1),
      .CNT_WORDS (ENC_CNT_REGS)
  ) regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .i_hold           (1'b0),
      .o_global_write   (global_write),
      // no global register of the encoder's own
      /* verilator lint_off PINCONNECTEMPTY */
      .o_global_hit     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_offset         (offset_r),
      .o_read_offset    (offset),
      .o_setup_read     (setup_read),
      .o_merged         (merged),
      .o_write_bits     (write_bits),
      .o_ring_write     (ring_write),
      .o_ring_reg       (ring_reg),
      .o_read_reg       (read_reg),
      .i_global_image   (global_image),
      .i_late_rdata     ('0),
      .i_ring_rdata     (ring_rdata),
      .i_count_rdata    (count_rdata),
      .o_count_clear    (count_clear),
      .o_enable         (o_enable),
      .o_age_limit      (o_age_limit),
      .i_ring_halted    (o_ring_halted),
      .i_idle           (i_idle),
      .o_abort_req_valid(o_abort_req_valid),
      .o_abort_req_ring (o_abort_req_ring),
      .o_abort_req_index(o_abort_req_index),
      .i_abort_rsp_valid(i_abort_rsp_valid),
      .i_abort_rsp_found(i_abort_rsp_found),
      .i_irq_set        (irq_set),
      .o_irq_status     (irq_status),
      .o_irq            (o_irq)
  );

  // interrupt events
  assign irq_set = {irq_error, irq_done};

  // busy cycles, jobs and blocks in the first counter group
  bt_csr_count #(
      .CORES(1),
      .PACKS(1'b0)
  ) count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (count_clear),
      .i_busy       (i_busy),
      .i_iter_pulse (i_job_pulse),
      .i_block_pulse(i_block_pulse),
      .i_pack_pulse (1'b0),
      .i_core       ('0),
      .i_reg        (offset[3:2]),
      .o_rdata      (count_rdata)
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
    bt_csr_ring #(
        .JOBS(RING_JOBS)
    ) ring_regs (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_write      (ring_write[ring]),
        .i_reg        (ring_reg),
        .i_wdata      (i_apb_pwdata),
        .i_wstrb      (i_apb_pstrb),
        .i_read_reg   (read_reg),
        .o_rdata      (ring_rdata[ring]),
        .o_enable     (o_ring_enable[ring]),
        .o_restart    (o_ring_restart[ring]),
        .o_base       (o_ring_base[ring]),
        .o_size       (o_ring_size[ring]),
        .o_tail       (o_ring_tail[ring]),
        .o_halted     (o_ring_halted[ring]),
        .i_desc_rd_err(ring_desc_err[ring]),
        .i_read_start (i_read_start[ring]),
        .i_read_job   (i_read_job[ring]),
        .i_read_drop  (i_read_drop[ring]),
        .i_done       (ring_done[ring]),
        .i_wr_err     (ring_wr_err[ring]),
        .o_wb_req     (wb_req[ring]),
        .o_wb_addr    (wb_addr[ring]),
        .o_wb_head    (wb_head[ring]),
        .i_wb_take    (wb_take[ring]),
        .i_wb_done    (wb_done[ring]),
        .i_wb_err     (wb_err),
        .o_irq_done   (irq_done[ring]),
        .o_irq_error  (irq_error[ring])
    );
  end

  bt_csr_hwb hwb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req           (wb_req),
      .i_addr          (wb_addr),
      .i_head          (wb_head),
      .o_take          (wb_take),
      .o_done          (wb_done),
      .o_done_err      (wb_err),
      .o_hwb_valid     (o_hwb_valid),
      .i_hwb_ready     (i_hwb_ready),
      .o_hwb_addr      (o_hwb_addr),
      .o_hwb_data      (o_hwb_data),
      .i_hwb_done_valid(i_hwb_done_valid),
      .i_hwb_done_err  (i_hwb_done_err)
  );

`ifndef SYNTHESIS
  a_one_ring_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ring_write));
  a_unmapped_never_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      global_write |-> ENC_GLOBAL_MAP[offset_r[5:2]]);
`endif

endmodule
`default_nettype wire
