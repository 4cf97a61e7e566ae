`default_nettype none
module tb_enc_csr
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    output logic                         enable,
    output logic  [                31:0] age_limit,
    output logic  [       NUM_RINGS-1:0] ring_enable,
    output logic  [       NUM_RINGS-1:0] ring_restart,
    output logic  [NUM_RINGS*ADDR_W-1:0] ring_base,
    output logic  [NUM_RINGS*RIDX_W-1:0] ring_size,
    output logic  [NUM_RINGS*RIDX_W-1:0] ring_tail,
    output logic  [       NUM_RINGS-1:0] ring_halted,
    input  logic                         desc_rd_err_valid,
    input  ring_t                        desc_rd_err_ring,
    input  logic                         idle,
    input  logic  [       NUM_RINGS-1:0] read_start,
    input  logic  [       NUM_RINGS-1:0] read_job,
    input  logic  [       NUM_RINGS-1:0] read_drop,

    output logic               abort_req_valid,
    output ring_t              abort_req_ring,
    output logic  [RIDX_W-1:0] abort_req_index,
    input  logic               abort_rsp_valid,
    input  logic               abort_rsp_found,

    input  logic               job_done_valid,
    input  ring_t              job_done_ring,
    input  logic  [RIDX_W-1:0] job_done_ring_index,
    input  logic               wr_err_valid,
    input  ring_t              wr_err_ring,
    output logic               hwb_valid,
    input  logic               hwb_ready,
    output addr_t              hwb_addr,
    output logic  [      31:0] hwb_data,
    input  logic               hwb_done_valid,
    input  logic               hwb_done_err,

    input logic busy,
    input logic block_pulse,
    input logic job_pulse,

    output logic irq
);

  job_done_t job_done;
  logic      apb_pready_unit;

  always_comb begin
    job_done = '0;
    job_done.ring = job_done_ring;
    job_done.ring_index = job_done_ring_index;
  end

  // PREADY is held low in reset as the encoder top does
  assign apb_pready = apb_pready_unit && rst_n;

  bt_enc_csr dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_apb_psel         (apb_psel),
      .i_apb_penable      (apb_penable),
      .i_apb_pwrite       (apb_pwrite),
      .i_apb_paddr        (apb_paddr),
      .i_apb_pwdata       (apb_pwdata),
      .i_apb_pstrb        (apb_pstrb),
      .i_apb_pprot        (apb_pprot),
      .o_apb_pready       (apb_pready_unit),
      .o_apb_prdata       (apb_prdata),
      .o_apb_pslverr      (apb_pslverr),
      .o_enable           (enable),
      .o_age_limit        (age_limit),
      .o_ring_enable      (ring_enable),
      .o_ring_restart     (ring_restart),
      .o_ring_base        (ring_base),
      .o_ring_size        (ring_size),
      .o_ring_tail        (ring_tail),
      .o_ring_halted      (ring_halted),
      .i_desc_rd_err_valid(desc_rd_err_valid),
      .i_desc_rd_err_ring (desc_rd_err_ring),
      .i_idle             (idle),
      .i_read_start       (read_start),
      .i_read_job         (read_job),
      .i_read_drop        (read_drop),
      .o_abort_req_valid  (abort_req_valid),
      .o_abort_req_ring   (abort_req_ring),
      .o_abort_req_index  (abort_req_index),
      .i_abort_rsp_valid  (abort_rsp_valid),
      .i_abort_rsp_found  (abort_rsp_found),
      .i_job_done_valid   (job_done_valid),
      .i_job_done         (job_done),
      .i_wr_err_valid     (wr_err_valid),
      .i_wr_err_ring      (wr_err_ring),
      .o_hwb_valid        (hwb_valid),
      .i_hwb_ready        (hwb_ready),
      .o_hwb_addr         (hwb_addr),
      .o_hwb_data         (hwb_data),
      .i_hwb_done_valid   (hwb_done_valid),
      .i_hwb_done_err     (hwb_done_err),
      .i_busy             (busy),
      .i_block_pulse      (block_pulse),
      .i_job_pulse        (job_pulse),
      .o_irq              (irq)
  );

endmodule
`default_nettype wire
