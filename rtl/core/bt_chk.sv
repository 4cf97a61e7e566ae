`default_nettype none
module bt_chk
  import bt_pkg::*;
  import bt_dec_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // pack accepted by the decoder, of which the code parameters are kept
    input  logic                    i_start_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pack_t                   i_start,
    /* verilator lint_on UNUSEDSIGNAL */
    // hard-decision writes
    input  logic                    i_hd_valid,
    input  slot_mask_t              i_hd_bank,
    input  slot_mask_t              i_hd_mask,
    input  logic       [ COL_W-1:0] i_hd_col,
    input  hd_col_t                 i_hd_bits,
    // crc check of one slot's bank
    input  logic                    i_crc_req_valid,
    output logic                    o_crc_req_ready,
    input  lane_slot_t              i_crc_req_slot,
    input  logic                    i_crc_req_bank,
    output logic                    o_crc_done,
    output logic                    o_crc_ok,
    // slot end
    input  logic                    i_end_valid,
    output logic                    o_end_ready,
    input  dec_end_t                i_end,
    // abort broadcast
    input  logic                    i_abort_valid,
    input  job_id_t                 i_abort_job,
    // reorder-buffer words
    output logic                    o_rob_valid,
    input  logic                    i_rob_ready,
    output rob_t                    o_rob_slot,
    output logic       [ROBW_W-1:0] o_rob_word,
    output rob_word_t               o_rob_data,
    // completion
    output logic                    o_done_valid,
    input  logic                    i_done_ready,
    output core_done_t              o_done
);

  localparam int unsigned BANK_COLS = MAX_INFO_COLS;
  localparam int unsigned INFO_COL_W = $clog2(BANK_COLS);
  localparam int unsigned WORDS_W = $clog2(ROB_WORDS + 1);
  localparam int unsigned WORD_SHIFT = $clog2(ROB_WORD_W);
  localparam int unsigned CRC_W = 24;
  localparam int unsigned QUEUE_W = $clog2(PACK_SLOTS);
  localparam int unsigned QUEUE_COUNT_W = $clog2(PACK_SLOTS + 1);
  localparam int unsigned SLOT_WORDS = ROB_WORDS / PACK_SLOTS;
  localparam logic [23:0] POLY_CRC24A = 24'h864CFB;
  localparam logic [23:0] POLY_CRC24B = 24'h800063;
  localparam logic [15:0] POLY_CRC16 = 16'h1021;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_CRC,
    ENG_COPY
  } engine_e;

  // code parameters of one slot
  typedef struct packed {
    job_id_t            job;
    rob_t               rob;
    logic [ZC_W-1:0]    zc;
    logic [K_W-1:0]     kp;
    logic [WORDS_W-1:0] words;
    crc_kind_e          kind;
  } code_t;

  typedef struct packed {
    pack_log_t              slots_log;
    slot_mask_t             used;
    code_t [PACK_SLOTS-1:0] slot;
  } codes_t;

  // slot end waiting for its copy
  typedef struct packed {
    job_id_t           job;
    lane_slot_t        lane_slot;
    logic              buffer;
    logic              bank;
    logic [ITER_W-1:0] iterations;
    logic              pass;
    logic              crc_ok;
    logic              syndrome_ok;
    logic              check_pass;
    logic              aborted;
  } ended_t;

  // packs accepted by the decoder, the running one first
  codes_t                         start_codes;
  codes_t                         codes;
  logic                           codes_valid;
  logic                           codes_ready;
  logic                           codes_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [              1:0] codes_count;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_mask_t                     ended_r;

  // ended slots of the running pack, in end order
  ended_t     [   PACK_SLOTS-1:0] queue_r;
  logic       [      QUEUE_W-1:0] queue_read_r;
  logic       [      QUEUE_W-1:0] queue_write_r;
  logic       [QUEUE_COUNT_W-1:0] queue_count_r;
  logic                           queue_valid;
  logic                           queue_room;
  logic                           queue_push;
  ended_t                         queue_in;
  ended_t                         queue_head;

  // engine jobs
  engine_e                        state_r;
  logic                           engine_free;
  logic                           take_crc;
  logic                           copy_queued;
  logic                           take_last;
  logic                           copy_start;
  ended_t                         copy_source;
  logic                           copy_aborted;
  logic                           copy_abort_now;
  logic                           copy_words;
  logic                           last_abort_r;
  lane_slot_t                     job_slot;
  code_t                          job_code;
  logic                           unpack_start_ready;
  logic                           bank_r;
  lane_slot_t                     group_r;
  lane_slot_t                     job_group;
  crc_kind_e                      kind_r;
  logic       [       ROBW_W-1:0] base_r;
  logic       [       ROBW_W-1:0] job_base;
  logic       [       ROBW_W-1:0] rob_word_r;

  // completion
  core_done_t                     done_r;
  logic                           done_valid_r;
  logic                           done_load;
  logic                           held_abort;

  // bank reads
  logic                           hd_read;
  logic       [   INFO_COL_W-1:0] hd_read_col;
  hd_col_t                        hd_rdata;

  // word stream
  logic                           word_valid;
  logic                           word_ready;
  rob_word_t                      word_data;
  logic                           word_last;
  logic                           word_take;
  logic                           job_end;
  logic       [   ROB_WORD_W-1:0] crc_data;
  logic       [        CRC_W-1:0] crc_r;
  logic       [        CRC_W-1:0] crc_nxt;
  logic       [             23:0] crc24a_nxt;
  logic       [             23:0] crc24b_nxt;
  logic       [             15:0] crc16_nxt;
  logic                           crc_done_r;
  logic                           crc_ok_r;

  // pack parameters
  always_comb begin
    start_codes.slots_log = i_start.slots_log;
    start_codes.used = i_start.used;
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      start_codes.slot[slot].job = i_start.slot[slot].job;
      start_codes.slot[slot].rob = i_start.slot[slot].rob;
      start_codes.slot[slot].zc = i_start.slot[slot].zc;
      start_codes.slot[slot].kp = i_start.slot[slot].kp;
      start_codes.slot[slot].words =
          WORDS_W'((i_start.slot[slot].kp + K_W'(ROB_WORD_W - 1)) >> WORD_SHIFT);
      start_codes.slot[slot].kind = i_start.slot[slot].crc_kind;
    end
  end

  // the decoder holds at most a running and a next pack
  bt_fifo #(
      .WIDTH($bits(codes_t)),
      .DEPTH(2)
  ) u_codes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_start_valid),
      .o_ready(codes_ready),
      .i_data (start_codes),
      .o_valid(codes_valid),
      .i_ready(codes_pop),
      .o_data (codes),
      .o_count(codes_count)
  );

  assign codes_pop = take_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || codes_pop) begin
      ended_r <= '0;
    end else if (i_end_valid && o_end_ready) begin
      ended_r[i_end.lane_slot] <= 1'b1;
    end
  end

  // hard-decision banks, one per lane group and iteration parity
  bt_chk_bank #(
      .COLS(BANK_COLS)
  ) u_banks (
      .i_clk        (i_clk),
      .i_slots_log  (codes.slots_log),
      .i_write_valid(i_hd_valid),
      .i_write_bank (i_hd_bank),
      .i_write_mask (i_hd_mask),
      .i_write_col  (INFO_COL_W'(i_hd_col)),
      .i_write_bits (i_hd_bits),
      .i_read       (hd_read),
      .i_read_bank  (bank_r),
      .i_read_col   (hd_read_col),
      .i_read_group (group_r),
      .o_read_bits  (hd_rdata)
  );

  // slot ends before the last are queued, because their banks are no longer written. the last
  // end is taken only when its copy starts, after every queued copy, since the decoder may
  // start the next pack, which writes the same banks, as soon as it is taken.
  always_comb begin
    queue_in.job = codes.slot[i_end.lane_slot].job;
    queue_in.lane_slot = i_end.lane_slot;
    queue_in.buffer = i_end.buffer;
    queue_in.bank = i_end.bank;
    queue_in.iterations = i_end.iterations;
    queue_in.pass = i_end.pass;
    queue_in.crc_ok = i_end.crc_ok;
    queue_in.syndrome_ok = i_end.syndrome_ok;
    queue_in.check_pass = i_end.check_pass;
    queue_in.aborted = i_end.aborted;
  end

  assign queue_valid = queue_count_r != '0;
  assign queue_room  = 32'(queue_count_r) < PACK_SLOTS;
  assign queue_push  = i_end_valid && !i_end.pack_last && queue_room;
  assign queue_head  = queue_r[queue_read_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_read_r  <= '0;
      queue_write_r <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        queue_write_r <= queue_write_r + 1'b1;
      end
      if (copy_queued) begin
        queue_read_r <= queue_read_r + 1'b1;
      end
      queue_count_r <= queue_count_r + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(copy_queued);
    end
  end

  // an abort of a queued slot's job leaves it without words
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < PACK_SLOTS; entry++) begin
      if (queue_push && queue_write_r == QUEUE_W'(entry)) begin
        queue_r[entry] <= queue_in;
        if (i_abort_valid && i_abort_job == queue_in.job) begin
          queue_r[entry].aborted <= 1'b1;
          queue_r[entry].pass <= 1'b0;
        end
      end else if (i_abort_valid && i_abort_job == queue_r[entry].job) begin
        queue_r[entry].aborted <= 1'b1;
        queue_r[entry].pass <= 1'b0;
      end
    end
  end

  // the last end keeps an abort that arrives while it waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take_last) begin
      last_abort_r <= 1'b0;
    end else if (i_end_valid && i_end.pack_last && i_abort_valid
                 && i_abort_job == codes.slot[i_end.lane_slot].job) begin
      last_abort_r <= 1'b1;
    end
  end

  // job selection: crc checks, then queued copies, then the last end
  assign engine_free = state_r == ENG_IDLE && unpack_start_ready;
  assign take_crc = engine_free && i_crc_req_valid;
  assign copy_queued = engine_free && !i_crc_req_valid && !done_valid_r && queue_valid;
  assign take_last = engine_free && !i_crc_req_valid && !done_valid_r && !queue_valid
      && i_end_valid && i_end.pack_last;
  assign copy_start = copy_queued || take_last;
  assign o_crc_req_ready = take_crc;
  assign o_end_ready = take_last || queue_push;

  always_comb begin
    copy_source = copy_queued ? queue_head : queue_in;
    copy_aborted = copy_source.aborted || (take_last && last_abort_r);
    copy_abort_now = i_abort_valid && i_abort_job == copy_source.job;
    copy_words = copy_start && !copy_aborted;
    job_slot = take_crc ? i_crc_req_slot : copy_source.lane_slot;
    job_code = codes.slot[job_slot];
    job_group = job_slot << (PACK_W - int'(codes.slots_log));
    job_base = (ROBW_W'(job_slot) * ROBW_W'(SLOT_WORDS)) << (PACK_W - int'(codes.slots_log));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
    end else begin
      case (state_r)
        ENG_IDLE: begin
          if (take_crc) begin
            state_r <= ENG_CRC;
          end else if (copy_words) begin
            state_r <= ENG_COPY;
          end
        end
        ENG_CRC, ENG_COPY: begin
          if (job_end) begin
            state_r <= ENG_IDLE;
          end
        end
        default: state_r <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_crc || copy_words) begin
      bank_r  <= take_crc ? i_crc_req_bank : copy_source.bank;
      group_r <= job_group;
      kind_r  <= job_code.kind;
      base_r  <= job_base;
    end
  end

  // done record, loaded when a copy starts and offered after its last word. an abort while
  // the words are written still lets them complete, and one after the done is offered is left
  // to the abort masks of bt_disp and bt_out.
  assign held_abort = i_abort_valid && state_r == ENG_COPY && i_abort_job == done_r.job;
  assign done_load  = (copy_start && copy_aborted) || (state_r == ENG_COPY && job_end);

  always_ff @(posedge i_clk) begin
    if (copy_start) begin
      done_r.rob <= job_code.rob;
      done_r.lane_slot <= copy_source.lane_slot;
      done_r.core <= '0;
      done_r.buffer <= copy_source.buffer;
      done_r.job <= job_code.job;
      done_r.iterations <= copy_source.iterations;
      done_r.pass <= copy_source.pass && !copy_aborted && !copy_abort_now;
      done_r.crc_ok <= copy_source.crc_ok;
      done_r.syndrome_ok <= copy_source.syndrome_ok;
      done_r.check_pass <= copy_source.check_pass;
      done_r.aborted <= copy_aborted || copy_abort_now;
    end else if (held_abort) begin
      done_r.pass <= 1'b0;
      done_r.aborted <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else if (done_load) begin
      done_valid_r <= 1'b1;
    end else if (i_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  // column to word conversion
  bt_col_unpack #(
      .LANE_W    (1),
      .COL_LANES (LANES),
      .WORD_LANES(ROB_WORD_W),
      .COLS      (BANK_COLS),
      .LENGTH_W  (K_W),
      .WORDS_W   (WORDS_W),
      .FIFO_DEPTH(6)
  ) u_unpack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (take_crc || copy_words),
      .o_start_ready (unpack_start_ready),
      .i_start_zc    (job_code.zc),
      .i_start_length(job_code.kp),
      .i_start_words (job_code.words),
      .o_col_read    (hd_read),
      .o_col_index   (hd_read_col),
      .i_col_data    (hd_rdata),
      .o_valid       (word_valid),
      .i_ready       (word_ready),
      .o_data        (word_data),
      .o_last        (word_last)
  );

  assign word_ready = (state_r == ENG_CRC) || (state_r == ENG_COPY && i_rob_ready);
  assign word_take = word_valid && word_ready;
  assign job_end = word_take && word_last;

  // crc over the word stream, lane 0 first in time
  always_comb begin
    for (int bit_index = 0; bit_index < ROB_WORD_W; bit_index++) begin
      crc_data[ROB_WORD_W-1-bit_index] = word_data[bit_index];
    end
  end

  bt_crc #(
      .CRC_W (24),
      .POLY  (POLY_CRC24A),
      .DATA_W(ROB_WORD_W)
  ) u_crc24a (
      .i_crc (crc_r),
      .i_data(crc_data),
      .o_crc (crc24a_nxt)
  );

  bt_crc #(
      .CRC_W (24),
      .POLY  (POLY_CRC24B),
      .DATA_W(ROB_WORD_W)
  ) u_crc24b (
      .i_crc (crc_r),
      .i_data(crc_data),
      .o_crc (crc24b_nxt)
  );

  bt_crc #(
      .CRC_W (16),
      .POLY  (POLY_CRC16),
      .DATA_W(ROB_WORD_W)
  ) u_crc16 (
      .i_crc (crc_r[15:0]),
      .i_data(crc_data),
      .o_crc (crc16_nxt)
  );

  always_comb begin
    case (kind_r)
      CRC_KIND_24B: crc_nxt = crc24b_nxt;
      CRC_KIND_16: crc_nxt = {8'd0, crc16_nxt};
      default: crc_nxt = crc24a_nxt;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (take_crc) begin
      crc_r <= '0;
    end else if (state_r == ENG_CRC && word_take) begin
      crc_r <= crc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_done_r <= 1'b0;
    end else begin
      crc_done_r <= state_r == ENG_CRC && job_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ENG_CRC && job_end) begin
      crc_ok_r <= crc_nxt == '0;
    end
  end

  assign o_crc_done = crc_done_r;
  assign o_crc_ok   = crc_ok_r;

  // reorder-buffer words from the slot's first word on
  always_ff @(posedge i_clk) begin
    if (copy_words) begin
      rob_word_r <= '0;
    end else if (state_r == ENG_COPY && word_take) begin
      rob_word_r <= rob_word_r + 1'b1;
    end
  end

  assign o_rob_valid = state_r == ENG_COPY && word_valid;
  assign o_rob_slot = done_r.rob;
  assign o_rob_word = base_r + rob_word_r;
  assign o_rob_data = word_data;

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // lane groups, lifting size and length of the slot being copied
  slot_mask_t            copy_groups_r;
  logic       [ZC_W-1:0] copy_zc_r;
  logic       [ K_W-1:0] copy_kp_r;
  slot_mask_t            hazard_groups;

  always_ff @(posedge i_clk) begin
    if (copy_words) begin
      copy_groups_r <= slot_mask_t'((1 << (PACK_SLOTS >> codes.slots_log)) - 1) << job_group;
      copy_zc_r <= job_code.zc;
      copy_kp_r <= job_code.kp;
    end
  end

  assign hazard_groups = u_banks.group_write & copy_groups_r & ~(u_banks.group_bank ^ {PACK_SLOTS{bank_r}});

  // the next pack may be taken once the last copy starts, and must not overwrite a column of
  // that copy before it is read
  bt_chk_copy_bank_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENG_COPY && i_hd_col > COL_W'(hd_read_col)
      && 32'(i_hd_col) * 32'(copy_zc_r) < 32'(copy_kp_r) |-> hazard_groups == '0)
  else $error("column %0d of a bank being copied overwritten", i_hd_col);

  bt_chk_codes_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> codes_ready)
  else $error("more than two packs accepted by the decoder");

  bt_chk_start_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> i_start.used[0]
      && (i_start.used >> (1 << i_start.slots_log)) == '0)
  else $error("pack with slots used past its size");

  bt_chk_crc_for_running_pack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crc_req_valid |-> codes_valid && codes.used[i_crc_req_slot] && !ended_r[i_crc_req_slot])
  else $error("crc request for slot %0d, which is not running", i_crc_req_slot);

  bt_chk_end_for_running_pack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid |-> codes_valid && codes.used[i_end.lane_slot] && !ended_r[i_end.lane_slot])
  else $error("end of slot %0d, which is not running", i_end.lane_slot);

  bt_chk_last_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid && i_end.pack_last |-> (codes.used & ~ended_r) == (slot_mask_t'(1) << i_end.lane_slot))
  else $error("last end of a pack with slots still running");

  bt_chk_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid && !i_end.pack_last |-> queue_room)
  else $error("end queue full");

  bt_chk_stopped_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hd_valid |-> (i_hd_mask & ended_r) == '0)
  else $error("hard decisions written to a stopped slot");

  bt_chk_hd_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hd_valid |-> i_hd_col < COL_W'(BANK_COLS))
  else $error("hard decisions written to column %0d", i_hd_col);

  bt_chk_words_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid |-> state_r == ENG_CRC || state_r == ENG_COPY)
  else $error("word left over from a finished job");

  bt_chk_crc_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENG_CRC |-> kind_r != crc_kind_e'(2'd3))
  else $error("crc of an unknown kind");

  bt_chk_slot_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_words |-> 32'(job_code.words) <= (ROB_WORDS >> codes.slots_log))
  else $error("slot %0d needs %0d words", job_slot, job_code.words);

  bt_chk_aborted_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid && i_end.aborted |-> !i_end.pass)
  else $error("aborted slot reported as passed");

  bt_chk_done_aborted_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && o_done.aborted |-> !o_done.pass)
  else $error("done reports a pass for an aborted block");

  bt_chk_end_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid && !o_end_ready |=> i_end_valid && $stable(
      i_end
  ))
  else $error("slot end withdrawn or changed while waiting");

  bt_chk_crc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crc_req_valid && !o_crc_req_ready |=> i_crc_req_valid && $stable(
      i_crc_req_slot
  ) && $stable(
      i_crc_req_bank
  ))
  else $error("crc request withdrawn or changed while waiting");

  bt_chk_rob_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rob_valid && !i_rob_ready |=> o_rob_valid && $stable(
      o_rob_data
  ) && $stable(
      o_rob_word
  ) && $stable(
      o_rob_slot
  ))
  else $error("reorder-buffer word changed while stalled");

  bt_chk_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ))
  else $error("done changed while stalled");
`endif

endmodule
`default_nettype wire
