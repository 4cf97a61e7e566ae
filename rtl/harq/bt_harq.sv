`default_nettype none
module bt_harq
  import bt_pkg::*;
  import bt_harq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_blk_valid,
    output logic o_blk_ready,
    // entry numbers and the core buffer of a block are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  blk_t i_blk,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      i_sum_valid,
    output logic      o_sum_ready,
    input  acc_beat_t i_sum,
    input  logic      i_sum_last,
    input  logic      i_sum_err,

    output logic      o_fill_valid,
    output core_t     o_fill_core,
    input  logic      i_fill_ready,
    output pos_beat_t o_fill_data,
    output logic      o_fill_last,

    output logic       o_flags_valid,
    output blkid_t     o_flags_blk,
    output blk_flags_t o_flags,

    output logic    o_gen_valid,
    output job_id_t o_gen_job,
    output gen_t    o_gen,

    input  logic   i_wb_valid,
    output logic   o_wb_ready,
    input  blkid_t i_wb_blk,
    input  core_t  i_wb_core,
    input  logic   i_wb_buffer,
    input  logic   i_wb_cancel,
    input  logic   i_wb_aborted,

    output logic       [NUM_CORES-1:0] o_wbrd_start_valid,
    input  logic       [NUM_CORES-1:0] i_wbrd_start_ready,
    output logic                       o_wbrd_start_buffer,
    output logic       [  HBEAT_W-1:0] o_wbrd_start_beats,
    output lane_slot_t                 o_wbrd_start_slot,
    output pack_log_t                  o_wbrd_start_slots_log,
    input  logic       [NUM_CORES-1:0] i_wbrd_valid,
    output logic       [NUM_CORES-1:0] o_wbrd_ready,
    input  pos_beat_t  [NUM_CORES-1:0] i_wbrd_data,
    input  logic       [NUM_CORES-1:0] i_wbrd_last,

    output logic  o_release_valid,
    output core_t o_release_core,
    output logic  o_release_buffer,

    input logic    i_jobend_valid,
    input job_id_t i_jobend_job,
    input logic    i_jobend_pass,

    input logic                    i_abort_valid,
    input job_id_t                 i_abort_job,
    input logic    [JOB_SLOTS-1:0] i_abort_mask,

    input  slot_t                   i_slot_sel,
    output slot_state_e             o_slot_state,
    output gen_t                    o_slot_gen,
    output logic                    o_slot_rec_valid,
    output cb_t                     o_slot_rec_c,
    output logic        [NCB_W-1:0] o_slot_rec_ncb,
    output harq_fmt_e               o_slot_rec_fmt,
    output harq_scale_t             o_slot_rec_scale,
    input  logic                    i_slot_clear,
    input  slot_t                   i_slot_clear_slot,
    output logic                    o_slot_clear_done,

    output logic  o_harq_wr_err_valid,
    output slot_t o_harq_wr_err_slot,

    output logic [  HARQ_ID_W-1:0] o_harq_arid,
    output logic [     ADDR_W-1:0] o_harq_araddr,
    output logic [            7:0] o_harq_arlen,
    output logic [            2:0] o_harq_arsize,
    output logic [            1:0] o_harq_arburst,
    output logic                   o_harq_arvalid,
    input  logic                   i_harq_arready,
    input  logic [  HARQ_ID_W-1:0] i_harq_rid,
    input  logic [HARQ_DATA_W-1:0] i_harq_rdata,
    input  logic [            1:0] i_harq_rresp,
    input  logic                   i_harq_rlast,
    input  logic                   i_harq_rvalid,
    output logic                   o_harq_rready,
    output logic [  HARQ_ID_W-1:0] o_harq_awid,
    output logic [     ADDR_W-1:0] o_harq_awaddr,
    output logic [            7:0] o_harq_awlen,
    output logic [            2:0] o_harq_awsize,
    output logic [            1:0] o_harq_awburst,
    output logic                   o_harq_awvalid,
    input  logic                   i_harq_awready,
    output logic [HARQ_DATA_W-1:0] o_harq_wdata,
    output logic [HARQ_STRB_W-1:0] o_harq_wstrb,
    output logic                   o_harq_wlast,
    output logic                   o_harq_wvalid,
    input  logic                   i_harq_wready,
    input  logic [  HARQ_ID_W-1:0] i_harq_bid,
    input  logic [            1:0] i_harq_bresp,
    input  logic                   i_harq_bvalid,
    output logic                   o_harq_bready
);

  localparam int unsigned STAGE_DEPTH = ROB_SLOTS + 2;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned BLOCKS_W = $clog2(STAGE_DEPTH + 2);
  localparam int unsigned ROOM_W = $clog2(HAZ_ENTRIES + 1);
  localparam int unsigned BLOCK_IDS = ROB_SLOTS * PACK_SLOTS;
  // a clear reaches the software view this many cycles after the slot table takes it
  localparam int unsigned CLEAR_SHOW = 5;
  // bits of a range's start that take the beat count, the rest take only its carry
  localparam int unsigned LOW_W = HBEAT_W + 1;

  typedef enum logic [1:0] {
    STAGE_IDLE,
    STAGE_WAIT,
    STAGE_PASS
  } stage_state_e;

  typedef struct packed {
    job_id_t job;
    logic pass;
  } jobend_t;

  // storage format of a block, and its groups of 64 positions
  typedef struct packed {
    beats_t groups;
    harq_fmt_e fmt;
    harq_scale_t scale;
  } store_t;

  // accept and allocate
  logic accept;
  logic alloc_valid_r;
  stage_cmd_t alloc_cmd_r;
  unit_end_t alloc_end_r;
  pack_log_t alloc_slots_log_r;
  store_t alloc_store_r;
  stage_cmd_t blk_cmd;
  store_t blk_store;
  unit_end_t blk_end;
  logic [LOW_W:0] end_low;
  logic [UNIT_W-LOW_W-1:0] end_high;
  logic [UNIT_W-LOW_W:0] end_high_next;

  logic [HAZ_ENTRIES-1:0] read_active;
  logic [HAZ_ENTRIES-1:0] write_active;
  logic [HAZ_ENTRIES-1:0] blocked;
  logic [HAZ_ENTRIES-1:0] read_retire_stage;
  logic [HAZ_ENTRIES-1:0] read_retire_data;
  logic [HAZ_ENTRIES-1:0] read_retire;
  logic [HAZ_ENTRIES-1:0] write_retire;
  logic sweeping;

  // entries of the table, reserved at acceptance and counted back at retire
  logic [ROOM_W-1:0] room_r;
  logic room_one_r;
  logic room_two_r;
  logic [ROOM_W-1:0] room_base;
  logic [1:0] blk_entries;
  logic blk_room;
  logic [1:0] retired;
  logic [HAZ_ENTRIES-1:0] taken;
  logic [HAZ_ENTRIES-1:0] free;
  logic [HAZ_ENTRIES-1:0] rest;
  logic [HAZ_ENTRIES-1:0] first_free;
  logic [HAZ_ENTRIES-1:0] second_free;
  haz_t first_entry_r;
  haz_t second_entry_r;
  haz_t alloc_read_entry;
  haz_t alloc_write_entry;
  stage_cmd_t alloc_stage;
  haz_t [BLOCK_IDS-1:0] blk_write_entry_r;
  haz_t wb_entry;

  // read stage
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic stage_valid;
  stage_cmd_t stage_cmd;
  store_t stage_store;
  logic stage_pop;
  stage_state_e stage_state_r;
  logic stage_combine_r;
  gen_t stage_gen_r;
  logic stage_restarted_r;
  logic needs_op;
  logic needs_order;
  logic stage_op_ok;
  logic stage_op_ready_r;
  slot_op_t stage_op;
  slot_op_t stage_op_r;
  logic stage_op_valid;
  logic stage_restarted;
  logic comb_push_ready;
  logic read_push_ready;
  logic unpack_push_ready;
  logic push_ready;

  // job table
  logic [JOB_SLOTS-1:0] job_live_r;
  slot_t [JOB_SLOTS-1:0] job_slot_r;
  gen_t [JOB_SLOTS-1:0] job_gen_r;
  logic [JOB_SLOTS-1:0] job_restarted_r;
  logic [JOB_SLOTS-1:0] abort_pending_r;
  logic [JOB_SLOTS-1:0] invalid_pending_r;
  logic [JOB_SLOTS-1:0][BLOCKS_W-1:0] before_stage_r;
  logic [JOB_SLOTS-1:0] job_writing;
  logic comb_invalid_valid;
  job_id_t comb_invalid_job;

  // slot operations
  logic op_ready;
  logic op_valid;
  slot_op_t op;
  logic clear_valid;
  slot_t clear_slot;
  logic clear_take;
  logic jobend_valid_r;
  jobend_t jobend_head;
  logic jobend_live_r;
  slot_t jobend_slot_r;
  gen_t jobend_gen_r;
  logic jobend_op_valid;
  logic jobend_take;
  logic invalid_valid;
  job_id_t invalid_job;
  logic invalid_take;
  logic retire_valid;
  slot_op_t retire_op;
  logic retire_take;
  logic stage_op_take;
  logic result_valid;
  slot_result_t result;
  slot_info_t view;
  slot_info_t view_r;

  comb_cmd_t stage_comb;
  logic comb_cmd_valid;
  logic comb_cmd_ready;
  comb_cmd_t comb_cmd;
  read_cmd_t stage_read;
  logic stage_read_valid;
  logic read_cmd_valid;
  logic read_cmd_ready;
  read_cmd_t read_cmd;
  beats_t stage_keep;
  beats_t read_keep;
  logic clear_room;
  logic [CLEAR_SHOW-1:0] clear_shown_r;
  logic land_valid;
  logic land_take;
  logic [HARQ_DATA_W-1:0] land_data;
  logic land_err;
  logic block_err_valid;
  logic block_err_take;
  logic block_err;
  logic group_valid;
  logic group_take;
  pos_beat_t group_data;
  logic group_last;
  logic group_err;

  // block fields, fillers from K' - 2Zc to K - 2Zc
  always_comb begin
    blk_cmd = '0;
    blk_cmd.blk = '{rob: i_blk.rob, lane_slot: i_blk.pack.lane_slot};
    blk_cmd.core = i_blk.core;
    blk_cmd.job = i_blk.task_info.job.job;
    blk_cmd.slot = i_blk.task_info.job.slot;
    blk_cmd.r = i_blk.task_info.r;
    blk_cmd.c = i_blk.task_info.job.c;
    blk_cmd.first = i_blk.task_info.first;
    blk_cmd.harq_en = i_blk.task_info.job.harq_en;
    blk_cmd.new_data = i_blk.task_info.job.new_data;
    blk_cmd.harq_read = i_blk.task_info.job.harq_en && !i_blk.task_info.job.new_data;
    blk_cmd.ncb = i_blk.task_info.job.ncb;
    blk_cmd.beats = i_blk.task_info.job.harq_beats;
    blk_cmd.start = i_blk.task_info.harq_addr[ADDR_W-1:6];
    blk_cmd.filler_start = pos_t'(i_blk.task_info.job.kp) - pos_t'({i_blk.task_info.job.zc, 1'b0});
    blk_cmd.filler_end = i_blk.task_info.job.bg2 ? pos_t'({i_blk.task_info.job.zc, 3'b0})
        : pos_t'({i_blk.task_info.job.zc, 4'b0}) + pos_t'({i_blk.task_info.job.zc, 2'b0});
    blk_store.groups = i_blk.task_info.job.harq_groups;
    blk_store.fmt = i_blk.task_info.job.harq_fmt;
    blk_store.scale = i_blk.task_info.job.harq_fmt == HARQ_FMT_8 ? '0 : i_blk.task_info.job.harq_scale;
  end

  // A HARQ block takes a write entry, and a read entry as well unless it is new data. The
  // block's fields only select among results prepared from registers, because they arrive late.
  assign blk_entries = {1'b0, blk_cmd.harq_en} + {1'b0, blk_cmd.harq_read};
  assign blk_room = blk_cmd.harq_read ? room_two_r : !blk_cmd.harq_en || room_one_r;
  assign o_blk_ready = !sweeping && stage_count < STAGE_COUNT_W'(STAGE_DEPTH - 1) && blk_room;
  assign accept = i_blk_valid && o_blk_ready;

  // at most one read retire of each kind and one write retire per cycle
  assign retired = 2'(|read_retire_stage) + 2'(|read_retire_data) + 2'(|write_retire);
  assign room_base = room_r + ROOM_W'(retired);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= ROOM_W'(HAZ_ENTRIES);
      room_one_r <= 1'b1;
      room_two_r <= 1'b1;
    end else begin
      case (accept ? blk_entries : 2'd0)
        2'd2: begin
          room_r <= room_base - ROOM_W'(2);
          room_one_r <= room_base >= ROOM_W'(3);
          room_two_r <= room_base >= ROOM_W'(4);
        end
        2'd1: begin
          room_r <= room_base - 1'b1;
          room_one_r <= room_base >= ROOM_W'(2);
          room_two_r <= room_base >= ROOM_W'(3);
        end
        default: begin
          room_r <= room_base;
          room_one_r <= room_base >= ROOM_W'(1);
          room_two_r <= room_base >= ROOM_W'(2);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r <= 1'b0;
    end else begin
      alloc_valid_r <= accept;
    end
  end

  // The end of the range is summed before the register, to keep the adder off the hazard
  // compare. The upper bits take a precomputed increment, so the carry never ripples from the
  // port through all of them.
  assign end_low = (LOW_W + 1)'(blk_cmd.start[LOW_W-1:0]) + (LOW_W + 1)'(blk_cmd.beats);
  assign end_high = blk_cmd.start[UNIT_W-1:LOW_W];
  assign end_high_next[0] = !end_high[0];
  assign end_high_next[UNIT_W-LOW_W] = &end_high;
  for (genvar i = 1; i < UNIT_W - LOW_W; i++) begin : g_end_increment
    assign end_high_next[i] = end_high[i] ^ (&end_high[i-1:0]);
  end
  assign blk_end = end_low[LOW_W] ? {end_high_next, end_low[LOW_W-1:0]}
      : {1'b0, end_high, end_low[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (accept) begin
      alloc_cmd_r <= blk_cmd;
      alloc_end_r <= blk_end;
      alloc_slots_log_r <= i_blk.pack.slots_log;
      alloc_store_r <= blk_store;
    end
  end

  assign read_retire = read_retire_stage | read_retire_data;

  // The two lowest entries free after this cycle's allocation are found a cycle ahead, the
  // first for the read and the second for the write. The room counted at acceptance leaves
  // enough of them for the next block, and only an allocation takes an entry.
  always_comb begin
    taken = '0;
    if (alloc_valid_r && alloc_cmd_r.harq_en) begin
      taken[alloc_write_entry] = 1'b1;
      if (alloc_cmd_r.harq_read) taken[alloc_read_entry] = 1'b1;
    end
  end

  assign free = ~(read_active | write_active | taken);
  assign rest = free & (free - 1'b1);
  assign first_free = free & (~free + 1'b1);
  assign second_free = rest & (~rest + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_entry_r  <= haz_t'(0);
      second_entry_r <= haz_t'(1);
    end else begin
      for (int e = 0; e < HAZ_ENTRIES; e++) begin
        if (first_free[e]) first_entry_r <= haz_t'(e);
        if (second_free[e]) second_entry_r <= haz_t'(e);
      end
    end
  end

  assign alloc_read_entry  = first_entry_r;
  assign alloc_write_entry = alloc_cmd_r.harq_read ? second_entry_r : first_entry_r;

  bt_harq_haz hazards (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid      (alloc_valid_r && alloc_cmd_r.harq_en),
      .i_alloc_read       (alloc_cmd_r.harq_read),
      .i_alloc_read_entry (alloc_read_entry),
      .i_alloc_write      (alloc_cmd_r.harq_en),
      .i_alloc_write_entry(alloc_write_entry),
      .i_alloc_start      (alloc_cmd_r.start),
      .i_alloc_end        (alloc_end_r),
      .i_read_retire      (read_retire),
      .i_write_retire     (write_retire),
      .o_read_active      (read_active),
      .o_write_active     (write_active),
      .o_blocked          (blocked)
  );

  always_comb begin
    alloc_stage = alloc_cmd_r;
    alloc_stage.read_entry = alloc_read_entry;
    alloc_stage.write_entry = alloc_write_entry;
  end

  // write entry of each block in flight, for its write-back request
  always_ff @(posedge i_clk) begin
    if (alloc_valid_r && alloc_cmd_r.harq_en)
      blk_write_entry_r[alloc_cmd_r.blk] <= alloc_write_entry;
  end

  assign wb_entry = blk_write_entry_r[i_wb_blk];

  bt_fifo #(
      .WIDTH($bits(stage_cmd_t) + $bits(store_t)),
      .DEPTH(STAGE_DEPTH)
  ) stage_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(alloc_valid_r),
      // room is checked on the count at acceptance
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data ({alloc_store_r, alloc_stage}),
      .o_valid(stage_valid),
      .i_ready(stage_pop),
      .o_data ({stage_store, stage_cmd}),
      .o_count(stage_count)
  );

  // read stage, one block at a time in dispatch order
  assign stage_restarted = job_restarted_r[stage_cmd.job];
  assign needs_op = stage_cmd.harq_en
      && (stage_cmd.first || (!stage_cmd.new_data && !stage_restarted));
  assign needs_order = stage_cmd.harq_read && (stage_cmd.first || !stage_restarted);
  assign push_ready = comb_push_ready && read_push_ready && unpack_push_ready;
  assign stage_op_ok = stage_valid && stage_state_r == STAGE_IDLE && needs_op
      && !(needs_order && blocked[stage_cmd.read_entry]) && push_ready;

  always_comb begin
    stage_op = '0;
    stage_op.kind = stage_cmd.first ? OP_DECIDE : OP_QUERY;
    stage_op.slot = stage_cmd.slot;
    stage_op.gen = stage_cmd.first ? '0 : job_gen_r[stage_cmd.job];
    stage_op.r = stage_cmd.r;
    stage_op.c = stage_cmd.c;
    stage_op.ncb = stage_cmd.ncb;
    stage_op.fmt = stage_store.fmt;
    stage_op.scale = stage_store.scale;
    stage_op.new_data = stage_cmd.new_data;
  end

  // The head's operation is formed a cycle before it is offered. Its conditions cannot fall
  // meanwhile: a wait only clears, and only this stage fills the queues behind it. A first
  // block accepted for the head's job identifier would change its restart flag, so the
  // operation is formed again after one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_op_ready_r <= 1'b0;
    end else begin
      stage_op_ready_r <= stage_op_ok && !stage_op_take
          && !(accept && blk_cmd.first && blk_cmd.job == stage_cmd.job);
    end
  end

  always_ff @(posedge i_clk) begin
    stage_op_r <= stage_op;
  end

  assign stage_op_valid = stage_op_ready_r && stage_state_r == STAGE_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_state_r <= STAGE_IDLE;
    end else begin
      case (stage_state_r)
        STAGE_IDLE: if (stage_op_take) stage_state_r <= STAGE_WAIT;
        STAGE_WAIT: if (result_valid) stage_state_r <= STAGE_PASS;
        default: if (stage_pop) stage_state_r <= STAGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_valid) begin
      stage_combine_r <= result.combine && stage_cmd.harq_read;
      stage_gen_r <= result.gen;
      stage_restarted_r <= result.restarted;
    end
  end

  assign stage_pop = stage_valid && push_ready
      && ((stage_state_r == STAGE_IDLE && !needs_op) || stage_state_r == STAGE_PASS);

  always_comb begin
    stage_comb = '0;
    stage_comb.blk = stage_cmd.blk;
    stage_comb.core = stage_cmd.core;
    stage_comb.job = stage_cmd.job;
    stage_comb.harq_en = stage_cmd.harq_en;
    stage_comb.combine = stage_state_r == STAGE_PASS && stage_combine_r;
    stage_comb.restarted = stage_cmd.harq_en
        && (stage_cmd.first ? stage_state_r == STAGE_PASS && stage_restarted_r : stage_restarted);
    // the sums and fills stream one group of 64 positions a beat
    stage_comb.beats = stage_store.groups;
    stage_comb.ncb = stage_cmd.ncb;
    stage_comb.filler_start = stage_cmd.filler_start;
    stage_comb.filler_end = stage_cmd.filler_end;
    stage_read = '{entry: stage_cmd.read_entry, start: stage_cmd.start, beats: stage_cmd.beats};
  end

  // storage beats that hold a position below Ncb, ceil(groups x b / 8)
  always_comb begin
    logic [HBEAT_W+1:0] triple;
    triple = (HBEAT_W + 2)'(stage_store.groups) + (HBEAT_W + 2)'({stage_store.groups, 1'b0})
        + (HBEAT_W + 2)'(3);
    case (stage_store.fmt)
      HARQ_FMT_6: stage_keep = beats_t'(triple >> 2);
      HARQ_FMT_4: stage_keep = beats_t'(((HBEAT_W + 1)'(stage_store.groups) + 1'b1) >> 1);
      default: stage_keep = stage_store.groups;
    endcase
  end

  assign stage_read_valid = stage_pop && stage_comb.combine;

  bt_fifo #(
      .WIDTH($bits(comb_cmd_t)),
      .DEPTH(ROB_SLOTS)
  ) comb_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(stage_pop),
      .o_ready(comb_push_ready),
      .i_data (stage_comb),
      .o_valid(comb_cmd_valid),
      .i_ready(comb_cmd_ready),
      .o_data (comb_cmd),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bt_fifo #(
      .WIDTH($bits(read_cmd_t) + HBEAT_W),
      .DEPTH(ROB_SLOTS)
  ) read_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(stage_read_valid),
      .o_ready(read_push_ready),
      .i_data ({stage_keep, stage_read}),
      .o_valid(read_cmd_valid),
      .i_ready(read_cmd_ready),
      .o_data ({read_keep, read_cmd}),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_retire_stage <= '0;
      o_gen_valid <= 1'b0;
    end else begin
      read_retire_stage <= '0;
      if (stage_pop && stage_cmd.harq_read && !stage_comb.combine) begin
        read_retire_stage[stage_cmd.read_entry] <= 1'b1;
      end
      o_gen_valid <= stage_pop && stage_cmd.harq_en && stage_cmd.first;
    end
  end

  always_ff @(posedge i_clk) begin
    o_gen_job <= stage_cmd.job;
    o_gen <= stage_gen_r;
  end

  // job table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_live_r <= '0;
      abort_pending_r <= '0;
      invalid_pending_r <= '0;
      before_stage_r <= '0;
    end else begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        before_stage_r[j] <= before_stage_r[j]
            + BLOCKS_W'(accept && blk_cmd.job == job_id_t'(j))
            - BLOCKS_W'(stage_pop && stage_cmd.job == job_id_t'(j));
      end

      // a first block can arrive after its job's abort, which the dispatch mask still holds
      if (accept && blk_cmd.first) begin
        job_live_r[blk_cmd.job] <= blk_cmd.harq_en;
        abort_pending_r[blk_cmd.job] <= blk_cmd.harq_en && (i_abort_mask[blk_cmd.job]
            || (i_abort_valid && i_abort_job == blk_cmd.job));
        invalid_pending_r[blk_cmd.job] <= 1'b0;
      end

      // an abort waits for the job's blocks at the read stage and its writes in flight
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (abort_pending_r[j] && before_stage_r[j] == '0 && !job_writing[j]) begin
          abort_pending_r[j]   <= 1'b0;
          invalid_pending_r[j] <= 1'b1;
        end
      end
      if (comb_invalid_valid && job_live_r[comb_invalid_job]) begin
        invalid_pending_r[comb_invalid_job] <= 1'b1;
      end
      if (i_abort_valid && job_live_r[i_abort_job]) abort_pending_r[i_abort_job] <= 1'b1;

      if (invalid_take) invalid_pending_r[invalid_job] <= 1'b0;
      if (jobend_take) begin
        job_live_r[jobend_head.job] <= 1'b0;
        abort_pending_r[jobend_head.job] <= 1'b0;
        invalid_pending_r[jobend_head.job] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && blk_cmd.first) job_slot_r[blk_cmd.job] <= blk_cmd.slot;
    if (stage_pop && stage_cmd.harq_en && stage_cmd.first) job_gen_r[stage_cmd.job] <= stage_gen_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_restarted_r <= '0;
    end else begin
      if (accept && blk_cmd.first) job_restarted_r[blk_cmd.job] <= 1'b0;
      if (stage_pop && stage_cmd.harq_en && stage_cmd.first) begin
        job_restarted_r[stage_cmd.job] <= stage_restarted_r;
      end
    end
  end

  // slot operations: job end, retire, invalidate, read stage, then clear
  bt_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOT_CLEARS)
  ) clear_fifo (
      .i_clk,
      .i_rst_n,
      .i_valid(i_slot_clear),
      .o_ready(clear_room),
      .i_data (i_slot_clear_slot),
      .o_valid(clear_valid),
      .i_ready(clear_take),
      .o_data (clear_slot),
      // fill level not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A job end is looked up as it arrives and taken in the next cycle, ahead of every other
  // operation, so one register holds it and the select comes from registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) jobend_valid_r <= 1'b0;
    else jobend_valid_r <= i_jobend_valid;
  end

  always_ff @(posedge i_clk) begin
    jobend_head <= '{job: i_jobend_job, pass: i_jobend_pass};
    jobend_live_r <= job_live_r[i_jobend_job];
    jobend_slot_r <= job_slot_r[i_jobend_job];
    jobend_gen_r <= job_gen_r[i_jobend_job];
  end

  always_comb begin
    invalid_valid = 1'b0;
    invalid_job   = '0;
    for (int j = JOB_SLOTS - 1; j >= 0; j--) begin
      if (invalid_pending_r[j]) begin
        invalid_valid = 1'b1;
        invalid_job   = job_id_t'(j);
      end
    end
  end

  // A clear goes last, so a decision in the same cycle sees the slot before it. Taken
  // first, a retire, invalidation or job end of the old generation ends as if dropped.
  assign jobend_take = jobend_valid_r;
  // a job end of a job that never reached the read stage touches no slot
  assign jobend_op_valid = jobend_valid_r && jobend_live_r;
  assign retire_take = retire_valid && op_ready && !jobend_op_valid;
  assign invalid_take = invalid_valid && op_ready && !jobend_op_valid && !retire_valid;
  assign stage_op_take = stage_op_valid && op_ready && !jobend_op_valid && !retire_valid
      && !invalid_valid;
  assign clear_take = clear_valid && op_ready && !jobend_op_valid && !retire_valid
      && !invalid_valid && !stage_op_valid;

  always_comb begin
    op = '0;
    op_valid = 1'b1;
    if (jobend_op_valid) begin
      op.kind = OP_JOBEND;
      op.slot = jobend_slot_r;
      op.gen = jobend_gen_r;
      op.pass = jobend_head.pass;
      op.force_invalid = abort_pending_r[jobend_head.job] || invalid_pending_r[jobend_head.job];
    end else if (retire_valid) begin
      op = retire_op;
    end else if (invalid_valid) begin
      op.kind = OP_INVALID;
      op.slot = job_slot_r[invalid_job];
      op.gen  = job_gen_r[invalid_job];
    end else if (stage_op_valid) begin
      op = stage_op_r;
    end else if (clear_valid) begin
      op.kind = OP_SW_CLEAR;
      op.slot = clear_slot;
    end else begin
      op_valid = 1'b0;
    end
  end

  bt_harq_slot slots (
      .i_clk,
      .i_rst_n,
      .i_op_valid    (op_valid),
      .o_op_ready    (op_ready),
      .i_op          (op),
      .o_result_valid(result_valid),
      .o_result      (result),
      .o_wr_err_valid(o_harq_wr_err_valid),
      .o_wr_err_slot (o_harq_wr_err_slot),
      .i_view_slot   (i_slot_sel),
      .o_view        (view)
  );

  assign sweeping = !op_ready;

  // the software view leaves from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_r <= '{gen: '0, state: SLOT_INVALID, rec_fmt: HARQ_FMT_8, default: '0};
    end else begin
      view_r <= view;
    end
  end

  // each clear is answered once the view holds it, which frees its entry in the registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_shown_r <= '0;
    else clear_shown_r <= {clear_shown_r[CLEAR_SHOW-2:0], clear_take};
  end

  assign o_slot_clear_done = clear_shown_r[CLEAR_SHOW-1];

  assign o_slot_state = view_r.state;
  assign o_slot_gen = view_r.gen;
  assign o_slot_rec_valid = view_r.rec_valid;
  assign o_slot_rec_c = view_r.rec_c;
  assign o_slot_rec_ncb = view_r.rec_ncb;
  assign o_slot_rec_fmt = view_r.rec_fmt;
  assign o_slot_rec_scale = view_r.rec_scale;

  // reads and combining
  bt_harq_read reads (
      .i_clk,
      .i_rst_n,
      .i_cmd_valid  (read_cmd_valid),
      .o_cmd_ready  (read_cmd_ready),
      .i_cmd        (read_cmd),
      .i_cmd_keep   (read_keep),
      .o_read_retire(read_retire_data),
      .o_land_valid (land_valid),
      .i_land_take  (land_take),
      .o_land_data  (land_data),
      .o_land_err   (land_err),
      .o_block_err_valid(block_err_valid),
      .i_block_err_take (block_err_take),
      .o_block_err      (block_err),
      .o_harq_arid,
      .o_harq_araddr,
      .o_harq_arlen,
      .o_harq_arsize,
      .o_harq_arburst,
      .o_harq_arvalid,
      .i_harq_arready,
      .i_harq_rid,
      .i_harq_rdata,
      .i_harq_rresp,
      .i_harq_rlast,
      .i_harq_rvalid,
      .o_harq_rready
  );

  bt_harq_unpack unpack (
      .i_clk,
      .i_rst_n,
      .i_cmd_valid      (stage_read_valid),
      .o_cmd_ready      (unpack_push_ready),
      .i_cmd_groups     (stage_store.groups),
      .i_cmd_fmt        (stage_store.fmt),
      .i_cmd_scale      (stage_store.scale),
      .i_land_valid     (land_valid),
      .o_land_take      (land_take),
      .i_land_data      (land_data),
      .i_land_err       (land_err),
      .i_block_err_valid(block_err_valid),
      .o_block_err_take (block_err_take),
      .i_block_err      (block_err),
      .o_group_valid    (group_valid),
      .i_group_take     (group_take),
      .o_group_data     (group_data),
      .o_group_last     (group_last),
      .o_group_err      (group_err)
  );

  bt_harq_comb combine (
      .i_clk,
      .i_rst_n,
      .i_cmd_valid    (comb_cmd_valid),
      .o_cmd_ready    (comb_cmd_ready),
      .i_cmd          (comb_cmd),
      .i_sum_valid,
      .o_sum_ready,
      .i_sum,
      .i_sum_last,
      .i_sum_err,
      .i_group_valid  (group_valid),
      .o_group_take   (group_take),
      .i_group_data   (group_data),
      .i_group_last   (group_last),
      .i_group_err    (group_err),
      .o_fill_valid,
      .o_fill_core,
      .i_fill_ready,
      .o_fill_data,
      .o_fill_last,
      .o_flags_valid,
      .o_flags_blk,
      .o_flags,
      .o_invalid_valid(comb_invalid_valid),
      .o_invalid_job  (comb_invalid_job)
  );

  // write-back
  bt_harq_wb writes (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid    (alloc_valid_r && alloc_cmd_r.harq_en),
      .i_alloc_entry    (alloc_write_entry),
      .i_alloc_lane_slot(alloc_cmd_r.blk.lane_slot),
      .i_alloc_slots_log(alloc_slots_log_r),
      .i_alloc_job      (alloc_cmd_r.job),
      .i_alloc_slot     (alloc_cmd_r.slot),
      .i_alloc_r        (alloc_cmd_r.r),
      .i_alloc_ncb      (alloc_cmd_r.ncb),
      .i_alloc_beats    (alloc_cmd_r.beats),
      .i_alloc_groups   (alloc_store_r.groups),
      .i_alloc_fmt      (alloc_store_r.fmt),
      .i_alloc_scale    (alloc_store_r.scale),
      .i_alloc_start    (alloc_cmd_r.start),
      .i_gen_valid      (stage_pop && stage_cmd.harq_en),
      .i_gen_entry      (stage_cmd.write_entry),
      .i_gen            (stage_cmd.first ? stage_gen_r : job_gen_r[stage_cmd.job]),
      .i_wb_valid,
      .o_wb_ready,
      .i_wb_entry       (wb_entry),
      .i_wb_core,
      .i_wb_buffer,
      .i_wb_cancel,
      .i_wb_aborted,
      .i_abort_valid,
      .i_abort_job,
      .i_jobend_valid,
      .i_jobend_job,
      .i_blocked        (blocked),
      .o_write_retire   (write_retire),
      .o_job_writing    (job_writing),
      .o_op_valid       (retire_valid),
      .i_op_ready       (retire_take),
      .o_op             (retire_op),
      .o_release_valid,
      .o_release_core,
      .o_release_buffer,
      .o_wbrd_start_valid,
      .i_wbrd_start_ready,
      .o_wbrd_start_buffer,
      .o_wbrd_start_beats,
      .o_wbrd_start_slot,
      .o_wbrd_start_slots_log,
      .i_wbrd_valid,
      .o_wbrd_ready,
      .i_wbrd_data,
      .i_wbrd_last,
      .o_harq_awid,
      .o_harq_awaddr,
      .o_harq_awlen,
      .o_harq_awsize,
      .o_harq_awburst,
      .o_harq_awvalid,
      .i_harq_awready,
      .o_harq_wdata,
      .o_harq_wstrb,
      .o_harq_wlast,
      .o_harq_wvalid,
      .i_harq_wready,
      .i_harq_bid,
      .i_harq_bresp,
      .i_harq_bvalid,
      .o_harq_bready
  );

`ifndef SYNTHESIS
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_valid_r |-> 32'(stage_count) < STAGE_DEPTH);
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(room_r) + (alloc_valid_r ? 32'(alloc_cmd_r.harq_en) + 32'(alloc_cmd_r.harq_read) : 0)
        == HAZ_ENTRIES - $countones(
      read_active | write_active
  ));
  a_clear_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_clear |-> clear_room);
  // Job ends arrive at most one a cycle and each is taken in the next, because the table
  // refuses operations only in the sweep after reset, before any block is accepted.
  a_jobend_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobend_op_valid |-> op_ready);
  // A job's identifier is reused only after its job end, so the lookup at arrival still holds
  // at the take and no new job of the identifier loses its live bit to the old job's end.
  a_jobend_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_jobend_valid |-> !(accept && blk_cmd.first && blk_cmd.job == i_jobend_job)
        && !(stage_pop && stage_cmd.first && stage_cmd.job == i_jobend_job));
  a_jobend_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jobend_valid_r |-> !(accept && blk_cmd.first && blk_cmd.job == jobend_head.job));
  a_stage_op_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_op_valid |-> stage_op_ok && stage_op_r == stage_op);
  a_result_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid |-> stage_state_r == STAGE_WAIT);
  // the block that took each write entry, to check the lookup of a write-back request
  blkid_t [HAZ_ENTRIES-1:0] entry_owner;
  always_ff @(posedge i_clk) begin
    if (alloc_valid_r && alloc_cmd_r.harq_en) entry_owner[alloc_write_entry] <= alloc_cmd_r.blk;
  end

  a_wb_entry_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_valid |-> write_active[wb_entry] && entry_owner[wb_entry] == i_wb_blk);
  a_blk_ready_no_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid && !o_blk_ready |-> !accept);
`endif

endmodule
`default_nettype wire
