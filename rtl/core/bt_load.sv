`default_nettype none
module bt_load
  import bt_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // head of the core's command queue, popped when its buffer is complete
    input  logic                     i_blk_valid,
    output logic                     o_blk_ready,
    // only the lifting size, graph, Ncb, buffer and lane slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  blk_t                     i_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_done_ready,
    // combined stream
    input  logic                     i_fill_valid,
    output logic                     o_fill_ready,
    input  pos_beat_t                i_fill_data,
    input  logic                     i_fill_last,
    // decoder reads, data two cycles after the request
    input  logic                     i_rd_valid,
    input  logic                     i_rd_buffer,
    input  logic       [  COL_W-1:0] i_rd_col,
    output col_t                     o_rd_data,
    // write-back read-out
    input  logic                     i_wbrd_start_valid,
    output logic                     o_wbrd_start_ready,
    input  logic                     i_wbrd_start_buffer,
    input  lane_slot_t               i_wbrd_start_lane_slot,
    input  pack_log_t                i_wbrd_start_slots_log,
    input  logic       [HBEAT_W-1:0] i_wbrd_start_beats,
    output logic                     o_wbrd_valid,
    input  logic                     i_wbrd_ready,
    output pos_beat_t                o_wbrd_data,
    output logic                     o_wbrd_last
);

  localparam int unsigned BUF_ADDR_W = $clog2(IN_COLS);
  localparam int unsigned LANE_IDX_W = $clog2(LANES + 1);
  localparam int unsigned REL_W = LANE_IDX_W + 1;
  localparam int unsigned PLACE_W = $clog2(LANES + POS_PER_BEAT - 1);
  localparam int unsigned FINE_W = $clog2(POS_PER_BEAT);
  localparam int unsigned BLOCK_W = PLACE_W - FINE_W;
  localparam int unsigned BLOCKS = LANES / POS_PER_BEAT;
  localparam int unsigned FINE_LANES = 2 * POS_PER_BEAT - 1;
  localparam int unsigned SPILL_AMOUNT_W = $clog2(POS_PER_BEAT + 1);
  localparam int unsigned COL_BITS = LANES * LLR_W;
  localparam int unsigned BEAT_BITS = POS_PER_BEAT * LLR_W;
  localparam logic [REL_W-1:0] BEAT_SPAN = REL_W'(POS_PER_BEAT);

  // lane banks: a group is the lanes of one slot at the largest pack, and a bank is one ram
  localparam int unsigned GROUP_LANES = LANES / PACK_SLOTS;
  localparam int unsigned GROUP_BITS = GROUP_LANES * LLR_W;
  localparam int unsigned BANK_LANES = 8;
  localparam int unsigned BANK_BITS = BANK_LANES * LLR_W;
  localparam int unsigned BANKS = LANES / BANK_LANES;
  localparam int unsigned BANKS_PER_GROUP = GROUP_LANES / BANK_LANES;

  typedef logic [PACK_SLOTS-1:0] group_mask_t;

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_RUN,
    FILL_FLUSH,
    FILL_DRAIN,
    FILL_DONE
  } fill_state_e;

  // per-slot lifting size and circular buffer length, kept for the read-out
  logic        [            ZC_W-1:0] slot_zc_r            [2] [PACK_SLOTS];
  logic        [           NCB_W-1:0] slot_ncb_r           [2] [PACK_SLOTS];

  // groups holding a block of the buffer's pack, the others read as zero
  group_mask_t                        used_r               [2];
  lane_slot_t                         blk_first_group;
  group_mask_t                        blk_groups;

  // fill input register
  logic                               beat_valid;
  logic                               beat_pop;
  pos_beat_t                          beat_data;
  logic                               beat_last;

  // fill planner
  fill_state_e                        fill_state_r;
  fill_state_e                        fill_state_nxt;
  logic                               fill_buffer_r;
  logic        [            ZC_W-1:0] fill_zc_r;
  logic        [      BUF_ADDR_W-1:0] fill_last_col_r;
  logic        [           REL_W-1:0] fill_place_r;
  logic        [         PLACE_W-1:0] placement;
  logic        [      BUF_ADDR_W-1:0] fill_col_r;
  logic        [      BUF_ADDR_W-1:0] fill_col_nxt;
  logic        [           REL_W-1:0] col_end_r;
  logic        [           REL_W-1:0] col_end_nxt;
  logic                               fill_first_r;
  logic                               fill_first_nxt;
  logic        [           REL_W-1:0] next_col_end;
  logic                               cols_written;
  logic                               col_complete;
  logic                               next_in_beat;

  logic                               plan_valid;
  logic                               plan_merge;
  logic                               plan_write;
  logic                               plan_spill;

  // shift stage
  logic                               op_valid_r;
  logic                               op_first_r;
  logic                               op_merge_r;
  logic                               op_write_r;
  logic                               op_spill_r;
  logic        [      BUF_ADDR_W-1:0] op_col_r;
  logic        [          FINE_W-1:0] op_fine_amount_r;
  logic        [         BLOCK_W-1:0] op_block_r;
  logic        [  SPILL_AMOUNT_W-1:0] op_spill_amount_r;
  logic        [       BEAT_BITS-1:0] op_beat_r;
  logic        [FINE_LANES*LLR_W-1:0] fine_shifted;
  logic        [       BEAT_BITS-1:0] spill_shifted;
  logic        [           LANES-1:0] zc_mask_r;
  lane_slot_t                         fill_first_group_r;
  group_mask_t                        fill_groups_r;

  // merge stage
  logic                               merge_valid_r;
  logic                               merge_first_r;
  logic                               merge_write_r;
  logic                               merge_spill_r;
  logic        [      BUF_ADDR_W-1:0] merge_col_r;
  logic                               merge_merge_r;
  logic        [FINE_LANES*LLR_W-1:0] merge_fine_r;
  logic        [          BLOCKS-1:0] merge_place_r;
  logic        [          BLOCKS-1:0] merge_carry_r;
  logic        [       BEAT_BITS-1:0] fine_low;
  logic        [       BEAT_BITS-1:0] fine_high;
  logic        [        COL_BITS-1:0] merge_current;
  logic        [       BEAT_BITS-1:0] merge_spill_data_r;
  logic        [        COL_BITS-1:0] assembly_r;
  logic        [        COL_BITS-1:0] column_data;
  logic        [        COL_BITS-1:0] slot_data;

  // ram ports
  logic        [        COL_BITS-1:0] ram_rdata            [2];
  logic                               fill_we;
  logic                               rd_buffer_r;
  logic                               rd_pending_r;
  logic        [        COL_BITS-1:0] rd_lane_mask;

  // read-out
  logic                               wb_buffer_r;
  lane_slot_t                         wb_first_group_r;
  group_mask_t                        wb_groups_r;
  lane_slot_t                         wb_start_first_group;
  group_mask_t                        wb_start_groups;
  logic                               wb_start;
  logic                               wb_col_read;
  logic        [      BUF_ADDR_W-1:0] wb_col_index;
  logic                               wb_pending_r;
  logic        [            ZC_W-1:0] wb_zc_r;
  logic        [           NCB_W-1:0] wb_length_r;
  logic        [         HBEAT_W-1:0] wb_beats_r;
  logic                               wb_unpack_ready;
  logic        [        COL_BITS-1:0] wb_col_data;

  // first group of a slot and the groups it covers
  function automatic lane_slot_t first_group(input lane_slot_t lane_slot,
                                             input pack_log_t slots_log);
    return lane_slot << (PACK_W - 32'(slots_log));
  endfunction

  function automatic group_mask_t slot_groups(input lane_slot_t lane_slot,
                                              input pack_log_t slots_log);
    group_mask_t groups;
    for (int group = 0; group < PACK_SLOTS; group++) begin
      groups[group] = lane_slot_t'(group >> (PACK_W - 32'(slots_log))) == lane_slot;
    end
    return groups;
  endfunction

  // A slot's lanes run from its first group to the column's last lane at most, so the groups
  // that a rotation would wrap around are never used. They are zero instead, so that every
  // select stays inside the column.
  function automatic logic [COL_BITS-1:0] shift_groups_up(input logic [COL_BITS-1:0] data,
                                                          input lane_slot_t amount);
    logic [COL_BITS-1:0] result;
    result = '0;
    for (int group = 0; group < PACK_SLOTS; group++) begin
      for (int source = 0; source <= group; source++) begin
        if (32'(amount) == group - source) begin
          result[group*GROUP_BITS+:GROUP_BITS] = data[source*GROUP_BITS+:GROUP_BITS];
        end
      end
    end
    return result;
  endfunction

  function automatic logic [COL_BITS-1:0] shift_groups_down(input logic [COL_BITS-1:0] data,
                                                            input lane_slot_t amount);
    logic [COL_BITS-1:0] result;
    result = '0;
    for (int group = 0; group < PACK_SLOTS; group++) begin
      for (int source = group; source < PACK_SLOTS; source++) begin
        if (32'(amount) == source - group) begin
          result[group*GROUP_BITS+:GROUP_BITS] = data[source*GROUP_BITS+:GROUP_BITS];
        end
      end
    end
    return result;
  endfunction

  // fill input register
  bt_reg_slice #(
      .WIDTH(BEAT_BITS + 1)
  ) u_fill_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fill_valid),
      .o_ready(o_fill_ready),
      .i_data ({i_fill_last, i_fill_data}),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data ({beat_last, beat_data})
  );

  // column end relative to the head beat, in positions
  assign cols_written = (fill_col_r > fill_last_col_r);
  assign col_complete = (col_end_r <= BEAT_SPAN);
  assign next_col_end = col_end_r + REL_W'(fill_zc_r);
  assign next_in_beat = (next_col_end <= BEAT_SPAN);

  always_comb begin
    fill_state_nxt = fill_state_r;
    fill_col_nxt = fill_col_r;
    col_end_nxt = col_end_r;
    fill_first_nxt = fill_first_r;
    beat_pop = 1'b0;
    plan_valid = 1'b0;
    plan_merge = 1'b0;
    plan_write = 1'b0;
    plan_spill = 1'b0;

    case (fill_state_r)
      FILL_IDLE: begin
        if (i_blk_valid) begin
          fill_state_nxt = FILL_RUN;
          fill_col_nxt = '0;
          col_end_nxt = REL_W'(i_blk.task_info.job.zc);
          fill_first_nxt = 1'b1;
        end
      end

      FILL_RUN: begin
        if (beat_valid) begin
          if (cols_written) begin
            // positions past the last column are zero and are dropped
            beat_pop = 1'b1;
          end else begin
            plan_valid = 1'b1;
            plan_merge = 1'b1;
            fill_first_nxt = 1'b0;
            if (col_complete) begin
              plan_write   = 1'b1;
              fill_col_nxt = fill_col_r + 1'b1;
              if (next_in_beat) begin
                col_end_nxt = next_col_end;
              end else begin
                beat_pop = 1'b1;
                plan_spill = 1'b1;
                col_end_nxt = next_col_end - BEAT_SPAN;
              end
            end else begin
              beat_pop = 1'b1;
              col_end_nxt = col_end_r - BEAT_SPAN;
            end
          end
          if (beat_pop && beat_last) begin
            fill_state_nxt = (fill_col_nxt > fill_last_col_r) ? FILL_DRAIN : FILL_FLUSH;
          end
        end
      end

      FILL_FLUSH: begin
        // columns past the end of the stream are written from the assembly register, then zero
        plan_valid = 1'b1;
        plan_write = 1'b1;
        fill_first_nxt = 1'b0;
        fill_col_nxt = fill_col_r + 1'b1;
        if (fill_col_r == fill_last_col_r) begin
          fill_state_nxt = FILL_DRAIN;
        end
      end

      FILL_DRAIN: begin
        // the last merge, if any, writes the ram in this cycle
        if (!op_valid_r) begin
          fill_state_nxt = FILL_DONE;
        end
      end

      FILL_DONE: begin
        if (i_done_ready) begin
          fill_state_nxt = FILL_IDLE;
        end
      end

      default: fill_state_nxt = FILL_IDLE;
    endcase
  end

  assign o_blk_ready = (fill_state_r == FILL_DONE) && i_done_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_state_r <= FILL_IDLE;
      fill_col_r <= '0;
      col_end_r <= '0;
      fill_first_r <= 1'b0;
    end else begin
      fill_state_r <= fill_state_nxt;
      fill_col_r <= fill_col_nxt;
      col_end_r <= col_end_nxt;
      fill_first_r <= fill_first_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_buffer_r <= 1'b0;
      fill_zc_r <= '0;
      fill_last_col_r <= '0;
      fill_place_r <= '0;
      zc_mask_r <= '0;
      fill_first_group_r <= '0;
      fill_groups_r <= '0;
    end else if (fill_state_r == FILL_IDLE && i_blk_valid) begin
      fill_buffer_r <= i_blk.buffer;
      fill_first_group_r <= blk_first_group;
      fill_groups_r <= blk_groups;
      fill_zc_r <= i_blk.task_info.job.zc;
      fill_last_col_r <= i_blk.task_info.job.bg2 ? BUF_ADDR_W'(BG2_COLS - 3) : BUF_ADDR_W'(BG1_COLS - 3);
      fill_place_r <= REL_W'(i_blk.task_info.job.zc) + REL_W'(POS_PER_BEAT - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        zc_mask_r[lane] <= ZC_W'(lane) < i_blk.task_info.job.zc;
      end
    end
  end

  assign blk_first_group = first_group(i_blk.pack.lane_slot, i_blk.pack.slots_log);
  assign blk_groups = slot_groups(i_blk.pack.lane_slot, i_blk.pack.slots_log);

  // block parameters kept per slot for the read-out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        for (int slot = 0; slot < PACK_SLOTS; slot++) begin
          slot_zc_r[buffer][slot]  <= '0;
          slot_ncb_r[buffer][slot] <= '0;
        end
      end
    end else if (fill_state_r == FILL_IDLE && i_blk_valid) begin
      slot_zc_r[i_blk.buffer][i_blk.pack.lane_slot]  <= i_blk.task_info.job.zc;
      slot_ncb_r[i_blk.buffer][i_blk.pack.lane_slot] <= i_blk.task_info.job.ncb;
    end
  end

  // the first block of a pack clears the groups of the pack before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r[0] <= '0;
      used_r[1] <= '0;
    end else if (fill_state_r == FILL_IDLE && i_blk_valid) begin
      used_r[i_blk.buffer] <= (i_blk.pack.first ? '0 : used_r[i_blk.buffer]) | blk_groups;
    end
  end

  // beat lane 0 lands on column lane zc - col_end, from -63 to 383. with the placement
  // zc + 63 - col_end = 64 block + fine, the shift stage moves the beat up by fine lanes
  // inside a 127-lane window, and the merge stage puts the window's two halves into column
  // blocks block - 1 and block. positions past the column end reach the bottom of the next
  // column through the spill shifter.
  assign placement = PLACE_W'(fill_place_r - col_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= plan_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (plan_valid) begin
      op_first_r <= fill_first_r;
      op_merge_r <= plan_merge;
      op_write_r <= plan_write;
      op_spill_r <= plan_spill;
      op_col_r <= fill_col_r;
      op_fine_amount_r <= ~placement[FINE_W-1:0];
      op_block_r <= placement[PLACE_W-1:FINE_W];
      op_spill_amount_r <= SPILL_AMOUNT_W'(col_end_r);
      op_beat_r <= beat_data;
    end
  end

  // shift stage
  bt_lane_shift #(
      .LANE_W   (LLR_W),
      .IN_LANES (POS_PER_BEAT),
      .OUT_LANES(FINE_LANES),
      .LOW_PAD  (POS_PER_BEAT - 1),
      .AMOUNT_W (FINE_W)
  ) u_fine_shift (
      .i_data  (op_beat_r),
      .i_amount(op_fine_amount_r),
      .o_data  (fine_shifted)
  );

  bt_lane_shift #(
      .LANE_W   (LLR_W),
      .IN_LANES (POS_PER_BEAT),
      .OUT_LANES(POS_PER_BEAT),
      .LOW_PAD  (0),
      .AMOUNT_W (SPILL_AMOUNT_W)
  ) u_spill_shift (
      .i_data  (op_beat_r),
      .i_amount(op_spill_amount_r),
      .o_data  (spill_shifted)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
    end else begin
      merge_valid_r <= op_valid_r;
    end
  end

  // loaded every cycle, because the shift stage holds its inputs while idle
  always_ff @(posedge i_clk) begin
    merge_first_r <= op_first_r;
    merge_merge_r <= op_merge_r;
    merge_write_r <= op_write_r;
    merge_spill_r <= op_spill_r;
    merge_col_r   <= op_col_r;
    merge_fine_r  <= fine_shifted;
    for (int block = 0; block < BLOCKS; block++) begin
      merge_place_r[block] <= (op_block_r == BLOCK_W'(block));
      merge_carry_r[block] <= (op_block_r == BLOCK_W'(block + 1));
    end
    merge_spill_data_r <= spill_shifted;
  end

  // window halves: lanes 63 to 126 start a block, and lanes 0 to 62 end the block below it
  assign fine_high = merge_fine_r[FINE_LANES*LLR_W-1:(POS_PER_BEAT-1)*LLR_W];
  assign fine_low  = {merge_fine_r[(POS_PER_BEAT-1)*LLR_W-1:0], {LLR_W{1'b0}}};

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      for (int lane = 0; lane < POS_PER_BEAT; lane++) begin
        merge_current[(block*POS_PER_BEAT+lane)*LLR_W+:LLR_W] =
            (merge_merge_r && zc_mask_r[block*POS_PER_BEAT+lane]) ?
            ((merge_place_r[block] ? fine_high[lane*LLR_W+:LLR_W] : '0) |
             (merge_carry_r[block] ? fine_low[lane*LLR_W+:LLR_W] : '0)) : '0;
      end
    end
  end

  // merge stage: lanes are written once per column, so an or merges them
  assign column_data = (merge_first_r ? '0 : assembly_r) | merge_current;
  assign fill_we = merge_valid_r && merge_write_r;

  // the column is assembled in lanes 0 to 383 and placed at its slot on the way to the banks
  assign slot_data = shift_groups_up(column_data, fill_first_group_r);

  always_ff @(posedge i_clk) begin
    if (merge_valid_r) begin
      if (merge_write_r) begin
        assembly_r <= merge_spill_r ? COL_BITS'(merge_spill_data_r) : '0;
      end else begin
        assembly_r <= column_data;
      end
    end
  end

  // read-out, with the slot's lanes moved down to lane 0
  // The request is registered before the engine starts, so that the slot's parameters are
  // selected in a cycle of their own and not in front of the engine's offset adders.
  assign o_wbrd_start_ready = !wb_pending_r && wb_unpack_ready;
  assign wb_start = i_wbrd_start_valid && o_wbrd_start_ready;
  assign wb_start_first_group = first_group(i_wbrd_start_lane_slot, i_wbrd_start_slots_log);
  assign wb_start_groups = slot_groups(i_wbrd_start_lane_slot, i_wbrd_start_slots_log);
  assign wb_col_data = shift_groups_down(ram_rdata[wb_buffer_r], wb_first_group_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_buffer_r <= 1'b0;
      wb_first_group_r <= '0;
      wb_groups_r <= '0;
    end else if (wb_start) begin
      wb_buffer_r <= i_wbrd_start_buffer;
      wb_first_group_r <= wb_start_first_group;
      wb_groups_r <= wb_start_groups;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pending_r <= 1'b0;
    end else if (wb_start) begin
      wb_pending_r <= 1'b1;
    end else if (wb_unpack_ready) begin
      wb_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_start) begin
      wb_zc_r <= slot_zc_r[i_wbrd_start_buffer][i_wbrd_start_lane_slot];
      wb_length_r <= slot_ncb_r[i_wbrd_start_buffer][i_wbrd_start_lane_slot];
      wb_beats_r <= i_wbrd_start_beats;
    end
  end

  bt_col_unpack #(
      .LANE_W    (LLR_W),
      .COL_LANES (LANES),
      .WORD_LANES(POS_PER_BEAT),
      .COLS      (IN_COLS),
      .LENGTH_W  (NCB_W),
      .WORDS_W   (HBEAT_W),
      .FIFO_DEPTH(6)
  ) u_readout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (wb_pending_r),
      .o_start_ready (wb_unpack_ready),
      .i_start_zc    (wb_zc_r),
      .i_start_length(wb_length_r),
      .i_start_words (wb_beats_r),
      .o_col_read    (wb_col_read),
      .o_col_index   (wb_col_index),
      .i_col_data    (wb_col_data),
      .o_valid       (o_wbrd_valid),
      .i_ready       (i_wbrd_ready),
      .o_data        (o_wbrd_data),
      .o_last        (o_wbrd_last)
  );

  // buffer rams in lane banks, one client per buffer at a time
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam int unsigned GROUP = bank / BANKS_PER_GROUP;

      logic                  ram_en;
      logic                  ram_we;
      logic [BUF_ADDR_W-1:0] ram_addr;

      always_comb begin
        ram_en   = 1'b0;
        ram_we   = 1'b0;
        ram_addr = '0;
        if (fill_we && fill_buffer_r == 1'(buffer)) begin
          ram_en   = fill_groups_r[GROUP];
          ram_we   = 1'b1;
          ram_addr = merge_col_r;
        end else if (i_rd_valid && i_rd_buffer == 1'(buffer)) begin
          ram_en   = 1'b1;
          ram_addr = i_rd_col;
        end else if (wb_col_read && wb_buffer_r == 1'(buffer)) begin
          ram_en   = wb_groups_r[GROUP];
          ram_addr = wb_col_index;
        end
      end

      bt_ram_1rw #(
          .WIDTH(BANK_BITS),
          .DEPTH(IN_COLS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en),
          .i_we   (ram_we),
          .i_addr (ram_addr),
          .i_wdata(slot_data[bank*BANK_BITS+:BANK_BITS]),
          .o_rdata(ram_rdata[buffer][bank*BANK_BITS+:BANK_BITS])
      );
    end
  end

  // decoder read data register, with the groups of no block as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= i_rd_valid;
    end
  end

  always_comb begin
    for (int group = 0; group < PACK_SLOTS; group++) begin
      rd_lane_mask[group*GROUP_BITS+:GROUP_BITS] = {GROUP_BITS{used_r[rd_buffer_r][group]}};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_buffer_r <= i_rd_buffer;
    if (rd_pending_r) begin
      o_rd_data <= ram_rdata[rd_buffer_r] & rd_lane_mask;
    end
  end

`ifndef SYNTHESIS
  logic filling;
  assign filling = (fill_state_r != FILL_IDLE) && (fill_state_r != FILL_DONE);

  fill_read_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_we && i_rd_valid |-> fill_buffer_r != i_rd_buffer)
  else $error("decoder read of the buffer being filled");

  fill_readout_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_we && wb_col_read |-> fill_buffer_r != wb_buffer_r)
  else $error("read-out of the buffer being filled");

  decode_readout_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && wb_col_read |-> i_rd_buffer != wb_buffer_r)
  else $error("decoder and read-out share a buffer");

  readout_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_start && filling |-> i_wbrd_start_buffer != fill_buffer_r)
  else $error("read-out started on the buffer being filled");

  decoder_column_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_col < COL_W'(IN_COLS))
  else $error("decoder read of column %0d", i_rd_col);

  block_lifting_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_state_r == FILL_IDLE && i_blk_valid |->
      i_blk.task_info.job.zc >= ZC_W'(2) &&
      i_blk.task_info.job.zc <= ZC_W'(LANES >> i_blk.pack.slots_log))
  else
    $error(
        "fill of a block with lifting size %0d in a pack of %0d slots",
        i_blk.task_info.job.zc,
        1 << i_blk.pack.slots_log
    );

  block_lane_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_state_r == FILL_IDLE && i_blk_valid |->
      32'(i_blk.pack.lane_slot) < (32'd1 << i_blk.pack.slots_log))
  else
    $error(
        "fill of lane slot %0d in a pack of %0d slots",
        i_blk.pack.lane_slot,
        1 << i_blk.pack.slots_log
    );

  readout_lane_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_start |-> 32'(i_wbrd_start_lane_slot) < (32'd1 << i_wbrd_start_slots_log))
  else
    $error(
        "read-out of lane slot %0d in a pack of %0d slots",
        i_wbrd_start_lane_slot,
        1 << i_wbrd_start_slots_log
    );

  head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filling |-> i_blk_valid && $stable(
      i_blk
  ))
  else $error("command queue head changed during its fill");

  // positions at or above Ncb must arrive as zero, because the decoder reads them as such
  logic [NCB_W+1:0] beat_base_r;
  logic [  NCB_W:0] fill_ncb_r;
  logic             beat_tail_nonzero;

  always_ff @(posedge i_clk) begin
    if (fill_state_r == FILL_IDLE && i_blk_valid) begin
      beat_base_r <= '0;
      fill_ncb_r  <= (NCB_W + 1)'(i_blk.task_info.job.ncb);
    end else if (beat_pop) begin
      beat_base_r <= beat_base_r + (NCB_W + 2)'(POS_PER_BEAT);
    end
  end

  always_comb begin
    beat_tail_nonzero = 1'b0;
    for (int position = 0; position < POS_PER_BEAT; position++) begin
      if (beat_base_r + (NCB_W + 2)'(position) >= (NCB_W + 2)'(fill_ncb_r) && beat_data[position] != '0) begin
        beat_tail_nonzero = 1'b1;
      end
    end
  end

  fill_zero_past_ncb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_pop |-> !beat_tail_nonzero)
  else $error("fill beat at position %0d holds values at or above Ncb", beat_base_r);

  beat_only_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_pop |-> fill_state_r == FILL_RUN)
  else $error("fill beat taken outside a block");

  // the slot's lanes, counted from its first group, stay inside the column
  fill_slot_in_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_we |-> 32'(fill_first_group_r) * GROUP_LANES + 32'(fill_zc_r) <= LANES
      && (fill_groups_r & ~(group_mask_t'('1) << fill_first_group_r)) == '0)
  else $error("fill of a slot from group %0d past the column", fill_first_group_r);

  readout_slot_in_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_col_read |-> 32'(wb_first_group_r) * GROUP_LANES + 32'(wb_zc_r) <= LANES)
  else $error("read-out of a slot from group %0d past the column", wb_first_group_r);
`endif

endmodule
`default_nettype wire
