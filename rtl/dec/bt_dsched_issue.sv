`default_nettype none
module bt_dsched_issue
  import bt_pkg::*;
  import bt_dec_pkg::*;
  import bt_dsched_pkg::*;
#(
    localparam int unsigned PASS_W = ITER_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // pack constants
    input logic                                   i_block_start,
    input logic                                   i_bg2,
    input pack_log_t                              i_slots_log,
    input slot_shift_t                            i_zc,
    input logic        [PACK_SLOTS-1:0][KB_W-1:0] i_kb,
    input logic                                   i_buffer,

    // pass control of every slot
    input  slot_mask_t              i_running,
    input  slot_mask_t              i_want_update,
    input  slot_mask_t              i_want_check,
    input  slot_mask_t              i_read_bank,
    output logic                    o_pass_start,
    output slot_mask_t              o_pass_update,
    output slot_mask_t              o_pass_check,
    output logic       [PASS_W-1:0] o_pass_index,
    output logic                    o_quiet,
    output slot_mask_t              o_slot_quiet,

    // candidates in read order
    input  logic       i_cand_valid,
    output logic       o_cand_ready,
    input  candidate_t i_cand,

    // operations to the datapath
    output logic      o_read_valid,
    output read_op_t  o_read,
    output logic      o_write_valid,
    output write_op_t o_write,
    output logic      o_load_valid,
    output load_op_t  o_load,

    // input buffer requests
    output logic             o_in_rd_valid,
    output logic             o_in_rd_buffer,
    output logic [COL_W-1:0] o_in_rd_col
);

  localparam int unsigned CLOSE_STAGES = READ_TO_WRITE - 1;
  localparam int unsigned CLEAR_STAGES = WRITE_TO_READ - 1;
  localparam int unsigned COUNT_W = $clog2(CONTEXTS + 1);
  localparam int unsigned GAP_W = $clog2(ALPHA_GAP + 1);
  // cycles from a read's issue until its hard decisions have been written
  localparam int unsigned HARD_DRAIN = 6;

  // the inverse rotation of every slot, packed as in the shift table
  typedef struct packed {
    logic [COL_W-1:0] column;
    table_word_t      inverse;
  } pool_meta_t;

  logic [CIRC_W-1:0] last_circulant;
  logic [ COL_W-1:0] columns;

  assign last_circulant = i_bg2 ? CIRC_W'(bt_order_pkg::BG2_CIRCULANTS - 1) :
      CIRC_W'(bt_order_pkg::BG1_CIRCULANTS - 1);
  assign columns = i_bg2 ? COL_W'(BG2_COLS) : COL_W'(BG1_COLS);

  // state
  logic [MAX_COLS-1:0] pending_r;
  logic [MAX_COLS-1:0] pending_set;
  logic [MAX_COLS-1:0] pending_clear;
  logic [POOL_ENTRIES-1:0] free_r;
  logic [POOL_ENTRIES-1:0] free_nxt;
  pool_meta_t pool_meta_r[POOL_ENTRIES];
  logic [POOL_W-1:0] slot_table_r[CONTEXTS][MAX_ROW_DEGREE];
  logic [COUNT_W-1:0] in_flight_r;
  logic [COUNT_W-1:0] ready_r;
  logic [CTX_W-1:0] open_context_r;
  logic [CTX_W-1:0] next_context_r;
  logic [CTX_W-1:0] write_context_r;
  logic [CIRC_W-1:0] write_circulant_r;
  order_write_t write_entry_r;
  order_write_t write_entry_next_r;
  logic [CIRC_W-1:0] fetch_circulant_r;
  logic [POOL_W-1:0] write_slot_r;
  logic pass_active_r;
  logic pass_update_r;
  logic pass_first_r;
  slot_mask_t pass_roles_r;
  slot_mask_t pass_update_roles_r;
  slot_mask_t pass_bank_r;
  slot_mask_t layer_active_r;
  slot_mask_t context_update_r[CONTEXTS];
  logic [HARD_DRAIN-1:0][PACK_SLOTS-1:0] hard_pipe_r;
  logic layer_open_r;
  logic [PASS_W-1:0] pass_r;
  logic [GAP_W-1:0] gap_r;
  logic loading_r;
  logic [COL_W-1:0] load_column_r;
  logic [CLOSE_STAGES-1:0] close_r;
  logic [CLEAR_STAGES-1:0] clear_valid_r;
  logic [CLEAR_STAGES-1:0][COL_W-1:0] clear_column_r;

  function automatic logic [CTX_W-1:0] next_ring(input logic [CTX_W-1:0] value);
    return (value == CTX_W'(CONTEXTS - 1)) ? '0 : value + 1'b1;
  endfunction

  // free pool entry, lowest first
  logic free_any;
  logic [POOL_W-1:0] free_slot;

  always_comb begin
    free_slot = '0;
    for (int i = POOL_ENTRIES - 1; i >= 0; i--) begin
      if (free_r[i]) begin
        free_slot = POOL_W'(i);
      end
    end
  end

  assign free_any = free_r != '0;

  // Roles of the slots in the next pass, as each slot wants it when the pass starts. A slot
  // that wants neither sits the pass out, and the pass waits only while no slot wants a role.
  slot_mask_t start_update;
  slot_mask_t start_check;

  assign start_update = i_running & i_want_update;
  assign start_check  = i_running & i_want_check;

  // read issue
  logic mode_ok;
  logic mode_update;
  slot_mask_t roles;
  slot_mask_t update_roles;
  slot_mask_t read_active;
  slot_mask_t read_update;
  slot_mask_t read_hard;
  logic no_active;
  logic issue;
  logic issue_update;
  logic hazard_free;
  logic resources_ok;
  logic [CTX_W-1:0] read_context;

  always_comb begin
    mode_ok = 1'b0;
    mode_update = 1'b0;
    if (pass_active_r) begin
      mode_ok = 1'b1;
      mode_update = pass_update_r;
    end else if (start_update != '0) begin
      mode_ok = 1'b1;
      mode_update = 1'b1;
    end else if (start_check != '0) begin
      mode_ok = 1'b1;
    end
  end

  // a slot joins or leaves the reads only at a layer boundary
  assign roles = pass_active_r ? pass_roles_r : (start_update | start_check);
  assign update_roles = pass_active_r ? pass_update_roles_r : start_update;
  assign read_active = i_cand.first ? (roles & i_running) : layer_active_r;
  assign no_active = i_cand.first && (roles & i_running) == '0;
  assign read_update = mode_update ? (read_active & update_roles) : '0;

  always_comb begin
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      read_hard[slot] = read_active[slot] && i_cand.column < COL_W'(i_kb[slot]);
    end
  end

  // reads of the state arrays go through copies padded to a power of two, so that no index
  // can leave the array
  logic [2**COL_W-1:0] pending_padded;
  logic [POOL_W-1:0] slot_row[2**CTX_W][MAX_ROW_DEGREE];
  slot_mask_t update_row[2**CTX_W];
  pool_meta_t pool_meta_padded[2**POOL_W];

  assign pending_padded = (2 ** COL_W)'(pending_r);

  always_comb begin
    for (int unsigned c = 0; c < 2 ** CTX_W; c++) begin
      for (int unsigned p = 0; p < MAX_ROW_DEGREE; p++) begin
        slot_row[c][p] = (c < CONTEXTS) ? slot_table_r[c][p] : '0;
      end
      update_row[c] = (c < CONTEXTS) ? context_update_r[c] : '0;
    end
    for (int unsigned e = 0; e < 2 ** POOL_W; e++) begin
      pool_meta_padded[e] = (e < POOL_ENTRIES) ? pool_meta_r[e] : '0;
    end
  end

  assign hazard_free = !pending_padded[i_cand.column];
  assign resources_ok = !mode_update || (free_any &&
      (!i_cand.first || in_flight_r < COUNT_W'(CONTEXTS)) &&
      (!i_cand.last || gap_r == GAP_W'(ALPHA_GAP)));
  assign issue = i_cand_valid && mode_ok && !no_active && hazard_free && resources_ok;
  assign issue_update = issue && mode_update;
  assign o_cand_ready = issue;
  assign read_context = i_cand.first ? next_context_r : open_context_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_valid <= 1'b0;
    end else begin
      o_read_valid <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_read.column <= i_cand.column;
      o_read.down <= i_cand.down;
      o_read.up <= i_cand.up;
      o_read.circulant <= i_cand.circulant;
      o_read.layer <= i_cand.layer;
      o_read.position <= i_cand.position;
      o_read.first <= i_cand.first;
      o_read.last <= i_cand.last;
      o_read.update <= read_update;
      o_read.fresh <= pass_first_r;
      o_read.hard <= read_hard;
      o_read.bank <= pass_active_r ? pass_bank_r : i_read_bank;
      o_read.slot <= free_slot;
      o_read.context_slot <= read_context;
      o_read.pass_last <= i_cand.pass_last;
    end
  end

  // pass and layer bookkeeping; every pass that reads all layers counts, check passes included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_block_start) begin
      pass_active_r <= 1'b0;
      pass_update_r <= 1'b0;
      pass_first_r <= 1'b1;
      pass_roles_r <= '0;
      pass_update_roles_r <= '0;
      pass_bank_r <= '0;
      layer_active_r <= '0;
      layer_open_r <= 1'b0;
      pass_r <= '0;
      gap_r <= GAP_W'(ALPHA_GAP);
      open_context_r <= '0;
      next_context_r <= '0;
    end else begin
      if (gap_r != GAP_W'(ALPHA_GAP)) begin
        gap_r <= gap_r + 1'b1;
      end
      if (issue) begin
        layer_open_r   <= !i_cand.last;
        layer_active_r <= read_active;
        if (i_cand.pass_last) begin
          pass_active_r <= 1'b0;
          pass_first_r <= 1'b0;
          pass_r <= pass_r + 1'b1;
          if (mode_update) begin
            gap_r <= '0;
          end
        end else if (!pass_active_r) begin
          pass_active_r <= 1'b1;
          pass_update_r <= mode_update;
          pass_roles_r <= roles;
          pass_update_roles_r <= update_roles;
          pass_bank_r <= i_read_bank;
        end
      end
      if (issue_update && i_cand.first) begin
        open_context_r <= next_context_r;
        next_context_r <= next_ring(next_context_r);
      end
    end
  end

  // roles taken at the first read of a pass
  assign o_pass_start  = issue && !pass_active_r;
  assign o_pass_update = start_update;
  assign o_pass_check  = start_check;
  assign o_pass_index  = pass_r;

  // pool entries and their columns
  // the inverse rotation of a slot (down by zc - v, or none for v = 0) is formed at the read
  pool_meta_t  read_meta;
  slot_shift_t read_inverse;

  always_comb begin
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      read_inverse[slot] = (i_cand.down[slot] == '0) ? '0 : i_cand.up[slot];
    end
  end

  assign read_meta.column  = i_cand.column;
  assign read_meta.inverse = pack_shifts(read_inverse, i_slots_log);

  // Both tables hold pointers that the write-back issue uses to free pool entries and clear
  // scoreboard bits, so they are reset rather than left to the masking of ready_r.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
        pool_meta_r[e] <= '0;
      end
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        for (int unsigned p = 0; p < MAX_ROW_DEGREE; p++) begin
          slot_table_r[c][p] <= '0;
        end
      end
    end else if (issue_update) begin
      pool_meta_r[free_slot] <= read_meta;
      slot_table_r[read_context][i_cand.position] <= free_slot;
    end
  end

  // update mask of each layer in flight, for its write-backs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        context_update_r[c] <= '0;
      end
    end else if (issue_update && i_cand.first) begin
      context_update_r[read_context] <= read_update;
    end
  end

  // write issue, in read order of the layers
  logic [CIRC_W-1:0] write_circulant_next;
  logic write;
  logic [POOL_W-1:0] write_slot;
  pool_meta_t write_meta;
  slot_shift_t write_down;
  slot_shift_t write_up;
  slot_mask_t write_update;
  logic [CTX_W-1:0] head_context;
  logic [POS_W-1:0] head_position;

  function automatic logic [CIRC_W-1:0] next_circulant(input logic [CIRC_W-1:0] value,
                                                       input logic [CIRC_W-1:0] last);
    return (value == last) ? '0 : value + 1'b1;
  endfunction

  assign write_circulant_next = next_circulant(write_circulant_r, last_circulant);
  assign write = (ready_r != '0) && !loading_r;
  assign write_slot = write_slot_r;
  assign write_meta = pool_meta_padded[write_slot];
  assign write_down = unpack_shifts(write_meta.inverse, i_slots_log);
  assign write_update = update_row[write_context_r];

  always_comb begin
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      write_up[slot] = (write_down[slot] == '0) ? i_zc[slot] : i_zc[slot] - write_down[slot];
    end
  end

  // the oldest closed layer's next column, as it stands after this cycle
  assign head_context = (write && write_entry_r.last) ? next_ring(
      write_context_r
  ) : write_context_r;
  assign head_position = write ? write_entry_next_r.position : write_entry_r.position;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_valid <= 1'b0;
    end else begin
      o_write_valid <= write;
    end
  end

  // The order table is read two write-backs ahead and the slot table one cycle ahead, so
  // that only the pool lookup remains in the issue cycle. The slot of a layer is final once
  // the layer is ready, at least READ_TO_WRITE cycles after its last read, so the early
  // lookup never misses a slot that the issue would see.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_block_start) begin
      write_entry_r <= order_write(i_bg2, '0);
      write_entry_next_r <= order_write(i_bg2, CIRC_W'(1));
      fetch_circulant_r <= CIRC_W'(2);
    end else if (write) begin
      write_entry_r <= write_entry_next_r;
      write_entry_next_r <= order_write(i_bg2, fetch_circulant_r);
      fetch_circulant_r <= next_circulant(fetch_circulant_r, last_circulant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
    end else begin
      write_slot_r <= (head_position < POS_W'(MAX_ROW_DEGREE)) ?
          slot_row[head_context][head_position] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      o_write.column <= write_meta.column;
      o_write.down <= write_down;
      o_write.up <= write_up;
      o_write.update <= write_update;
      o_write.circulant <= write_entry_r.circulant;
      o_write.slot <= write_slot;
      o_write.context_slot <= write_context_r;
      o_write.position <= write_entry_r.position;
      o_write.pass_last <= write_circulant_r == last_circulant;
    end
  end

  // layer contexts: taken at a layer's first read, ready for writes READ_TO_WRITE cycles
  // after its last read, returned at its last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_block_start) begin
      close_r <= '0;
      ready_r <= '0;
      in_flight_r <= '0;
      write_context_r <= '0;
      write_circulant_r <= '0;
    end else begin
      close_r <= {close_r[CLOSE_STAGES-2:0], issue_update && i_cand.last};
      ready_r <= ready_r + COUNT_W'(close_r[CLOSE_STAGES-1]) -
          COUNT_W'(write && write_entry_r.last);
      in_flight_r <= in_flight_r + COUNT_W'(issue_update && i_cand.first) -
          COUNT_W'(write && write_entry_r.last);
      if (write) begin
        write_circulant_r <= write_circulant_next;
        if (write_entry_r.last) begin
          write_context_r <= next_ring(write_context_r);
        end
      end
    end
  end

  // pool free list
  always_comb begin
    free_nxt = free_r;
    if (issue_update) begin
      free_nxt[free_slot] = 1'b0;
    end
    if (write) begin
      free_nxt[write_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  // initial app load through the write port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
      load_column_r <= '0;
    end else if (i_block_start) begin
      loading_r <= 1'b1;
      load_column_r <= '0;
    end else if (loading_r) begin
      load_column_r <= load_column_r + 1'b1;
      if (load_column_r == columns - 1'b1) begin
        loading_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_load_valid  <= 1'b0;
      o_in_rd_valid <= 1'b0;
    end else begin
      o_load_valid  <= loading_r;
      o_in_rd_valid <= loading_r && load_column_r >= COL_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    o_load.column <= load_column_r;
    o_load.zero <= load_column_r < COL_W'(2);
    o_in_rd_col <= load_column_r - COL_W'(2);
    o_in_rd_buffer <= i_buffer;
  end

  // scoreboard: set at read, cleared so that a read WRITE_TO_READ cycles after the write
  // issue (or the load request) meets the datapath bypass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= '0;
    end else begin
      clear_valid_r <= {clear_valid_r[CLEAR_STAGES-2:0], write || loading_r};
    end
  end

  always_ff @(posedge i_clk) begin
    clear_column_r <= {
      clear_column_r[CLEAR_STAGES-2:0], loading_r ? load_column_r : write_meta.column
    };
  end

  always_comb begin
    pending_set   = '0;
    pending_clear = '0;
    if (issue_update) begin
      pending_set[i_cand.column] = 1'b1;
    end
    if (clear_valid_r[CLEAR_STAGES-1]) begin
      pending_clear[clear_column_r[CLEAR_STAGES-1]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (i_block_start) begin
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        pending_r[c] <= COL_W'(c) < columns;
      end
    end else begin
      pending_r <= (pending_r & ~pending_clear) | pending_set;
    end
  end

  assign o_quiet = !loading_r && !layer_open_r && in_flight_r == '0 && ready_r == '0 &&
      close_r == '0 && clear_valid_r == '0 && !o_read_valid && !o_write_valid &&
      !o_load_valid;

  // slots whose reads have stopped and whose last hard decisions are written
  logic [PACK_SLOTS-1:0] hard_recent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_pipe_r <= '0;
    end else begin
      hard_pipe_r <= {hard_pipe_r[HARD_DRAIN-2:0], issue ? read_hard : slot_mask_t'('0)};
    end
  end

  always_comb begin
    hard_recent = '0;
    for (int unsigned stage = 0; stage < HARD_DRAIN; stage++) begin
      hard_recent = hard_recent | hard_pipe_r[stage];
    end
  end

  assign o_slot_quiet = ~((layer_open_r ? layer_active_r : slot_mask_t'('0)) | hard_recent);

`ifndef SYNTHESIS
  read_waits_for_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !pending_r[i_cand.column])
  else $error("read of column %0d passed its pending write", i_cand.column);

  scoreboard_set_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_set & pending_r) == '0)
  else $error("scoreboard bit set twice");

  scoreboard_clear_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_block_start)
      (pending_clear & ~pending_r) == '0)
  else $error("scoreboard bit cleared while not pending");

  write_entry_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> write_entry_r == order_write(
      i_bg2, write_circulant_r
  ) && write_entry_next_r == order_write(
      i_bg2, write_circulant_next
  ))
  else $error("prefetched order entry does not match write circulant %0d", write_circulant_r);

  fetch_two_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> fetch_circulant_r == next_circulant(
      write_circulant_next, last_circulant
  ))
  else $error("order-table fetch out of step at write circulant %0d", write_circulant_r);

  write_slot_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> write_slot_r == slot_table_r[write_context_r][write_entry_r.position])
  else $error("prefetched slot does not match the slot table at circulant %0d", write_circulant_r);

  pool_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_update |-> free_r[free_slot])
  else $error("pool entry taken twice");

  pool_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> !free_r[write_slot])
  else $error("pool entry %0d freed twice", write_slot);

  contexts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= COUNT_W'(CONTEXTS))
  else $error("more layers in flight than contexts");

  ready_within_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r <= in_flight_r)
  else $error("ready layers exceed layers in flight");

  pass_starts_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !pass_active_r |-> i_cand.circulant == '0)
  else $error("pass started at circulant %0d", i_cand.circulant);

  write_slot_matches_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> pending_r[write_meta.column])
  else $error("write of column %0d that is not pending", write_meta.column);

  active_slots_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && i_cand.first |-> (read_active & ~i_running) == '0)
  else $error("a layer started for a slot that has stopped");

  check_pass_reads_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && !mode_update |-> read_update == '0)
  else $error("check pass read with an update bit set");

  start_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_block_start |-> o_quiet)
  else $error("block started while the previous one is in flight");

  quiet_scoreboard_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quiet && !i_block_start |-> pending_r == '0 && free_r == '1)
  else $error("scoreboard or pool not empty while quiet");

  read_context_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_update |-> 32'(read_context) < CONTEXTS)
  else $error("layer read into context %0d", read_context);

  write_context_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(write_context_r) < CONTEXTS)
  else $error("write-back from context %0d", write_context_r);
`endif

endmodule
`default_nettype wire
