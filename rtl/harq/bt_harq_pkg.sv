`default_nettype none
package bt_harq_pkg;

  import bt_pkg::*;

  // landing buffer and burst limits
  localparam int unsigned LAND_BEATS = 512;
  localparam int unsigned LAND_W = $clog2(LAND_BEATS);
  localparam int unsigned READ_BURSTS = 32;
  localparam int unsigned WRITE_BURSTS = 32;
  localparam int unsigned BURST_W = $clog2(HARQ_BURST_BEATS + 1);
  localparam int unsigned LANE_W = $clog2(POS_PER_BEAT + 1);

  // addresses in 64-byte units, one unit per beat
  localparam int unsigned UNIT_W = ADDR_W - 6;
  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [UNIT_W:0] unit_end_t;
  typedef logic [NCB_W-1:0] pos_t;
  typedef logic [HBEAT_W-1:0] beats_t;

  typedef enum logic [3:0] {
    OP_DECIDE,
    OP_QUERY,
    OP_SET,
    OP_UNSET,
    OP_WRITE_ERR,
    OP_INVALID,
    OP_JOBEND,
    OP_SW_CLEAR
  } slot_op_e;

  typedef struct packed {
    slot_op_e kind;
    slot_t slot;
    gen_t gen;
    cb_t r;
    cb_t c;
    pos_t ncb;
    harq_fmt_e fmt;
    harq_scale_t scale;
    logic new_data;
    logic pass;
    logic force_invalid;
  } slot_op_t;

  typedef struct packed {
    gen_t gen;
    slot_state_e state;
    logic rec_valid;
    cb_t rec_c;
    pos_t rec_ncb;
    harq_fmt_e rec_fmt;
    harq_scale_t rec_scale;
  } slot_info_t;

  typedef struct packed {
    slot_info_t info;
    logic [MAX_CB-1:0] bitmap;
  } slot_word_t;

  typedef struct packed {
    gen_t gen;
    logic restarted;
    logic combine;
  } slot_result_t;

  // one block as the read stage sees it
  typedef struct packed {
    blkid_t blk;
    haz_t read_entry;
    haz_t write_entry;
    core_t core;
    job_id_t job;
    slot_t slot;
    cb_t r;
    cb_t c;
    logic first;
    logic harq_en;
    logic new_data;
    logic harq_read;
    pos_t ncb;
    beats_t beats;
    unit_t start;
    pos_t filler_start;
    pos_t filler_end;
  } stage_cmd_t;

  typedef struct packed {
    blkid_t blk;
    core_t core;
    job_id_t job;
    logic harq_en;
    logic combine;
    logic restarted;
    beats_t beats;
    pos_t ncb;
    pos_t filler_start;
    pos_t filler_end;
  } comb_cmd_t;

  typedef struct packed {
    haz_t   entry;
    unit_t  start;
    beats_t beats;
  } read_cmd_t;

  typedef enum logic [1:0] {
    RET_NONE,
    RET_SET,
    RET_UNSET,
    RET_ERROR
  } retire_e;

  typedef struct packed {
    haz_t entry;
    retire_e kind;
  } retire_t;

  // bursts stop at 16 beats and at every 4 KB boundary
  function automatic logic [BURST_W-1:0] burst_beats(input logic [5:0] offset,
                                                     input beats_t remaining);
    logic [6:0] to_page;
    beats_t limit;
    to_page = 7'd64 - {1'b0, offset};
    limit   = (to_page < 7'(HARQ_BURST_BEATS)) ? beats_t'(to_page) : beats_t'(HARQ_BURST_BEATS);
    return (remaining < limit) ? BURST_W'(remaining) : BURST_W'(limit);
  endfunction

  // lanes of beat b below a position, clamped to 0 .. 64
  function automatic logic [LANE_W-1:0] lanes_below(input pos_t position, input beats_t beat);
    logic signed [NCB_W+1:0] diff;
    diff = $signed({2'b00, position}) - $signed({2'b00, beat, 6'b0});
    if (diff < 0) return '0;
    if (diff > $signed((NCB_W + 2)'(POS_PER_BEAT))) return LANE_W'(POS_PER_BEAT);
    return diff[LANE_W-1:0];
  endfunction

endpackage
`default_nettype wire
