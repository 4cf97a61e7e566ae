`default_nettype none
package bt_pkg;

  // block sizes
  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned LANES = 384;
  localparam int unsigned HARQ_SLOTS = 256;
  localparam int unsigned SLOT_CLEARS = 4;
  localparam int unsigned ROB_SLOTS = 16;
  localparam int unsigned JOB_SLOTS = 64;
  localparam int unsigned ENC_JOB_SLOTS = 16;
  localparam int unsigned DESC_READS = 4;
  localparam int unsigned MAX_CB = 152;
  localparam int unsigned ADDR_W = 40;

  // code-block packing
  localparam int unsigned PACK_SLOTS = 8;
  localparam int unsigned PACK_W = $clog2(PACK_SLOTS);
  localparam int unsigned PACK_COUNT_W = $clog2(PACK_SLOTS + 1);
  localparam int unsigned PACK_LOG_W = $clog2(PACK_W + 1);
  localparam int unsigned ROB_SLOT_WORDS = 40;
  localparam int unsigned ITER_CYCLES_BG1 = 348;
  localparam int unsigned ITER_CYCLES_BG2 = 232;
  localparam int unsigned WORK_W = 14;

  // axi ports
  localparam int unsigned SYS_DATA_W = 256;
  localparam int unsigned SYS_STRB_W = SYS_DATA_W / 8;
  localparam int unsigned SYS_ID_W = 4;
  localparam int unsigned HARQ_DATA_W = 512;
  localparam int unsigned HARQ_STRB_W = HARQ_DATA_W / 8;
  localparam int unsigned HARQ_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 16;

  // fixed axi ids
  localparam logic [SYS_ID_W-1:0] ARID_DESC = 4'd0;
  localparam logic [SYS_ID_W-1:0] ARID_SOFT = 4'd1;
  localparam logic [SYS_ID_W-1:0] AWID_SYS = 4'd0;
  localparam logic [HARQ_ID_W-1:0] ID_HARQ = 4'd0;

  // number formats
  localparam int unsigned LLR_W = 8;
  localparam int unsigned ACC_W = 12;
  localparam int unsigned APP_W = 8;
  localparam int unsigned MSG_W = 6;
  localparam int unsigned MAG_W = MSG_W - 1;
  localparam int unsigned NORM_W = 5;
  localparam int unsigned NORM_ENTRIES = 16;
  localparam logic signed [LLR_W-1:0] LLR_MAX = 8'sd127;

  // stream widths
  localparam int unsigned LLR_PER_BEAT = SYS_DATA_W / LLR_W;
  localparam int unsigned POS_PER_BEAT = HARQ_DATA_W / LLR_W;
  localparam int unsigned HARQ_BURST_BEATS = 16;
  localparam int unsigned SOFT_BURST_BEATS = 32;

  // code dimensions
  localparam int unsigned BG1_ROWS = 46;
  localparam int unsigned BG1_COLS = 68;
  localparam int unsigned BG2_ROWS = 42;
  localparam int unsigned BG2_COLS = 52;
  localparam int unsigned MAX_ROWS = BG1_ROWS;
  localparam int unsigned MAX_COLS = BG1_COLS;
  localparam int unsigned IN_COLS = MAX_COLS - 2;
  localparam int unsigned MAX_INFO_COLS = 22;
  localparam int unsigned MAX_ROW_DEGREE = 19;
  localparam int unsigned ZC_MAX = LANES;
  localparam int unsigned NCB_MAX = IN_COLS * ZC_MAX;
  localparam int unsigned K_MAX = MAX_INFO_COLS * ZC_MAX;
  localparam int unsigned HARQ_BEATS_MAX = (NCB_MAX + POS_PER_BEAT - 1) / POS_PER_BEAT;
  localparam int unsigned ROB_WORD_W = SYS_DATA_W;
  localparam int unsigned ROB_WORDS = ROB_SLOT_WORDS;

  // field widths
  localparam int unsigned TBS_W = 24;
  localparam int unsigned G_W = 32;
  localparam int unsigned E_W = 19;
  localparam int unsigned K_W = 14;
  localparam int unsigned NCB_W = 15;
  localparam int unsigned ZC_W = 9;
  localparam int unsigned ILS_W = 3;
  localparam int unsigned KB_W = 5;
  localparam int unsigned CB_W = 8;
  localparam int unsigned QM_W = 4;
  localparam int unsigned NL_W = 3;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned RIDX_W = 16;
  localparam int unsigned RING_W = $clog2(NUM_RINGS);
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned ROB_W = $clog2(ROB_SLOTS);
  localparam int unsigned JOB_W = $clog2(JOB_SLOTS);
  localparam int unsigned SLOT_W = $clog2(HARQ_SLOTS);
  localparam int unsigned GEN_W = JOB_W + 1;
  localparam int unsigned HAZ_ENTRIES = 64;
  localparam int unsigned HAZ_W = $clog2(HAZ_ENTRIES);
  localparam int unsigned HBEAT_W = $clog2(HARQ_BEATS_MAX + 1);
  localparam int unsigned ROBW_W = $clog2(ROB_WORDS);
  localparam int unsigned COL_W = $clog2(MAX_COLS);
  localparam int unsigned ROW_W = $clog2(MAX_ROWS);
  localparam int unsigned UNSAT_W = $clog2(MAX_ROWS * ZC_MAX + 1);
  localparam int unsigned BLKID_W = ROB_W + PACK_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [CORE_W-1:0] core_t;
  typedef logic [ROB_W-1:0] rob_t;
  typedef logic [JOB_W-1:0] job_id_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [HAZ_W-1:0] haz_t;
  typedef logic [CB_W-1:0] cb_t;
  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [PACK_W-1:0] lane_slot_t;
  typedef logic [PACK_LOG_W-1:0] pack_log_t;
  typedef logic [PACK_COUNT_W-1:0] pack_count_t;
  typedef logic [WORK_W-1:0] work_t;

  // soft-buffer storage formats: positions of a unit and its beats
  localparam int unsigned SCALE_W = 3;
  localparam int unsigned HARQ_SCALE_MAX = 4;

  typedef enum logic [1:0] {
    HARQ_FMT_8 = 2'd0,
    HARQ_FMT_6 = 2'd1,
    HARQ_FMT_4 = 2'd2,
    HARQ_FMT_RESERVED = 2'd3
  } harq_fmt_e;

  typedef logic [SCALE_W-1:0] harq_scale_t;

  // vectors
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef llr_t [LLR_PER_BEAT-1:0] llr_beat_t;
  typedef acc_t [POS_PER_BEAT-1:0] acc_beat_t;
  typedef llr_t [POS_PER_BEAT-1:0] pos_beat_t;
  typedef llr_t [LANES-1:0] col_t;
  typedef logic [LANES-1:0] hd_col_t;
  typedef logic [ROB_WORD_W-1:0] rob_word_t;

  // descriptor in memory, byte 0 in bits 7:0
  typedef struct packed {
    logic [63:0] norm;
    logic [63:0] harq_addr;
    logic [63:0] status_addr;
    logic [63:0] out_addr;
    logic [63:0] soft_addr;
    logic [31:0] reserved_14;
    logic [31:0] tbs_lbrm;
    logic reserved_0c_top;
    logic [SCALE_W-1:0] harq_scale;
    logic [1:0] reserved_0c_fmt;
    harq_fmt_e harq_fmt;
    logic [2:0] reserved_0c_hi;
    logic [4:0] iter_limit;
    logic [5:0] reserved_0c_mid;
    logic [1:0] rv;
    logic reserved_0c_lo;
    logic [2:0] layers;
    logic [3:0] qm;
    logic [31:0] g;
    logic [7:0] reserved_04;
    logic [23:0] tbs;
    logic [2:0] reserved_00;
    logic adapt_en;
    logic et_en;
    logic harq_en;
    logic new_data;
    logic bg2;
    logic [7:0] harq_slot;
    logic [15:0] tag;
  } desc_t;

  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BEATS = DESC_BYTES * 8 / SYS_DATA_W;

  // parsed and segmented job
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    job_id_t job;
    logic desc_err;
    logic bg2;
    logic crc16;
    logic [TBS_W-1:0] a;
    cb_t c;
    logic [K_W-1:0] kp;
    logic [ZC_W-1:0] zc;
    logic [ILS_W-1:0] ils;
    logic [KB_W-1:0] kb;
    logic [K_W-1:0] f;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [QM_W-1:0] qm;
    logic [E_W-1:0] e_lo;
    cb_t r_split;
    // storage beats, and 64-position groups of the stream to and from the core
    logic [HBEAT_W-1:0] harq_beats;
    logic [HBEAT_W-1:0] harq_groups;
    harq_fmt_e harq_fmt;
    harq_scale_t harq_scale;
    addr_t soft_addr;
    addr_t out_addr;
    addr_t status_addr;
    addr_t harq_addr;
    slot_t slot;
    logic new_data;
    logic harq_en;
    logic et_en;
    logic adapt_en;
    logic [ITER_W-1:0] iter_limit;
    norm_t [NORM_ENTRIES-1:0] norm;
  } job_t;

  // one code block of a job, as bt_jobq emits it
  typedef struct packed {
    job_t job;
    cb_t r;
    logic first;
    logic last;
    logic [E_W-1:0] e;
    addr_t soft_addr;
    addr_t harq_addr;
  } task_t;

  // place of a block in its pack
  typedef struct packed {
    logic       first;
    pack_log_t  slots_log;
    lane_slot_t lane_slot;
  } pack_pos_t;

  // a dispatched block, as every front-end unit and the core receive it
  typedef struct packed {
    task_t task_info;
    rob_t rob;
    pack_pos_t pack;
    core_t core;
    logic buffer;
    logic harq_read;
    haz_t read_entry;
    haz_t write_entry;
  } blk_t;

  // per-block status word
  typedef struct packed {
    cb_t r;
    logic [4:0] reserved_hi;
    logic desc_err;
    logic reserved_17;
    logic harq_rd_err;
    logic bus_err;
    logic aborted;
    logic restarted;
    logic combined;
    logic check_pass;
    logic syndrome_ok;
    logic crc_ok;
    logic pass;
    logic [2:0] reserved_lo;
    logic [ITER_W-1:0] iterations;
  } cb_status_t;

  // a block in flight: its pack's reorder slot and its lane slot
  typedef struct packed {
    rob_t       rob;
    lane_slot_t lane_slot;
  } blkid_t;

  // end of a pack's dispatch, to its core and to bt_out
  typedef struct packed {
    rob_t        rob;
    core_t       core;
    logic        buffer;
    pack_count_t count;
  } pack_close_t;

  // block completion from a core
  typedef struct packed {
    rob_t rob;
    lane_slot_t lane_slot;
    core_t core;
    logic buffer;
    job_id_t job;
    logic [ITER_W-1:0] iterations;
    logic pass;
    logic crc_ok;
    logic syndrome_ok;
    logic check_pass;
    logic aborted;
  } core_done_t;

  // status flags that a front-end unit posts against a reorder slot
  typedef struct packed {
    logic bus_err;
    logic harq_rd_err;
    logic combined;
    logic restarted;
  } blk_flags_t;

  // harq slot states seen by software
  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_HELD    = 2'd1,
    SLOT_DONE    = 2'd2,
    SLOT_INVALID = 2'd3
  } slot_state_e;

  // job completion to bt_csr
  typedef struct packed {
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    logic tb_pass;
    logic error;
  } job_done_t;

  function automatic logic signed [LLR_W-1:0] sat_llr(input logic signed [ACC_W:0] value);
    if (value > $signed({{(ACC_W - LLR_W + 1) {1'b0}}, LLR_MAX})) begin
      return LLR_MAX;
    end
    if (value < -$signed({{(ACC_W - LLR_W + 1) {1'b0}}, LLR_MAX})) begin
      return -LLR_MAX;
    end
    return value[LLR_W-1:0];
  endfunction

endpackage
`default_nettype wire
