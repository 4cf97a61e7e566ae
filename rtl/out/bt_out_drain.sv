`default_nettype none
module bt_out_drain
  import bt_pkg::*;
  import bt_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // oldest block and its state
    input  logic       i_blk_valid,
    output logic       o_blk_pop,
    input  out_blk_t   i_blk,
    input  logic       i_head_done,
    input  cb_status_t i_head_status,
    input  blk_flags_t i_head_flags,
    output logic       o_release_valid,

    input logic [JOB_SLOTS-1:0] i_abort_mask,

    // reorder buffer read
    output logic                   o_rd_en,
    output rob_t                   o_rd_slot,
    output logic      [ROBW_W-1:0] o_rd_word,
    input  rob_word_t              i_rd_data,

    // beats towards the burst former, sent against its free space
    input  logic  [SPACE_W-1:0] i_space,
    output logic                o_beat_valid,
    output beat_t               o_beat,

    // job bookkeeping
    output logic     o_job_start_valid,
    output job_id_t  o_job_start_job,
    output logic     o_rec_valid,
    output job_rec_t o_rec,
    output logic     o_crc_valid,
    output logic     o_crc_ok
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DATA,
    ST_FLUSH,
    ST_STATUS
  } state_e;

  typedef enum logic [1:0] {
    TOK_DATA,
    TOK_FLUSH,
    TOK_STATUS
  } tok_kind_e;

  typedef struct packed {
    tok_kind_e kind;
    logic job_first;
    logic [NBITS_W-1:0] bits;
    logic [SHIFT_W-1:0] shift;
    logic emit;
    logic beat;
    addr_t addr;
    logic [SYS_STRB_W-1:0] strb;
    logic [31:0] status_word;
    logic [LANE_W-1:0] lane;
    logic crc_en;
    logic crc_first;
    logic job_end;
    logic job_aborted;
    job_id_t job;
    ring_t ring;
    logic job_last;
  } tok_t;

  localparam int unsigned PIPE = 4;

  function automatic rob_word_t rotate_left(input rob_word_t value,
                                            input logic [SHIFT_W-1:0] amount);
    return (value << amount) | (value >> (9'(ROB_WORD_W) - 9'(amount)));
  endfunction
  localparam int unsigned WORD_BYTES = SYS_STRB_W;

  state_e state_r;
  // verilator lint_off UNUSEDSIGNAL
  // the block is kept whole although a few of its fields are only read at start
  out_blk_t blk_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] status_word_r;
  logic block_aborted_r;
  logic [ROBW_W-1:0] word_r;
  logic [ROBW_W-1:0] base_r;
  logic [ROBW_W-1:0] last_word_r;
  logic [NBITS_W-1:0] last_bits_r;
  logic last_emit_r;
  logic flush_r;
  logic [SHIFT_W-1:0] fill_end_r;

  logic [SHIFT_W-1:0] fill_r;
  logic [QWORD_W-1:0] qword_r;
  logic signed [REM_W-1:0] rem_r;
  logic job_first_r;
  logic job_aborted_r;
  cb_t passed_r;
  logic [ITER_W-1:0] max_iter_r;
  logic [ITER_SUM_W-1:0] iter_sum_r;
  logic bus_err_r;
  logic harq_rd_err_r;
  logic restarted_r;
  logic single_crc_ok_r;
  logic harq_seen_r;

  // block start
  logic start;
  logic first_blk;
  logic blk_aborted;
  logic job_aborted_before;
  logic [K_W-1:0] blk_bits;
  logic [SHIFT_W-1:0] fill_start;
  logic [NBITS_W-1:0] last_bits;
  logic [NBITS_W:0] last_reach;
  logic pass_eff;
  logic [ITER_W-1:0] iter_eff;
  cb_status_t status_eff;

  assign first_blk = i_blk.first;
  assign job_aborted_before = !first_blk && job_aborted_r;
  assign start = state_r == ST_IDLE && i_blk_valid && (i_blk.skip || i_head_done);
  assign blk_aborted = (i_blk.skip && !i_blk.desc_err) || (!i_blk.skip && i_head_status.aborted)
                       || i_abort_mask[i_blk.job] || job_aborted_before;
  assign blk_bits = (i_blk.c == cb_t'(1)) ? K_W'(i_blk.a) : i_blk.kp - K_W'(24);
  assign fill_start = first_blk ? '0 : fill_r;
  assign last_bits = NBITS_W'((blk_bits - 1'b1) & K_W'(ROB_WORD_W - 1)) + 1'b1;
  assign last_reach = (NBITS_W + 1)'(fill_start) + (NBITS_W + 1)'(last_bits);
  assign pass_eff = !blk_aborted && !i_blk.skip && i_head_status.pass;
  assign iter_eff = i_blk.skip ? '0 : i_head_status.iterations;

  always_comb begin
    status_eff = '0;
    if (!i_blk.skip) begin
      status_eff = i_head_status;
      status_eff.bus_err = i_head_flags.bus_err;
      status_eff.harq_rd_err = i_head_flags.harq_rd_err;
      status_eff.combined = i_head_flags.combined;
      status_eff.restarted = i_head_flags.restarted;
    end
    status_eff.pass = pass_eff;
    status_eff.aborted = blk_aborted;
    status_eff.desc_err = 1'b0;
    status_eff.reserved_lo = '0;
    status_eff.reserved_17 = 1'b0;
    status_eff.reserved_hi = '0;
    status_eff.r = i_blk.r;
  end

  // token issue
  logic [PIPE-1:0] pipe_valid;
  logic [$clog2(PIPE+1)-1:0] in_flight;
  logic space_ok;
  logic issue;
  tok_t tok;
  logic tok_emit;
  logic [$clog2(WORD_BYTES+1)-1:0] tok_bytes;
  logic [$clog2(WORD_BYTES+1)-1:0] rem_bytes;
  logic block_done;

  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < PIPE; stage++) in_flight = in_flight + pipe_valid[stage];
  end
  assign space_ok = i_space > SPACE_W'(in_flight) + SPACE_W'(1);
  assign issue = state_r != ST_IDLE && space_ok;

  assign rem_bytes = (rem_r <= 0) ? '0 : (rem_r >= $signed(
      REM_W'(WORD_BYTES)
  )) ? ($clog2(
      WORD_BYTES + 1
  ))'(WORD_BYTES) : ($clog2(
      WORD_BYTES + 1
  ))'(rem_r);

  always_comb begin
    tok_emit = 1'b0;
    tok_bytes = rem_bytes;
    tok = '0;
    tok.job_first = job_first_r;
    tok.shift = fill_r;
    tok.job = blk_r.job;
    tok.ring = blk_r.ring;
    tok.addr = blk_r.out_addr + ADDR_W'({qword_r, 5'd0});
    tok.crc_first = qword_r == '0;
    tok.job_aborted = job_aborted_r;
    case (state_r)
      ST_DATA: begin
        tok.kind   = TOK_DATA;
        tok.bits   = (word_r == last_word_r) ? last_bits_r : NBITS_W'(ROB_WORD_W);
        tok_emit   = (word_r != last_word_r) || last_emit_r;
        tok.crc_en = tok_emit && blk_r.c != cb_t'(1);
      end
      ST_FLUSH: begin
        tok.kind = TOK_FLUSH;
        tok_emit = 1'b1;
        if (block_aborted_r && tok_bytes > ($clog2(WORD_BYTES + 1))'(fill_r >> 3)) begin
          tok_bytes = ($clog2(WORD_BYTES + 1))'(fill_r >> 3);
        end
        tok.crc_en = !block_aborted_r && blk_r.c != cb_t'(1);
      end
      default: begin
        tok.kind = TOK_STATUS;
        tok.beat = !blk_r.desc_err;
        tok.addr = blk_r.status_addr + ADDR_W'(32) + ADDR_W'({blk_r.r[CB_W-1:LANE_W], 5'd0});
        tok.strb = SYS_STRB_W'(4'hF) << {blk_r.r[LANE_W-1:0], 2'd0};
        tok.lane = blk_r.r[LANE_W-1:0];
        tok.status_word = status_word_r;
        tok.job_end = blk_r.last;
        tok.job_last = blk_r.last;
      end
    endcase
    tok.emit = tok_emit;
    if (state_r != ST_STATUS) begin
      tok.beat = tok_emit && tok_bytes != '0;
      tok.strb = SYS_STRB_W'((33'd1 << tok_bytes) - 33'd1);
    end
  end

  assign block_done = issue && state_r == ST_STATUS;

  // drain state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      fill_r <= '0;
      qword_r <= '0;
      rem_r <= '0;
      job_first_r <= 1'b0;
      job_aborted_r <= 1'b0;
    end else begin
      if (start) begin
        job_first_r <= first_blk;
        if (first_blk) begin
          fill_r  <= '0;
          qword_r <= '0;
          rem_r   <= REM_W'(i_blk.a >> 3);
        end
        job_aborted_r <= job_aborted_before || blk_aborted;
        if (i_blk.desc_err) state_r <= ST_STATUS;
        else if (blk_aborted)
          state_r <= (!job_aborted_before && fill_start != '0) ? ST_FLUSH : ST_STATUS;
        else state_r <= ST_DATA;
      end

      if (issue) begin
        job_first_r <= 1'b0;
        if (tok_emit) begin
          qword_r <= qword_r + 1'b1;
          rem_r   <= rem_r - REM_W'(WORD_BYTES);
        end
        case (state_r)
          ST_DATA: begin
            if (word_r == last_word_r) begin
              fill_r  <= fill_end_r;
              state_r <= flush_r ? ST_FLUSH : ST_STATUS;
            end
          end
          ST_FLUSH: begin
            fill_r  <= '0;
            state_r <= ST_STATUS;
          end
          ST_STATUS: begin
            if (blk_r.last) fill_r <= '0;
            state_r <= ST_IDLE;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      blk_r <= i_blk;
      status_word_r <= status_eff;
      block_aborted_r <= blk_aborted;
      word_r <= '0;
      base_r <= slot_base(i_blk.lane_slot, i_blk.slots_log);
      last_word_r <= ROBW_W'((blk_bits - 1'b1) >> SHIFT_W);
      last_bits_r <= last_bits;
      last_emit_r <= last_reach[NBITS_W-1+:2] != '0;
      fill_end_r <= last_reach[SHIFT_W-1:0];
      flush_r <= i_blk.last && last_reach[SHIFT_W-1:0] != '0;
    end else if (issue && state_r == ST_DATA) begin
      word_r <= word_r + 1'b1;
    end
  end

  // job summary
  always_ff @(posedge i_clk) begin
    if (start) begin
      if (first_blk) begin
        passed_r <= cb_t'(pass_eff);
        max_iter_r <= iter_eff;
        iter_sum_r <= ITER_SUM_W'(iter_eff);
        bus_err_r <= status_eff.bus_err;
        harq_rd_err_r <= status_eff.harq_rd_err;
        restarted_r <= status_eff.restarted;
        harq_seen_r <= i_blk.harq_en && !i_blk.skip && !i_blk.desc_err;
      end else begin
        passed_r <= passed_r + cb_t'(pass_eff);
        max_iter_r <= (iter_eff > max_iter_r) ? iter_eff : max_iter_r;
        iter_sum_r <= iter_sum_r + ITER_SUM_W'(iter_eff);
        bus_err_r <= bus_err_r || status_eff.bus_err;
        harq_rd_err_r <= harq_rd_err_r || status_eff.harq_rd_err;
        restarted_r <= restarted_r || status_eff.restarted;
        harq_seen_r <= harq_seen_r || (i_blk.harq_en && !i_blk.skip);
      end
      single_crc_ok_r <= !i_blk.skip && !blk_aborted && i_head_status.crc_ok;
    end
  end

  assign o_blk_pop = block_done;
  assign o_release_valid = block_done && !blk_r.skip;
  assign o_rd_en = issue && state_r == ST_DATA;
  assign o_rd_slot = blk_r.rob;
  assign o_rd_word = base_r + word_r;
  assign o_job_start_valid = start && first_blk;
  assign o_job_start_job = i_blk.job;

  always_comb begin
    o_rec = '0;
    o_rec.job = blk_r.job;
    o_rec.status_addr = blk_r.status_addr;
    o_rec.tag = blk_r.tag;
    o_rec.ring = blk_r.ring;
    o_rec.ring_index = blk_r.ring_index;
    o_rec.slot = blk_r.slot;
    o_rec.desc_err = blk_r.desc_err;
    if (!blk_r.desc_err) begin
      o_rec.c = blk_r.c;
      o_rec.passed = passed_r;
      o_rec.max_iter = max_iter_r;
      o_rec.iter_sum = iter_sum_r;
      o_rec.aborted = job_aborted_r;
      o_rec.bus_err = bus_err_r;
      o_rec.harq_rd_err = harq_rd_err_r;
      o_rec.restarted = restarted_r;
      o_rec.single_crc_ok = single_crc_ok_r;
      o_rec.harq_seen = harq_seen_r;
    end
  end
  assign o_rec_valid = block_done && blk_r.last;

  // pipeline: read, coarse rotate, fine rotate, merge, crc
  tok_t p1_tok;
  tok_t p2_tok;
  tok_t p3_tok;
  // verilator lint_off UNUSEDSIGNAL
  // the datapath fields of a token are spent before the last stage
  tok_t p4_tok;
  // verilator lint_on UNUSEDSIGNAL
  rob_word_t p2_data;
  rob_word_t p3_data;
  rob_word_t p4_word;
  rob_word_t acc_r;
  logic [23:0] crc_r;

  rob_word_t masked;
  rob_word_t coarse;
  rob_word_t fine;
  rob_word_t low_mask;
  rob_word_t acc_eff;
  rob_word_t merged;
  rob_word_t acc_nxt;
  logic [23:0] crc_in;
  logic [23:0] crc_out;

  logic p1_valid_r;
  logic p2_valid_r;
  logic p3_valid_r;
  logic p4_valid_r;

  assign pipe_valid = {p4_valid_r, p3_valid_r, p2_valid_r, p1_valid_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
      p4_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= issue;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      p4_valid_r <= p3_valid_r;
    end
  end

  always_comb begin
    for (int i = 0; i < ROB_WORD_W; i++) masked[i] = i_rd_data[i] && (NBITS_W'(i) < p1_tok.bits);
  end

  assign coarse = rotate_left(masked, {p1_tok.shift[SHIFT_W-1:4], 4'd0});
  assign fine   = rotate_left(p2_data, {4'd0, p2_tok.shift[3:0]});

  always_comb begin
    for (int i = 0; i < ROB_WORD_W; i++) low_mask[i] = SHIFT_W'(i) < p3_tok.shift;
    acc_eff = p3_tok.job_first ? '0 : acc_r;
    merged  = acc_eff;
    acc_nxt = acc_eff;
    case (p3_tok.kind)
      TOK_DATA: begin
        merged  = acc_eff | (p3_data & ~low_mask);
        acc_nxt = p3_tok.emit ? (p3_data & low_mask) : merged;
      end
      TOK_FLUSH: begin
        acc_nxt = '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (issue) p1_tok <= tok;
    p2_tok  <= p1_tok;
    p2_data <= coarse;
    p3_tok  <= p2_tok;
    p3_data <= fine;
    p4_tok  <= p3_tok;
    p4_word <= merged;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_r <= '0;
    else if (p3_valid_r) acc_r <= acc_nxt;
  end

  // the crc sees the stream in time order, bit 0 of a word first
  assign crc_in = p4_tok.crc_first ? '0 : crc_r;

  bt_crc #(
      .CRC_W (24),
      .POLY  (24'h864CFB),
      .DATA_W(ROB_WORD_W)
  ) tb_crc (
      .i_crc (crc_in),
      .i_data({<<{p4_word}}),
      .o_crc (crc_out)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) crc_r <= '0;
    else if (p4_valid_r && p4_tok.crc_en) crc_r <= crc_out;
  end

  assign o_beat_valid = p4_valid_r && p4_tok.beat;
  always_comb begin
    o_beat = '0;
    o_beat.addr = {p4_tok.addr[ADDR_W-1:5], 5'd0};
    o_beat.strb = p4_tok.strb;
    o_beat.status = p4_tok.kind == TOK_STATUS;
    o_beat.job = p4_tok.job;
    o_beat.ring = p4_tok.ring;
    o_beat.job_last = p4_tok.job_last;
    if (p4_tok.kind == TOK_STATUS) begin
      o_beat.data = SYS_DATA_W'(p4_tok.status_word) << {p4_tok.lane, 5'd0};
    end else begin
      o_beat.data = flip_bytes(p4_word);
    end
  end

  assign o_crc_valid = p4_valid_r && p4_tok.job_end;
  assign o_crc_ok = !p4_tok.job_aborted && crc_r == '0;

`ifndef SYNTHESIS
  a_head_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start && !i_blk.skip |-> i_head_done);
  a_first_job_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && i_blk.desc_err |-> i_blk.first && i_blk.last);
  a_word_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && !i_blk.desc_err && !i_blk.skip
      |-> blk_bits != '0 && ((blk_bits - 1'b1) >> SHIFT_W) < K_W'(ROB_WORDS >> i_blk.slots_log));
  a_flush_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start && i_blk.first |-> fill_r == '0);
`endif

endmodule
`default_nettype wire
