`default_nettype none
package bt_csr_pkg;

  import bt_pkg::*;

  // register offsets, global block
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_AGE_LIMIT = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_HARQ_ERR = 12'h01C;
  localparam logic [11:0] REG_ABORT = 12'h020;
  localparam logic [11:0] REG_ABORT_STATUS = 12'h024;
  localparam logic [11:0] REG_SLOT_SEL = 12'h028;
  localparam logic [11:0] REG_SLOT_INFO = 12'h02C;
  localparam logic [11:0] REG_SLOT_RECORD = 12'h030;
  localparam logic [11:0] REG_SLOT_CMD = 12'h034;
  localparam logic [11:0] REG_CNT_CTRL = 12'h038;
  localparam logic [11:0] REG_PACK_CTRL = 12'h03C;

  // per-core counters at 0x080 + 0x10 * core
  localparam logic [11:0] CNT_BASE = 12'h080;
  localparam int unsigned CNT_STRIDE_W = 4;
  localparam int unsigned CNT_REGS = 4;

  // per-ring registers at 0x100 + 0x40 * ring, word index within the ring
  localparam logic [11:0] RING_BASE = 12'h100;
  localparam int unsigned RING_STRIDE_W = 6;
  localparam int unsigned RING_REG_W = RING_STRIDE_W - 2;

  typedef enum logic [RING_REG_W-1:0] {
    RING_BASE_LO = 4'd0,
    RING_BASE_HI = 4'd1,
    RING_SIZE    = 4'd2,
    RING_TAIL    = 4'd3,
    RING_HEAD    = 4'd4,
    RING_WB_LO   = 4'd5,
    RING_WB_HI   = 4'd6,
    RING_CTRL    = 4'd7,
    RING_STATUS  = 4'd8,
    RING_IRQ_CNT = 4'd9,
    RING_IRQ_TMR = 4'd10
  } ring_reg_e;

  localparam int unsigned RING_REGS = 11;

  localparam logic [31:0] ID_VALUE = 32'h4254_4C44;
  // release 1.1, soft-buffer formats
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [31:0] AGE_LIMIT_RESET = 32'd4096;

  // PACK_CTRL fields
  localparam int unsigned PACK_ENABLE_BIT = 0;
  localparam int unsigned PACK_MAX_LSB = 4;
  localparam logic PACK_ENABLE_RESET = 1'b1;
  localparam pack_log_t PACK_MAX_RESET = pack_log_t'(PACK_W);

  // SLOT_INFO and SLOT_RECORD fields
  localparam int unsigned SLOT_INFO_GEN_LSB = 8;
  localparam int unsigned SLOT_INFO_VALID_BIT = 16;
  localparam int unsigned SLOT_RECORD_FMT_LSB = 8;
  localparam int unsigned SLOT_RECORD_SCALE_LSB = 12;
  localparam int unsigned SLOT_RECORD_NCB_LSB = 16;

  // interrupt status bits
  localparam int unsigned IRQ_DONE_LSB = 0;
  localparam int unsigned IRQ_ERROR_LSB = NUM_RINGS;
  localparam int unsigned IRQ_HARQ_BIT = 2 * NUM_RINGS;
  localparam int unsigned IRQ_W = 2 * NUM_RINGS + 1;

  localparam int unsigned PENDING_W = 16;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) result[i*8+:8] = strobe[i] ? value[i*8+:8] : old_value[i*8+:8];
    return result;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) result[i*8+:8] = {8{strobe[i]}};
    return result;
  endfunction

endpackage
`default_nettype wire
