`default_nettype none
package bt_rrec_pkg;

  import bt_pkg::*;

  // staging geometry
  localparam int unsigned WORD_POS = LLR_PER_BEAT;
  localparam int unsigned STAGE_ROWS = NCB_MAX / POS_PER_BEAT;
  localparam int unsigned STAGE_ROW_W = $clog2(STAGE_ROWS);
  localparam int unsigned WORD_INDEX_W = STAGE_ROW_W + 1;
  localparam int unsigned LANE_W = $clog2(WORD_POS);

  // tiles and runs
  localparam int unsigned QM_MAX = 8;
  localparam int unsigned BIT_ROW_W = $clog2(QM_MAX);
  localparam int unsigned TILE_LLRS = QM_MAX * LLR_PER_BEAT;
  localparam int unsigned RUN_W = $clog2(LLR_PER_BEAT + 1);

  typedef llr_t [TILE_LLRS-1:0] tile_t;
  typedef acc_t [WORD_POS-1:0] word_t;
  typedef logic [WORD_POS-1:0] lane_mask_t;
  typedef logic [STAGE_ROW_W-1:0] stage_row_t;

  // rate-matching fields of a queued block
  typedef struct packed {
    logic [QM_W-1:0]  qm;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [K_W-1:0]   kp;
    logic [ZC_W-1:0]  zc;
    logic [K_W-1:0]   f;
    logic [E_W-1:0]   e;
  } rrec_blk_t;

  // derived per-block parameters, indexed over non-filler positions
  typedef struct packed {
    logic [QM_W-1:0]              qm;
    logic [RUN_W-1:0]             last_symbols;
    logic [NCB_W-1:0]             filler_start;
    logic [NCB_W-1:0]             filler_end;
    logic [K_W-1:0]               f;
    logic [NCB_W-1:0]             span;
    logic [HBEAT_W-1:0]           beats;
    logic [QM_MAX-1:0][NCB_W-1:0] row_start;
  } rrec_params_t;

  typedef enum logic [1:0] {
    BUF_FREE    = 2'd0,
    BUF_FILLING = 2'd1,
    BUF_FULL    = 2'd2
  } buf_state_e;

endpackage
`default_nettype wire
