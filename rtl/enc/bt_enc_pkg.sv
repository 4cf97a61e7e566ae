`default_nettype none
package bt_enc_pkg;

  import bt_pkg::*;
  import bt_jobq_pkg::*;

  // ping-pong buffers between the data path stages
  localparam int unsigned ENC_BUFS = 2;
  localparam int unsigned EBUF_W = $clog2(ENC_BUFS);

  // info buffers, one word of LANES bits per info column
  localparam int unsigned INFO_COLS = MAX_INFO_COLS;
  localparam int unsigned INFO_COL_W = $clog2(INFO_COLS);

  // circular-buffer buffers in position order, 256 positions a word
  localparam int unsigned CB_WORD_W = SYS_DATA_W;
  localparam int unsigned CB_WORDS = (NCB_MAX + CB_WORD_W - 1) / CB_WORD_W;
  localparam int unsigned CB_ADDR_W = $clog2(CB_WORDS);

  // rate-matched bit stream
  localparam int unsigned RM_BITS = 64;
  localparam int unsigned RM_COUNT_W = $clog2(RM_BITS + 1);

  // transport-block reads
  localparam int unsigned ENC_RX_BEATS = 128;
  localparam int unsigned TB_BYTES_W = E_W;

  // jobs between the job queue and the segmenter, two ahead
  localparam int unsigned ENC_JOB_DEPTH = 2;

  // counters
  localparam int unsigned ENC_CNT_REGS = 3;

  localparam logic [31:0] ENC_ID_VALUE = 32'h4254_454E;
  localparam logic [31:0] ENC_VERSION_VALUE = 32'h0001_0000;

  // a scheduled job, with or without its transport-block read
  typedef struct packed {
    queued_t queued;
    logic read;
  } enc_job_t;

  // one code block between two data path stages
  typedef struct packed {
    job_t job;
    logic [E_W-1:0] e;
    cb_t r;
    logic first;
    logic last;
    logic drop;
    logic bus_err;
  } enc_blk_t;

  // job header, byte 0 in bits 7:0
  typedef struct packed {
    logic [127:0] reserved_10;
    logic [31:0] reserved_0c;
    logic [13:0] reserved_08;
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    logic [23:0] reserved_04;
    cb_t c;
    logic [9:0] reserved_00_hi;
    logic bus_err;
    logic aborted;
    logic desc_err;
    logic [1:0] reserved_00_lo;
    logic done;
    logic [TAG_W-1:0] tag;
  } enc_hdr_t;

endpackage
`default_nettype wire
