`default_nettype none
package bt_out_pkg;

  import bt_pkg::*;

  // write path sizes
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned WDATA_DEPTH = 64;
  localparam int unsigned BURST_DEPTH = 32;
  localparam int unsigned WR_OUTSTANDING = 64;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ROB_DEPTH = ROB_SLOTS * ROB_WORDS;
  localparam int unsigned ROB_ADDR_W = $clog2(ROB_DEPTH);

  // block queues up to this depth stay in flops
  localparam int unsigned FLOP_BLOCKS = 16;
  localparam int unsigned SPACE_W = $clog2(WDATA_DEPTH + 1);

  // stream counters
  localparam int unsigned SHIFT_W = $clog2(ROB_WORD_W);
  localparam int unsigned NBITS_W = SHIFT_W + 1;
  localparam int unsigned QWORD_W = TBS_W - SHIFT_W + 1;
  localparam int unsigned REM_W = TBS_W - 3 + 2;
  localparam int unsigned ITER_SUM_W = CB_W + ITER_W;
  localparam int unsigned LANE_W = $clog2(SYS_DATA_W / 32);

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_SYS = 3'($clog2(SYS_STRB_W));

  // block as kept between dispatch and drain
  typedef struct packed {
    rob_t rob;
    lane_slot_t lane_slot;
    pack_log_t slots_log;
    job_id_t job;
    cb_t r;
    cb_t c;
    logic first;
    logic last;
    logic skip;
    logic desc_err;
    logic harq_en;
    logic [TBS_W-1:0] a;
    logic [K_W-1:0] kp;
    addr_t out_addr;
    addr_t status_addr;
    logic [TAG_W-1:0] tag;
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    slot_t slot;
  } out_blk_t;

  // status fields of a block that the drain passes on
  typedef struct packed {
    logic [ITER_W-1:0] iterations;
    logic pass;
    logic crc_ok;
    logic syndrome_ok;
    logic check_pass;
    logic aborted;
  } kept_status_t;

  // first reorder-buffer word of a block: lane slot g of a pack of S slots starts at g * 40 / S
  function automatic logic [ROBW_W-1:0] slot_base(input lane_slot_t lane_slot,
                                                  input pack_log_t slots_log);
    logic [ROBW_W-1:0] lane;
    lane = ROBW_W'(lane_slot);
    case (slots_log)
      pack_log_t'(1): return lane * ROBW_W'(ROB_WORDS / 2);
      pack_log_t'(2): return lane * ROBW_W'(ROB_WORDS / 4);
      pack_log_t'(3): return lane * ROBW_W'(ROB_WORDS / 8);
      default: return '0;
    endcase
  endfunction

  // job summary, pushed when the last block drains
  typedef struct packed {
    job_id_t job;
    addr_t status_addr;
    logic [TAG_W-1:0] tag;
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    slot_t slot;
    cb_t c;
    cb_t passed;
    logic [ITER_W-1:0] max_iter;
    logic [ITER_SUM_W-1:0] iter_sum;
    logic desc_err;
    logic aborted;
    logic bus_err;
    logic harq_rd_err;
    logic restarted;
    logic single_crc_ok;
    logic harq_seen;
  } job_rec_t;

  // one write beat from the drain
  typedef struct packed {
    logic [SYS_DATA_W-1:0] data;
    logic [SYS_STRB_W-1:0] strb;
    addr_t addr;
    logic status;
    job_id_t job;
    ring_t ring;
    logic job_last;
  } beat_t;

  typedef struct packed {
    logic [SYS_DATA_W-1:0] data;
    logic [SYS_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct packed {
    addr_t addr;
    logic [7:0] len;
    job_id_t job;
    ring_t ring;
    logic job_last;
  } burst_t;

  typedef enum logic [1:0] {
    WR_DRAIN  = 2'd0,
    WR_HEADER = 2'd1,
    WR_HEAD   = 2'd2
  } wr_kind_e;

  typedef struct packed {
    wr_kind_e kind;
    job_id_t job;
    ring_t ring;
    logic job_last;
  } wr_tag_t;

  typedef struct packed {
    wr_kind_e kind;
    logic [SYS_DATA_W-1:0] data;
    logic [SYS_STRB_W-1:0] strb;
  } wr_order_t;

  // header in flight, waiting for its response
  typedef struct packed {
    job_id_t job;
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    logic tb_pass;
    logic error;
    logic harq_seen;
  } hdr_done_t;

  function automatic logic [SYS_DATA_W-1:0] flip_bytes(input logic [SYS_DATA_W-1:0] value);
    logic [SYS_DATA_W-1:0] result;
    for (int i = 0; i < SYS_DATA_W; i++) begin
      result[(i/8)*8+7-(i%8)] = value[i];
    end
    return result;
  endfunction

endpackage
`default_nettype wire
