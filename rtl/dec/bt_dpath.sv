module bt_dpath
  import bt_pkg::APP_W, bt_pkg::COL_W, bt_pkg::MAG_W, bt_pkg::MAX_COLS, bt_pkg::MAX_ROWS, bt_pkg::ROW_W, bt_pkg::llr_t;
  import bt_dec_pkg::*;
#(
    parameter  int unsigned LANES   = bt_pkg::LANES,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // block constants
    input shift_t i_zc,
    input alpha_t i_alpha[2],
    input logic i_block_start,

    // operations from the scheduler
    input logic      i_read_valid,
    input read_op_t  i_read,
    input logic      i_write_valid,
    input write_op_t i_write,
    input logic      i_load_valid,
    input load_op_t  i_load,

    // input buffer data, two cycles after the load request
    input llr_t [LANES-1:0] i_in_rd_data,

    // hard decisions as read
    output logic             o_hd_valid,
    output logic             o_hd_bank,
    output logic [COL_W-1:0] o_hd_col,
    output logic [LANES-1:0] o_hd_bits,

    // per layer unsatisfied checks
    output logic               o_layer_valid,
    output logic               o_layer_update,
    output logic               o_layer_pass_last,
    output logic [COUNT_W-1:0] o_layer_unsat,

    // per write sign change
    output logic o_write_valid,
    output logic o_write_pass_last,
    output logic o_write_changed,

    output logic o_busy
);

  localparam int unsigned ROW_ENTRY_W = 2 * MAG_W + POS_W;
  localparam int unsigned POOL_ENTRY_W = APP_W + 1;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned GROUPS1 = (LANES + GROUP - 1) / GROUP;
  localparam int unsigned GROUPS2 = (GROUPS1 + GROUP - 1) / GROUP;
  localparam int unsigned SUM2_W = $clog2(GROUP * GROUP + 1);

  typedef logic [LANES-1:0][APP_W-1:0] app_vector_t;

  // read pipeline control
  typedef struct packed {
    logic              first;
    logic              last;
    logic              update;
    logic [POS_W-1:0]  position;
    logic [POOL_W-1:0] slot;
    logic [ROW_W-1:0]  layer;
    logic [CTX_W-1:0]  context_slot;
    logic              bank;
    logic              pass_last;
  } read_tail_t;

  typedef struct packed {
    logic [COL_W-1:0] column;
    shift_t           down;
    shift_t           up;
    logic             fresh;
    logic             hard;
    read_tail_t       tail;
  } read_head_t;

  typedef struct packed {
    logic             update;
    logic             last;
    logic [ROW_W-1:0] layer;
    logic [CTX_W-1:0] context_slot;
    logic             bank;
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
    shift_t            down;
    shift_t            up;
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
  logic [COL_W-1:0] we_column_r;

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
        circulant: i_write.circulant,
        pass_last: i_write.pass_last
    };
    wc_op_r <= wb_op_r;
    wd_column_r <= wc_op_r.column;
    wd_pass_last_r <= wc_op_r.pass_last;
    we_column_r <= wd_column_r;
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

  // lanes at and above zc stay zero in the app ram, so hard decisions there read as zero
  always_ff @(posedge i_clk) begin
    for (int unsigned z = 0; z < LANES; z++) begin
      lane_inside_r[z] <= (SHIFT_W + 1)'(z) < {1'b0, i_zc};
    end
  end

  // app ram and write-to-read bypass
  logic app_we;
  logic [COL_W-1:0] app_waddr;
  app_vector_t app_wdata;
  app_vector_t app_rdata;
  app_vector_t inverse_shifted;
  app_vector_t app_wdata_d1_r;
  app_vector_t app_read;

  assign app_we = we_valid_r || load_d_valid_r;
  assign app_waddr = we_valid_r ? we_column_r : load_d_column_r;
  assign app_wdata = we_valid_r ? inverse_shifted : load_d_data_r;

  bt_ram_1r1w #(
      .WIDTH(LANES * APP_W),
      .DEPTH(MAX_COLS)
  ) u_app_ram (
      .i_clk  (i_clk),
      .i_we   (app_we),
      .i_waddr(app_waddr),
      .i_wdata(app_wdata),
      .i_re   (i_read_valid),
      .i_raddr(i_read.column),
      .o_rdata(app_rdata)
  );

  always_ff @(posedge i_clk) begin
    app_wdata_d1_r <= app_wdata;
  end

  // The ram returns the old word for a write in the read cycle, so the writes of the read
  // cycle and the data cycle bypass it. Both are known a cycle ahead, so the select is a register.
  logic bypass_new_r;
  logic bypass_old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_new_r <= 1'b0;
      bypass_old_r <= 1'b0;
    end else begin
      bypass_new_r <= (wd_valid_r && wd_column_r == i_read.column) ||
          (load_c_valid_r && load_c_r.column == i_read.column);
      bypass_old_r <= app_we && app_waddr == i_read.column;
    end
  end

  always_comb begin
    if (bypass_new_r) begin
      app_read = app_wdata;
    end else if (bypass_old_r) begin
      app_read = app_wdata_d1_r;
    end else begin
      app_read = app_rdata;
    end
  end

  // hard decisions in natural lane order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hd_valid <= 1'b0;
    end else begin
      o_hd_valid <= rb_valid_r && rb_op_r.hard;
    end
  end

  always_ff @(posedge i_clk) begin
    o_hd_bank <= rb_op_r.tail.bank;
    o_hd_col  <= rb_op_r.column;
    for (int unsigned z = 0; z < LANES; z++) begin
      o_hd_bits[z] <= app_read[z][APP_W-1];
    end
  end

  // read shifter
  app_vector_t app_shifted;

  bt_dpath_shift #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_read_shift (
      .i_clk (i_clk),
      .i_data(app_read),
      .i_down(rb_op_r.down),
      .i_up  (rb_op_r.up),
      .i_zc  (i_zc),
      .o_data(app_shifted)
  );

  // message store: n1, n2 and index per row, one sign per circulant
  logic [LANES-1:0][ROW_ENTRY_W-1:0] row_rdata;
  logic [LANES-1:0][ROW_ENTRY_W-1:0] row_wdata;
  logic [LANES-1:0] sign_rdata;
  logic [LANES-1:0] sign_wdata;
  logic row_we;

  assign row_we = rf_valid_r && rf_op_r.update && rf_op_r.last;

  bt_ram_1r1w #(
      .WIDTH(LANES * ROW_ENTRY_W),
      .DEPTH(MAX_ROWS)
  ) u_row_ram (
      .i_clk  (i_clk),
      .i_we   (row_we),
      .i_waddr(rf_op_r.layer),
      .i_wdata(row_wdata),
      .i_re   (i_read_valid),
      .i_raddr(i_read.layer),
      .o_rdata(row_rdata)
  );

  bt_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(MAX_CIRCULANTS)
  ) u_sign_ram (
      .i_clk  (i_clk),
      .i_we   (wc_valid_r),
      .i_waddr(wc_op_r.circulant),
      .i_wdata(sign_wdata),
      .i_re   (i_read_valid),
      .i_raddr(i_read.circulant),
      .o_rdata(sign_rdata)
  );

  // variable-to-check pool
  logic [LANES-1:0][POOL_ENTRY_W-1:0] pool_wdata;
  logic [LANES-1:0][POOL_ENTRY_W-1:0] pool_rdata;
  logic pool_we;

  assign pool_we = re_valid_r && re_op_r.update;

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

  // check-node lanes
  logic [LANES-1:0] parity;
  logic [LANES-1:0] changed;
  app_vector_t updated;
  alpha_t norm_alpha;

  assign norm_alpha = i_alpha[rf_op_r.bank];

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
        .i_min_valid     (re_valid_r && re_op_r.update),
        .i_min_first     (re_op_r.first),
        .i_min_position  (re_op_r.position),
        .i_norm_valid    (row_we),
        .i_norm_context  (rf_op_r.context_slot),
        .i_norm_alpha    (norm_alpha),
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
  bt_dpath_shift #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_write_shift (
      .i_clk (i_clk),
      .i_data(updated),
      .i_down(wc_op_r.down),
      .i_up  (wc_op_r.up),
      .i_zc  (i_zc),
      .o_data(inverse_shifted)
  );

  // sign change of the written values
  logic [GROUPS1-1:0] changed_group;
  logic [GROUPS1-1:0] changed_group_r;

  always_comb begin
    changed_group = '0;
    for (int unsigned z = 0; z < LANES; z++) begin
      changed_group[z/GROUP] = changed_group[z/GROUP] | changed[z];
    end
  end

  always_ff @(posedge i_clk) begin
    changed_group_r <= changed_group;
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
    o_write_changed   <= |changed_group_r;
  end

  // unsatisfied checks per layer
  logic count_a_valid_r;
  logic count_b_valid_r;
  logic [1:0] count_a_op_r;
  logic [1:0] count_b_op_r;
  logic [GROUPS1-1:0][GROUP_W-1:0] count_a_r;
  logic [GROUPS2-1:0][SUM2_W-1:0] count_b_r;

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
    count_a_op_r <= {re_op_r.update, re_op_r.pass_last};
    count_b_op_r <= count_a_op_r;
    {o_layer_update, o_layer_pass_last} <= count_b_op_r;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned g = 0; g < GROUPS1; g++) begin
      logic [GROUP_W-1:0] sum;
      sum = '0;
      for (int unsigned k = 0; k < GROUP; k++) begin
        if (g * GROUP + k < LANES) begin
          sum = sum + GROUP_W'(parity[g*GROUP+k]);
        end
      end
      count_a_r[g] <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned g = 0; g < GROUPS2; g++) begin
      logic [SUM2_W-1:0] sum;
      sum = '0;
      for (int unsigned k = 0; k < GROUP; k++) begin
        if (g * GROUP + k < GROUPS1) begin
          sum = sum + SUM2_W'(count_a_r[g*GROUP+k]);
        end
      end
      count_b_r[g] <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int unsigned g = 0; g < GROUPS2; g++) begin
      sum = sum + COUNT_W'(count_b_r[g]);
    end
    o_layer_unsat <= sum;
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
  logic [CONTEXTS-1:0] context_normalized_r;

  // every value comes in as an argument, so the assertion samples all of them; a free
  // variable read inside the function would be taken after the clock edge by some simulators
  function automatic owed_t owed_after(input owed_t owed, input logic [COL_W-1:0] column,
                                       input logic app_write, input logic [COL_W-1:0] app_column,
                                       input logic wd_write, input logic [COL_W-1:0] wd_column,
                                       input logic load_write, input logic [COL_W-1:0] load_column);
    owed_t count;
    count = owed;
    if (app_write && app_column == column) begin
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
      context_normalized_r <= '0;
    end else begin
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        owed_r[c] <= owed_r[c] +
            owed_t'(i_read_valid && i_read.update && i_read.column == COL_W'(c)) +
            owed_t'(i_load_valid && i_load.column == COL_W'(c)) -
            owed_t'(app_we && app_waddr == COL_W'(c));
      end
      if (i_block_start) begin
        loaded_r <= '0;
      end else if (i_load_valid) begin
        loaded_r[i_load.column] <= 1'b1;
      end
      if (pool_we) begin
        pool_full_r[re_op_r.slot] <= 1'b1;
      end
      if (i_write_valid) begin
        pool_full_r[i_write.slot] <= 1'b0;
      end
      if (i_read_valid && i_read.update && i_read.first) begin
        context_normalized_r[i_read.context_slot] <= 1'b0;
      end
      if (row_we) begin
        context_normalized_r[rf_op_r.context_slot] <= 1'b1;
      end
    end
  end

  read_after_pending_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> owed_after(
      owed_r[i_read.column],
      i_read.column,
      app_we,
      app_waddr,
      wd_valid_r,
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
      i_write_valid |-> pool_full_r[i_write.slot])
  else $error("pool entry %0d read before it was written", i_write.slot);

  pool_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_we |-> !pool_full_r[re_op_r.slot])
  else $error("pool entry %0d overwritten before write-back", re_op_r.slot);

  // the layer contexts of the check-node lanes are not reset, so a write-back must select
  // one that its own layer has normalized
  context_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_valid_r |-> context_normalized_r[wb_context_r])
  else $error("write-back selects layer context %0d before its layer closed", wb_context_r);

  owed_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(app_we && owed_r[app_waddr] == '0))
  else $error("app write of column %0d that nothing owed", app_waddr);
`endif

endmodule
