`default_nettype none
package bt_dec_pkg;

  import bt_pkg::*;

  // schedule resources, fixed by the order table
  localparam int unsigned POOL_ENTRIES = bt_order_pkg::ORDER_POOL_ENTRIES;
  localparam int unsigned CONTEXTS = bt_order_pkg::ORDER_LAYERS_IN_FLIGHT;
  localparam int unsigned READ_TO_WRITE = bt_order_pkg::ORDER_READ_TO_WRITE;
  localparam int unsigned WRITE_TO_READ = bt_order_pkg::ORDER_WRITE_TO_READ;
  localparam int unsigned ALPHA_GAP = bt_order_pkg::ORDER_ALPHA_GAP;
  localparam int unsigned MAX_CIRCULANTS = bt_order_pkg::MAX_CIRCULANTS;

  localparam int unsigned POOL_W = $clog2(POOL_ENTRIES);
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned CIRC_W = $clog2(MAX_CIRCULANTS);
  localparam int unsigned POS_W = $clog2(MAX_ROW_DEGREE);
  localparam int unsigned SHIFT_W = ZC_W;
  localparam int unsigned MIN_W = APP_W - 1;
  localparam int unsigned ALPHA_W = NORM_W;

  // base-graph rom words: the shift values of one circulant for every set, in read order
  localparam int unsigned ROM_SETS = bt_bg_pkg::BG_SETS;
  localparam int unsigned ROM_INDEX_W = CIRC_W;
  localparam int unsigned SHIFT_TABLE_DEPTH = 2 * MAX_CIRCULANTS;
  localparam int unsigned SHIFT_ADDR_W = $clog2(SHIFT_TABLE_DEPTH);

  typedef logic [SHIFT_W-1:0] shift_t;
  typedef shift_t [ROM_SETS-1:0] rom_word_t;
  typedef logic [ALPHA_W-1:0] alpha_t;
  typedef shift_t [PACK_SLOTS-1:0] slot_shift_t;
  typedef logic [PACK_SLOTS-1:0] slot_mask_t;

  typedef enum logic [1:0] {
    CRC_KIND_24A = 2'd0,
    CRC_KIND_24B = 2'd1,
    CRC_KIND_16  = 2'd2
  } crc_kind_e;

  // one block of a pack, as the decoder and bt_chk need it
  typedef struct packed {
    job_id_t                  job;
    rob_t                     rob;
    logic [ZC_W-1:0]          zc;
    logic [ILS_W-1:0]         ils;
    logic [KB_W-1:0]          kb;
    logic [K_W-1:0]           kp;
    crc_kind_e                crc_kind;
    logic [ITER_W-1:0]        iter_limit;
    logic                     et_en;
    logic                     adapt_en;
    logic                     aborted;
    norm_t [NORM_ENTRIES-1:0] norm;
  } slot_cfg_t;

  // a closed and loaded pack, from the core's pack assembly to the decoder and bt_chk
  typedef struct packed {
    logic                        buffer;
    logic                        bg2;
    pack_log_t                   slots_log;
    slot_mask_t                  used;
    slot_cfg_t [PACK_SLOTS-1:0]  slot;
  } pack_t;

  // one circulant read, as issued by the scheduler
  typedef struct packed {
    logic [COL_W-1:0]  column;
    slot_shift_t       down;
    slot_shift_t       up;
    logic [CIRC_W-1:0] circulant;
    logic [ROW_W-1:0]  layer;
    logic [POS_W-1:0]  position;
    logic              first;
    logic              last;
    slot_mask_t        update;
    logic              fresh;
    slot_mask_t        hard;
    slot_mask_t        bank;
    logic [POOL_W-1:0] slot;
    logic [CTX_W-1:0]  context_slot;
    logic              pass_last;
  } read_op_t;

  // one column write-back
  typedef struct packed {
    logic [COL_W-1:0]  column;
    slot_shift_t       down;
    slot_shift_t       up;
    slot_mask_t        update;
    logic [CIRC_W-1:0] circulant;
    logic [POOL_W-1:0] slot;
    logic [CTX_W-1:0]  context_slot;
    logic [POS_W-1:0]  position;
    logic              pass_last;
  } write_op_t;

  // one column of the initial app load
  typedef struct packed {
    logic [COL_W-1:0] column;
    logic             zero;
  } load_op_t;

  // candidate circulant from the order table, before issue
  typedef struct packed {
    logic [CIRC_W-1:0] circulant;
    logic [ROW_W-1:0]  layer;
    logic [COL_W-1:0]  column;
    logic [POS_W-1:0]  position;
    logic              first;
    logic              last;
    logic              pass_last;
    slot_shift_t       down;
    slot_shift_t       up;
  } candidate_t;

  // order table fields used at read and at write-back
  typedef struct packed {
    logic [ROW_W-1:0] layer;
    logic [COL_W-1:0] column;
    logic [POS_W-1:0] position;
    logic             first;
    logic             last;
  } order_read_t;

  typedef struct packed {
    logic [POS_W-1:0]  position;
    logic [CIRC_W-1:0] circulant;
    logic              last;
  } order_write_t;

  localparam int unsigned BG2_INDEX_W = $clog2(bt_order_pkg::BG2_CIRCULANTS);

  function automatic order_read_t order_read(input logic bg2, input logic [CIRC_W-1:0] index);
    order_read_t result;
    result = '0;
    if (bg2) begin
      if (index < CIRC_W'(bt_order_pkg::BG2_CIRCULANTS)) begin
        result.layer = bt_order_pkg::BG2_LAYER[index[BG2_INDEX_W-1:0]];
        result.column = bt_order_pkg::BG2_COLUMN[index[BG2_INDEX_W-1:0]];
        result.position = bt_order_pkg::BG2_POSITION[index[BG2_INDEX_W-1:0]];
        result.last = bt_order_pkg::BG2_LAST[index[BG2_INDEX_W-1:0]];
      end
    end else if (index < CIRC_W'(bt_order_pkg::BG1_CIRCULANTS)) begin
      result.layer = bt_order_pkg::BG1_LAYER[index];
      result.column = bt_order_pkg::BG1_COLUMN[index];
      result.position = bt_order_pkg::BG1_POSITION[index];
      result.last = bt_order_pkg::BG1_LAST[index];
    end
    result.first = result.position == '0;
    return result;
  endfunction

  function automatic order_write_t order_write(input logic bg2, input logic [CIRC_W-1:0] index);
    order_write_t result;
    result = '0;
    if (bg2) begin
      if (index < CIRC_W'(bt_order_pkg::BG2_CIRCULANTS)) begin
        result.position = bt_order_pkg::BG2_WRITE_POSITION[index[BG2_INDEX_W-1:0]];
        result.circulant = bt_order_pkg::BG2_WRITE_CIRCULANT[index[BG2_INDEX_W-1:0]];
        result.last = bt_order_pkg::BG2_LAST[index[BG2_INDEX_W-1:0]];
      end
    end else if (index < CIRC_W'(bt_order_pkg::BG1_CIRCULANTS)) begin
      result.position = bt_order_pkg::BG1_WRITE_POSITION[index];
      result.circulant = bt_order_pkg::BG1_WRITE_CIRCULANT[index];
      result.last = bt_order_pkg::BG1_LAST[index];
    end
    return result;
  endfunction

  // end of one slot of a pack; the last record of a pack has pack_last set
  typedef struct packed {
    logic              buffer;
    lane_slot_t        lane_slot;
    logic              pack_last;
    logic              bank;
    logic [ITER_W-1:0] iterations;
    logic              pass;
    logic              crc_ok;
    logic              syndrome_ok;
    logic              check_pass;
    logic              aborted;
  } dec_end_t;

endpackage
`default_nettype wire
