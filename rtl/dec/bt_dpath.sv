`default_nettype none
module bt_dpath
  import bt_pkg::APP_W, bt_pkg::COL_W, bt_pkg::MAG_W, bt_pkg::MAX_COLS, bt_pkg::MAX_ROWS;
  import bt_pkg::PACK_SLOTS, bt_pkg::PACK_W, bt_pkg::ROW_W, bt_pkg::llr_t, bt_pkg::pack_log_t;
  import bt_dec_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pack constants
    input slot_shift_t                  i_zc,
    input pack_log_t                    i_slots_log,
    input alpha_t      [PACK_SLOTS-1:0] i_alpha      [2],
    input logic                         i_block_start,

    // operations from the scheduler
    input logic      i_read_valid,
    input read_op_t  i_read,
    input logic      i_write_valid,
    input write_op_t i_write,
    input logic      i_load_valid,
    input load_op_t  i_load,

    // input buffer data, two cycles after the load request
    input llr_t [LANES-1:0] i_in_rd_data,

    // hard decisions as read, with the bank and write mask of each slot
    output logic                   o_hd_valid,
    output slot_mask_t             o_hd_bank,
    output slot_mask_t             o_hd_mask,
    output logic       [COL_W-1:0] o_hd_col,
    output logic       [LANES-1:0] o_hd_bits,

    // unsatisfied checks of each slot at a layer end
    output logic                                     o_layer_valid,
    output slot_mask_t                               o_layer_update,
    output logic                                     o_layer_pass_last,
    output logic       [PACK_SLOTS-1:0][COUNT_W-1:0] o_layer_unsat,

    // sign change of each slot at a write
    output logic       o_write_valid,
    output logic       o_write_pass_last,
    output slot_mask_t o_write_changed,

    output logic o_busy
);

  localparam int unsigned ROW_ENTRY_W = 2 * MAG_W + POS_W;
  localparam int unsigned POOL_ENTRY_W = APP_W + 1;
  localparam int unsigned BANKS = PACK_SLOTS;
  localparam int unsigned BANK_LANES = LANES / BANKS;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned BANK_GROUPS = (BANK_LANES + GROUP - 1) / GROUP;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_LANES + 1);
  localparam int unsigned LOCAL_W = SHIFT_W + 1;

  typedef logic [LANES-1:0][APP_W-1:0] app_vector_t;
  typedef logic [BANKS-1:0] bank_mask_t;
  typedef logic [LOCAL_W-1:0] local_t;

  // Every memory is split into banks of LANES / PACK_SLOTS lanes, and each bank belongs to one
  // slot of the pack. A slot that does not update has its banks' writes disabled, so its app
  // values and messages stay exactly as they were.
  function automatic int unsigned bank_slot(input int unsigned bank, input pack_log_t slots_log);
    return bank >> (PACK_W - int'(slots_log));
  endfunction

  function automatic bank_mask_t slot_banks(input slot_mask_t mask, input pack_log_t slots_log);
    bank_mask_t banks;
    for (int unsigned b = 0; b < BANKS; b++) begin
      banks[b] = mask[bank_slot(b, slots_log)];
    end
    return banks;
  endfunction

  // read pipeline control
  typedef struct packed {
    logic              first;
    logic              last;
    slot_mask_t        update;
    logic [POS_W-1:0]  position;
    logic [POOL_W-1:0] slot;
    logic [ROW_W-1:0]  layer;
    logic [CTX_W-1:0]  context_slot;
    slot_mask_t        bank;
    logic              pass_last;
  } read_tail_t;

  typedef struct packed {
    logic [COL_W-1:0] column;
    slot_shift_t      down;
    slot_shift_t      up;
    logic             fresh;
    slot_mask_t       hard;
    read_tail_t       tail;
  } read_head_t;

  typedef struct packed {
    slot_mask_t       update;
    logic             last;
    logic [ROW_W-1:0] layer;
    logic [CTX_W-1:0] context_slot;
    slot_mask_t       bank;
  } norm_stage_t;

  logic rb_valid_r;
  logic rc_valid_r;
  logic rd_valid_r;
  logic re_valid_r;
  logic rf_valid_r;
  read_head_t rb_op_r;
  read_tail_t rc_op_r;
  read_tail_t rd_op_r;
  read_tail_t re_op_r;
  norm_stage_t rf_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_valid_r <= 1'b0;
      rc_valid_r <= 1'b0;
      rd_valid_r <= 1'b0;
      re_valid_r <= 1'b0;
      rf_valid_r <= 1'b0;
    end else begin
      rb_valid_r <= i_read_valid;
      rc_valid_r <= rb_valid_r;
      rd_valid_r <= rc_valid_r;
      re_valid_r <= rd_valid_r;
      rf_valid_r <= re_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rb_op_r.column <= i_read.column;
    rb_op_r.down <= i_read.down;
    rb_op_r.up <= i_read.up;
    rb_op_r.fresh <= i_read.fresh;
    rb_op_r.hard <= i_read.hard;
    rb_op_r.tail <= '{
        first: i_read.first,
        last: i_read.last,
        update: i_read.update,
        position: i_read.position,
        slot: i_read.slot,
        layer: i_read.layer,
        context_slot: i_read.context_slot,
        bank: i_read.bank,
        pass_last: i_read.pass_last
    };
    rc_op_r <= rb_op_r.tail;
    rd_op_r <= rc_op_r;
    re_op_r <= rd_op_r;
    rf_op_r <= '{
        update: re_op_r.update,
        last: re_op_r.last,
        layer: re_op_r.layer,
        context_slot: re_op_r.context_slot,
        bank: re_op_r.bank
    };
  end

  // write pipeline control
  typedef struct packed {
    logic [COL_W-1:0]  column;
    slot_shift_t       down;
    slot_shift_t       up;
    slot_mask_t        update;
    logic [CIRC_W-1:0] circulant;
    logic              pass_last;
  } write_shift_t;

  logic wb_valid_r;
  logic wc_valid_r;
  logic wd_valid_r;
  logic we_valid_r;
  logic [CTX_W-1:0] wb_context_r;
  logic [POS_W-1:0] wb_position_r;
  write_shift_t wb_op_r;
  write_shift_t wc_op_r;
  logic [COL_W-1:0] wd_column_r;
  logic wd_pass_last_r;
  slot_mask_t wd_update_r;
  logic [COL_W-1:0] we_column_r;
  slot_mask_t we_update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
      wc_valid_r <= 1'b0;
      wd_valid_r <= 1'b0;
      we_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= i_write_valid;
      wc_valid_r <= wb_valid_r;
      wd_valid_r <= wc_valid_r;
      we_valid_r <= wd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_context_r <= i_write.context_slot;
    wb_position_r <= i_write.position;
    wb_op_r <= '{
        column: i_write.column,
        down: i_write.down,
        up: i_write.up,
        update: i_write.update,
        circulant: i_write.circulant,
        pass_last: i_write.pass_last
    };
    wc_op_r <= wb_op_r;
    wd_column_r <= wc_op_r.column;
    wd_pass_last_r <= wc_op_r.pass_last;
    wd_update_r <= wc_op_r.update;
    we_column_r <= wd_column_r;
    we_update_r <= wd_update_r;
  end

  // load pipeline, matched to the input buffer latency
  logic load_b_valid_r;
  logic load_c_valid_r;
  logic load_d_valid_r;
  load_op_t load_b_r;
  load_op_t load_c_r;
  logic [COL_W-1:0] load_d_column_r;
  logic [LANES-1:0] lane_inside_r;
  app_vector_t load_d_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_b_valid_r <= 1'b0;
      load_c_valid_r <= 1'b0;
      load_d_valid_r <= 1'b0;
    end else begin
      load_b_valid_r <= i_load_valid;
      load_c_valid_r <= load_b_valid_r;
      load_d_valid_r <= load_c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    load_b_r <= i_load;
    load_c_r <= load_b_r;
    load_d_column_r <= load_c_r.column;
    for (int unsigned z = 0; z < LANES; z++) begin
      load_d_data_r[z] <= (load_c_r.zero || !lane_inside_r[z]) ? '0 : i_in_rd_data[z];
    end
  end

  // lanes at and above their slot's zc stay zero in the app ram, so hard decisions there read
  // as zero and no count sees them
  always_ff @(posedge i_clk) begin
    for (int unsigned z = 0; z < LANES; z++) begin
      int unsigned bank;
      int unsigned bank_in_slot;
      local_t lane;
      bank = z / BANK_LANES;
      bank_in_slot = bank & ((BANKS >> int'(i_slots_log)) - 1);
      lane = LOCAL_W'(bank_in_slot * BANK_LANES + z % BANK_LANES);
      lane_inside_r[z] <= lane < {1'b0, i_zc[bank_slot(bank, i_slots_log)]};
    end
  end

  // app ram banks and write-to-read bypass
  logic [BANKS-1:0] app_we;
  logic [COL_W-1:0] app_waddr;
  app_vector_t app_wdata;
  app_vector_t app_rdata;
  app_vector_t inverse_shifted;
  app_vector_t app_wdata_d1_r;
  app_vector_t app_read;
  bank_mask_t we_banks;
  bank_mask_t wd_banks;

  assign we_banks  = slot_banks(we_update_r, i_slots_log);
  assign wd_banks  = slot_banks(wd_update_r, i_slots_log);
  assign app_waddr = we_valid_r ? we_column_r : load_d_column_r;
  assign app_wdata = we_valid_r ? inverse_shifted : load_d_data_r;

  for (genvar b = 0; b < BANKS; b++) begin : g_app_bank
    assign app_we[b] = (we_valid_r && we_banks[b]) || load_d_valid_r;

    bt_ram_1r1w #(
        .WIDTH(BANK_LANES * APP_W),
        .DEPTH(MAX_COLS)
    ) u_app_ram (
        .i_clk  (i_clk),
        .i_we   (app_we[b]),
        .i_waddr(app_waddr),
        .i_wdata(app_wdata[b*BANK_LANES+:BANK_LANES]),
        .i_re   (i_read_valid),
        .i_raddr(i_read.column),
        .o_rdata(app_rdata[b*BANK_LANES+:BANK_LANES])
    );
  end

  always_ff @(posedge i_clk) begin
    app_wdata_d1_r <= app_wdata;
  end

  // The ram returns the old word for a write in the read cycle, so the writes of the read
  // cycle and the data cycle bypass it, bank by bank. Both are known a cycle ahead, so the
  // select is a register.
  bank_mask_t bypass_new_r;
  bank_mask_t bypass_old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_new_r <= '0;
      bypass_old_r <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        bypass_new_r[b] <= (wd_valid_r && wd_banks[b] && wd_column_r == i_read.column) ||
            (load_c_valid_r && load_c_r.column == i_read.column);
        bypass_old_r[b] <= app_we[b] && app_waddr == i_read.column;
      end
    end
  end

  always_comb begin
    for (int unsigned z = 0; z < LANES; z++) begin
      if (bypass_new_r[z/BANK_LANES]) begin
        app_read[z] = app_wdata[z];
      end else if (bypass_old_r[z/BANK_LANES]) begin
        app_read[z] = app_wdata_d1_r[z];
      end else begin
        app_read[z] = app_rdata[z];
      end
    end
  end

  // hard decisions in natural lane order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hd_valid <= 1'b0;
    end else begin
      o_hd_valid <= rb_valid_r && rb_op_r.hard != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_hd_bank <= rb_op_r.tail.bank;
    o_hd_mask <= rb_op_r.hard;
    o_hd_col  <= rb_op_r.column;
    for (int unsigned z = 0; z < LANES; z++) begin
      o_hd_bits[z] <= app_read[z][APP_W-1];
    end
  end

  // read shifter
  app_vector_t app_shifted;

  bt_dpath_seg_shift #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_read_shift (
      .i_clk      (i_clk),
      .i_data     (app_read),
      .i_down     (rb_op_r.down),
      .i_up       (rb_op_r.up),
      .i_zc       (i_zc),
      .i_slots_log(i_slots_log),
      .o_data     (app_shifted)
  );

  // message store banks: n1, n2 and index per row, one sign per circulant
  logic [LANES-1:0][ROW_ENTRY_W-1:0] row_rdata;
  logic [LANES-1:0][ROW_ENTRY_W-1:0] row_wdata;
  logic [LANES-1:0] sign_rdata;
  logic [LANES-1:0] sign_wdata;
  bank_mask_t row_we;
  bank_mask_t sign_we;
  bank_mask_t rf_banks;
  bank_mask_t wc_banks;

  assign rf_banks = slot_banks(rf_op_r.update, i_slots_log);
  assign wc_banks = slot_banks(wc_op_r.update, i_slots_log);

  for (genvar b = 0; b < BANKS; b++) begin : g_message_bank
    assign row_we[b]  = rf_valid_r && rf_op_r.last && rf_banks[b];
    assign sign_we[b] = wc_valid_r && wc_banks[b];

    bt_ram_1r1w #(
        .WIDTH(BANK_LANES * ROW_ENTRY_W),
        .DEPTH(MAX_ROWS)
    ) u_row_ram (
        .i_clk  (i_clk),
        .i_we   (row_we[b]),
        .i_waddr(rf_op_r.layer),
        .i_wdata(row_wdata[b*BANK_LANES+:BANK_LANES]),
        .i_re   (i_read_valid),
        .i_raddr(i_read.layer),
        .o_rdata(row_rdata[b*BANK_LANES+:BANK_LANES])
    );

    bt_ram_1r1w #(
        .WIDTH(BANK_LANES),
        .DEPTH(MAX_CIRCULANTS)
    ) u_sign_ram (
        .i_clk  (i_clk),
        .i_we   (sign_we[b]),
        .i_waddr(wc_op_r.circulant),
        .i_wdata(sign_wdata[b*BANK_LANES+:BANK_LANES]),
        .i_re   (i_read_valid),
        .i_raddr(i_read.circulant),
        .o_rdata(sign_rdata[b*BANK_LANES+:BANK_LANES])
    );
  end

  // variable-to-check pool, written whole when any slot updates
  logic [LANES-1:0][POOL_ENTRY_W-1:0] pool_wdata;
  logic [LANES-1:0][POOL_ENTRY_W-1:0] pool_rdata;
  logic pool_we;

  assign pool_we = re_valid_r && re_op_r.update != '0;

  bt_ram_1r1w #(
      .WIDTH(LANES * POOL_ENTRY_W),
      .DEPTH(POOL_ENTRIES)
  ) u_pool_ram (
      .i_clk  (i_clk),
      .i_we   (pool_we),
      .i_waddr(re_op_r.slot),
      .i_wdata(pool_wdata),
      .i_re   (i_write_valid),
      .i_raddr(i_write.slot),
      .o_rdata(pool_rdata)
  );

  // check-node lanes, with the factor of each bank's slot at its pass parity
  logic [LANES-1:0] parity;
  logic [LANES-1:0] changed;
  app_vector_t updated;
  bank_mask_t re_banks;
  alpha_t [BANKS-1:0] norm_alpha;

  assign re_banks = slot_banks(re_op_r.update, i_slots_log);

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      int unsigned slot;
      slot = bank_slot(b, i_slots_log);
      norm_alpha[b] = i_alpha[rf_op_r.bank[slot]][slot];
    end
  end

  for (genvar z = 0; z < LANES; z++) begin : g_lane
    bt_dpath_cnu u_cnu (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_row           (row_rdata[z]),
        .i_row_sign      (sign_rdata[z]),
        .i_row_position  (rb_op_r.tail.position),
        .i_row_fresh     (rb_op_r.fresh),
        .i_sub_valid     (rd_valid_r),
        .i_sub_first     (rd_op_r.first),
        .i_sub_app       (app_shifted[z]),
        .o_pool_entry    (pool_wdata[z]),
        .o_parity        (parity[z]),
        .i_min_valid     (re_valid_r && re_banks[z/BANK_LANES]),
        .i_min_first     (re_op_r.first),
        .i_min_position  (re_op_r.position),
        .i_norm_valid    (row_we[z/BANK_LANES]),
        .i_norm_context  (rf_op_r.context_slot),
        .i_norm_alpha    (norm_alpha[z/BANK_LANES]),
        .o_norm_row      (row_wdata[z]),
        .i_sel_valid     (wb_valid_r),
        .i_sel_context   (wb_context_r),
        .i_sel_position  (wb_position_r),
        .i_sel_pool_entry(pool_rdata[z]),
        .o_sel_app       (updated[z]),
        .o_sel_sign      (sign_wdata[z]),
        .o_sel_changed   (changed[z])
    );
  end

  // inverse shifter
  bt_dpath_seg_shift #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_write_shift (
      .i_clk      (i_clk),
      .i_data     (updated),
      .i_down     (wc_op_r.down),
      .i_up       (wc_op_r.up),
      .i_zc       (i_zc),
      .i_slots_log(i_slots_log),
      .o_data     (inverse_shifted)
  );

  // sign change of the written values, by slot
  bank_mask_t changed_bank;
  bank_mask_t changed_bank_r;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      changed_bank[b] = |changed[b*BANK_LANES+:BANK_LANES];
    end
  end

  always_ff @(posedge i_clk) begin
    changed_bank_r <= changed_bank;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_valid <= 1'b0;
    end else begin
      o_write_valid <= wd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_write_pass_last <= wd_pass_last_r;
    for (int unsigned g = 0; g < PACK_SLOTS; g++) begin
      logic any;
      any = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_slot(b, i_slots_log) == g) begin
          any = any | changed_bank_r[b];
        end
      end
      o_write_changed[g] <= any && wd_update_r[g];
    end
  end

  // unsatisfied checks of each slot at a layer end: groups of eight lanes, banks, slots
  logic count_a_valid_r;
  logic count_b_valid_r;
  slot_mask_t count_a_update_r;
  slot_mask_t count_b_update_r;
  logic count_a_pass_last_r;
  logic count_b_pass_last_r;
  logic [BANKS-1:0][BANK_GROUPS-1:0][GROUP_W-1:0] count_a_r;
  logic [BANKS-1:0][BANK_COUNT_W-1:0] count_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_a_valid_r <= 1'b0;
      count_b_valid_r <= 1'b0;
      o_layer_valid   <= 1'b0;
    end else begin
      count_a_valid_r <= re_valid_r && re_op_r.last;
      count_b_valid_r <= count_a_valid_r;
      o_layer_valid   <= count_b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    count_a_update_r <= re_op_r.update;
    count_a_pass_last_r <= re_op_r.pass_last;
    count_b_update_r <= count_a_update_r;
    count_b_pass_last_r <= count_a_pass_last_r;
    o_layer_update <= count_b_update_r;
    o_layer_pass_last <= count_b_pass_last_r;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
        logic [GROUP_W-1:0] sum;
        sum = '0;
        for (int unsigned k = 0; k < GROUP; k++) begin
          if (g * GROUP + k < BANK_LANES) begin
            sum = sum + GROUP_W'(parity[b*BANK_LANES+g*GROUP+k]);
          end
        end
        count_a_r[b][g] <= sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_COUNT_W-1:0] sum;
      sum = '0;
      for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
        sum = sum + BANK_COUNT_W'(count_a_r[b][g]);
      end
      count_b_r[b] <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned g = 0; g < PACK_SLOTS; g++) begin
      logic [COUNT_W-1:0] sum;
      sum = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_slot(b, i_slots_log) == g) begin
          sum = sum + COUNT_W'(count_b_r[b]);
        end
      end
      o_layer_unsat[g] <= sum;
    end
  end

  assign o_busy = i_read_valid || rb_valid_r || rc_valid_r || rd_valid_r || re_valid_r ||
      rf_valid_r || count_a_valid_r || count_b_valid_r || i_write_valid || wb_valid_r ||
      wc_valid_r || wd_valid_r || we_valid_r || i_load_valid || load_b_valid_r ||
      load_c_valid_r || load_d_valid_r;

`ifndef SYNTHESIS
  // Independent of the scheduler: count the app writes still owed to each column and
  // check that a read sees all of them through the ram or the bypass.
  typedef logic [2:0] owed_t;
  owed_t owed_r[MAX_COLS];
  logic [MAX_COLS-1:0] loaded_r;
  logic [POOL_ENTRIES-1:0] pool_full_r;
  slot_mask_t pool_update_r[POOL_ENTRIES];
  bank_mask_t [CONTEXTS-1:0] context_normalized_r;
  logic app_write;

  // The scheduler still issues write-backs for a layer of an update pass in which no slot
  // updates. Such a write-back writes nothing and its read filled no pool entry, so neither
  // counts below.
  assign app_write = (we_valid_r && we_update_r != '0) || load_d_valid_r;

  // every value comes in as an argument, so the assertion samples all of them; a free
  // variable read inside the function would be taken after the clock edge by some simulators
  function automatic owed_t owed_after(input owed_t owed, input logic [COL_W-1:0] column,
                                       input logic any_write, input logic [COL_W-1:0] app_column,
                                       input logic wd_write, input logic [COL_W-1:0] wd_column,
                                       input logic load_write, input logic [COL_W-1:0] load_column);
    owed_t count;
    count = owed;
    if (any_write && app_column == column) begin
      count = count - 1'b1;
    end
    if (wd_write && wd_column == column) begin
      count = count - 1'b1;
    end
    if (load_write && load_column == column) begin
      count = count - 1'b1;
    end
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        owed_r[c] <= '0;
      end
      loaded_r <= '0;
      pool_full_r <= '0;
      for (int unsigned p = 0; p < POOL_ENTRIES; p++) begin
        pool_update_r[p] <= '0;
      end
      context_normalized_r <= '0;
    end else begin
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        owed_r[c] <= owed_r[c] +
            owed_t'(i_read_valid && i_read.update != '0 && i_read.column == COL_W'(c)) +
            owed_t'(i_load_valid && i_load.column == COL_W'(c)) -
            owed_t'(app_write && app_waddr == COL_W'(c));
      end
      if (i_block_start) begin
        loaded_r <= '0;
      end else if (i_load_valid) begin
        loaded_r[i_load.column] <= 1'b1;
      end
      if (pool_we) begin
        pool_full_r[re_op_r.slot]   <= 1'b1;
        pool_update_r[re_op_r.slot] <= re_op_r.update;
      end
      if (i_write_valid) begin
        pool_full_r[i_write.slot] <= 1'b0;
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (i_read_valid && i_read.first && slot_banks(i_read.update, i_slots_log) [b]) begin
          context_normalized_r[i_read.context_slot][b] <= 1'b0;
        end
        if (row_we[b]) begin
          context_normalized_r[rf_op_r.context_slot][b] <= 1'b1;
        end
      end
    end
  end

  read_after_pending_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> owed_after(
      owed_r[i_read.column],
      i_read.column,
      app_write,
      app_waddr,
      wd_valid_r && wd_update_r != '0,
      wd_column_r,
      load_c_valid_r,
      load_c_r.column
  ) == '0 && loaded_r[i_read.column])
  else $error("read of column %0d passed a pending write", i_read.column);

  one_app_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(we_valid_r && load_d_valid_r))
  else $error("load and update write in one cycle");

  pool_written_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid && i_write.update != '0 |-> pool_full_r[i_write.slot])
  else $error("pool entry %0d read before it was written", i_write.slot);

  pool_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_we |-> !pool_full_r[re_op_r.slot])
  else $error("pool entry %0d overwritten before write-back", re_op_r.slot);

  // The pool holds variable-to-check values only for the slots that its read updated, so a
  // write-back may drop slots (a slot that stops) but never add one.
  write_updates_read_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> (i_write.update & ~pool_update_r[i_write.slot]) == '0)
  else $error("write-back of column %0d updates a slot that its read did not", i_write.column);

  // the layer contexts of the check-node lanes are not reset, so a write-back must select
  // one that its own layer has normalized in every bank it writes
  context_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid_r |-> (slot_banks(
      wb_op_r.update, i_slots_log
  ) & ~context_normalized_r[wb_context_r]) == '0)
  else $error("write-back selects layer context %0d before its layer closed", wb_context_r);

  owed_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(app_write && owed_r[app_waddr] == '0))
  else $error("app write of column %0d that nothing owed", app_waddr);

  // slot shifts: below the lifting size and summing to it in every used slot, none elsewhere
  function automatic logic shifts_fit(input slot_shift_t down, input slot_shift_t up,
                                      input slot_shift_t zc, input pack_log_t slots_log,
                                      input slot_mask_t masks);
    logic fit;
    fit = 1'b1;
    for (int unsigned g = 0; g < PACK_SLOTS; g++) begin
      if (g >= (1 << slots_log)) begin
        fit &= zc[g] == '0 && !masks[g];
      end else if (zc[g] != '0) begin
        fit &= down[g] < zc[g] && LOCAL_W'(down[g]) + LOCAL_W'(up[g]) == LOCAL_W'(zc[g]) &&
            LOCAL_W'(zc[g]) <= LOCAL_W'(LANES >> slots_log);
      end else begin
        fit &= !masks[g];
      end
    end
    return fit;
  endfunction

  read_shifts_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> shifts_fit(
      i_read.down, i_read.up, i_zc, i_slots_log, i_read.update | i_read.hard
  ))
  else $error("read of column %0d with a slot shift outside its lifting size", i_read.column);

  write_shifts_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> shifts_fit(
      i_write.down, i_write.up, i_zc, i_slots_log, i_write.update
  ))
  else $error("write of column %0d with a slot shift outside its lifting size", i_write.column);

  initial begin
    assert (LANES % BANKS == 0)
    else $fatal(1, "lane count %0d is not a multiple of %0d banks", LANES, BANKS);
  end
`endif

endmodule
`default_nettype wire
