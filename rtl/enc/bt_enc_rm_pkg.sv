`default_nettype none
package bt_enc_rm_pkg;

  import bt_pkg::*;
  import bt_enc_pkg::*;

  // interleaver rows, one cursor each
  localparam int unsigned RM_ROWS = 8;
  localparam int unsigned RM_ROW_W = $clog2(RM_ROWS);

  // positions within a circular-buffer word
  localparam int unsigned RM_OFF_W = $clog2(CB_WORD_W);
  localparam int unsigned RM_POS_W = NCB_W;

  // words each cursor keeps
  localparam int unsigned RM_WINDOW = 2;

  // groups of Qm bits taken per beat, at most RM_BITS
  localparam int unsigned RM_GROUP_W = $clog2(RM_BITS + 1);

  // per-block values that the cursors and the word fetch share
  typedef struct packed {
    logic [QM_W-1:0] qm;
    logic [RM_GROUP_W-1:0] groups;
    logic [E_W-1:0] row_len;
    logic [RM_POS_W-1:0] ncb;
    logic [RM_POS_W-1:0] stop_a;
    logic [RM_POS_W-1:0] jump_a;
    logic has_b;
    logic [RM_POS_W-1:0] len_a;
    logic [RM_POS_W-1:0] len_b;
    logic [RM_POS_W-1:0] first_gap;
  } rm_block_t;

  // start of one interleaver row
  typedef struct packed {
    logic [RM_POS_W-1:0] pos;
    logic [RM_POS_W-1:0] to_stop;
    logic in_b;
  } rm_row_t;

  // one planned beat
  typedef struct packed {
    logic [RM_GROUP_W-1:0] groups;
    logic [RM_COUNT_W-1:0] count;
    logic last;
    logic [RM_ROWS-1:0][RM_OFF_W-1:0] offset;
    logic [RM_ROWS-1:0] two_words;
    logic [RM_ROWS-1:0][1:0] pops;
  } rm_beat_t;

  // groups per beat for each modulation order
  function automatic logic [RM_GROUP_W-1:0] groups_for(input logic [QM_W-1:0] qm);
    case (qm)
      QM_W'(1): return RM_GROUP_W'(64);
      QM_W'(2): return RM_GROUP_W'(32);
      QM_W'(4): return RM_GROUP_W'(16);
      QM_W'(6): return RM_GROUP_W'(10);
      default:  return RM_GROUP_W'(8);
    endcase
  endfunction

endpackage
`default_nettype wire
